// Encoder constants

// Not every encoder module uses every constant below.
/* verilator lint_off UNUSEDPARAM */

// Bank store: 64-bit words of the code block, two buffers
localparam ENC_WORD_W = 64;
localparam ENC_BANKS = 8;
localparam ENC_BANK_W = 8;
localparam ENC_WORDS = 96;
localparam ENC_WORD_AW = 7;
localparam ENC_STORE_DEPTH = 2 * ENC_WORDS;
localparam ENC_STORE_AW = 8;

// Trellis groups of eight steps
localparam ENC_STEPS = 8;
localparam ENC_GROUP_W = 10;
localparam ENC_STATE_W = 3;
localparam ENC_TAIL_W = 12;

// Address generator setup: doubling steps, then one lane per cycle
localparam ENC_SETUP_STEPS = 16;
localparam ENC_SETUP_W = 5;

// CRC generators without the x^24 term
localparam ENC_CRC_W = 24;
localparam [ENC_CRC_W-1:0] ENC_CRC24A_POLY = 24'h864CFB;
localparam [ENC_CRC_W-1:0] ENC_CRC24B_POLY = 24'h800063;

// Rate matcher job fields
localparam ENC_K0_W = 15;
localparam ENC_NCB_W = 15;

// Job order and contexts, indexed by job
localparam ENC_ORDER_DEPTH = 8;
localparam ENC_ORDER_AW = 3;
localparam ENC_RMQ_DEPTH = 4;
localparam ENC_RMQ_AW = 2;
localparam ENC_CYCLES_W = 12;

// Stage states
localparam ENC_IN_IDLE = 2'd0;
localparam ENC_IN_CMD = 2'd1;
localparam ENC_IN_RUN = 2'd2;

localparam ENC_RSC_IDLE = 2'd0;
localparam ENC_RSC_SETUP = 2'd1;
localparam ENC_RSC_RUN = 2'd2;
localparam ENC_RSC_TAIL = 2'd3;

localparam ENC_OUT_IDLE = 3'd0;
localparam ENC_OUT_CMD = 3'd1;
localparam ENC_OUT_STREAM = 3'd2;
localparam ENC_OUT_WAIT = 3'd3;
localparam ENC_OUT_DROP = 3'd4;
localparam ENC_OUT_SETTLE = 3'd5;
/* verilator lint_on UNUSEDPARAM */
