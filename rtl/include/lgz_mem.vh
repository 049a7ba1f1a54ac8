// Memory path constants

// Translation cache
localparam ATC_ENTRIES = 64;
localparam ATC_ENTRY_W = 6;
localparam ATC_SLOTS = 8;
localparam ATC_GROUPS = 8;
localparam ATC_GROUP_SIZE = 8;
localparam ATC_USE_W = 7;
localparam ATC_INV_DEPTH = 2;
localparam ATC_INV_ADDR_W = 1;
localparam PAGE_2M_W = 9;

// Lookup results
localparam XL_KIND_W = 2;
localparam XL_HIT = 2'd0;
localparam XL_WAIT = 2'd1;
localparam XL_RETRY = 2'd2;
localparam XL_FAULT = 2'd3;

// Burst walker states
localparam WALK_STATE_W = 4;
localparam [WALK_STATE_W-1:0] W_IDLE = 4'd0;
localparam [WALK_STATE_W-1:0] W_CALC = 4'd1;
localparam [WALK_STATE_W-1:0] W_RESV = 4'd2;
localparam [WALK_STATE_W-1:0] W_ASK = 4'd3;
localparam [WALK_STATE_W-1:0] W_PEND = 4'd4;
localparam [WALK_STATE_W-1:0] W_SLEEP = 4'd5;
localparam [WALK_STATE_W-1:0] W_OUT = 4'd6;
localparam [WALK_STATE_W-1:0] W_END = 4'd7;
localparam [WALK_STATE_W-1:0] W_ALLOC = 4'd8;
localparam [WALK_STATE_W-1:0] W_PAGE = 4'd9;

// DMA engine
localparam CLIENT_W = 4;
localparam PIPE_STREAMS = 4;
localparam SHARED_STREAMS = 3;
localparam PIPE_READS = 2;
localparam PIPE_WRITES = 2;
localparam SHARED_READS = 1;
localparam SHARED_WRITES = 2;
localparam DMA_READS_MAX = 64;
localparam DMA_WRITES_MAX = 32;
localparam DMA_OUT_W = 7;
localparam BURST_BEATS = 8;
localparam BURST_BYTES = 512;
localparam BURST_OFF_W = 9;
localparam BEATS_W = 4;
localparam PAGE_OFF_W = 12;
localparam BEAT_OFF_W = 6;
localparam LAND_DEPTH = 256;
localparam LAND_ADDR_W = 8;
localparam WBUF_DEPTH = 32;
localparam WBUF_ADDR_W = 5;
localparam RD_TRACK_DEPTH = 64;
localparam RD_TRACK_ADDR_W = 6;
localparam WR_TRACK_DEPTH = 32;
localparam WR_TRACK_ADDR_W = 5;
localparam WQUEUE_DEPTH = 32;
localparam WQUEUE_ADDR_W = 5;

// AXI responses
localparam AXI_RESP_W = 2;
localparam AXI_LEN_W = 8;
localparam AXI_SIZE_64 = 3'd6;
localparam AXI_BURST_INCR = 2'b01;
