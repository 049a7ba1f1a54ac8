// Encoder top against its mutant, with the submodules cut at their ports

// The submodules of both copies are replaced by these stand-ins, which drive
// their outputs from the same free inputs of the harness. The harness asserts
// that both copies drive every submodule input alike in every cycle, so the
// real submodules, which are the same in both copies, would see the same
// inputs and give the same outputs.

module lgz_enc_in (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire start_buf,
    input wire [12:0] start_k,
    input wire [5:0] start_filler,
    input wire start_crc_attach,
    input wire start_crc24b,
    input wire drop,
    output wire done,
    input wire in_valid,
    output wire in_ready,
    input wire [511:0] in_data,
    input wire nat_re,
    input wire [7:0] nat_raddr,
    output wire [63:0] nat_rdata,
    input wire bank_re,
    input wire [63:0] bank_raddr,
    output wire [63:0] bank_rdata
);
  assign done = lgz_enc_equiv.in_done;
  assign in_ready = lgz_enc_equiv.in_ready;
  assign nat_rdata = lgz_enc_equiv.in_nat_rdata;
  assign bank_rdata = lgz_enc_equiv.in_bank_rdata;
endmodule

module lgz_enc_rsc (
    input wire clk,
    input wire rst_n,
    input wire job_valid,
    output wire job_ready,
    input wire job_buf,
    input wire [12:0] job_k,
    input wire [5:0] job_filler,
    input wire [12:0] job_f1,
    input wire [12:0] job_f2,
    input wire [16:0] job_e,
    input wire [14:0] job_k0,
    input wire [14:0] job_ncb,
    input wire cancel,
    output wire done,
    output wire done_dropped,
    output wire nat_re,
    output wire [7:0] nat_raddr,
    input wire [63:0] nat_rdata,
    output wire bank_re,
    output wire [63:0] bank_raddr,
    input wire [63:0] bank_rdata,
    output wire rm_job_valid,
    input wire rm_job_ready,
    output wire [12:0] rm_job_k,
    output wire [5:0] rm_job_f,
    output wire [16:0] rm_job_e,
    output wire [14:0] rm_job_k0,
    output wire [14:0] rm_job_ncb,
    output wire cw_valid,
    output wire [9:0] cw_index,
    output wire [7:0] cw_d0,
    output wire [7:0] cw_d1,
    output wire [7:0] cw_d2,
    output wire cw_tail_valid,
    output wire [11:0] cw_tail,
    output wire rm_load_drop
);
  assign job_ready = lgz_enc_equiv.rsc_job_ready;
  assign done = lgz_enc_equiv.rsc_done;
  assign done_dropped = lgz_enc_equiv.rsc_done_dropped;
  assign nat_re = lgz_enc_equiv.rsc_nat_re;
  assign nat_raddr = lgz_enc_equiv.rsc_nat_raddr;
  assign bank_re = lgz_enc_equiv.rsc_bank_re;
  assign bank_raddr = lgz_enc_equiv.rsc_bank_raddr;
  assign rm_job_valid = lgz_enc_equiv.rsc_rm_job_valid;
  assign rm_job_k = lgz_enc_equiv.rsc_rm_job_k;
  assign rm_job_f = lgz_enc_equiv.rsc_rm_job_f;
  assign rm_job_e = lgz_enc_equiv.rsc_rm_job_e;
  assign rm_job_k0 = lgz_enc_equiv.rsc_rm_job_k0;
  assign rm_job_ncb = lgz_enc_equiv.rsc_rm_job_ncb;
  assign cw_valid = lgz_enc_equiv.rsc_cw_valid;
  assign cw_index = lgz_enc_equiv.rsc_cw_index;
  assign cw_d0 = lgz_enc_equiv.rsc_cw_d0;
  assign cw_d1 = lgz_enc_equiv.rsc_cw_d1;
  assign cw_d2 = lgz_enc_equiv.rsc_cw_d2;
  assign cw_tail_valid = lgz_enc_equiv.rsc_cw_tail_valid;
  assign cw_tail = lgz_enc_equiv.rsc_cw_tail;
  assign rm_load_drop = lgz_enc_equiv.rsc_rm_load_drop;
