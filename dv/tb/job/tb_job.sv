// Job unit and register file testbench

module tb_job;
  `include "lgz_params.vh"
  `include "lgz_desc.vh"
  `include "lgz_rec.vh"
  `include "lgz_regs.vh"

  import "DPI-C" function void lgz_model_reset();
  import "DPI-C" function void lgz_model_set_desc_word(
    input int index,
    input int value
  );
  import "DPI-C" function int lgz_model_run(
    input int pasid,
    input int wq
  );
  import "DPI-C" function int lgz_model_run_end(
    input int pasid,
    input int wq,
    input int status_end,
    input int stream_end
  );
  import "DPI-C" function void lgz_model_close_contexts(input int pasid);
  import "DPI-C" function int lgz_model_rec_word(input int index);
  import "DPI-C" function int lgz_model_validate_for(input int pasid);

  parameter int DEC_NUM = 2;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int CRC_W = 24;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // Dispatch port
  logic dec_disp_valid;
  logic dec_disp_ready;
  logic [DESC_W-1:0] dec_disp_desc;
  logic [HANDLE_W-1:0] dec_disp_handle;
  logic [PASID_W-1:0] dec_disp_pasid;
  logic dec_disp_priv;
  logic [WQ_W-1:0] dec_disp_wq;
  logic enc_disp_valid;
  logic enc_disp_ready;
  logic [DESC_W-1:0] enc_disp_desc;
  logic [HANDLE_W-1:0] enc_disp_handle;
  logic [PASID_W-1:0] enc_disp_pasid;
  logic enc_disp_priv;
  logic [WQ_W-1:0] enc_disp_wq;

  // Job unit to portal and registers
  logic ret_valid;
  logic [HANDLE_W-1:0] ret_handle;
  logic hold_ret_valid;
  logic [WQ_W-1:0] hold_ret_wq;
  logic [HANDLE_W-1:0] hold_ret_handle;
  logic blk_valid;
  logic blk_is_wq;
  logic [HANDLE_W-1:0] blk_index;
  logic cmd_valid;
  logic [1:0] cmd_op;
  logic cmd_is_wq;
  logic [HANDLE_W-1:0] cmd_index;
  logic cmd_busy;
  logic cmd_done;
  logic [VECTOR_W-1:0] cfg_err_vector;
  logic cfg_err_enable;
  logic ev_record;
  logic [7:0] ev_status;
  logic [HI_W-1:0] ev_half_iters;
  logic jlog_valid;
  logic [7:0] jlog_code;
  logic [3:0] jlog_reason;
  logic [WQ_W-1:0] jlog_wq;
  logic [PASID_W-1:0] jlog_pasid;

  // Page request configuration and pools
  logic [WQ_NUM-1:0] cfg_wq_pr_enable;
  logic [PR_POOL_W-1:0] cfg_pr_pool_dec;
  logic [PR_POOL_W-1:0] cfg_pr_pool_enc;
  logic dec_pr_full;
  logic enc_pr_full;

  // Rate dematcher ports, pipeline p in slice p
  logic [DEC_NUM-1:0] rdm_start_valid;
  logic [DEC_NUM-1:0] rdm_start_ready;
  logic [DEC_NUM*JOB_W-1:0] rdm_start_job;
  logic [DEC_NUM-1:0] rdm_start_buf;
  logic [DEC_NUM*DESC_W-1:0] rdm_start_desc;
  logic [DEC_NUM*PASID_W-1:0] rdm_start_pasid;
  logic [DEC_NUM-1:0] rdm_start_priv;
  logic [DEC_NUM-1:0] rdm_done_valid;
  logic [DEC_NUM*JOB_W-1:0] rdm_done_job;
  logic [DEC_NUM*DMA_STATUS_W-1:0] rdm_done_status;
  logic [DEC_NUM*8-1:0] rdm_done_stream;
  logic [DEC_NUM*32-1:0] rdm_done_bytes;
  logic [DEC_NUM*ADDR_W-1:0] rdm_done_addr;
  logic [DEC_NUM*PR_OUT_W-1:0] rdm_done_pr;
  logic [DEC_NUM-1:0] rdm_pr_wait;
  logic [DEC_NUM-1:0] rdm_cancel;
  logic [DEC_NUM*JOB_W-1:0] rdm_cancel_job;

  // Decoder core ports
  logic [DEC_NUM-1:0] dec_start_valid;
  logic [DEC_NUM-1:0] dec_start_ready;
  logic [DEC_NUM*JOB_W-1:0] dec_start_job;
  logic [DEC_NUM-1:0] dec_start_buf;
  logic [DEC_NUM*DESC_W-1:0] dec_start_desc;
  logic [DEC_NUM*PASID_W-1:0] dec_start_pasid;
  logic [DEC_NUM-1:0] dec_start_priv;
  logic [DEC_NUM*CRC_W-1:0] dec_start_ctx;
  logic [DEC_NUM-1:0] dec_buf_free;
  logic [DEC_NUM-1:0] dec_buf_free_idx;
  logic [DEC_NUM-1:0] dec_done_valid;
  logic [DEC_NUM*JOB_W-1:0] dec_done_job;
  logic [DEC_NUM*DMA_STATUS_W-1:0] dec_done_status;
  logic [DEC_NUM*4-1:0] dec_done_flags;
  logic [DEC_NUM*HI_W-1:0] dec_done_half_iters;
  logic [DEC_NUM*32-1:0] dec_done_cycles;
  logic [DEC_NUM*32-1:0] dec_done_bytes;
  logic [DEC_NUM*ADDR_W-1:0] dec_done_addr;
  logic [DEC_NUM*CRC_W-1:0] dec_done_crc;
  logic [DEC_NUM*CRC_W-1:0] dec_done_shift;
  logic [DEC_NUM*PR_OUT_W-1:0] dec_done_pr;
  logic [DEC_NUM-1:0] dec_pr_wait;
  logic [DEC_NUM-1:0] dec_cancel;
  logic [DEC_NUM*JOB_W-1:0] dec_cancel_job;
  logic [DEC_NUM-1:0] stat_dec_start;
  logic [DEC_NUM-1:0] stat_dec_busy;

  // Pipeline stand-in drives, one process per pipeline
  logic pipe_rdm_start_ready[DEC_NUM];
  logic pipe_rdm_done_valid[DEC_NUM];
  logic [JOB_W-1:0] pipe_rdm_done_job[DEC_NUM];
  logic [DMA_STATUS_W-1:0] pipe_rdm_done_status[DEC_NUM];
  logic [7:0] pipe_rdm_done_stream[DEC_NUM];
  logic [31:0] pipe_rdm_done_bytes[DEC_NUM];
  logic [ADDR_W-1:0] pipe_rdm_done_addr[DEC_NUM];
  logic [PR_OUT_W-1:0] pipe_rdm_done_pr[DEC_NUM];
  logic pipe_rdm_pr_wait[DEC_NUM];
  logic pipe_dec_start_ready[DEC_NUM];
  logic pipe_dec_buf_free[DEC_NUM];
  logic pipe_dec_buf_free_idx[DEC_NUM];
  logic pipe_dec_done_valid[DEC_NUM];
  logic [JOB_W-1:0] pipe_dec_done_job[DEC_NUM];
  logic [DMA_STATUS_W-1:0] pipe_dec_done_status[DEC_NUM];
  logic [3:0] pipe_dec_done_flags[DEC_NUM];
  logic [HI_W-1:0] pipe_dec_done_half_iters[DEC_NUM];
  logic [31:0] pipe_dec_done_cycles[DEC_NUM];
  logic [31:0] pipe_dec_done_bytes[DEC_NUM];
  logic [ADDR_W-1:0] pipe_dec_done_addr[DEC_NUM];
  logic [CRC_W-1:0] pipe_dec_done_crc[DEC_NUM];
  logic [CRC_W-1:0] pipe_dec_done_shift[DEC_NUM];
  logic [PR_OUT_W-1:0] pipe_dec_done_pr[DEC_NUM];
  logic pipe_dec_pr_wait[DEC_NUM];

  for (genvar p = 0; p < DEC_NUM; p++) begin : g_pipe_wires
    assign rdm_start_ready[p] = pipe_rdm_start_ready[p];
    assign rdm_done_valid[p] = pipe_rdm_done_valid[p];
    assign rdm_done_job[p*JOB_W+:JOB_W] = pipe_rdm_done_job[p];
    assign rdm_done_status[p*DMA_STATUS_W+:DMA_STATUS_W] = pipe_rdm_done_status[p];
    assign rdm_done_stream[p*8+:8] = pipe_rdm_done_stream[p];
    assign rdm_done_bytes[p*32+:32] = pipe_rdm_done_bytes[p];
    assign rdm_done_addr[p*ADDR_W+:ADDR_W] = pipe_rdm_done_addr[p];
    assign rdm_done_pr[p*PR_OUT_W+:PR_OUT_W] = pipe_rdm_done_pr[p];
    assign rdm_pr_wait[p] = pipe_rdm_pr_wait[p];
    assign dec_start_ready[p] = pipe_dec_start_ready[p];
    assign dec_buf_free[p] = pipe_dec_buf_free[p];
    assign dec_buf_free_idx[p] = pipe_dec_buf_free_idx[p];
    assign dec_done_valid[p] = pipe_dec_done_valid[p];
    assign dec_done_job[p*JOB_W+:JOB_W] = pipe_dec_done_job[p];
    assign dec_done_status[p*DMA_STATUS_W+:DMA_STATUS_W] = pipe_dec_done_status[p];
    assign dec_done_flags[p*4+:4] = pipe_dec_done_flags[p];
    assign dec_done_half_iters[p*HI_W+:HI_W] = pipe_dec_done_half_iters[p];
    assign dec_done_cycles[p*32+:32] = pipe_dec_done_cycles[p];
    assign dec_done_bytes[p*32+:32] = pipe_dec_done_bytes[p];
    assign dec_done_addr[p*ADDR_W+:ADDR_W] = pipe_dec_done_addr[p];
    assign dec_done_crc[p*CRC_W+:CRC_W] = pipe_dec_done_crc[p];
    assign dec_done_shift[p*CRC_W+:CRC_W] = pipe_dec_done_shift[p];
    assign dec_done_pr[p*PR_OUT_W+:PR_OUT_W] = pipe_dec_done_pr[p];
    assign dec_pr_wait[p] = pipe_dec_pr_wait[p];
  end

  // Encoder port
  logic enc_start_valid;
  logic enc_start_ready;
  logic [JOB_W-1:0] enc_start_job;
  logic [DESC_W-1:0] enc_start_desc;
  logic [PASID_W-1:0] enc_start_pasid;
  logic enc_start_priv;
  logic enc_done_valid;
  logic [JOB_W-1:0] enc_done_job;
  logic [DMA_STATUS_W-1:0] enc_done_status;
  logic [7:0] enc_done_stream;
  logic [31:0] enc_done_cycles;
  logic [31:0] enc_done_bytes;
  logic [ADDR_W-1:0] enc_done_addr;
  logic [PR_OUT_W-1:0] enc_done_pr;
  logic enc_pr_wait;
  logic enc_cancel;
  logic [JOB_W-1:0] enc_cancel_job;

  // Record stream
  logic rec_cmd_valid;
  logic rec_cmd_ready;
  logic [PASID_W-1:0] rec_cmd_pasid;
  logic rec_cmd_priv;
  logic [ADDR_W-1:0] rec_cmd_addr;
  logic [LEN_W-1:0] rec_cmd_len;
  logic rec_wr_valid;
  logic rec_wr_ready;
  logic [BEAT_W-1:0] rec_wr_data;
  logic rec_done_valid;
  logic [DMA_STATUS_W-1:0] rec_done_status;
  logic rec_cancel;

  // Interrupts
  logic irq_valid;
  logic irq_ready;
  logic [VECTOR_W-1:0] irq_vector;
  logic [PASID_W-1:0] irq_pasid;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // Register unit to portal
  logic [WQ_NUM-1:0] cfg_wq_enable;
  logic [WQ_NUM-1:0] cfg_wq_engine;
  logic [WQ_NUM*WQ_LIMIT_W-1:0] cfg_wq_limit;
  logic [WQ_NUM*WQ_WEIGHT_W-1:0] cfg_wq_weight;
  logic [WQ_NUM*WQ_QUANTUM_W-1:0] cfg_wq_quantum;
  logic [SALT_PERIOD_W-1:0] cfg_salt_period;
  logic ptab_req;
  logic ptab_write;
  logic [HANDLE_W-1:0] ptab_row;
  logic ptab_wvalid;
  logic [PASID_W-1:0] ptab_wpasid;
  logic ptab_wenable;
  logic ptab_wpriv;
  logic [7:0] ptab_wopc;
  logic [WQ_NUM-1:0] ptab_wwqmask;
  logic [9:0] ptab_wquota;
  logic ptab_ack;
  logic ptab_refused;
  logic ptab_rvalid;
  logic [PASID_W-1:0] ptab_rpasid;
  logic ptab_renable;
  logic ptab_rpriv;
  logic [7:0] ptab_ropc;
  logic [WQ_NUM-1:0] ptab_rwqmask;
  logic [9:0] ptab_rquota;
  logic [9:0] ptab_rcount;
  logic [WQ_NUM*WQ_DEPTH_W-1:0] wq_depth;
  logic ev_accept;
  logic ev_retry;
  logic ev_malformed;
  logic ev_drop;
  logic plog_valid;
  logic [7:0] plog_code;
  logic [3:0] plog_reason;
  logic [WQ_W-1:0] plog_wq;
  logic [PASID_W-1:0] plog_pasid;
  logic init_done;

  lgz_job #(
      .DEC_NUM(DEC_NUM)
  ) u_job (
      .clk                (clk),
      .rst_n              (rst_n),
      .dec_disp_valid     (dec_disp_valid),
      .dec_disp_ready     (dec_disp_ready),
      .dec_disp_desc      (dec_disp_desc),
      .dec_disp_handle    (dec_disp_handle),
      .dec_disp_pasid     (dec_disp_pasid),
      .dec_disp_priv      (dec_disp_priv),
      .dec_disp_wq        (dec_disp_wq),
      .enc_disp_valid     (enc_disp_valid),
      .enc_disp_ready     (enc_disp_ready),
      .enc_disp_desc      (enc_disp_desc),
      .enc_disp_handle    (enc_disp_handle),
      .enc_disp_pasid     (enc_disp_pasid),
      .enc_disp_priv      (enc_disp_priv),
      .enc_disp_wq        (enc_disp_wq),
      .ret_valid          (ret_valid),
      .ret_handle         (ret_handle),
      .hold_ret_valid     (hold_ret_valid),
      .hold_ret_wq        (hold_ret_wq),
      .hold_ret_handle    (hold_ret_handle),
      .blk_valid          (blk_valid),
      .blk_is_wq          (blk_is_wq),
      .blk_index          (blk_index),
      .cmd_valid          (cmd_valid),
      .cmd_op             (cmd_op),
      .cmd_is_wq          (cmd_is_wq),
      .cmd_index          (cmd_index),
      .cmd_busy           (cmd_busy),
      .cmd_done           (cmd_done),
      .cfg_err_vector     (cfg_err_vector),
      .cfg_err_enable     (cfg_err_enable),
      .cfg_wq_pr_enable   (cfg_wq_pr_enable),
      .cfg_pr_pool_dec    (cfg_pr_pool_dec),
      .cfg_pr_pool_enc    (cfg_pr_pool_enc),
      .dec_pr_full        (dec_pr_full),
      .enc_pr_full        (enc_pr_full),
      .ev_record          (ev_record),
      .ev_status          (ev_status),
      .ev_half_iters      (ev_half_iters),
      .jlog_valid         (jlog_valid),
      .jlog_code          (jlog_code),
      .jlog_reason        (jlog_reason),
      .jlog_wq            (jlog_wq),
      .jlog_pasid         (jlog_pasid),
      .rdm_start_valid    (rdm_start_valid),
      .rdm_start_ready    (rdm_start_ready),
      .rdm_start_job      (rdm_start_job),
      .rdm_start_buf      (rdm_start_buf),
      .rdm_start_desc     (rdm_start_desc),
      .rdm_start_pasid    (rdm_start_pasid),
      .rdm_start_priv     (rdm_start_priv),
      .rdm_done_valid     (rdm_done_valid),
      .rdm_done_job       (rdm_done_job),
      .rdm_done_status    (rdm_done_status),
      .rdm_done_stream    (rdm_done_stream),
      .rdm_done_bytes     (rdm_done_bytes),
      .rdm_done_addr      (rdm_done_addr),
      .rdm_done_pr        (rdm_done_pr),
      .rdm_pr_wait        (rdm_pr_wait),
      .rdm_cancel         (rdm_cancel),
      .rdm_cancel_job     (rdm_cancel_job),
      .dec_start_valid    (dec_start_valid),
      .dec_start_ready    (dec_start_ready),
      .dec_start_job      (dec_start_job),
      .dec_start_buf      (dec_start_buf),
      .dec_start_desc     (dec_start_desc),
      .dec_start_pasid    (dec_start_pasid),
      .dec_start_priv     (dec_start_priv),
      .dec_start_ctx      (dec_start_ctx),
      .dec_buf_free       (dec_buf_free),
      .dec_buf_free_idx   (dec_buf_free_idx),
      .dec_done_valid     (dec_done_valid),
      .dec_done_job       (dec_done_job),
      .dec_done_status    (dec_done_status),
      .dec_done_flags     (dec_done_flags),
      .dec_done_half_iters(dec_done_half_iters),
      .dec_done_cycles    (dec_done_cycles),
      .dec_done_bytes     (dec_done_bytes),
      .dec_done_addr      (dec_done_addr),
      .dec_done_crc       (dec_done_crc),
      .dec_done_shift     (dec_done_shift),
      .dec_done_pr        (dec_done_pr),
      .dec_pr_wait        (dec_pr_wait),
      .dec_cancel         (dec_cancel),
      .dec_cancel_job     (dec_cancel_job),
      .stat_dec_start     (stat_dec_start),
      .stat_dec_busy      (stat_dec_busy),
      .enc_start_valid    (enc_start_valid),
      .enc_start_ready    (enc_start_ready),
      .enc_start_job      (enc_start_job),
      .enc_start_desc     (enc_start_desc),
      .enc_start_pasid    (enc_start_pasid),
      .enc_start_priv     (enc_start_priv),
      .enc_done_valid     (enc_done_valid),
      .enc_done_job       (enc_done_job),
      .enc_done_status    (enc_done_status),
      .enc_done_stream    (enc_done_stream),
      .enc_done_cycles    (enc_done_cycles),
      .enc_done_bytes     (enc_done_bytes),
      .enc_done_addr      (enc_done_addr),
      .enc_done_pr        (enc_done_pr),
      .enc_pr_wait        (enc_pr_wait),
      .enc_cancel         (enc_cancel),
      .enc_cancel_job     (enc_cancel_job),
      .rec_cmd_valid      (rec_cmd_valid),
      .rec_cmd_ready      (rec_cmd_ready),
      .rec_cmd_pasid      (rec_cmd_pasid),
      .rec_cmd_priv       (rec_cmd_priv),
      .rec_cmd_addr       (rec_cmd_addr),
      .rec_cmd_len        (rec_cmd_len),
      .rec_wr_valid       (rec_wr_valid),
      .rec_wr_ready       (rec_wr_ready),
      .rec_wr_data        (rec_wr_data),
      .rec_done_valid     (rec_done_valid),
      .rec_done_status    (rec_done_status),
      .rec_done_bytes     (32'd32),
      .rec_done_addr      ({ADDR_W{1'b0}}),
      .rec_cancel         (rec_cancel),
      .irq_valid          (irq_valid),
      .irq_ready          (irq_ready),
      .irq_vector         (irq_vector),
      .irq_pasid          (irq_pasid)
  );

  lgz_csr #(
      .ENCODER(1),
      .DEC_NUM(DEC_NUM)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (3'd0),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .cfg_wq_enable  (cfg_wq_enable),
      .cfg_wq_engine  (cfg_wq_engine),
      .cfg_wq_limit   (cfg_wq_limit),
      .cfg_wq_weight  (cfg_wq_weight),
      .cfg_wq_quantum (cfg_wq_quantum),
      .cfg_salt_period(cfg_salt_period),
      .ptab_req       (ptab_req),
      .ptab_write     (ptab_write),
      .ptab_row       (ptab_row),
      .ptab_wvalid    (ptab_wvalid),
      .ptab_wpasid    (ptab_wpasid),
      .ptab_wenable   (ptab_wenable),
      .ptab_wpriv     (ptab_wpriv),
      .ptab_wopc      (ptab_wopc),
      .ptab_wwqmask   (ptab_wwqmask),
      .ptab_wquota    (ptab_wquota),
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
      .jlog_valid     (jlog_valid),
      .jlog_code      (jlog_code),
      .jlog_reason    (jlog_reason),
      .jlog_wq        (jlog_wq),
      .jlog_pasid     (jlog_pasid),
      .stat_dec_start (stat_dec_start),
      .stat_dec_busy  (stat_dec_busy),
      .stat_pr_sent   (1'b0),
      .stat_pr_failed (1'b0),
      .prlog_valid    (1'b0),
      .prlog_tag      (4'd0),
      .cmd_valid      (cmd_valid),
      .cmd_op         (cmd_op),
      .cmd_is_wq      (cmd_is_wq),
      .cmd_index      (cmd_index),
      .cmd_busy       (cmd_busy),
      .cmd_done       (cmd_done),
      .cfg_err_vector (cfg_err_vector),
      .cfg_err_enable (cfg_err_enable),
      .init_done      (init_done)
  );

  `include "tb_job_env.svh"
  `include "tb_job_tests.svh"

endmodule
