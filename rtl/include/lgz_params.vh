// Block-wide widths and constants

// Shared constants: a module uses only some of them
/* verilator lint_off UNUSEDPARAM */
// Identifiers
localparam PASID_W = 20;
localparam HANDLE_W = 8;
localparam WQ_NUM = 8;
localparam WQ_W = 3;
localparam JOB_NUM = 16;
localparam JOB_W = 4;
localparam DEC_NUM_MAX = 2;
localparam SLOT_NUM = 512;
localparam SLOT_W = 9;
localparam VECTOR_W = 11;

// Host buses
localparam DESC_W = 512;
localparam REC_W = 256;
localparam BEAT_W = 512;
localparam STRB_W = 64;
localparam ADDR_W = 64;
localparam PORTAL_ADDR_W = 16;
localparam PORTAL_ID_W = 8;
localparam PORTAL_AWUSER_W = 22;
localparam MEM_ID_W = 4;
localparam MEM_USER_W = 21;
localparam APB_ADDR_W = 12;
localparam VPN_W = 52;
localparam XTAG_W = 3;
localparam ITAG_W = 8;
localparam LEN_W = 32;

// Portal user bits
localparam AWUSER_PRIV = 20;
localparam AWUSER_DEFER = 21;

// Code parameters
localparam K_W = 13;
localparam K_MAX = 6144;
localparam F_W = 6;
localparam E_W = 17;
localparam NCB_W = 15;
localparam HI_W = 5;
localparam WIN_W = 7;
localparam LANES = 16;
localparam LANE_W = 4;
localparam SUB_MAX = 384;
localparam SUB_W = 9;
localparam ROWS = 192;
localparam ROW_W = 8;

// Soft values
localparam LLR_W = 8;
localparam EXT_W = 9;
localparam SM_W = 11;
localparam LLR_MAX = 127;
localparam EXT_MAX = 255;

// Decoder schedule
localparam ACQ_LEN = 8;
localparam RD_LAT = 3;
localparam SISO_OUT_DELAY = 6;
localparam WR_LAT = 3;
localparam PIPE = RD_LAT + SISO_OUT_DELAY + WR_LAT;
localparam INIT_PENALTY = 256;
localparam CRC_LAT = 8;
localparam JOB_GAP = 24;

// DMA streams
localparam DMA_STATUS_W = 2;
localparam DMA_OK = 2'd0;
localparam DMA_FAULT = 2'd1;
localparam DMA_BUS_ERROR = 2'd2;
localparam DMA_CANCELLED = 2'd3;
localparam DMA_CLIENTS = 7;
localparam CLIENT_RDM_IN = 0;
localparam CLIENT_HARQ_RD = 1;
localparam CLIENT_HARQ_WR = 2;
localparam CLIENT_OUT_WR = 3;
localparam CLIENT_ENC_RD = 4;
localparam CLIENT_ENC_WR = 5;
localparam CLIENT_REC_WR = 6;
localparam CLIENT_PIPE1 = 8;

// Page requests
localparam PR_TAG_W = 4;
localparam PR_CODE_W = 2;
localparam [PR_CODE_W-1:0] PR_SUCCESS = 2'd0;
localparam [PR_CODE_W-1:0] PR_INVALID = 2'd1;
localparam [PR_CODE_W-1:0] PR_FAILURE = 2'd2;
localparam PR_OUT_W = 2;
localparam [PR_OUT_W-1:0] PR_OUT_NONE = 2'd0;
localparam [PR_OUT_W-1:0] PR_OUT_INVALID = 2'd1;
localparam [PR_OUT_W-1:0] PR_OUT_FAILURE = 2'd2;
localparam [PR_OUT_W-1:0] PR_OUT_DENIED = 2'd3;
localparam PR_ALLOC_W = 4;
localparam PR_POOL_W = 4;
/* verilator lint_on UNUSEDPARAM */
