// Job table states and entry sharing

// Shared constants: a module uses only some of them
/* verilator lint_off UNUSEDPARAM */
localparam ENT_STATE_W = 3;
localparam [ENT_STATE_W-1:0] E_FREE = 3'd0;
localparam [ENT_STATE_W-1:0] E_WAIT_RDM = 3'd1;
localparam [ENT_STATE_W-1:0] E_RDM = 3'd2;
localparam [ENT_STATE_W-1:0] E_WAIT_DEC = 3'd3;
localparam [ENT_STATE_W-1:0] E_DEC = 3'd4;
localparam [ENT_STATE_W-1:0] E_DONE = 3'd5;
localparam [ENT_STATE_W-1:0] E_WAIT_ENC = 3'd6;
localparam [ENT_STATE_W-1:0] E_ENC = 3'd7;

// Entries kept free for an engine that holds fewer than this many
localparam JOB_RESERVE = 2;

// Word 0 bits that only a decode job may set (overlap, out_llr, harq_in,
// harq_out, stop, tb_first, tb_last, tb, tb_ctx)
localparam [31:0] DESC_DEC_ONLY_MASK = 32'h0F4F_0F00;
/* verilator lint_on UNUSEDPARAM */
