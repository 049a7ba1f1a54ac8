// Decoder core constants

// Mixed-radix position: bank in the upper bits, offset below
localparam MR_W = LANE_W + SUB_W;

// Sort network over the lane bank indices
localparam SORT_LAYERS = 10;
localparam SORT_SET_W = SORT_LAYERS * LANES;

// Replay buffer of read-side bank indices and rows
localparam REPLAY_DEPTH = 128;
localparam REPLAY_AW = 7;
localparam REPLAY_W = 2 * LANES * LANE_W + 2 * ROW_W;

// Read token one cycle ahead of the RAM read, for the first half of the sort
localparam RD_TOKEN_LEAD = 1;

// Write token: replay read and register, two sort stages, network, write
localparam WR_TOKEN_LEAD = 6;
localparam WR_START_DELAY = ACQ_LEN + PIPE + RD_TOKEN_LEAD - WR_TOKEN_LEAD;
localparam WR_DELAY_MAX = 64;

// CRC generators without the x^24 term
localparam CRC_W = 24;
localparam [CRC_W-1:0] CRC24A_POLY = 24'h864CFB;
localparam [CRC_W-1:0] CRC24B_POLY = 24'h800063;
localparam TB_CTX_NUM = 16;

// Output streamer
localparam CHUNK = 32;
localparam OUT_FIFO_DEPTH = 4;
localparam OUT_FIFO_AW = 2;
