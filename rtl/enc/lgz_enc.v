// Turbo encoder

module lgz_enc (
    clk,
    rst_n,
    enc_start_valid,
    enc_start_ready,
    enc_start_job,
    enc_start_desc,
    enc_start_pasid,
    enc_start_priv,
    enc_done_valid,
    enc_done_job,
    enc_done_status,
    enc_done_stream,
    enc_done_cycles,
    enc_done_bytes,
    enc_done_addr,
    enc_cancel,
    enc_cancel_job,
    erd_cmd_valid,
    erd_cmd_ready,
    erd_cmd_pasid,
    erd_cmd_priv,
    erd_cmd_addr,
    erd_cmd_len,
    erd_rd_valid,
    erd_rd_ready,
    erd_rd_data,
    erd_rd_last,
    erd_done_valid,
    erd_done_status,
    erd_done_bytes,
    erd_done_addr,
    erd_cancel,
    ewr_cmd_valid,
    ewr_cmd_ready,
    ewr_cmd_pasid,
    ewr_cmd_priv,
    ewr_cmd_addr,
    ewr_cmd_len,
    ewr_wr_valid,
    ewr_wr_ready,
    ewr_wr_data,
    ewr_done_valid,
    ewr_done_status,
    ewr_done_bytes,
    ewr_done_addr,
    ewr_cancel
);
  `include "lgz_params.vh"

  input wire clk;
  input wire rst_n;

  input wire enc_start_valid;
  output wire enc_start_ready;
  input wire [JOB_W-1:0] enc_start_job;
  input wire [DESC_W-1:0] enc_start_desc;
  input wire [PASID_W-1:0] enc_start_pasid;
  input wire enc_start_priv;
  output wire enc_done_valid;
  output wire [JOB_W-1:0] enc_done_job;
  output wire [DMA_STATUS_W-1:0] enc_done_status;
  output wire [7:0] enc_done_stream;
  output wire [31:0] enc_done_cycles;
  output wire [LEN_W-1:0] enc_done_bytes;
  output wire [ADDR_W-1:0] enc_done_addr;
  input wire enc_cancel;
  input wire [JOB_W-1:0] enc_cancel_job;

  output wire erd_cmd_valid;
  input wire erd_cmd_ready;
  output wire [PASID_W-1:0] erd_cmd_pasid;
  output wire erd_cmd_priv;
  output wire [ADDR_W-1:0] erd_cmd_addr;
  output wire [LEN_W-1:0] erd_cmd_len;
  input wire erd_rd_valid;
  output wire erd_rd_ready;
  input wire [BEAT_W-1:0] erd_rd_data;
  input wire erd_rd_last;
  input wire erd_done_valid;
  input wire [DMA_STATUS_W-1:0] erd_done_status;
  input wire [LEN_W-1:0] erd_done_bytes;
  input wire [ADDR_W-1:0] erd_done_addr;
  output wire erd_cancel;

  output wire ewr_cmd_valid;
  input wire ewr_cmd_ready;
  output wire [PASID_W-1:0] ewr_cmd_pasid;
  output wire ewr_cmd_priv;
  output wire [ADDR_W-1:0] ewr_cmd_addr;
  output wire [LEN_W-1:0] ewr_cmd_len;
  output wire ewr_wr_valid;
  input wire ewr_wr_ready;
  output wire [BEAT_W-1:0] ewr_wr_data;
  input wire ewr_done_valid;
  input wire [DMA_STATUS_W-1:0] ewr_done_status;
  input wire [LEN_W-1:0] ewr_done_bytes;
  input wire [ADDR_W-1:0] ewr_done_addr;
  output wire ewr_cancel;

  // Hold the ports idle until the stages are in
  assign enc_start_ready = 1'b0;
  assign enc_done_valid = 1'b0;
  assign enc_done_job = {JOB_W{1'b0}};
  assign enc_done_status = DMA_OK;
  assign enc_done_stream = 8'd0;
  assign enc_done_cycles = 32'd0;
  assign enc_done_bytes = {LEN_W{1'b0}};
  assign enc_done_addr = {ADDR_W{1'b0}};
  assign erd_cmd_valid = 1'b0;
  assign erd_cmd_pasid = {PASID_W{1'b0}};
  assign erd_cmd_priv = 1'b0;
  assign erd_cmd_addr = {ADDR_W{1'b0}};
  assign erd_cmd_len = {LEN_W{1'b0}};
  assign erd_rd_ready = 1'b1;
  assign erd_cancel = 1'b0;
  assign ewr_cmd_valid = 1'b0;
  assign ewr_cmd_pasid = {PASID_W{1'b0}};
  assign ewr_cmd_priv = 1'b0;
  assign ewr_cmd_addr = {ADDR_W{1'b0}};
  assign ewr_cmd_len = {LEN_W{1'b0}};
  assign ewr_wr_valid = 1'b0;
  assign ewr_wr_data = {BEAT_W{1'b0}};
  assign ewr_cancel = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{clk, rst_n, enc_start_valid, enc_start_job, enc_start_desc, enc_start_pasid,
      enc_start_priv, enc_cancel, enc_cancel_job, erd_cmd_ready, erd_rd_valid, erd_rd_data,
      erd_rd_last, erd_done_valid, erd_done_status, erd_done_bytes, erd_done_addr,
      ewr_cmd_ready, ewr_wr_ready, ewr_done_valid, ewr_done_status, ewr_done_bytes,
      ewr_done_addr};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
