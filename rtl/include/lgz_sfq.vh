// Scheduler widths and constants

// Shared by the unit's modules: each uses only some of them
/* verilator lint_off UNUSEDPARAM */

// Flow records, one per (row, work queue)
localparam FLOW_NUM = 2048;
localparam FLOW_W = 11;
localparam FLOW_COUNT_W = 10;

// Cost and deficit
localparam COST_W = 16;
localparam QUANTUM_W = 24;
localparam DEFICIT_W = 25;
localparam WEIGHT_W = 8;

// Salt LFSR, x^16 + x^14 + x^13 + x^11 + 1
localparam SALT_W = 16;
localparam [SALT_W-1:0] SALT_SEED = 16'hACE1;
localparam PERIOD_W = 16;

// Decode jobs of one flow between dispatch and retirement, and their sum
// over the flows of one bucket, which can pass the limit after a move
localparam BUCKET_HOLD_MAX = 8;
localparam HOLD_W = 4;
localparam BUCKET_HELD_W = 5;

// Retirements waiting for the update pipeline
localparam RET_NUM = 16;
localparam RET_W = 4;

// Descriptor store entry
localparam STORE_W = DESC_W + PASID_W + 1;
localparam META_W = HANDLE_W + COST_W;
/* verilator lint_on UNUSEDPARAM */
