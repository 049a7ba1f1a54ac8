// Job unit

module lgz_job (
    clk,
    rst_n,
    dec_disp_valid,
    dec_disp_ready,
    dec_disp_desc,
    dec_disp_handle,
    dec_disp_pasid,
    dec_disp_priv,
    dec_disp_wq,
    enc_disp_valid,
    enc_disp_ready,
    enc_disp_desc,
    enc_disp_handle,
    enc_disp_pasid,
    enc_disp_priv,
    enc_disp_wq,
    ret_valid,
    ret_handle,
    hold_ret_valid,
    hold_ret_wq,
    hold_ret_handle,
    blk_valid,
    blk_is_wq,
    blk_index,
    cmd_valid,
    cmd_op,
    cmd_is_wq,
    cmd_index,
    cmd_busy,
    cmd_done,
    cfg_err_vector,
    cfg_err_enable,
    cfg_wq_pr_enable,
    cfg_pr_pool_dec,
    cfg_pr_pool_enc,
    dec_pr_full,
    enc_pr_full,
    ev_record,
    ev_status,
    ev_half_iters,
    jlog_valid,
    jlog_code,
    jlog_reason,
    jlog_wq,
    jlog_pasid,
    rdm_start_valid,
    rdm_start_ready,
    rdm_start_job,
    rdm_start_buf,
    rdm_start_desc,
    rdm_start_pasid,
    rdm_start_priv,
    rdm_done_valid,
    rdm_done_job,
    rdm_done_status,
    rdm_done_stream,
    rdm_done_bytes,
    rdm_done_addr,
    rdm_done_pr,
    rdm_pr_wait,
    rdm_cancel,
    rdm_cancel_job,
    dec_start_valid,
    dec_start_ready,
    dec_start_job,
    dec_start_buf,
    dec_start_desc,
    dec_start_pasid,
    dec_start_priv,
    dec_start_ctx,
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
    dec_done_crc,
    dec_done_shift,
    dec_done_pr,
    dec_pr_wait,
    dec_cancel,
    dec_cancel_job,
    stat_dec_start,
    stat_dec_busy,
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
    enc_done_pr,
    enc_pr_wait,
    enc_cancel,
    enc_cancel_job,
    rec_cmd_valid,
    rec_cmd_ready,
    rec_cmd_pasid,
    rec_cmd_priv,
    rec_cmd_addr,
    rec_cmd_len,
    rec_wr_valid,
    rec_wr_ready,
    rec_wr_data,
    rec_done_valid,
    rec_done_status,
    rec_done_bytes,
    rec_done_addr,
    rec_cancel,
    irq_valid,
    irq_ready,
    irq_vector,
    irq_pasid
);
  `include "lgz_params.vh"
  `include "lgz_desc.vh"
  `include "lgz_rec.vh"
  `include "lgz_regs.vh"
  `include "lgz_job.vh"

  parameter DEC_NUM = 2;
  // Table size; builds use JOB_NUM, the formal harness a smaller table
  parameter ENTRY_NUM = JOB_NUM;
  // HARQ image address bits compared; builds compare all of them
  parameter IMAGE_W = ADDR_W;

  localparam CRC_W = 24;
  localparam CTX_W = DESC_TB_CTX_W;
  localparam [ENTRY_NUM-1:0] ONE_HOT = 1;
  localparam POS_W = JOB_W + 1;
  localparam [POS_W-1:0] ENTRIES = ENTRY_NUM;
  localparam [POS_W-1:0] RESERVE = JOB_RESERVE;

  // Order picks: one slot each, then one per pipeline for three kinds
  localparam PICK_RDM = 0;
  localparam PICK_ENC = 1;
  localparam PICK_ENC_STOP = 2;
  localparam PICK_REC = 3;
  localparam PICK_DEC = 4;
  localparam PICK_RDM_STOP = 4 + DEC_NUM;
  localparam PICK_DEC_STOP = 4 + 2 * DEC_NUM;
  localparam PICKS = 4 + 3 * DEC_NUM;

  input wire clk;
  input wire rst_n;
  input wire dec_disp_valid;
  output wire dec_disp_ready;
  input wire [DESC_W-1:0] dec_disp_desc;
  input wire [HANDLE_W-1:0] dec_disp_handle;
  input wire [PASID_W-1:0] dec_disp_pasid;
  input wire dec_disp_priv;
  input wire [WQ_W-1:0] dec_disp_wq;
  input wire enc_disp_valid;
  output wire enc_disp_ready;
  input wire [DESC_W-1:0] enc_disp_desc;
  input wire [HANDLE_W-1:0] enc_disp_handle;
  input wire [PASID_W-1:0] enc_disp_pasid;
  input wire enc_disp_priv;
  input wire [WQ_W-1:0] enc_disp_wq;
  output wire ret_valid;
  output wire [HANDLE_W-1:0] ret_handle;
  output wire hold_ret_valid;
  output wire [WQ_W-1:0] hold_ret_wq;
  output wire [HANDLE_W-1:0] hold_ret_handle;
  output wire blk_valid;
  output wire blk_is_wq;
  output wire [HANDLE_W-1:0] blk_index;
  input wire cmd_valid;
  input wire [1:0] cmd_op;
  input wire cmd_is_wq;
  input wire [HANDLE_W-1:0] cmd_index;
  output reg cmd_busy;
  output reg cmd_done;
  input wire [VECTOR_W-1:0] cfg_err_vector;
  input wire cfg_err_enable;
  input wire [WQ_NUM-1:0] cfg_wq_pr_enable;
  input wire [PR_POOL_W-1:0] cfg_pr_pool_dec;
  input wire [PR_POOL_W-1:0] cfg_pr_pool_enc;
  output wire dec_pr_full;
  output wire enc_pr_full;
  output wire ev_record;
  output wire [7:0] ev_status;
  output wire [HI_W-1:0] ev_half_iters;
  output wire jlog_valid;
  output wire [7:0] jlog_code;
  output wire [3:0] jlog_reason;
  output wire [WQ_W-1:0] jlog_wq;
  output wire [PASID_W-1:0] jlog_pasid;
  output wire [DEC_NUM-1:0] rdm_start_valid;
  input wire [DEC_NUM-1:0] rdm_start_ready;
  output wire [DEC_NUM*JOB_W-1:0] rdm_start_job;
  output wire [DEC_NUM-1:0] rdm_start_buf;
  output wire [DEC_NUM*DESC_W-1:0] rdm_start_desc;
  output wire [DEC_NUM*PASID_W-1:0] rdm_start_pasid;
  output wire [DEC_NUM-1:0] rdm_start_priv;
  input wire [DEC_NUM-1:0] rdm_done_valid;
  input wire [DEC_NUM*JOB_W-1:0] rdm_done_job;
  input wire [DEC_NUM*DMA_STATUS_W-1:0] rdm_done_status;
  input wire [DEC_NUM*8-1:0] rdm_done_stream;
  input wire [DEC_NUM*32-1:0] rdm_done_bytes;
  input wire [DEC_NUM*ADDR_W-1:0] rdm_done_addr;
  input wire [DEC_NUM*PR_OUT_W-1:0] rdm_done_pr;
  input wire [DEC_NUM-1:0] rdm_pr_wait;
  output wire [DEC_NUM-1:0] rdm_cancel;
  output wire [DEC_NUM*JOB_W-1:0] rdm_cancel_job;
  output wire [DEC_NUM-1:0] dec_start_valid;
  input wire [DEC_NUM-1:0] dec_start_ready;
  output wire [DEC_NUM*JOB_W-1:0] dec_start_job;
  output wire [DEC_NUM-1:0] dec_start_buf;
  output wire [DEC_NUM*DESC_W-1:0] dec_start_desc;
  output wire [DEC_NUM*PASID_W-1:0] dec_start_pasid;
  output wire [DEC_NUM-1:0] dec_start_priv;
  output wire [DEC_NUM*CRC_W-1:0] dec_start_ctx;
  input wire [DEC_NUM-1:0] dec_buf_free;
  input wire [DEC_NUM-1:0] dec_buf_free_idx;
  input wire [DEC_NUM-1:0] dec_done_valid;
  input wire [DEC_NUM*JOB_W-1:0] dec_done_job;
  input wire [DEC_NUM*DMA_STATUS_W-1:0] dec_done_status;
  input wire [DEC_NUM*4-1:0] dec_done_flags;
  input wire [DEC_NUM*HI_W-1:0] dec_done_half_iters;
  input wire [DEC_NUM*32-1:0] dec_done_cycles;
  input wire [DEC_NUM*32-1:0] dec_done_bytes;
  input wire [DEC_NUM*ADDR_W-1:0] dec_done_addr;
  input wire [DEC_NUM*CRC_W-1:0] dec_done_crc;
  input wire [DEC_NUM*CRC_W-1:0] dec_done_shift;
  input wire [DEC_NUM*PR_OUT_W-1:0] dec_done_pr;
  input wire [DEC_NUM-1:0] dec_pr_wait;
  output wire [DEC_NUM-1:0] dec_cancel;
  output wire [DEC_NUM*JOB_W-1:0] dec_cancel_job;
  output wire [DEC_NUM-1:0] stat_dec_start;
  output wire [DEC_NUM-1:0] stat_dec_busy;
  output wire enc_start_valid;
  input wire enc_start_ready;
  output wire [JOB_W-1:0] enc_start_job;
  output wire [DESC_W-1:0] enc_start_desc;
  output wire [PASID_W-1:0] enc_start_pasid;
  output wire enc_start_priv;
  input wire enc_done_valid;
  input wire [JOB_W-1:0] enc_done_job;
  input wire [DMA_STATUS_W-1:0] enc_done_status;
  input wire [7:0] enc_done_stream;
  input wire [31:0] enc_done_cycles;
  input wire [31:0] enc_done_bytes;
  input wire [ADDR_W-1:0] enc_done_addr;
  input wire [PR_OUT_W-1:0] enc_done_pr;
  input wire enc_pr_wait;
  output wire enc_cancel;
  output wire [JOB_W-1:0] enc_cancel_job;
  output wire rec_cmd_valid;
  input wire rec_cmd_ready;
  output wire [PASID_W-1:0] rec_cmd_pasid;
  output wire rec_cmd_priv;
  output wire [ADDR_W-1:0] rec_cmd_addr;
  output wire [LEN_W-1:0] rec_cmd_len;
  output wire rec_wr_valid;
  input wire rec_wr_ready;
  output wire [BEAT_W-1:0] rec_wr_data;
  input wire rec_done_valid;
  input wire [DMA_STATUS_W-1:0] rec_done_status;
  /* verilator lint_off UNUSEDSIGNAL */
  // A record is one write of 32 bytes, so its byte count and address carry nothing new.
  input wire [31:0] rec_done_bytes;
  input wire [ADDR_W-1:0] rec_done_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire rec_cancel;
  output wire irq_valid;
  input wire irq_ready;
  output wire [VECTOR_W-1:0] irq_vector;
  output wire [PASID_W-1:0] irq_pasid;

  // Job table
  reg [ENT_STATE_W-1:0] entry_state[0:ENTRY_NUM-1];
  reg [ENTRY_NUM-1:0] entry_abort;
  reg [ENTRY_NUM-1:0] entry_shown;
  reg [ENTRY_NUM-1:0] entry_enc;
  reg [ENTRY_NUM-1:0] entry_last;
  reg [ENTRY_NUM-1:0] entry_pr;
  reg [HANDLE_W-1:0] entry_handle[0:ENTRY_NUM-1];
  reg [PASID_W-1:0] entry_pasid[0:ENTRY_NUM-1];
  reg [ENTRY_NUM-1:0] entry_priv;
  reg [WQ_W-1:0] entry_wq[0:ENTRY_NUM-1];
  reg [ENTRY_NUM-1:0] entry_irq;
  reg [VECTOR_W-1:0] entry_vector[0:ENTRY_NUM-1];
  reg [31:0] entry_tag[0:ENTRY_NUM-1];
  reg [ADDR_W-1:0] entry_rec_addr[0:ENTRY_NUM-1];

  // Registered picks of the order matrix
  reg [PICKS*ENTRY_NUM-1:0] cand;

  // Dispatch turn between the engines
  reg disp_prefer_enc;

  // Record being written
  reg rec_active;
  reg [JOB_W-1:0] rec_entry;

  // Command target
  reg blk_active;
  reg abort_active;
  reg target_is_wq;
  reg [HANDLE_W-1:0] target_index;
  reg cmd_wait;

  // Job in the checks
  reg [WQ_W-1:0] check_wq;
  reg check_enc;
  reg [JOB_W-1:0] check_entry;
  reg check_tb;
  reg check_first;
  reg check_harq;
  reg [CTX_W-1:0] check_ctx;
  reg [PASID_W-1:0] check_pasid;

  // Entries held per engine, and those of page request work queues
  reg [POS_W-1:0] dec_count;
  reg [POS_W-1:0] enc_count;
  reg [POS_W-1:0] dec_pr_count;
  reg [POS_W-1:0] enc_pr_count;

  // Out of reset
  reg live;

  // Dispatch
  wire [POS_W-1:0] free_count;
  wire [POS_W-1:0] dec_keep;
  wire [POS_W-1:0] enc_keep;
  wire dec_room;
  wire enc_room;
  wire disp_open;
  wire dec_want;
  wire enc_want;
  wire dec_disp_take;
  wire enc_disp_take;
  wire disp_take;
  wire [DESC_W-1:0] disp_desc;
  wire [HANDLE_W-1:0] disp_handle;
  wire [PASID_W-1:0] disp_pasid;
  wire disp_priv;
  wire [WQ_W-1:0] disp_wq;
  wire disp_pr;
  wire [ENTRY_NUM-1:0] alloc_sel;
  wire [JOB_W-1:0] alloc_entry;

  wire check_ready;
  wire check_busy;
  wire check_valid;
  wire [7:0] check_status;
  wire [7:0] check_field;
  wire [HANDLE_W-1:0] check_handle;
  wire check_hit;
  wire check_joins;

  // Entry masks
  wire [ENTRY_NUM-1:0] entry_free;
  wire [ENTRY_NUM-1:0] present;
  wire [ENTRY_NUM-1:0] hit;
  wire [ENTRY_NUM-1:0] stopped;
  wire [ENTRY_NUM-1:0] wait_abort;
  wire [ENTRY_NUM-1:0] ended;
  wire [ENTRY_NUM-1:0] flow_clear;
  wire [ENTRY_NUM-1:0] ctx_pending;
  wire [ENTRY_NUM-1:0] ctx_clear;
  wire [ENTRY_NUM-1:0] harq_clear;
  wire [ENTRY_NUM-1:0] fill_clear;
  wire [ENTRY_NUM-1:0] fill_pending;
  wire [ENTRY_NUM-1:0] image_live;
  wire [ENTRY_NUM-1:0] same_pasid;
  wire [ENTRY_NUM-1:0] startable;
  wire [ENTRY_NUM-1:0] retirable;
  wire [ENTRY_NUM-1:0] same_flow;
  wire [ENTRY_NUM-1:0] rec_hold;
  wire [ENTRY_NUM-1:0] enc_ending;
  reg [ENTRY_NUM-1:0] rdm_ending;
  reg [ENTRY_NUM-1:0] dec_ending;
  wire [ENTRY_NUM-1:0] rdm_stop;
  wire [ENTRY_NUM-1:0] dec_stop;
  wire [ENTRY_NUM-1:0] enc_stop;
  wire [DEC_NUM-1:0] rdm_all_sent;
  wire [DEC_NUM-1:0] dec_all_sent;
  wire enc_all_sent;
  reg [ENTRY_NUM-1:0] cancel_sent;
  reg [ENTRY_NUM-1:0] cancel_named;
  wire [PICKS*ENTRY_NUM-1:0] pick_mask;
  wire [PICKS*ENTRY_NUM-1:0] pick_sel;
  wire target_present;
  wire [ENTRY_NUM-1:0] entry_pipe;

  // Starts
  wire [ENTRY_NUM-1:0] issue_sel;
  wire [ENTRY_NUM-1:0] rdm_taken;
  wire [ENTRY_NUM-1:0] dec_taken;
  wire [ENTRY_NUM-1:0] enc_taken;
  wire desc_re;
  wire [DESC_W-1:0] desc_rdata;
  wire [JOB_W-1:0] desc_raddr;
  wire [JOB_W-1:0] load_entry;
  wire [CRC_W-1:0] ctx_read_value;
  wire [CRC_W-1:0] load_ctx;

  // Ends
  wire [DEC_NUM-1:0] rdm_done_aborted;
  wire [DEC_NUM-1:0] dec_done_aborted;
  wire [DEC_NUM-1:0] dec_done_ok;
  wire enc_done_aborted;
  wire [DEC_NUM*ENTRY_NUM-1:0] rdm_end_sel;
  wire [DEC_NUM*ENTRY_NUM-1:0] dec_end_sel;
  wire [ENTRY_NUM-1:0] enc_end_sel;
  reg [ENTRY_NUM-1:0] release_buf;

  // Records
  wire rec_go;
  wire [JOB_W-1:0] rec_pick;
  wire rec_start_ready;
  wire rec_start;
  wire rec_retire;
  wire [7:0] rec_status;
  wire [7:0] rec_field;
  wire [3:0] rec_flags;
  wire [HI_W-1:0] rec_half_iters;
  wire [31:0] rec_bytes;
  wire [ADDR_W-1:0] rec_addr;
  wire [31:0] rec_cycles;
  wire [PR_OUT_W-1:0] rec_pr;
  wire [ENTRY_NUM-1:0] rec_sel = ONE_HOT << rec_entry;
  wire [ENTRY_NUM-1:0] check_sel = ONE_HOT << check_entry;
  wire [ENTRY_NUM-1:0] check_valid_sel = check_valid ? check_sel : {ENTRY_NUM{1'b0}};

  integer i;
  integer p;

  // Target of the current command
  function target_match;
    input is_wq;
    input [HANDLE_W-1:0] index;
    input [HANDLE_W-1:0] handle;
    input [WQ_W-1:0] wq;
    begin
      target_match = is_wq ? (wq == index[WQ_W-1:0]) : (handle == index);
    end
  endfunction

  // Index of a one-hot entry mask
  function [JOB_W-1:0] index_of;
    input [ENTRY_NUM-1:0] sel;
    integer k;
    begin
      index_of = {JOB_W{1'b0}};
      for (k = 0; k < ENTRY_NUM; k = k + 1) begin
        if (sel[k]) index_of = index_of | k[JOB_W-1:0];
      end
    end
  endfunction

  assign blk_valid = blk_active;
  assign blk_is_wq = target_is_wq;
  assign blk_index = target_index;

  // Share the entries. Leave enough free that an engine holding fewer than
  // RESERVE can still reach RESERVE, so a backlog on one engine never takes
  // the last entries that the other engine needs to keep running.
  assign free_count = ENTRIES - dec_count - enc_count;
  assign dec_keep = (enc_count < RESERVE) ? (RESERVE - enc_count) : {POS_W{1'b0}};
  assign enc_keep = (dec_count < RESERVE) ? (RESERVE - dec_count) : {POS_W{1'b0}};
  assign dec_room = (free_count > dec_keep);
  assign enc_room = (free_count > enc_keep);

  // Compare each engine's page request entries with its pool. The scheduler
  // chooses no page request work queue while the pool is full, and a chosen
  // descriptor is taken whatever the count, because the scheduler cannot
  // withdraw it and would hold the port for every work queue. After software
  // lowers the pool or sets pr_enable, the count can stand above the pool
  // until entries retire.
  assign dec_pr_full = (dec_pr_count >= {1'b0, cfg_pr_pool_dec});
  assign enc_pr_full = (enc_pr_count >= {1'b0, cfg_pr_pool_enc});

  // Take one dispatch at a time, alternating when both engines want one
  assign disp_open = live && check_ready && !check_valid;
  assign dec_want = dec_disp_valid && dec_room;
  assign enc_want = enc_disp_valid && enc_room;
  assign dec_disp_ready = disp_open && dec_room && !(enc_want && disp_prefer_enc);
  assign enc_disp_ready = disp_open && enc_room && !(dec_want && !disp_prefer_enc);
  assign dec_disp_take = dec_disp_valid && dec_disp_ready;
  assign enc_disp_take = enc_disp_valid && enc_disp_ready;
  assign disp_take = dec_disp_take || enc_disp_take;

  assign disp_desc = enc_disp_take ? enc_disp_desc : dec_disp_desc;
  assign disp_handle = enc_disp_take ? enc_disp_handle : dec_disp_handle;
  assign disp_pasid = enc_disp_take ? enc_disp_pasid : dec_disp_pasid;
  assign disp_priv = enc_disp_take ? enc_disp_priv : dec_disp_priv;
  assign disp_wq = enc_disp_take ? enc_disp_wq : dec_disp_wq;
  assign disp_pr = cfg_wq_pr_enable[disp_wq];

  // Pick the lowest free entry
  assign alloc_sel = entry_free & (~entry_free + 1'b1);
  assign alloc_entry = index_of(alloc_sel);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_prefer_enc <= 1'b0;
      check_enc <= 1'b0;
      check_entry <= {JOB_W{1'b0}};
      check_tb <= 1'b0;
      check_first <= 1'b0;
      check_harq <= 1'b0;
      check_ctx <= {CTX_W{1'b0}};
      check_wq <= {WQ_W{1'b0}};
      check_pasid <= {PASID_W{1'b0}};
    end else begin
      if (dec_disp_take) disp_prefer_enc <= 1'b1;
      if (enc_disp_take) disp_prefer_enc <= 1'b0;
      if (disp_take) begin
        check_enc <= enc_disp_take;
        check_entry <= alloc_entry;
        check_tb <= disp_desc[DESC_TB];
        check_first <= disp_desc[DESC_TB_FIRST];
        check_harq <= disp_desc[DESC_HARQ_IN] || disp_desc[DESC_HARQ_OUT];
        check_ctx <= disp_desc[DESC_TB_CTX_LSB+:CTX_W];
        check_wq <= disp_wq;
        check_pasid <= disp_pasid;
      end
    end
  end

  // Dispatch into the checks
  assign check_hit = abort_active && target_match(
      target_is_wq, target_index, check_handle, check_wq
  );
  assign check_joins = check_valid && (check_status == ST_OK) && !check_enc;

  lgz_job_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (disp_take),
      .in_ready    (check_ready),
      .in_words    (disp_desc[255:0]),
      .in_encode   (enc_disp_take),
      .in_pr_enable(disp_pr),
      .in_pasid    (disp_pasid),
      .in_handle   (disp_handle),
      .abort_hit   (check_hit),
      .abort_wq    (target_is_wq),
      .close_valid (cmd_valid && (cmd_op == CMD_OP_ABORT) && !cmd_is_wq),
      .close_handle(cmd_index),
      .out_valid   (check_valid),
      .out_status  (check_status),
      .out_field   (check_field),
      .busy        (check_busy),
      .job_handle  (check_handle)
  );

  // Keep descriptors until their engine starts
  lgz_ram_1r1w #(
      .DEPTH (ENTRY_NUM),
      .WIDTH (DESC_W),
      .ADDR_W(JOB_W)
  ) u_desc_ram (
      .clk  (clk),
      .re   (desc_re),
      .raddr(desc_raddr),
      .rdata(desc_rdata),
      .we   (disp_take),
      .waddr(alloc_entry),
      .wdata(disp_desc)
  );

  // Keep the age of every entry and the older entries of its flow. A flow is
  // a row and work queue, also across a rebinding of the work queue to the
  // other engine, and a job waits only for older jobs, so nothing can wait
  // in a circle.
  lgz_job_order #(
      .ENTRY_NUM(ENTRY_NUM),
      .PICKS    (PICKS)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (check_valid),
      .alloc_entry (check_entry),
      .alloc_live  (~entry_free),
      .alloc_flow  (same_flow),
      .retire_valid(rec_retire),
      .retire_entry(rec_entry),
      .pick_mask   (pick_mask),
      .pick_sel    (pick_sel),
      .flow_clear  (flow_clear)
  );

  // Order the context events of transport blocks
  lgz_job_ctx #(
      .DEC_NUM  (DEC_NUM),
      .ENTRY_NUM(ENTRY_NUM)
  ) u_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .join_valid(check_joins && check_tb),
      .join_entry(check_entry),
      .join_ctx  (check_ctx),
      .join_first(check_first),
      .done_valid(dec_done_ok),
      .done_entry(dec_done_job),
      .done_crc  (dec_done_crc),
      .done_shift(dec_done_shift),
      .ended     (ended),
      .pending   (ctx_pending),
      .clear     (ctx_clear),
      .read_entry(load_entry),
      .read_value(ctx_read_value)
  );

  // Keep the earlier jobs whose HARQ image each decode job waits for
  lgz_job_wait #(
      .ENTRY_NUM(ENTRY_NUM),
      .IMAGE_W  (IMAGE_W)
  ) u_wait (
      .clk        (clk),
      .rst_n      (rst_n),
      .range_valid(disp_take),
      .range_first(disp_desc[DESC_HARQ_ADDR_LSB+:ADDR_W]),
      .range_k    (disp_desc[DESC_K_LSB+:K_W]),
      .join_valid (check_valid),
      .join_entry (check_entry),
      .join_harq  (check_joins && check_harq),
      .same_pasid (same_pasid),
      .image_live (image_live),
      .harq_clear (harq_clear)
  );

  // Per-entry conditions
  genvar g;
  genvar q;
  generate
    for (g = 0; g < ENTRY_NUM; g = g + 1) begin : g_entry
      assign entry_free[g] = (entry_state[g] == E_FREE);
      assign ended[g] = (entry_state[g] == E_DONE);
      assign present[g] = !entry_free[g] && target_match(
          target_is_wq, target_index, entry_handle[g], entry_wq[g]
      );
      assign hit[g] = abort_active && present[g];
      assign stopped[g] = entry_abort[g] || hit[g];
      assign wait_abort[g] = hit[g] && !entry_shown[g] &&
                             ((entry_state[g] == E_WAIT_RDM) || (entry_state[g] == E_WAIT_DEC) ||
                              (entry_state[g] == E_WAIT_ENC));
      assign enc_ending[g] = enc_done_valid && (enc_done_job == g);
      assign rdm_stop[g] = (entry_state[g] == E_RDM) && stopped[g] && !rdm_ending[g];
      assign dec_stop[g] = (entry_state[g] == E_DEC) && stopped[g] && !dec_ending[g];
      assign enc_stop[g] = (entry_state[g] == E_ENC) && stopped[g] && !enc_ending[g];
      assign same_flow[g] = (entry_handle[g] == check_handle) && (entry_wq[g] == check_wq);
      assign same_pasid[g] = (entry_pasid[g] == check_pasid);
      assign image_live[g] = (entry_state[g] == E_WAIT_RDM) || (entry_state[g] == E_RDM);
      assign fill_pending[g] = (entry_state[g] == E_RDM) || (entry_state[g] == E_WAIT_DEC);
      assign rec_hold[g] = rec_active && rec_sel[g];
      assign retirable[g] = ended[g] && flow_clear[g] && !ctx_pending[g] && !rec_hold[g];

      // A decode job starts only when it will wait for no other job: a last
      // CB after every earlier event of its context, a HARQ job after every
      // earlier job on an overlapping image of its PASID
      assign startable[g] = (!entry_last[g] || ctx_clear[g]) && harq_clear[g];

      assign pick_mask[PICK_RDM*ENTRY_NUM+g] = (entry_state[g] == E_WAIT_RDM) &&
                                               !entry_shown[g] && !stopped[g] && startable[g];
      assign pick_mask[PICK_ENC*ENTRY_NUM+g] = (entry_state[g] == E_WAIT_ENC) &&
                                               !entry_shown[g] && !stopped[g];
      assign pick_mask[PICK_ENC_STOP*ENTRY_NUM+g] = enc_stop[g] && (!cancel_sent[g] || enc_all_sent);
      assign pick_mask[PICK_REC*ENTRY_NUM+g] = retirable[g];
      for (q = 0; q < DEC_NUM; q = q + 1) begin : g_pipe
        localparam [0:0] PIPE_BIT = q;
        wire on_pipe = (entry_pipe[g] == PIPE_BIT);
        assign pick_mask[(PICK_DEC+q)*ENTRY_NUM+g] = (entry_state[g] == E_WAIT_DEC) && on_pipe &&
                                                     !entry_shown[g] && !stopped[g] &&
                                                     fill_clear[g];
        assign pick_mask[(PICK_RDM_STOP+q)*ENTRY_NUM+g] = rdm_stop[g] && on_pipe &&
                                                          (!cancel_sent[g] || rdm_all_sent[q]);
        assign pick_mask[(PICK_DEC_STOP+q)*ENTRY_NUM+g] = dec_stop[g] && on_pipe &&
                                                          (!cancel_sent[g] || dec_all_sent[q]);
      end
    end
  endgenerate

  assign target_present = blk_active && ((|present) || ((check_busy || check_valid) && target_match(
      target_is_wq, target_index, check_handle, check_wq
  )) || (dec_disp_valid && target_match(
      target_is_wq, target_index, dec_disp_handle, dec_disp_wq
  )) || (enc_disp_valid && target_match(
      target_is_wq, target_index, enc_disp_handle, enc_disp_wq
  )));

  // Leave a job that ends this cycle out of the next cancel pick
  always @(*) begin
    rdm_ending = {ENTRY_NUM{1'b0}};
    dec_ending = {ENTRY_NUM{1'b0}};
    for (p = 0; p < DEC_NUM; p = p + 1) begin
      if (rdm_done_valid[p]) rdm_ending = rdm_ending | (ONE_HOT << rdm_done_job[p*JOB_W+:JOB_W]);
      if (dec_done_valid[p]) dec_ending = dec_ending | (ONE_HOT << dec_done_job[p*JOB_W+:JOB_W]);
    end
  end

  // Name every stopped job once, oldest first, then hold the oldest. An
  // engine with several jobs in its stages sees each cancel without waiting
  // for the older ones to end.
  generate
    for (q = 0; q < DEC_NUM; q = q + 1) begin : g_sent
      localparam [0:0] PIPE_BIT = q;
      wire [ENTRY_NUM-1:0] on_pipe;
      for (g = 0; g < ENTRY_NUM; g = g + 1) begin : g_entry
        assign on_pipe[g] = (entry_pipe[g] == PIPE_BIT);
      end
      assign rdm_all_sent[q] = !(|(rdm_stop & on_pipe & ~cancel_sent));
      assign dec_all_sent[q] = !(|(dec_stop & on_pipe & ~cancel_sent));
    end
  endgenerate
  assign enc_all_sent = !(|(enc_stop & ~cancel_sent));

  always @(*) begin
    cancel_named = {ENTRY_NUM{1'b0}};
    for (p = 0; p < DEC_NUM; p = p + 1) begin
      if (rdm_cancel[p]) cancel_named = cancel_named | (ONE_HOT << rdm_cancel_job[p*JOB_W+:JOB_W]);
      if (dec_cancel[p]) cancel_named = cancel_named | (ONE_HOT << dec_cancel_job[p*JOB_W+:JOB_W]);
    end
    if (enc_cancel) cancel_named = cancel_named | (ONE_HOT << enc_cancel_job);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cancel_sent <= {ENTRY_NUM{1'b0}};
    else cancel_sent <= (cancel_sent | cancel_named) & ~check_valid_sel;
  end

  // Register every pick; a use checks that its entry still qualifies
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cand <= {(PICKS * ENTRY_NUM) {1'b0}};
    else cand <= pick_sel;
  end

  // Drive each cancel port from its registered pick
  generate
    for (q = 0; q < DEC_NUM; q = q + 1) begin : g_cancel
      wire [ENTRY_NUM-1:0] rdm_stop_cand = cand[(PICK_RDM_STOP+q)*ENTRY_NUM+:ENTRY_NUM];
      wire [ENTRY_NUM-1:0] dec_stop_cand = cand[(PICK_DEC_STOP+q)*ENTRY_NUM+:ENTRY_NUM];
      assign rdm_cancel[q] = |(rdm_stop_cand & rdm_stop);
      assign rdm_cancel_job[q*JOB_W+:JOB_W] = index_of(rdm_stop_cand);
      assign dec_cancel[q] = |(dec_stop_cand & dec_stop);
      assign dec_cancel_job[q*JOB_W+:JOB_W] = index_of(dec_stop_cand);
    end
  endgenerate

  assign enc_cancel = |(cand[PICK_ENC_STOP*ENTRY_NUM+:ENTRY_NUM] & enc_stop);
  assign enc_cancel_job = index_of(cand[PICK_ENC_STOP*ENTRY_NUM+:ENTRY_NUM]);

  // Start jobs and assign decode jobs to pipelines
  assign load_ctx = entry_last[load_entry] ? ctx_read_value : {CRC_W{1'b0}};

  lgz_job_start #(
      .DEC_NUM  (DEC_NUM),
      .ENTRY_NUM(ENTRY_NUM)
  ) u_start (
      .clk             (clk),
      .rst_n           (rst_n),
      .rdm_cand        (cand[PICK_RDM*ENTRY_NUM+:ENTRY_NUM]),
      .rdm_mask        (pick_mask[PICK_RDM*ENTRY_NUM+:ENTRY_NUM]),
      .dec_cand        (cand[PICK_DEC*ENTRY_NUM+:DEC_NUM*ENTRY_NUM]),
      .dec_mask        (pick_mask[PICK_DEC*ENTRY_NUM+:DEC_NUM*ENTRY_NUM]),
      .enc_cand        (cand[PICK_ENC*ENTRY_NUM+:ENTRY_NUM]),
      .enc_mask        (pick_mask[PICK_ENC*ENTRY_NUM+:ENTRY_NUM]),
      .fill_pending    (fill_pending),
      .release_buf     (release_buf),
      .desc_re         (desc_re),
      .desc_raddr      (desc_raddr),
      .desc_rdata      (desc_rdata),
      .load_entry      (load_entry),
      .load_pasid      (entry_pasid[load_entry]),
      .load_priv       (entry_priv[load_entry]),
      .load_ctx        (load_ctx),
      .issue_sel       (issue_sel),
      .rdm_taken       (rdm_taken),
      .dec_taken       (dec_taken),
      .enc_taken       (enc_taken),
      .entry_pipe      (entry_pipe),
      .fill_clear      (fill_clear),
      .rdm_start_valid (rdm_start_valid),
      .rdm_start_ready (rdm_start_ready),
      .rdm_start_job   (rdm_start_job),
      .rdm_start_buf   (rdm_start_buf),
      .rdm_start_desc  (rdm_start_desc),
      .rdm_start_pasid (rdm_start_pasid),
      .rdm_start_priv  (rdm_start_priv),
      .rdm_pr_wait     (rdm_pr_wait),
      .dec_start_valid (dec_start_valid),
      .dec_start_ready (dec_start_ready),
      .dec_start_job   (dec_start_job),
      .dec_start_buf   (dec_start_buf),
      .dec_start_desc  (dec_start_desc),
      .dec_start_pasid (dec_start_pasid),
      .dec_start_priv  (dec_start_priv),
      .dec_start_ctx   (dec_start_ctx),
      .dec_buf_free    (dec_buf_free),
      .dec_buf_free_idx(dec_buf_free_idx),
      .dec_pr_wait     (dec_pr_wait),
      .stat_dec_start  (stat_dec_start),
      .enc_start_valid (enc_start_valid),
      .enc_start_ready (enc_start_ready),
      .enc_start_job   (enc_start_job),
      .enc_start_desc  (enc_start_desc),
      .enc_start_pasid (enc_start_pasid),
      .enc_start_priv  (enc_start_priv),
      .enc_pr_wait     (enc_pr_wait)
  );

  // Statistics of each pipeline's core
  generate
    for (q = 0; q < DEC_NUM; q = q + 1) begin : g_stat
      wire [ENTRY_NUM-1:0] in_core;
      for (g = 0; g < ENTRY_NUM; g = g + 1) begin : g_entry
        localparam [0:0] PIPE_BIT = q;
        assign in_core[g] = (entry_state[g] == E_DEC) && (entry_pipe[g] == PIPE_BIT);
      end
      assign stat_dec_busy[q] = |in_core;
    end
  endgenerate

  // Ends of each pipeline
  generate
    for (q = 0; q < DEC_NUM; q = q + 1) begin : g_end
      wire [JOB_W-1:0] rdm_end_job = rdm_done_job[q*JOB_W+:JOB_W];
      wire [JOB_W-1:0] dec_end_job = dec_done_job[q*JOB_W+:JOB_W];
      assign rdm_done_aborted[q] = stopped[rdm_end_job] ||
                                   (rdm_done_status[q*DMA_STATUS_W+:DMA_STATUS_W] == DMA_CANCELLED);
      assign dec_done_aborted[q] = stopped[dec_end_job] ||
                                   (dec_done_status[q*DMA_STATUS_W+:DMA_STATUS_W] == DMA_CANCELLED);
      assign dec_done_ok[q] = dec_done_valid[q] && !dec_done_aborted[q] &&
                              (dec_done_status[q*DMA_STATUS_W+:DMA_STATUS_W] == DMA_OK);
      for (g = 0; g < ENTRY_NUM; g = g + 1) begin : g_entry
        assign rdm_end_sel[q*ENTRY_NUM+g] = rdm_done_valid[q] && (rdm_end_job == g) &&
                                            (entry_state[g] == E_RDM);
        assign dec_end_sel[q*ENTRY_NUM+g] = dec_done_valid[q] && (dec_end_job == g) &&
                                            (entry_state[g] == E_DEC);
      end
    end
    for (g = 0; g < ENTRY_NUM; g = g + 1) begin : g_enc_end
      assign enc_end_sel[g] = enc_ending[g] && (entry_state[g] == E_ENC);
    end
  endgenerate
  assign enc_done_aborted = stopped[enc_done_job] || (enc_done_status == DMA_CANCELLED);

  // Release buffers of jobs the core will not read
  always @(*) begin
    for (i = 0; i < ENTRY_NUM; i = i + 1) begin
      release_buf[i] = wait_abort[i] && (entry_state[i] == E_WAIT_DEC);
      for (p = 0; p < DEC_NUM; p = p + 1) begin
        if (rdm_end_sel[p*ENTRY_NUM+i] &&
            ((rdm_done_status[p*DMA_STATUS_W+:DMA_STATUS_W] != DMA_OK) || rdm_done_aborted[p]))
          release_buf[i] = 1'b1;
        if (dec_end_sel[p*ENTRY_NUM+i]) release_buf[i] = 1'b1;
      end
    end
  end

  // Move entries through their states
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < ENTRY_NUM; i = i + 1) entry_state[i] <= E_FREE;
      entry_abort <= {ENTRY_NUM{1'b0}};
      entry_shown <= {ENTRY_NUM{1'b0}};
    end else begin
      for (i = 0; i < ENTRY_NUM; i = i + 1) begin
        if (wait_abort[i]) entry_state[i] <= E_DONE;
        else if (hit[i] && (entry_state[i] != E_FREE) && (entry_state[i] != E_DONE))
          entry_abort[i] <= 1'b1;
        if (check_valid_sel[i]) begin
          entry_state[i] <= (check_status != ST_OK) ? E_DONE : (check_enc ? E_WAIT_ENC : E_WAIT_RDM);
          entry_abort[i] <= 1'b0;
          entry_shown[i] <= 1'b0;
        end
        if (issue_sel[i]) entry_shown[i] <= 1'b1;
        if (rdm_taken[i]) begin
          entry_state[i] <= E_RDM;
          entry_shown[i] <= 1'b0;
        end
        for (p = 0; p < DEC_NUM; p = p + 1) begin
          if (rdm_end_sel[p*ENTRY_NUM+i]) begin
            entry_state[i] <= ((rdm_done_status[p*DMA_STATUS_W+:DMA_STATUS_W] == DMA_OK) &&
                               !rdm_done_aborted[p]) ? E_WAIT_DEC : E_DONE;
          end
          if (dec_end_sel[p*ENTRY_NUM+i]) entry_state[i] <= E_DONE;
        end
        if (dec_taken[i]) begin
          entry_state[i] <= E_DEC;
          entry_shown[i] <= 1'b0;
        end
        if (enc_taken[i]) begin
          entry_state[i] <= E_ENC;
          entry_shown[i] <= 1'b0;
        end
        if (enc_end_sel[i]) entry_state[i] <= E_DONE;
        if (rec_retire && rec_sel[i]) entry_state[i] <= E_FREE;
      end
    end
  end

  // Mark the engine, last CBs and page request work queues
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_enc  <= {ENTRY_NUM{1'b0}};
      entry_last <= {ENTRY_NUM{1'b0}};
      entry_pr   <= {ENTRY_NUM{1'b0}};
    end else begin
      for (i = 0; i < ENTRY_NUM; i = i + 1) begin
        if (disp_take && alloc_sel[i]) begin
          entry_enc[i] <= enc_disp_take;
          entry_last[i] <= disp_desc[DESC_TB] && disp_desc[DESC_TB_LAST] && !disp_desc[DESC_TB_FIRST];
          entry_pr[i] <= disp_pr;
        end
      end
    end
  end

  // Keep what the record and the starts need
  always @(posedge clk) begin
    for (i = 0; i < ENTRY_NUM; i = i + 1) begin
      if (disp_take && alloc_sel[i]) begin
        entry_handle[i] <= disp_handle;
        entry_pasid[i] <= disp_pasid;
        entry_priv[i] <= disp_priv;
        entry_wq[i] <= disp_wq;
        entry_irq[i] <= disp_desc[DESC_IRQ];
        entry_vector[i] <= disp_desc[DESC_VECTOR_LSB+:VECTOR_W];
        entry_tag[i] <= disp_desc[DESC_TAG_LSB+:DESC_TAG_W];
        entry_rec_addr[i] <= disp_desc[DESC_REC_ADDR_LSB+:ADDR_W];
      end
    end
  end

  // Record each job's outcome
  lgz_job_result #(
      .DEC_NUM  (DEC_NUM),
      .ENTRY_NUM(ENTRY_NUM)
  ) u_result (
      .clk                (clk),
      .check_sel          (check_valid_sel),
      .check_status       (check_status),
      .check_field        (check_field),
      .abort_sel          (wait_abort),
      .rdm_end_sel        (rdm_end_sel),
      .rdm_done_aborted   (rdm_done_aborted),
      .rdm_done_status    (rdm_done_status),
      .rdm_done_stream    (rdm_done_stream),
      .rdm_done_bytes     (rdm_done_bytes),
      .rdm_done_addr      (rdm_done_addr),
      .rdm_done_pr        (rdm_done_pr),
      .dec_end_sel        (dec_end_sel),
      .dec_done_aborted   (dec_done_aborted),
      .dec_done_status    (dec_done_status),
      .dec_done_flags     (dec_done_flags),
      .dec_done_half_iters(dec_done_half_iters),
      .dec_done_cycles    (dec_done_cycles),
      .dec_done_bytes     (dec_done_bytes),
      .dec_done_addr      (dec_done_addr),
      .dec_done_pr        (dec_done_pr),
      .enc_end_sel        (enc_end_sel),
      .enc_done_aborted   (enc_done_aborted),
      .enc_done_status    (enc_done_status),
      .enc_done_stream    (enc_done_stream),
      .enc_done_cycles    (enc_done_cycles),
      .enc_done_bytes     (enc_done_bytes),
      .enc_done_addr      (enc_done_addr),
      .enc_done_pr        (enc_done_pr),
      .read_entry         (rec_pick),
      .read_status        (rec_status),
      .read_field         (rec_field),
      .read_flags         (rec_flags),
      .read_half_iters    (rec_half_iters),
      .read_bytes         (rec_bytes),
      .read_addr          (rec_addr),
      .read_cycles        (rec_cycles),
      .read_pr            (rec_pr)
  );

  // Count the entries of each engine, and of its page request work queues
  // from the cycle after the dispatch handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_count <= {POS_W{1'b0}};
      enc_count <= {POS_W{1'b0}};
      dec_pr_count <= {POS_W{1'b0}};
      enc_pr_count <= {POS_W{1'b0}};
    end else begin
      dec_count <= dec_count + {{(POS_W - 1) {1'b0}}, check_valid && !check_enc} -
                   {{(POS_W - 1) {1'b0}}, rec_retire && !entry_enc[rec_entry]};
      enc_count <= enc_count + {{(POS_W - 1) {1'b0}}, check_valid && check_enc} -
                   {{(POS_W - 1) {1'b0}}, rec_retire && entry_enc[rec_entry]};
      dec_pr_count <= dec_pr_count + {{(POS_W - 1) {1'b0}}, dec_disp_take && disp_pr} -
                      {{(POS_W - 1) {1'b0}}, rec_retire && !entry_enc[rec_entry] && entry_pr[rec_entry]};
      enc_pr_count <= enc_pr_count + {{(POS_W - 1) {1'b0}}, enc_disp_take && disp_pr} -
                      {{(POS_W - 1) {1'b0}}, rec_retire && entry_enc[rec_entry] && entry_pr[rec_entry]};
    end
  end

  // Take no dispatch while in reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // Run commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_active <= 1'b0;
      abort_active <= 1'b0;
      target_is_wq <= 1'b0;
      target_index <= {HANDLE_W{1'b0}};
      cmd_wait <= 1'b0;
      cmd_busy <= 1'b0;
      cmd_done <= 1'b0;
    end else begin
      cmd_busy <= target_present;
      cmd_done <= cmd_wait && !target_present;
      if (cmd_wait && !target_present) cmd_wait <= 1'b0;
      if (cmd_valid) begin
        cmd_wait <= 1'b1;
        case (cmd_op)
          CMD_OP_ABORT, CMD_OP_DRAIN: begin
            blk_active <= 1'b1;
            abort_active <= (cmd_op == CMD_OP_ABORT);
            target_is_wq <= cmd_is_wq;
            target_index  <= cmd_is_wq ? {{(HANDLE_W - WQ_W) {1'b0}}, cmd_index[WQ_W-1:0]} : cmd_index;
          end
          CMD_OP_RELEASE: begin
            blk_active   <= 1'b0;
            abort_active <= 1'b0;
          end
          default: ;
        endcase
      end
    end
  end

  // Retire the oldest ended job whose flow and context let it
  assign rec_go = |(cand[PICK_REC*ENTRY_NUM+:ENTRY_NUM] & retirable);
  assign rec_pick = index_of(cand[PICK_REC*ENTRY_NUM+:ENTRY_NUM]);
  assign rec_start = rec_go && rec_start_ready;

  // Give the scheduler back the flow of each freed decoder entry
  assign hold_ret_valid = rec_retire && !entry_enc[rec_entry];
  assign hold_ret_wq = entry_wq[rec_entry];
  assign hold_ret_handle = entry_handle[rec_entry];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_active <= 1'b0;
      rec_entry  <= {JOB_W{1'b0}};
    end else begin
      if (rec_retire) rec_active <= 1'b0;
      if (rec_start) begin
        rec_active <= 1'b1;
        rec_entry  <= rec_pick;
      end
    end
  end

  lgz_job_rec u_rec (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (rec_start),
      .start_ready    (rec_start_ready),
      .job_handle     (entry_handle[rec_pick]),
      .job_pasid      (entry_pasid[rec_pick]),
      .job_priv       (entry_priv[rec_pick]),
      .job_wq         (entry_wq[rec_pick]),
      .job_rec_addr   (entry_rec_addr[rec_pick]),
      .job_irq        (entry_irq[rec_pick]),
      .job_vector     (entry_vector[rec_pick]),
      .job_tag        (entry_tag[rec_pick]),
      .job_status     (rec_status),
      .job_field      (rec_field),
      .job_flags      (rec_flags),
      .job_pr         (rec_pr),
      .job_half_iters (rec_half_iters),
      .job_bytes      (rec_bytes),
      .job_addr       (rec_addr),
      .job_cycles     (rec_cycles),
      .retire         (rec_retire),
      .rec_cmd_valid  (rec_cmd_valid),
      .rec_cmd_ready  (rec_cmd_ready),
      .rec_cmd_pasid  (rec_cmd_pasid),
      .rec_cmd_priv   (rec_cmd_priv),
      .rec_cmd_addr   (rec_cmd_addr),
      .rec_cmd_len    (rec_cmd_len),
      .rec_wr_valid   (rec_wr_valid),
      .rec_wr_ready   (rec_wr_ready),
      .rec_wr_data    (rec_wr_data),
      .rec_done_valid (rec_done_valid),
      .rec_done_status(rec_done_status),
      .rec_cancel     (rec_cancel),
      .ret_valid      (ret_valid),
      .ret_handle     (ret_handle),
      .ev_record      (ev_record),
      .ev_status      (ev_status),
      .ev_half_iters  (ev_half_iters),
      .jlog_valid     (jlog_valid),
      .jlog_code      (jlog_code),
      .jlog_reason    (jlog_reason),
      .jlog_wq        (jlog_wq),
      .jlog_pasid     (jlog_pasid),
      .irq_valid      (irq_valid),
      .irq_ready      (irq_ready),
      .irq_vector     (irq_vector),
      .irq_pasid      (irq_pasid),
      .cfg_err_vector (cfg_err_vector),
      .cfg_err_enable (cfg_err_enable)
  );

endmodule
