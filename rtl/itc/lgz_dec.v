// Decoder core

module lgz_dec (
    clk,
    rst_n,
    dec_start_valid,
    dec_start_ready,
    dec_start_job,
    dec_start_buf,
    dec_start_desc,
    dec_start_pasid,
    dec_start_priv,
    dec_buf_free,
    dec_buf_free_idx,
    dec_done_valid,
    dec_done_job,
    dec_done_status,
    dec_done_flags,
    dec_done_half_iters,
    dec_done_cycles,
    dec_done_bytes,
    dec_done_addr,
    dec_done_pr,
    dec_pr_wait,
    dec_cancel,
    dec_cancel_job,
    dec_start_ctx,
    dec_done_crc,
    dec_done_shift,
    prep_valid,
    prep_ready,
    prep_buf,
    prep_desc,
    inw_valid,
    inw_buf,
    inw_sel,
    inw_row,
    inw_data,
    tail_valid,
    tail_buf,
    tail_data,
    owr_cmd_valid,
    owr_cmd_ready,
    owr_cmd_pasid,
    owr_cmd_priv,
    owr_cmd_addr,
    owr_cmd_len,
    owr_cmd_block,
    owr_wr_valid,
    owr_wr_ready,
    owr_wr_data,
    owr_done_valid,
    owr_done_status,
    owr_done_bytes,
    owr_done_addr,
    owr_done_pr,
    owr_pr_wait,
    owr_cancel
);
  `include "lgz_params.vh"
  `include "lgz_core.vh"

  localparam SYS_W = LANES * LLR_W;
  localparam APR_W = LANES * EXT_W;

  input wire clk;
  input wire rst_n;

  input wire dec_start_valid;
  output wire dec_start_ready;
  input wire [JOB_W-1:0] dec_start_job;
  input wire dec_start_buf;
  input wire [DESC_W-1:0] dec_start_desc;
  input wire [PASID_W-1:0] dec_start_pasid;
  input wire dec_start_priv;
  output wire dec_buf_free;
  output wire dec_buf_free_idx;
  output wire dec_done_valid;
  output wire [JOB_W-1:0] dec_done_job;
  output wire [DMA_STATUS_W-1:0] dec_done_status;
  output wire [3:0] dec_done_flags;
  output wire [HI_W-1:0] dec_done_half_iters;
  output wire [31:0] dec_done_cycles;
  output wire [LEN_W-1:0] dec_done_bytes;
  output wire [ADDR_W-1:0] dec_done_addr;
  output wire [PR_OUT_W-1:0] dec_done_pr;
  output wire dec_pr_wait;
  input wire dec_cancel;
  input wire [JOB_W-1:0] dec_cancel_job;
  input wire [CRC_W-1:0] dec_start_ctx;
  output wire [CRC_W-1:0] dec_done_crc;
  output wire [CRC_W-1:0] dec_done_shift;

  input wire prep_valid;
  input wire prep_ready;
  input wire prep_buf;
  input wire [DESC_W-1:0] prep_desc;

  input wire inw_valid;
  input wire inw_buf;
  input wire [1:0] inw_sel;
  input wire [ROW_W-1:0] inw_row;
  input wire [2*SYS_W-1:0] inw_data;
  input wire tail_valid;
  input wire tail_buf;
  input wire [12*LLR_W-1:0] tail_data;

  output wire owr_cmd_valid;
  input wire owr_cmd_ready;
  output wire [PASID_W-1:0] owr_cmd_pasid;
  output wire owr_cmd_priv;
  output wire [ADDR_W-1:0] owr_cmd_addr;
  output wire [LEN_W-1:0] owr_cmd_len;
  output wire owr_cmd_block;
  output wire owr_wr_valid;
  input wire owr_wr_ready;
  output wire [BEAT_W-1:0] owr_wr_data;
  input wire owr_done_valid;
  input wire [DMA_STATUS_W-1:0] owr_done_status;
  input wire [LEN_W-1:0] owr_done_bytes;
  input wire [ADDR_W-1:0] owr_done_addr;
  input wire [PR_OUT_W-1:0] owr_done_pr;
  input wire owr_pr_wait;
  output wire owr_cancel;

  // Fields of the job that the sequencer loads next
  wire check;
  wire [K_W-1:0] check_f1;
  wire [K_W-1:0] check_f2;
  wire [K_W-1:0] check_k;
  wire [F_W-1:0] check_filler;
  wire check_cb_crc24b;
  wire init_busy;
  wire load_set;
  // The sequencer repeats its start pulse and the job's P and B, which the
  // preparation unit forms from K itself
  /* verilator lint_off UNUSEDSIGNAL */
  wire check_again;
  wire [SUB_W-1:0] check_sub_len;
  wire [2:0] check_lanes_log2;
  /* verilator lint_on UNUSEDSIGNAL */

  // Preparation runs
  wire run_start;
  wire run_set;
  wire [K_W-1:0] run_k;
  wire [SUB_W-1:0] run_sub_len;
  wire [2:0] run_lanes_log2;
  wire [F_W-1:0] run_filler;
  wire [K_W-1:0] run_f1;
  wire [K_W-1:0] run_f2;
  wire run_cb_crc24b;
  wire qpp_init_busy;
  wire crc_prep_busy;
  wire [CRC_W-1:0] job_ctx;

  // Job configuration
  wire job_load;
  wire [SUB_W-1:0] cfg_sub_len;
  wire [WIN_W-1:0] cfg_win;
  wire [2:0] cfg_lanes_log2;
  wire cfg_in_buf;
  wire cfg_out_buf;
  wire cfg_out_llr;

  // Read and write tokens
  wire rd_valid;
  wire rd_code;
  wire [ROW_W-1:0] rd_pair;
  wire rd_first_pair;
  wire rd_last_pair;
  wire rd_hi_first;
  wire rd_apr_zero;
  wire rd_copy;
  wire rd_conflict;
  wire wr_valid;
  wire wr_code;
  wire [ROW_W-1:0] wr_pair;
  wire [REPLAY_AW-1:0] wr_replay_addr;
  wire wr_copy;
  wire wr_first;
  wire wr_last;

  // Lane data
  wire siso_hi_start;
  wire siso_hi_code;
  wire siso_hi_first;
  wire [12*LLR_W-1:0] siso_tail_llr;
  wire siso_in_valid;
  wire [SYS_W-1:0] siso_in_sys_even;
  wire [SYS_W-1:0] siso_in_sys_odd;
  wire [APR_W-1:0] siso_in_apr_even;
  wire [APR_W-1:0] siso_in_apr_odd;
  wire [SYS_W-1:0] siso_in_par_even;
  wire [SYS_W-1:0] siso_in_par_odd;
  // Observed by the bound checker only, because the write schedule is fixed
  /* verilator lint_off UNUSEDSIGNAL */
  wire siso_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [APR_W-1:0] siso_out_ext_even;
  wire [APR_W-1:0] siso_out_ext_odd;
  wire [SYS_W-1:0] siso_out_app_even;
  wire [SYS_W-1:0] siso_out_app_odd;
  wire [LANES-1:0] siso_out_hard_even;
  wire [LANES-1:0] siso_out_hard_odd;

  // CRC and output
  wire crc_valid;
  wire crc_first;
  wire crc_last;
  wire [ROW_W-1:0] crc_row_even;
  wire [ROW_W-1:0] crc_row_odd;
  wire [LANES-1:0] crc_hard_even;
  wire [LANES-1:0] crc_hard_odd;
  wire verdict_valid;
  wire verdict_pass;
  wire verdict_tb_pass;
  wire [CRC_W-1:0] verdict_crc;
  wire [CRC_W-1:0] verdict_shift;
  wire out_block;
  wire str_valid;
  wire str_buf;
  wire [LANES*ROW_W-1:0] str_rows;
  wire [SYS_W-1:0] str_data_even;
  wire [SYS_W-1:0] str_data_odd;

  lgz_itc u_itc (
      .clk                (clk),
      .rst_n              (rst_n),
      .dec_start_valid    (dec_start_valid),
      .dec_start_ready    (dec_start_ready),
      .dec_start_job      (dec_start_job),
      .dec_start_buf      (dec_start_buf),
      .dec_start_desc     (dec_start_desc),
      .dec_start_pasid    (dec_start_pasid),
      .dec_start_priv     (dec_start_priv),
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
      .dec_done_pr        (dec_done_pr),
      .dec_cancel         (dec_cancel),
      .dec_cancel_job     (dec_cancel_job),
      .dec_start_ctx      (dec_start_ctx),
      .dec_done_crc       (dec_done_crc),
      .dec_done_shift     (dec_done_shift),
      .owr_cmd_valid      (owr_cmd_valid),
      .owr_cmd_ready      (owr_cmd_ready),
      .owr_cmd_pasid      (owr_cmd_pasid),
      .owr_cmd_priv       (owr_cmd_priv),
      .owr_cmd_addr       (owr_cmd_addr),
      .owr_cmd_len        (owr_cmd_len),
      .owr_cmd_block      (owr_cmd_block),
      .owr_wr_valid       (owr_wr_valid),
      .owr_wr_ready       (owr_wr_ready),
      .owr_wr_data        (owr_wr_data),
      .owr_done_valid     (owr_done_valid),
      .owr_done_status    (owr_done_status),
      .owr_done_bytes     (owr_done_bytes),
      .owr_done_addr      (owr_done_addr),
      .owr_done_pr        (owr_done_pr),
      .owr_cancel         (owr_cancel),
      .init_start         (check),
      .init_sub_len       (check_sub_len),
      .init_lanes_log2    (check_lanes_log2),
      .init_f1            (check_f1),
      .init_f2            (check_f2),
      .init_busy          (init_busy),
      .prep_start         (check_again),
      .prep_k             (check_k),
      .prep_filler        (check_filler),
      .prep_cb_crc24b     (check_cb_crc24b),
      .prep_busy          (1'b0),
      .job_ctx            (job_ctx),
      .job_load           (job_load),
      .cfg_sub_len        (cfg_sub_len),
      .cfg_win            (cfg_win),
      .cfg_lanes_log2     (cfg_lanes_log2),
      .cfg_in_buf         (cfg_in_buf),
      .cfg_out_buf        (cfg_out_buf),
      .cfg_out_llr        (cfg_out_llr),
      .rd_valid           (rd_valid),
      .rd_code            (rd_code),
      .rd_pair            (rd_pair),
      .rd_first_pair      (rd_first_pair),
      .rd_last_pair       (rd_last_pair),
      .rd_hi_first        (rd_hi_first),
      .rd_apr_zero        (rd_apr_zero),
      .rd_copy            (rd_copy),
      .rd_conflict        (rd_conflict),
      .wr_valid           (wr_valid),
      .wr_code            (wr_code),
      .wr_pair            (wr_pair),
      .wr_replay_addr     (wr_replay_addr),
      .wr_copy            (wr_copy),
      .wr_first           (wr_first),
      .wr_last            (wr_last),
      .verdict_valid      (verdict_valid),
      .verdict_pass       (verdict_pass),
      .verdict_tb_pass    (verdict_tb_pass),
      .verdict_crc        (verdict_crc),
      .verdict_shift      (verdict_shift),
      .out_block          (out_block),
      .str_valid          (str_valid),
      .str_buf            (str_buf),
      .str_rows           (str_rows),
      .str_data_even      (str_data_even),
      .str_data_odd       (str_data_odd)
  );

  lgz_dec_prep u_prep (
      .clk            (clk),
      .rst_n          (rst_n),
      .prep_valid     (prep_valid),
      .prep_ready     (prep_ready),
      .prep_buf       (prep_buf),
      .prep_desc      (prep_desc),
      .dec_start_valid(dec_start_valid),
      .dec_start_ready(dec_start_ready),
      .dec_start_buf  (dec_start_buf),
      .check          (check),
      .check_k        (check_k),
      .check_filler   (check_filler),
      .check_f1       (check_f1),
      .check_f2       (check_f2),
      .check_cb_crc24b(check_cb_crc24b),
      .job_load       (job_load),
      .load_wait      (init_busy),
      .load_set       (load_set),
      .run_start      (run_start),
      .run_set        (run_set),
      .run_k          (run_k),
      .run_sub_len    (run_sub_len),
      .run_lanes_log2 (run_lanes_log2),
      .run_filler     (run_filler),
      .run_f1         (run_f1),
      .run_f2         (run_f2),
      .run_cb_crc24b  (run_cb_crc24b),
      .qpp_busy       (qpp_init_busy),
      .crc_busy       (crc_prep_busy)
  );

  lgz_qpp u_qpp (
      .clk               (clk),
      .rst_n             (rst_n),
      .inw_valid         (inw_valid),
      .inw_buf           (inw_buf),
      .inw_sel           (inw_sel),
      .inw_row           (inw_row),
      .inw_data          (inw_data),
      .tail_valid        (tail_valid),
      .tail_buf          (tail_buf),
      .tail_data         (tail_data),
      .init_start        (run_start),
      .init_set          (run_set),
      .init_out_set      (load_set),
      .init_sub_len      (run_sub_len),
      .init_lanes_log2   (run_lanes_log2),
      .init_f1           (run_f1),
      .init_f2           (run_f2),
      .init_busy         (qpp_init_busy),
      .job_load          (job_load),
      .cfg_sub_len       (cfg_sub_len),
      .cfg_lanes_log2    (cfg_lanes_log2),
      .cfg_in_buf        (cfg_in_buf),
      .cfg_out_buf       (cfg_out_buf),
      .cfg_out_llr       (cfg_out_llr),
      .rd_valid          (rd_valid),
      .rd_code           (rd_code),
      .rd_pair           (rd_pair),
      .rd_first_pair     (rd_first_pair),
      .rd_last_pair      (rd_last_pair),
      .rd_hi_first       (rd_hi_first),
      .rd_apr_zero       (rd_apr_zero),
      .rd_copy           (rd_copy),
      .rd_conflict       (rd_conflict),
      .siso_hi_start     (siso_hi_start),
      .siso_hi_code      (siso_hi_code),
      .siso_hi_first     (siso_hi_first),
      .siso_tail_llr     (siso_tail_llr),
      .siso_in_valid     (siso_in_valid),
      .siso_in_sys_even  (siso_in_sys_even),
      .siso_in_sys_odd   (siso_in_sys_odd),
      .siso_in_apr_even  (siso_in_apr_even),
      .siso_in_apr_odd   (siso_in_apr_odd),
      .siso_in_par_even  (siso_in_par_even),
      .siso_in_par_odd   (siso_in_par_odd),
      .wr_valid          (wr_valid),
      .wr_code           (wr_code),
      .wr_pair           (wr_pair),
      .wr_replay_addr    (wr_replay_addr),
      .wr_copy           (wr_copy),
      .wr_first          (wr_first),
      .wr_last           (wr_last),
      .siso_out_ext_even (siso_out_ext_even),
      .siso_out_ext_odd  (siso_out_ext_odd),
      .siso_out_app_even (siso_out_app_even),
      .siso_out_app_odd  (siso_out_app_odd),
      .siso_out_hard_even(siso_out_hard_even),
      .siso_out_hard_odd (siso_out_hard_odd),
      .crc_valid         (crc_valid),
      .crc_first         (crc_first),
      .crc_last          (crc_last),
      .crc_row_even      (crc_row_even),
      .crc_row_odd       (crc_row_odd),
      .crc_hard_even     (crc_hard_even),
      .crc_hard_odd      (crc_hard_odd),
      .out_block         (out_block),
      .str_valid         (str_valid),
      .str_buf           (str_buf),
      .str_rows          (str_rows),
      .str_data_even     (str_data_even),
      .str_data_odd      (str_data_odd)
  );

  lgz_siso u_siso (
      .clk           (clk),
      .rst_n         (rst_n),
      .hi_start      (siso_hi_start),
      .hi_code       (siso_hi_code),
      .hi_first      (siso_hi_first),
      .cfg_sub_len   (cfg_sub_len),
      .cfg_win       (cfg_win),
      .cfg_lanes_log2(cfg_lanes_log2),
      .tail_llr      (siso_tail_llr),
      .in_valid      (siso_in_valid),
      .in_sys_even   (siso_in_sys_even),
      .in_sys_odd    (siso_in_sys_odd),
      .in_apr_even   (siso_in_apr_even),
      .in_apr_odd    (siso_in_apr_odd),
      .in_par_even   (siso_in_par_even),
      .in_par_odd    (siso_in_par_odd),
      .out_valid     (siso_out_valid),
      .out_ext_even  (siso_out_ext_even),
      .out_ext_odd   (siso_out_ext_odd),
      .out_app_even  (siso_out_app_even),
      .out_app_odd   (siso_out_app_odd),
      .out_hard_even (siso_out_hard_even),
      .out_hard_odd  (siso_out_hard_odd)
  );

  lgz_crc u_crc (
      .clk            (clk),
      .rst_n          (rst_n),
      .prep_start     (run_start),
      .prep_table_set (run_set),
      .prep_k         (run_k),
      .prep_sub_len   (run_sub_len),
      .prep_lanes_log2(run_lanes_log2),
      .prep_filler    (run_filler),
      .prep_cb_crc24b (run_cb_crc24b),
      .prep_busy      (crc_prep_busy),
      .job_load       (job_load),
      .job_table_set  (load_set),
      .job_ctx        (job_ctx),
      .in_valid       (crc_valid),
      .in_first       (crc_first),
      .in_last        (crc_last),
      .in_row_even    (crc_row_even),
      .in_row_odd     (crc_row_odd),
      .in_hard_even   (crc_hard_even),
      .in_hard_odd    (crc_hard_odd),
      .verdict_valid  (verdict_valid),
      .verdict_pass   (verdict_pass),
      .verdict_tb_pass(verdict_tb_pass),
      .verdict_crc    (verdict_crc),
      .verdict_shift  (verdict_shift)
  );

  // Report the output stream's page wait
  assign dec_pr_wait = owr_pr_wait;

endmodule
