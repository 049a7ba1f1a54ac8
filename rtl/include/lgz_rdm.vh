// Rate dematcher constants

// Not every rate dematcher module uses every constant below.
/* verilator lint_off UNUSEDPARAM */

// Deinterleave buffer
localparam RDM_BANKS = 33;
localparam RDM_BANK_W = 6;
localparam RDM_SLOTS = 32;
localparam RDM_DEPTH = 193;
localparam RDM_ADDR_W = 8;
localparam RDM_STREAMS = 3;

// Walker
localparam RDM_LEN_W = 6;
localparam RDM_OFF_W = 9;
localparam RDM_POS_W = 15;
localparam RDM_DIV_STEPS = 5;

// HARQ image chunks
localparam RDM_CHUNK_BYTES = 32;
localparam RDM_SIZE_W = 6;
localparam RDM_HFIFO_DEPTH = 4;
localparam RDM_HFIFO_AW = 2;

// HARQ image store, one whole image of the largest K
localparam RDM_HSTORE_DEPTH = (3 * K_MAX + 12 + 63) / 64;
localparam RDM_HSTORE_AW = 9;

// Job states
localparam RDM_ST_SWEEP = 3'd0;
localparam RDM_ST_IDLE = 3'd1;
localparam RDM_ST_SETUP = 3'd2;
localparam RDM_ST_FRONT = 3'd3;
localparam RDM_ST_FOLD = 3'd4;
localparam RDM_ST_WAIT = 3'd5;
localparam RDM_ST_ABORT = 3'd6;
localparam RDM_ST_DONE = 3'd7;
/* verilator lint_on UNUSEDPARAM */