endmodule

module lgz_enc_rm (
    input wire clk,
    input wire rst_n,
    input wire rm_job_valid,
    output wire rm_job_ready,
    input wire [12:0] rm_job_k,
    input wire [5:0] rm_job_f,
    input wire [16:0] rm_job_e,
    input wire [14:0] rm_job_k0,
    input wire [14:0] rm_job_ncb,
    input wire cw_valid,
    input wire [9:0] cw_index,
    input wire [7:0] cw_d0,
    input wire [7:0] cw_d1,
    input wire [7:0] cw_d2,
    input wire cw_tail_valid,
    input wire [11:0] cw_tail,
    input wire rm_load_drop,
    output wire om_valid,
    input wire om_ready,
    output wire [63:0] om_data,
    output wire om_last,
    input wire rm_out_drop
);
  assign rm_job_ready = lgz_enc_equiv.rm_job_ready;
  assign om_valid = lgz_enc_equiv.rm_om_valid;
  assign om_data = lgz_enc_equiv.rm_om_data;
  assign om_last = lgz_enc_equiv.rm_om_last;
endmodule

// The encoder has two queues, told apart by their depth
module lgz_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter ADDR_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    output wire in_ready,
    input wire [WIDTH-1:0] in_data,
    output wire out_valid,
    input wire out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [ADDR_W:0] count
);
  generate
    if (DEPTH == 2) begin : g_full
      assign in_ready = lgz_enc_equiv.full_in_ready;
      assign out_valid = lgz_enc_equiv.full_out_valid;
      assign out_data = lgz_enc_equiv.full_out_data[WIDTH-1:0];
      assign count = lgz_enc_equiv.full_count[ADDR_W:0];
    end else begin : g_rmq
      assign in_ready = lgz_enc_equiv.rmq_in_ready;
      assign out_valid = lgz_enc_equiv.rmq_out_valid;
      assign out_data = lgz_enc_equiv.rmq_out_data[WIDTH-1:0];
      assign count = lgz_enc_equiv.rmq_count[ADDR_W:0];
    end
  endgenerate
endmodule

