// Register block against its mutant

module lgz_csr_equiv (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    ptab_ack,
    ptab_refused,
    ptab_rvalid,
    ptab_rpasid,
    ptab_renable,
    ptab_rpriv,
    ptab_ropc,
    ptab_rwqmask,
    ptab_rquota,
    ptab_rcount,
    wq_depth,
    ev_accept,
    ev_retry,
    ev_malformed,
    ev_drop,
    plog_valid,
    plog_code,
    plog_reason,
    plog_wq,
    plog_pasid,
    ev_record,
    ev_status,
    ev_half_iters,
    stat_dec_start,
    stat_dec_busy,
    jlog_valid,
    jlog_code,
    jlog_reason,
    jlog_wq,
    jlog_pasid,
    stat_pr_sent,
    stat_pr_failed,
    prlog_valid,
    prlog_tag,
    cmd_busy,
    cmd_done,
    init_done
);
  `include "lgz_params.vh"
  `include "lgz_rec.vh"
  `include "lgz_regs.vh"

  // Take the block's own settings
  localparam ENCODER = 1;
  localparam DEC_NUM = 2;
  localparam STAT_NUM = 11;

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [APB_ADDR_W-1:0] paddr;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic [2:0] pprot;
  input logic ptab_ack;
  input logic ptab_refused;
  input logic ptab_rvalid;
  input logic [PASID_W-1:0] ptab_rpasid;
  input logic ptab_renable;
  input logic ptab_rpriv;
  input logic [7:0] ptab_ropc;
  input logic [WQ_NUM-1:0] ptab_rwqmask;
  input logic [PTAB_QUOTA_W-1:0] ptab_rquota;
  input logic [PTAB_QUOTA_W-1:0] ptab_rcount;
  input logic [WQ_NUM*WQ_DEPTH_W-1:0] wq_depth;
  input logic ev_accept;
  input logic ev_retry;
  input logic ev_malformed;
  input logic ev_drop;
  input logic plog_valid;
  input logic [LOG_CODE_W-1:0] plog_code;
  input logic [LOG_REASON_W-1:0] plog_reason;
  input logic [WQ_W-1:0] plog_wq;
  input logic [PASID_W-1:0] plog_pasid;
  input logic ev_record;
  input logic [7:0] ev_status;
  input logic [HI_W-1:0] ev_half_iters;
  input logic [DEC_NUM-1:0] stat_dec_start;
  input logic [DEC_NUM-1:0] stat_dec_busy;
  input logic jlog_valid;
  input logic [LOG_CODE_W-1:0] jlog_code;
  input logic [LOG_REASON_W-1:0] jlog_reason;
  input logic [WQ_W-1:0] jlog_wq;
  input logic [PASID_W-1:0] jlog_pasid;
  input logic stat_pr_sent;
  input logic stat_pr_failed;
  input logic prlog_valid;
  input logic [PR_TAG_W-1:0] prlog_tag;
  input logic cmd_busy;
  input logic cmd_done;
  input logic init_done;

  logic [1:0] pready;
  logic [31:0] prdata[2];
  logic [1:0] pslverr;
  logic [WQ_NUM-1:0] cfg_wq_enable[2];
  logic [WQ_NUM-1:0] cfg_wq_engine[2];
  logic [WQ_NUM*WQ_LIMIT_W-1:0] cfg_wq_limit[2];
  logic [WQ_NUM*WQ_WEIGHT_W-1:0] cfg_wq_weight[2];
  logic [WQ_NUM*WQ_QUANTUM_W-1:0] cfg_wq_quantum[2];
  logic [SALT_PERIOD_W-1:0] cfg_salt_period[2];
  logic [WQ_NUM-1:0] cfg_wq_pr_enable[2];
  logic [PR_ALLOC_W-1:0] cfg_pr_alloc[2];
  logic [PR_POOL_W-1:0] cfg_pr_pool_dec[2];
  logic [PR_POOL_W-1:0] cfg_pr_pool_enc[2];
  logic [1:0] ptab_req;
  logic [1:0] ptab_write;
  logic [HANDLE_W-1:0] ptab_row[2];
  logic [1:0] ptab_wvalid;
  logic [PASID_W-1:0] ptab_wpasid[2];
  logic [1:0] ptab_wenable;
  logic [1:0] ptab_wpriv;
  logic [7:0] ptab_wopc[2];
  logic [WQ_NUM-1:0] ptab_wwqmask[2];
  logic [PTAB_QUOTA_W-1:0] ptab_wquota[2];
  logic [1:0] cmd_valid;
  logic [1:0] cmd_op[2];
  logic [1:0] cmd_is_wq;
  logic [HANDLE_W-1:0] cmd_index[2];
  logic [VECTOR_W-1:0] cfg_err_vector[2];
  logic [1:0] cfg_err_enable;

  lgz_csr #(
      .ENCODER(ENCODER),
      .DEC_NUM(DEC_NUM)
  ) u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .pready         (pready[0]),
      .prdata         (prdata[0]),
      .pslverr        (pslverr[0]),
      .cfg_wq_enable  (cfg_wq_enable[0]),
      .cfg_wq_engine  (cfg_wq_engine[0]),
      .cfg_wq_limit   (cfg_wq_limit[0]),
      .cfg_wq_weight  (cfg_wq_weight[0]),
      .cfg_wq_quantum (cfg_wq_quantum[0]),
      .cfg_salt_period(cfg_salt_period[0]),
      .cfg_wq_pr_enable(cfg_wq_pr_enable[0]),
      .cfg_pr_alloc   (cfg_pr_alloc[0]),
      .cfg_pr_pool_dec(cfg_pr_pool_dec[0]),
      .cfg_pr_pool_enc(cfg_pr_pool_enc[0]),
      .ptab_req       (ptab_req[0]),
      .ptab_write     (ptab_write[0]),
      .ptab_row       (ptab_row[0]),
      .ptab_wvalid    (ptab_wvalid[0]),
      .ptab_wpasid    (ptab_wpasid[0]),
      .ptab_wenable   (ptab_wenable[0]),
      .ptab_wpriv     (ptab_wpriv[0]),
      .ptab_wopc      (ptab_wopc[0]),
      .ptab_wwqmask   (ptab_wwqmask[0]),
      .ptab_wquota    (ptab_wquota[0]),
      .ptab_ack       (ptab_ack),
      .ptab_refused   (ptab_refused),
      .ptab_rvalid    (ptab_rvalid),
      .ptab_rpasid    (ptab_rpasid),
      .ptab_renable   (ptab_renable),
      .ptab_rpriv     (ptab_rpriv),
      .ptab_ropc      (ptab_ropc),
      .ptab_rwqmask   (ptab_rwqmask),
      .ptab_rquota    (ptab_rquota),
      .ptab_rcount    (ptab_rcount),
      .wq_depth       (wq_depth),
      .ev_accept      (ev_accept),
      .ev_retry       (ev_retry),
      .ev_malformed   (ev_malformed),
      .ev_drop        (ev_drop),
      .plog_valid     (plog_valid),
      .plog_code      (plog_code),
      .plog_reason    (plog_reason),
      .plog_wq        (plog_wq),
      .plog_pasid     (plog_pasid),
      .ev_record      (ev_record),
      .ev_status      (ev_status),
      .ev_half_iters  (ev_half_iters),
      .stat_dec_start (stat_dec_start),
      .stat_dec_busy  (stat_dec_busy),
      .jlog_valid     (jlog_valid),
      .jlog_code      (jlog_code),
      .jlog_reason    (jlog_reason),
      .jlog_wq        (jlog_wq),
      .jlog_pasid     (jlog_pasid),
      .stat_pr_sent   (stat_pr_sent),
      .stat_pr_failed (stat_pr_failed),
      .prlog_valid    (prlog_valid),
      .prlog_tag      (prlog_tag),
      .cmd_valid      (cmd_valid[0]),
      .cmd_op         (cmd_op[0]),
      .cmd_is_wq      (cmd_is_wq[0]),
      .cmd_index      (cmd_index[0]),
      .cmd_busy       (cmd_busy),
      .cmd_done       (cmd_done),
      .cfg_err_vector (cfg_err_vector[0]),
      .cfg_err_enable (cfg_err_enable[0]),
      .init_done      (init_done)
  );

  lgz_csr_mutant #(
      .ENCODER(ENCODER),
      .DEC_NUM(DEC_NUM)
  ) u_mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .pready         (pready[1]),
      .prdata         (prdata[1]),
      .pslverr        (pslverr[1]),
      .cfg_wq_enable  (cfg_wq_enable[1]),
      .cfg_wq_engine  (cfg_wq_engine[1]),
      .cfg_wq_limit   (cfg_wq_limit[1]),
      .cfg_wq_weight  (cfg_wq_weight[1]),
      .cfg_wq_quantum (cfg_wq_quantum[1]),
      .cfg_salt_period(cfg_salt_period[1]),
      .cfg_wq_pr_enable(cfg_wq_pr_enable[1]),
      .cfg_pr_alloc   (cfg_pr_alloc[1]),
      .cfg_pr_pool_dec(cfg_pr_pool_dec[1]),
      .cfg_pr_pool_enc(cfg_pr_pool_enc[1]),
      .ptab_req       (ptab_req[1]),
      .ptab_write     (ptab_write[1]),
      .ptab_row       (ptab_row[1]),
      .ptab_wvalid    (ptab_wvalid[1]),
      .ptab_wpasid    (ptab_wpasid[1]),
      .ptab_wenable   (ptab_wenable[1]),
      .ptab_wpriv     (ptab_wpriv[1]),
      .ptab_wopc      (ptab_wopc[1]),
      .ptab_wwqmask   (ptab_wwqmask[1]),
      .ptab_wquota    (ptab_wquota[1]),
      .ptab_ack       (ptab_ack),
      .ptab_refused   (ptab_refused),
      .ptab_rvalid    (ptab_rvalid),
      .ptab_rpasid    (ptab_rpasid),
      .ptab_renable   (ptab_renable),
      .ptab_rpriv     (ptab_rpriv),
      .ptab_ropc      (ptab_ropc),
      .ptab_rwqmask   (ptab_rwqmask),
      .ptab_rquota    (ptab_rquota),
      .ptab_rcount    (ptab_rcount),
      .wq_depth       (wq_depth),
      .ev_accept      (ev_accept),
      .ev_retry       (ev_retry),
      .ev_malformed   (ev_malformed),
      .ev_drop        (ev_drop),
      .plog_valid     (plog_valid),
      .plog_code      (plog_code),
      .plog_reason    (plog_reason),
      .plog_wq        (plog_wq),
      .plog_pasid     (plog_pasid),
      .ev_record      (ev_record),
      .ev_status      (ev_status),
      .ev_half_iters  (ev_half_iters),
      .stat_dec_start (stat_dec_start),
      .stat_dec_busy  (stat_dec_busy),
      .jlog_valid     (jlog_valid),
      .jlog_code      (jlog_code),
      .jlog_reason    (jlog_reason),
      .jlog_wq        (jlog_wq),
      .jlog_pasid     (jlog_pasid),
      .stat_pr_sent   (stat_pr_sent),
      .stat_pr_failed (stat_pr_failed),
      .prlog_valid    (prlog_valid),
      .prlog_tag      (prlog_tag),
      .cmd_valid      (cmd_valid[1]),
      .cmd_op         (cmd_op[1]),
      .cmd_is_wq      (cmd_is_wq[1]),
      .cmd_index      (cmd_index[1]),
      .cmd_busy       (cmd_busy),
      .cmd_done       (cmd_done),
      .cfg_err_vector (cfg_err_vector[1]),
      .cfg_err_enable (cfg_err_enable[1]),
      .init_done      (init_done)
  );

  logic started;
  logic same_state;
  logic same_outputs;

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Compare every register of the two copies but the mutated flag
  always @(*) begin
    same_state =
        {u_gold.cmd_index, u_gold.cmd_is_wq, u_gold.cmd_op, u_gold.cmd_valid, u_gold.csr_accept_s1,
         u_gold.csr_addr_s1, u_gold.csr_drop_s1, u_gold.csr_error_s1, u_gold.csr_jlog_entry_s1,
         u_gold.csr_jlog_valid_s1, u_gold.csr_malformed_s1, u_gold.csr_plog_entry_s1,
         u_gold.csr_plog_valid_s1, u_gold.csr_ptab_read_s1, u_gold.csr_ptab_write_s1,
         u_gold.csr_rdata_s1, u_gold.csr_ready_s1, u_gold.csr_retry_s1, u_gold.csr_wdata_s1,
         u_gold.csr_write_s1, u_gold.err_enable, u_gold.err_vector, u_gold.pending_read,
         u_gold.pending_write, u_gold.poll_timer, u_gold.quiet_count, u_gold.row_idle, u_gold.run_busy,
         u_gold.run_done, u_gold.run_index, u_gold.run_is_wq, u_gold.run_op, u_gold.run_wait_job,
         u_gold.salt_period, u_gold.stage_count, u_gold.stage_enable, u_gold.stage_opc,
         u_gold.stage_pasid, u_gold.stage_priv, u_gold.stage_quota, u_gold.stage_refused,
         u_gold.stage_row, u_gold.stage_valid, u_gold.stage_wqmask, u_gold.wq_enable, u_gold.wq_engine,
         u_gold.wq_pr_enable, u_gold.pr_alloc, u_gold.pr_pool_dec, u_gold.pr_pool_enc,
         u_gold.csr_pr_sent_s1, u_gold.csr_pr_failed_s1, u_gold.csr_prlog_valid_s1, u_gold.csr_prlog_tag_s1,
         u_gold.u_errlog.write_ptr, u_gold.u_errlog.read_ptr, u_gold.u_errlog.count,
         u_gold.u_errlog.overflow} ==
        {u_mutant.cmd_index, u_mutant.cmd_is_wq, u_mutant.cmd_op, u_mutant.cmd_valid,
         u_mutant.csr_accept_s1, u_mutant.csr_addr_s1, u_mutant.csr_drop_s1, u_mutant.csr_error_s1,
         u_mutant.csr_jlog_entry_s1, u_mutant.csr_jlog_valid_s1, u_mutant.csr_malformed_s1,
         u_mutant.csr_plog_entry_s1, u_mutant.csr_plog_valid_s1, u_mutant.csr_ptab_read_s1,
         u_mutant.csr_ptab_write_s1, u_mutant.csr_rdata_s1, u_mutant.csr_ready_s1,
         u_mutant.csr_retry_s1, u_mutant.csr_wdata_s1, u_mutant.csr_write_s1, u_mutant.err_enable,
         u_mutant.err_vector, u_mutant.pending_read, u_mutant.pending_write, u_mutant.poll_timer,
         u_mutant.quiet_count, u_mutant.row_idle, u_mutant.run_busy, u_mutant.run_done,
         u_mutant.run_index, u_mutant.run_is_wq, u_mutant.run_op, u_mutant.run_wait_job,
         u_mutant.salt_period, u_mutant.stage_count, u_mutant.stage_enable, u_mutant.stage_opc,
         u_mutant.stage_pasid, u_mutant.stage_priv, u_mutant.stage_quota, u_mutant.stage_refused,
         u_mutant.stage_row, u_mutant.stage_valid, u_mutant.stage_wqmask, u_mutant.wq_enable,
         u_mutant.wq_engine, u_mutant.wq_pr_enable, u_mutant.pr_alloc, u_mutant.pr_pool_dec,
         u_mutant.pr_pool_enc, u_mutant.csr_pr_sent_s1, u_mutant.csr_pr_failed_s1,
         u_mutant.csr_prlog_valid_s1, u_mutant.csr_prlog_tag_s1, u_mutant.u_errlog.write_ptr, u_mutant.u_errlog.read_ptr,
         u_mutant.u_errlog.count, u_mutant.u_errlog.overflow};
    for (int queue = 0; queue < WQ_NUM; queue++) begin
      same_state = same_state &&
          ({u_gold.wq_weight[queue], u_gold.wq_limit[queue], u_gold.wq_quantum[queue]} ==
           {u_mutant.wq_weight[queue], u_mutant.wq_limit[queue], u_mutant.wq_quantum[queue]});
    end
    for (int counter = 0; counter < STAT_NUM; counter++) begin
      same_state = same_state && (u_gold.stat[counter] == u_mutant.stat[counter]);
    end
    for (int pipe = 0; pipe < DEC_NUM; pipe++) begin
      same_state = same_state &&
          ({u_gold.stat_dec_jobs[pipe], u_gold.stat_dec_cycles[pipe]} ==
           {u_mutant.stat_dec_jobs[pipe], u_mutant.stat_dec_cycles[pipe]});
    end
    for (int entry = 0; entry < ERRLOG_DEPTH; entry++) begin
      same_state = same_state && (u_gold.u_errlog.entries[entry] == u_mutant.u_errlog.entries[entry]);
    end
  end

  // Compare the ports of the two copies
  always @(*) begin
    same_outputs =
        {pready[0], prdata[0], pslverr[0], cfg_wq_enable[0], cfg_wq_engine[0], cfg_wq_limit[0],
         cfg_wq_weight[0], cfg_wq_quantum[0], cfg_salt_period[0], cfg_wq_pr_enable[0], cfg_pr_alloc[0],
         cfg_pr_pool_dec[0], cfg_pr_pool_enc[0], ptab_req[0], ptab_write[0],
         ptab_row[0], ptab_wvalid[0], ptab_wpasid[0], ptab_wenable[0], ptab_wpriv[0], ptab_wopc[0],
         ptab_wwqmask[0], ptab_wquota[0], cmd_valid[0], cmd_op[0], cmd_is_wq[0], cmd_index[0],
         cfg_err_vector[0], cfg_err_enable[0]} ==
        {pready[1], prdata[1], pslverr[1], cfg_wq_enable[1], cfg_wq_engine[1], cfg_wq_limit[1],
         cfg_wq_weight[1], cfg_wq_quantum[1], cfg_salt_period[1], cfg_wq_pr_enable[1], cfg_pr_alloc[1],
         cfg_pr_pool_dec[1], cfg_pr_pool_enc[1], ptab_req[1], ptab_write[1],
         ptab_row[1], ptab_wvalid[1], ptab_wpasid[1], ptab_wenable[1], ptab_wpriv[1], ptab_wopc[1],
         ptab_wwqmask[1], ptab_wquota[1], cmd_valid[1], cmd_op[1], cmd_is_wq[1], cmd_index[1],
         cfg_err_vector[1], cfg_err_enable[1]};
  end

  // Let both copies power up alike; only the reset value of the flag differs
  always @(*) if (!started) assume (same_state);

  // Hold the equal state, and let the flag differ only while no command
  // runs, where the poll and the idle flag do not read it
  always @(*) begin
    if (started) begin
      a_same : assert (same_state);
      a_flag : assert ((u_gold.pending_poll == u_mutant.pending_poll) || !u_gold.run_busy);
      a_outputs : assert (same_outputs);
    end
  end

endmodule
