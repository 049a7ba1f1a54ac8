// SISO lane constants

// Trellis and vectors
localparam SISO_STATES = 8;
localparam SISO_VEC_W = SISO_STATES * SM_W;
localparam SISO_GAMMA_W = LLR_W;
localparam SISO_BRANCH_W = LLR_W + 1;
localparam SISO_DELTA_W = LLR_W + 2;
localparam SISO_COMBOS = 16;
localparam SISO_COMPARES = 6;
localparam SISO_LLR_W = SM_W;

// Acquisition in pairs of steps
localparam ACQ_PAIRS = ACQ_LEN / 2;
localparam ACQ_PAIR_W = 3;

// Window counters
localparam HALF_WIN_W = WIN_W - 1;
localparam HALF_SUB_W = SUB_W - 1;
localparam WIN_IDX_W = 5;
localparam PAIR_IDX_W = 5;

// The ring holds a pair from its alpha cycle to its beta read, at most
// W + ACQ_LEN - 4 cycles, so 72 entries would cover W = 64 under overlap.
// It has 128, which fill one macro tile and keep every address in range.
localparam SISO_RING_DEPTH = 128;
localparam SISO_RING_AW = 7;
localparam SISO_XY_W = 4 * LLR_W;
localparam SISO_RING_W = SISO_VEC_W + SISO_XY_W;

// Acquisition vectors of both codes, window v of code c at v + 32 c
localparam SISO_ACQ_DEPTH = 64;
localparam SISO_ACQ_AW = 6;
localparam SISO_ACQ_CODE_BASE = 32;

// Event line up to the acquisition start, W/2 + 4 cycles after a window opens
localparam SISO_EVENT_DEPTH = 36;
localparam SISO_BETA_LEAD = 3;

// Capture ring of the next lane's first Ab/2 pairs. With overlap, several
// half-iterations capture before the first one's border acquisition reads,
// and at most 32 pairs are then live (K = 264, W = 64 is the worst case).
localparam SISO_CAP_DEPTH = 32;
localparam SISO_CAP_AW = 5;

// Acquisition modes
localparam ACQ_RUN = 2'd0;
localparam ACQ_FROM_STORE = 2'd1;
localparam ACQ_LOAD_END = 2'd2;
localparam ACQ_FROM_END = 2'd3;

// Pipeline from the beta cycle to the output register
localparam SISO_LLR_STAGES = 5;