module lgz_enc_equiv (
    input logic clk,
    input logic rst_n,
    input logic enc_start_valid,
    input logic [3:0] enc_start_job,
    input logic [511:0] enc_start_desc,
    input logic [19:0] enc_start_pasid,
    input logic enc_start_priv,
    input logic enc_cancel,
    input logic [3:0] enc_cancel_job,
    input logic erd_cmd_ready,
    input logic erd_rd_valid,
    input logic [511:0] erd_rd_data,
    input logic erd_rd_last,
    input logic erd_done_valid,
    input logic [1:0] erd_done_status,
    input logic [31:0] erd_done_bytes,
    input logic [63:0] erd_done_addr,
    input logic [1:0] erd_done_pr,
    input logic erd_pr_wait,
    input logic ewr_cmd_ready,
    input logic ewr_wr_ready,
    input logic ewr_done_valid,
    input logic [1:0] ewr_done_status,
    input logic [31:0] ewr_done_bytes,
    input logic [63:0] ewr_done_addr,
    input logic [1:0] ewr_done_pr,
    input logic ewr_pr_wait,
    input logic in_done,
    input logic in_ready,
    input logic [63:0] in_nat_rdata,
    input logic [63:0] in_bank_rdata,
    input logic full_in_ready,
    input logic full_out_valid,
    input logic [4:0] full_out_data,
    input logic [1:0] full_count,
    input logic rsc_job_ready,
    input logic rsc_done,
    input logic rsc_done_dropped,
    input logic rsc_nat_re,
    input logic [7:0] rsc_nat_raddr,
    input logic rsc_bank_re,
    input logic [63:0] rsc_bank_raddr,
    input logic rsc_rm_job_valid,
    input logic [12:0] rsc_rm_job_k,
    input logic [5:0] rsc_rm_job_f,
    input logic [16:0] rsc_rm_job_e,
    input logic [14:0] rsc_rm_job_k0,
    input logic [14:0] rsc_rm_job_ncb,
    input logic rsc_cw_valid,
    input logic [9:0] rsc_cw_index,
    input logic [7:0] rsc_cw_d0,
    input logic [7:0] rsc_cw_d1,
    input logic [7:0] rsc_cw_d2,
    input logic rsc_cw_tail_valid,
    input logic [11:0] rsc_cw_tail,
    input logic rsc_rm_load_drop,
    input logic rm_job_ready,
    input logic rm_om_valid,
    input logic [63:0] rm_om_data,
    input logic rm_om_last,
    input logic rmq_in_ready,
    input logic rmq_out_valid,
    input logic [3:0] rmq_out_data,
    input logic [2:0] rmq_count
);
  localparam logic [2:0] OUT_STREAM = 3'd2;
  localparam logic [2:0] OUT_WAIT = 3'd3;

  logic [1:0] enc_start_ready;
  logic [1:0] enc_done_valid;
  logic [3:0] enc_done_job[2];
  logic [1:0] enc_done_status[2];
  logic [7:0] enc_done_stream[2];
  logic [31:0] enc_done_cycles[2];
  logic [31:0] enc_done_bytes[2];
  logic [63:0] enc_done_addr[2];
  logic [1:0] enc_done_pr[2];
  logic [1:0] enc_pr_wait;
  logic [1:0] erd_cmd_valid;
  logic [19:0] erd_cmd_pasid[2];
  logic [1:0] erd_cmd_priv;
  logic [63:0] erd_cmd_addr[2];
  logic [31:0] erd_cmd_len[2];
  logic [1:0] erd_cmd_block;
  logic [1:0] erd_rd_ready;
  logic [1:0] erd_cancel;
  logic [1:0] ewr_cmd_valid;
  logic [19:0] ewr_cmd_pasid[2];
  logic [1:0] ewr_cmd_priv;
  logic [63:0] ewr_cmd_addr[2];
  logic [31:0] ewr_cmd_len[2];
  logic [1:0] ewr_cmd_block;
  logic [1:0] ewr_wr_valid;
  logic [511:0] ewr_wr_data[2];
  logic [1:0] ewr_cancel;

  lgz_enc u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .enc_start_valid(enc_start_valid),
      .enc_start_ready(enc_start_ready[0]),
      .enc_start_job  (enc_start_job),
      .enc_start_desc (enc_start_desc),
      .enc_start_pasid(enc_start_pasid),
      .enc_start_priv (enc_start_priv),
      .enc_done_valid (enc_done_valid[0]),
      .enc_done_job   (enc_done_job[0]),
      .enc_done_status(enc_done_status[0]),
      .enc_done_stream(enc_done_stream[0]),
      .enc_done_cycles(enc_done_cycles[0]),
      .enc_done_bytes (enc_done_bytes[0]),
      .enc_done_addr  (enc_done_addr[0]),
      .enc_done_pr    (enc_done_pr[0]),
      .enc_pr_wait    (enc_pr_wait[0]),
      .enc_cancel     (enc_cancel),
      .enc_cancel_job (enc_cancel_job),
      .erd_cmd_valid  (erd_cmd_valid[0]),
      .erd_cmd_ready  (erd_cmd_ready),
      .erd_cmd_pasid  (erd_cmd_pasid[0]),
      .erd_cmd_priv   (erd_cmd_priv[0]),
      .erd_cmd_addr   (erd_cmd_addr[0]),
      .erd_cmd_len    (erd_cmd_len[0]),
      .erd_cmd_block  (erd_cmd_block[0]),
      .erd_rd_valid   (erd_rd_valid),
      .erd_rd_ready   (erd_rd_ready[0]),
      .erd_rd_data    (erd_rd_data),
      .erd_rd_last    (erd_rd_last),
      .erd_done_valid (erd_done_valid),
      .erd_done_status(erd_done_status),
      .erd_done_bytes (erd_done_bytes),
      .erd_done_addr  (erd_done_addr),
      .erd_done_pr    (erd_done_pr),
      .erd_pr_wait    (erd_pr_wait),
      .erd_cancel     (erd_cancel[0]),
      .ewr_cmd_valid  (ewr_cmd_valid[0]),
      .ewr_cmd_ready  (ewr_cmd_ready),
      .ewr_cmd_pasid  (ewr_cmd_pasid[0]),
      .ewr_cmd_priv   (ewr_cmd_priv[0]),
      .ewr_cmd_addr   (ewr_cmd_addr[0]),
      .ewr_cmd_len    (ewr_cmd_len[0]),
      .ewr_cmd_block  (ewr_cmd_block[0]),
      .ewr_wr_valid   (ewr_wr_valid[0]),
      .ewr_wr_ready   (ewr_wr_ready),
      .ewr_wr_data    (ewr_wr_data[0]),
      .ewr_done_valid (ewr_done_valid),
      .ewr_done_status(ewr_done_status),
      .ewr_done_bytes (ewr_done_bytes),
      .ewr_done_addr  (ewr_done_addr),
      .ewr_done_pr    (ewr_done_pr),
      .ewr_pr_wait    (ewr_pr_wait),
      .ewr_cancel     (ewr_cancel[0])
  );

  lgz_enc_mutant u_mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .enc_start_valid(enc_start_valid),
      .enc_start_ready(enc_start_ready[1]),
      .enc_start_job  (enc_start_job),
      .enc_start_desc (enc_start_desc),
      .enc_start_pasid(enc_start_pasid),
      .enc_start_priv (enc_start_priv),
      .enc_done_valid (enc_done_valid[1]),
      .enc_done_job   (enc_done_job[1]),
      .enc_done_status(enc_done_status[1]),
      .enc_done_stream(enc_done_stream[1]),
      .enc_done_cycles(enc_done_cycles[1]),
      .enc_done_bytes (enc_done_bytes[1]),
      .enc_done_addr  (enc_done_addr[1]),
      .enc_done_pr    (enc_done_pr[1]),
      .enc_pr_wait    (enc_pr_wait[1]),
      .enc_cancel     (enc_cancel),
      .enc_cancel_job (enc_cancel_job),
      .erd_cmd_valid  (erd_cmd_valid[1]),
      .erd_cmd_ready  (erd_cmd_ready),
      .erd_cmd_pasid  (erd_cmd_pasid[1]),
      .erd_cmd_priv   (erd_cmd_priv[1]),
      .erd_cmd_addr   (erd_cmd_addr[1]),
      .erd_cmd_len    (erd_cmd_len[1]),
      .erd_cmd_block  (erd_cmd_block[1]),
      .erd_rd_valid   (erd_rd_valid),
      .erd_rd_ready   (erd_rd_ready[1]),
      .erd_rd_data    (erd_rd_data),
      .erd_rd_last    (erd_rd_last),
      .erd_done_valid (erd_done_valid),
      .erd_done_status(erd_done_status),
      .erd_done_bytes (erd_done_bytes),
      .erd_done_addr  (erd_done_addr),
      .erd_done_pr    (erd_done_pr),
      .erd_pr_wait    (erd_pr_wait),
      .erd_cancel     (erd_cancel[1]),
      .ewr_cmd_valid  (ewr_cmd_valid[1]),
      .ewr_cmd_ready  (ewr_cmd_ready),
      .ewr_cmd_pasid  (ewr_cmd_pasid[1]),
      .ewr_cmd_priv   (ewr_cmd_priv[1]),
      .ewr_cmd_addr   (ewr_cmd_addr[1]),
      .ewr_cmd_len    (ewr_cmd_len[1]),
      .ewr_cmd_block  (ewr_cmd_block[1]),
      .ewr_wr_valid   (ewr_wr_valid[1]),
      .ewr_wr_ready   (ewr_wr_ready),
      .ewr_wr_data    (ewr_wr_data[1]),
      .ewr_done_valid (ewr_done_valid),
      .ewr_done_status(ewr_done_status),
      .ewr_done_bytes (ewr_done_bytes),
      .ewr_done_addr  (ewr_done_addr),
      .ewr_done_pr    (ewr_done_pr),
      .ewr_pr_wait    (ewr_pr_wait),
      .ewr_cancel     (ewr_cancel[1])
  );

  logic started;
  logic same_state;
  logic same_inputs;
  logic same_outputs;

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Compare every register of the two copies but the mutated flag
  always @(*) begin
    same_state =
        {u_gold.enc_done_valid, u_gold.enc_done_job, u_gold.enc_done_status, u_gold.enc_done_stream,
         u_gold.enc_done_cycles, u_gold.enc_done_bytes, u_gold.enc_done_addr, u_gold.ctx_live,
         u_gold.ctx_cancel, u_gold.ctx_ended, u_gold.order_head, u_gold.order_tail, u_gold.order_count,
         u_gold.running, u_gold.buf_busy, u_gold.in_state, u_gold.in_job, u_gold.in_buf, u_gold.in_pasid,
         u_gold.in_priv, u_gold.in_addr, u_gold.in_len, u_gold.in_finished, u_gold.erd_seen,
         u_gold.erd_status, u_gold.erd_bytes, u_gold.erd_addr, u_gold.rsc_job, u_gold.rsc_buf,
         u_gold.rm_out_drop, u_gold.out_state, u_gold.out_job, u_gold.out_pasid, u_gold.out_priv,
         u_gold.out_addr, u_gold.out_len, u_gold.pack_count, u_gold.pack_data, u_gold.beat_data,
         u_gold.beat_valid, u_gold.start_s1, u_gold.start_job_s1, u_gold.start_pasid_s1,
         u_gold.start_priv_s1, u_gold.start_k_s1, u_gold.start_filler_s1, u_gold.start_crc_attach_s1,
         u_gold.start_crc24b_s1, u_gold.start_f1_s1, u_gold.start_f2_s1, u_gold.start_e_s1,
         u_gold.start_k0_s1, u_gold.start_ncb_s1, u_gold.start_in_addr_s1, u_gold.start_out_addr_s1,
         u_gold.cancel_s1, u_gold.cancel_job_s1, u_gold.size_pending, u_gold.size_job, u_gold.size_k,
         u_gold.size_e, u_gold.size_ncb, u_gold.cost_real, u_gold.enc_done_pr, u_gold.ctx_block,
         u_gold.erd_pr} ==
        {u_mutant.enc_done_valid, u_mutant.enc_done_job, u_mutant.enc_done_status, u_mutant.enc_done_stream,
         u_mutant.enc_done_cycles, u_mutant.enc_done_bytes, u_mutant.enc_done_addr, u_mutant.ctx_live,
         u_mutant.ctx_cancel, u_mutant.ctx_ended, u_mutant.order_head, u_mutant.order_tail,
         u_mutant.order_count, u_mutant.running, u_mutant.buf_busy, u_mutant.in_state, u_mutant.in_job,
         u_mutant.in_buf, u_mutant.in_pasid, u_mutant.in_priv, u_mutant.in_addr, u_mutant.in_len,
         u_mutant.in_finished, u_mutant.erd_seen, u_mutant.erd_status, u_mutant.erd_bytes,
         u_mutant.erd_addr, u_mutant.rsc_job, u_mutant.rsc_buf, u_mutant.rm_out_drop, u_mutant.out_state,
         u_mutant.out_job, u_mutant.out_pasid, u_mutant.out_priv, u_mutant.out_addr, u_mutant.out_len,
         u_mutant.pack_count, u_mutant.pack_data, u_mutant.beat_data, u_mutant.beat_valid,
         u_mutant.start_s1, u_mutant.start_job_s1, u_mutant.start_pasid_s1, u_mutant.start_priv_s1,
         u_mutant.start_k_s1, u_mutant.start_filler_s1, u_mutant.start_crc_attach_s1,
         u_mutant.start_crc24b_s1, u_mutant.start_f1_s1, u_mutant.start_f2_s1, u_mutant.start_e_s1,
         u_mutant.start_k0_s1, u_mutant.start_ncb_s1, u_mutant.start_in_addr_s1,
         u_mutant.start_out_addr_s1, u_mutant.cancel_s1, u_mutant.cancel_job_s1, u_mutant.size_pending,
         u_mutant.size_job, u_mutant.size_k, u_mutant.size_e, u_mutant.size_ncb, u_mutant.cost_real,
         u_mutant.enc_done_pr, u_mutant.ctx_block, u_mutant.erd_pr};
    for (int slot = 0; slot < 8; slot++) begin
      same_state = same_state && (u_gold.order_job[slot] == u_mutant.order_job[slot]);
    end
    for (int job = 0; job < 16; job++) begin
      same_state = same_state &&
          ({u_gold.ctx_pasid[job], u_gold.ctx_priv[job], u_gold.ctx_k[job], u_gold.ctx_filler[job],
            u_gold.ctx_f1[job], u_gold.ctx_f2[job], u_gold.ctx_e[job], u_gold.ctx_k0[job], u_gold.ctx_ncb[job],
            u_gold.ctx_out_addr[job], u_gold.ctx_status[job], u_gold.ctx_stream[job], u_gold.ctx_bytes[job],
            u_gold.ctx_addr[job], u_gold.ctx_cycles[job], u_gold.ctx_pr[job]} ==
           {u_mutant.ctx_pasid[job], u_mutant.ctx_priv[job], u_mutant.ctx_k[job], u_mutant.ctx_filler[job],
            u_mutant.ctx_f1[job], u_mutant.ctx_f2[job], u_mutant.ctx_e[job], u_mutant.ctx_k0[job],
            u_mutant.ctx_ncb[job], u_mutant.ctx_out_addr[job], u_mutant.ctx_status[job],
            u_mutant.ctx_stream[job], u_mutant.ctx_bytes[job], u_mutant.ctx_addr[job],
            u_mutant.ctx_cycles[job], u_mutant.ctx_pr[job]});
    end
  end

  // Compare what both copies drive into the submodules
  always @(*) begin
    same_inputs =
        {u_gold.u_in.start, u_gold.u_in.start_buf, u_gold.u_in.start_k, u_gold.u_in.start_filler,
         u_gold.u_in.start_crc_attach, u_gold.u_in.start_crc24b, u_gold.u_in.drop, u_gold.u_in.in_valid,
         u_gold.u_in.in_data, u_gold.u_in.nat_re, u_gold.u_in.nat_raddr, u_gold.u_in.bank_re,
         u_gold.u_in.bank_raddr, u_gold.u_full.in_valid, u_gold.u_full.in_data, u_gold.u_full.out_ready,
         u_gold.u_rsc.job_valid, u_gold.u_rsc.job_buf, u_gold.u_rsc.job_k, u_gold.u_rsc.job_filler,
         u_gold.u_rsc.job_f1, u_gold.u_rsc.job_f2, u_gold.u_rsc.job_e, u_gold.u_rsc.job_k0,
         u_gold.u_rsc.job_ncb, u_gold.u_rsc.cancel, u_gold.u_rsc.nat_rdata, u_gold.u_rsc.bank_rdata,
         u_gold.u_rsc.rm_job_ready, u_gold.u_rm.rm_job_valid, u_gold.u_rm.rm_job_k, u_gold.u_rm.rm_job_f,
         u_gold.u_rm.rm_job_e, u_gold.u_rm.rm_job_k0, u_gold.u_rm.rm_job_ncb, u_gold.u_rm.cw_valid,
         u_gold.u_rm.cw_index, u_gold.u_rm.cw_d0, u_gold.u_rm.cw_d1, u_gold.u_rm.cw_d2,
         u_gold.u_rm.cw_tail_valid, u_gold.u_rm.cw_tail, u_gold.u_rm.rm_load_drop, u_gold.u_rm.om_ready,
         u_gold.u_rm.rm_out_drop, u_gold.u_rmq.in_valid, u_gold.u_rmq.in_data, u_gold.u_rmq.out_ready} ==
        {u_mutant.u_in.start, u_mutant.u_in.start_buf, u_mutant.u_in.start_k, u_mutant.u_in.start_filler,
         u_mutant.u_in.start_crc_attach, u_mutant.u_in.start_crc24b, u_mutant.u_in.drop,
         u_mutant.u_in.in_valid, u_mutant.u_in.in_data, u_mutant.u_in.nat_re, u_mutant.u_in.nat_raddr,
         u_mutant.u_in.bank_re, u_mutant.u_in.bank_raddr, u_mutant.u_full.in_valid, u_mutant.u_full.in_data,
         u_mutant.u_full.out_ready, u_mutant.u_rsc.job_valid, u_mutant.u_rsc.job_buf, u_mutant.u_rsc.job_k,
         u_mutant.u_rsc.job_filler, u_mutant.u_rsc.job_f1, u_mutant.u_rsc.job_f2, u_mutant.u_rsc.job_e,
         u_mutant.u_rsc.job_k0, u_mutant.u_rsc.job_ncb, u_mutant.u_rsc.cancel, u_mutant.u_rsc.nat_rdata,
         u_mutant.u_rsc.bank_rdata, u_mutant.u_rsc.rm_job_ready, u_mutant.u_rm.rm_job_valid,
         u_mutant.u_rm.rm_job_k, u_mutant.u_rm.rm_job_f, u_mutant.u_rm.rm_job_e, u_mutant.u_rm.rm_job_k0,
         u_mutant.u_rm.rm_job_ncb, u_mutant.u_rm.cw_valid, u_mutant.u_rm.cw_index, u_mutant.u_rm.cw_d0,
         u_mutant.u_rm.cw_d1, u_mutant.u_rm.cw_d2, u_mutant.u_rm.cw_tail_valid, u_mutant.u_rm.cw_tail,
         u_mutant.u_rm.rm_load_drop, u_mutant.u_rm.om_ready, u_mutant.u_rm.rm_out_drop,
         u_mutant.u_rmq.in_valid, u_mutant.u_rmq.in_data, u_mutant.u_rmq.out_ready};
  end

  // Compare the ports of the two copies
  always @(*) begin
    same_outputs =
        {enc_start_ready[0], enc_done_valid[0], enc_done_job[0], enc_done_status[0], enc_done_stream[0],
         enc_done_cycles[0], enc_done_bytes[0], enc_done_addr[0], enc_done_pr[0], enc_pr_wait[0],
         erd_cmd_valid[0], erd_cmd_pasid[0], erd_cmd_priv[0], erd_cmd_addr[0], erd_cmd_len[0],
         erd_cmd_block[0], erd_rd_ready[0], erd_cancel[0], ewr_cmd_valid[0], ewr_cmd_pasid[0],
         ewr_cmd_priv[0], ewr_cmd_addr[0], ewr_cmd_len[0], ewr_cmd_block[0], ewr_wr_valid[0],
         ewr_wr_data[0], ewr_cancel[0]} ==
        {enc_start_ready[1], enc_done_valid[1], enc_done_job[1], enc_done_status[1], enc_done_stream[1],
         enc_done_cycles[1], enc_done_bytes[1], enc_done_addr[1], enc_done_pr[1], enc_pr_wait[1],
         erd_cmd_valid[1], erd_cmd_pasid[1], erd_cmd_priv[1], erd_cmd_addr[1], erd_cmd_len[1],
         erd_cmd_block[1], erd_rd_ready[1], erd_cancel[1], ewr_cmd_valid[1], ewr_cmd_pasid[1],
         ewr_cmd_priv[1], ewr_cmd_addr[1], ewr_cmd_len[1], ewr_cmd_block[1], ewr_wr_valid[1],
         ewr_wr_data[1], ewr_cancel[1]};
  end

  // Let both copies power up alike; only the reset value of the flag differs
  always @(*) if (!started) assume (same_state);

  // Hold the equal state in every cycle, which the induction takes as given
  always @(*) begin
    a_same : assert (same_state);
    a_last :
    assert (!((u_gold.out_state == OUT_STREAM) || (u_gold.out_state == OUT_WAIT)) ||
              (u_gold.last_taken == u_mutant.last_taken));
  end

  // Compare the ports and the submodule inputs
  always @(*) begin
    a_outputs : assert (same_outputs);
    a_inputs : assert (same_inputs);
  end

endmodule
