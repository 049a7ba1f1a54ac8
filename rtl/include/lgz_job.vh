// Job table states

localparam ENT_STATE_W = 3;
localparam [ENT_STATE_W-1:0] E_FREE = 3'd0;
localparam [ENT_STATE_W-1:0] E_WAIT_RDM = 3'd1;
localparam [ENT_STATE_W-1:0] E_RDM = 3'd2;
localparam [ENT_STATE_W-1:0] E_WAIT_DEC = 3'd3;
localparam [ENT_STATE_W-1:0] E_DEC = 3'd4;
localparam [ENT_STATE_W-1:0] E_DONE = 3'd5;
