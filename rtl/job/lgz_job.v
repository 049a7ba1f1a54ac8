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
    rdm_cancel,
    rdm_cancel_job,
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
    dec_cancel,
    dec_cancel_job,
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
  output wire ev_record;
  output wire [7:0] ev_status;
  output wire [HI_W-1:0] ev_half_iters;
  output wire jlog_valid;
  output wire [7:0] jlog_code;
  output wire [3:0] jlog_reason;
  output wire [WQ_W-1:0] jlog_wq;
  output wire [PASID_W-1:0] jlog_pasid;
  output reg rdm_start_valid;
  input wire rdm_start_ready;
  output reg [JOB_W-1:0] rdm_start_job;
  output reg rdm_start_buf;
  output reg [DESC_W-1:0] rdm_start_desc;
  output reg [PASID_W-1:0] rdm_start_pasid;
  output reg rdm_start_priv;
  input wire rdm_done_valid;
  input wire [JOB_W-1:0] rdm_done_job;
  input wire [DMA_STATUS_W-1:0] rdm_done_status;
  input wire [7:0] rdm_done_stream;
  input wire [31:0] rdm_done_bytes;
  input wire [ADDR_W-1:0] rdm_done_addr;
  output wire rdm_cancel;
  output wire [JOB_W-1:0] rdm_cancel_job;
  output reg dec_start_valid;
  input wire dec_start_ready;
  output reg [JOB_W-1:0] dec_start_job;
  output reg dec_start_buf;
  output reg [DESC_W-1:0] dec_start_desc;
  output reg [PASID_W-1:0] dec_start_pasid;
  output reg dec_start_priv;
  input wire dec_buf_free;
  input wire dec_buf_free_idx;
  input wire dec_done_valid;
  input wire [JOB_W-1:0] dec_done_job;
  input wire [DMA_STATUS_W-1:0] dec_done_status;
  input wire [3:0] dec_done_flags;
  input wire [HI_W-1:0] dec_done_half_iters;
  input wire [31:0] dec_done_cycles;
  input wire [31:0] dec_done_bytes;
  input wire [ADDR_W-1:0] dec_done_addr;
  output wire dec_cancel;
  output wire [JOB_W-1:0] dec_cancel_job;
  output reg enc_start_valid;
  input wire enc_start_ready;
  output reg [JOB_W-1:0] enc_start_job;
  output reg [DESC_W-1:0] enc_start_desc;
  output reg [PASID_W-1:0] enc_start_pasid;
  output reg enc_start_priv;
  input wire enc_done_valid;
  input wire [JOB_W-1:0] enc_done_job;
  input wire [DMA_STATUS_W-1:0] enc_done_status;
  input wire [7:0] enc_done_stream;
  input wire [31:0] enc_done_cycles;
  input wire [31:0] enc_done_bytes;
  input wire [ADDR_W-1:0] enc_done_addr;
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

  localparam [JOB_NUM-1:0] ONE_HOT = 1;
  localparam POS_W = JOB_W + 1;
  localparam [POS_W-1:0] ENTRIES = JOB_NUM;
  localparam [POS_W-1:0] RESERVE = JOB_RESERVE;

  // Job table
  reg [ENT_STATE_W-1:0] entry_state[0:JOB_NUM-1];
  reg [JOB_NUM-1:0] entry_abort;
  reg [HANDLE_W-1:0] entry_handle[0:JOB_NUM-1];
  reg [PASID_W-1:0] entry_pasid[0:JOB_NUM-1];
  reg [JOB_NUM-1:0] entry_priv;
  reg [WQ_W-1:0] entry_wq[0:JOB_NUM-1];
  reg [JOB_NUM-1:0] entry_irq;
  reg [VECTOR_W-1:0] entry_vector[0:JOB_NUM-1];
  reg [31:0] entry_tag[0:JOB_NUM-1];
  reg [ADDR_W-1:0] entry_rec_addr[0:JOB_NUM-1];
  reg [7:0] entry_status[0:JOB_NUM-1];
  reg [7:0] entry_field[0:JOB_NUM-1];
  reg [3:0] entry_flags[0:JOB_NUM-1];
  reg [HI_W-1:0] entry_half_iters[0:JOB_NUM-1];
  reg [31:0] entry_bytes[0:JOB_NUM-1];
  reg [ADDR_W-1:0] entry_addr[0:JOB_NUM-1];
  reg [31:0] entry_cycles[0:JOB_NUM-1];
  reg [JOB_NUM-1:0] entry_buf;

  // Input buffers
  reg [1:0] buf_busy;
  reg [JOB_W-1:0] buf_owner[0:1];

  // Descriptor loads
  reg rdm_loading;
  reg dec_loading;
  reg enc_loading;

  // Dispatch and record turns between the engines
  reg disp_prefer_enc;
  reg rec_prefer_enc;

  // Record being written
  reg rec_enc;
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

  // Out of reset
  reg live;

  // Dispatch order per engine
  wire [POS_W-1:0] dec_count;
  wire [POS_W-1:0] enc_count;
  wire dec_head_valid;
  wire enc_head_valid;
  wire [JOB_W-1:0] dec_head_entry;
  wire [JOB_W-1:0] enc_head_entry;
  wire [1:0] dec_walk_step;
  wire [1:0] dec_walk_has;
  wire [2*JOB_W-1:0] dec_walk_entry;
  wire enc_walk_step;
  wire enc_walk_has;
  wire [JOB_W-1:0] enc_walk_entry;
  wire [2*JOB_NUM-1:0] dec_pick_mask;
  wire [1:0] dec_pick_valid;
  wire [2*JOB_W-1:0] dec_pick_entry;
  wire enc_pick_valid;
  wire [JOB_W-1:0] enc_pick_entry;

  wire rdm_has = dec_walk_has[0];
  wire dec_has = dec_walk_has[1];
  wire enc_has = enc_walk_has;
  wire [JOB_W-1:0] rdm_idx = dec_walk_entry[0+:JOB_W];
  wire [JOB_W-1:0] dec_idx = dec_walk_entry[JOB_W+:JOB_W];
  wire [JOB_W-1:0] enc_idx = enc_walk_entry;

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
  reg [JOB_W-1:0] alloc_entry;

  wire check_ready;
  wire check_busy;
  wire check_valid;
  wire [7:0] check_status;
  wire [7:0] check_field;
  wire [HANDLE_W-1:0] check_handle;
  wire check_hit;

  wire [JOB_NUM-1:0] hit;
  wire [JOB_NUM-1:0] present;
  wire [JOB_NUM-1:0] wait_abort;
  wire [JOB_NUM-1:0] rdm_presented;
  wire [JOB_NUM-1:0] dec_presented;
  wire [JOB_NUM-1:0] enc_presented;
  wire [JOB_NUM-1:0] rdm_stop_mask;
  wire [JOB_NUM-1:0] dec_stop_mask;
  wire [JOB_NUM-1:0] enc_stop_mask;
  wire target_present;

  wire rdm_entry_ready;
  wire dec_entry_ready;
  wire enc_entry_ready;
  wire rdm_issue;
  wire dec_issue;
  wire enc_issue;
  wire buf_choice;
  wire [DESC_W-1:0] desc_rdata;
  wire rdm_take;
  wire dec_take;
  wire enc_take;
  wire rdm_done_aborted;
  wire dec_done_aborted;
  wire enc_done_aborted;

  wire dec_head_done;
  wire enc_head_done;
  wire rec_pick_enc;
  wire [JOB_W-1:0] rec_pick;
  wire rec_start_ready;
  wire rec_start;
  wire rec_retire;

  wire [JOB_NUM-1:0] alloc_sel = ONE_HOT << alloc_entry;
  wire [JOB_NUM-1:0] check_sel = ONE_HOT << check_entry;
  wire [JOB_NUM-1:0] rec_sel = ONE_HOT << rec_entry;
  wire [JOB_NUM-1:0] rdm_sel = ONE_HOT << rdm_idx;
  wire [JOB_NUM-1:0] rdm_start_sel = ONE_HOT << rdm_start_job;
  wire [JOB_NUM-1:0] dec_start_sel = ONE_HOT << dec_start_job;
  wire [JOB_NUM-1:0] enc_start_sel = ONE_HOT << enc_start_job;
  wire [JOB_NUM-1:0] rdm_done_sel = ONE_HOT << rdm_done_job;
  wire [JOB_NUM-1:0] dec_done_sel = ONE_HOT << dec_done_job;
  wire [JOB_NUM-1:0] enc_done_sel = ONE_HOT << enc_done_job;
  wire [JOB_NUM-1:0] owner_sel[0:1];

  reg [JOB_NUM-1:0] release_buf;
  reg [1:0] buf_clear;
  integer i;
  integer b;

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

  assign blk_valid = blk_active;
  assign blk_is_wq = target_is_wq;
  assign blk_index = target_index;

  // Share the entries. An engine holding fewer than RESERVE entries keeps
  // that many free for itself, so a backlog on one engine never takes the
  // last entries that the other engine needs to keep running.
  assign free_count = ENTRIES - dec_count - enc_count;
  assign dec_keep = (enc_count < RESERVE) ? (RESERVE - enc_count) : {POS_W{1'b0}};
  assign enc_keep = (dec_count < RESERVE) ? (RESERVE - dec_count) : {POS_W{1'b0}};
  assign dec_room = (free_count > dec_keep);
  assign enc_room = (free_count > enc_keep);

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

  // Lowest free entry
  always @(*) begin
    alloc_entry = {JOB_W{1'b0}};
    for (i = JOB_NUM - 1; i >= 0; i = i - 1) begin
      if (entry_state[i] == E_FREE) alloc_entry = i[JOB_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_prefer_enc <= 1'b0;
      check_enc <= 1'b0;
      check_entry <= {JOB_W{1'b0}};
    end else begin
      if (dec_disp_take) disp_prefer_enc <= 1'b1;
      if (enc_disp_take) disp_prefer_enc <= 1'b0;
      if (disp_take) begin
        check_enc   <= enc_disp_take;
        check_entry <= alloc_entry;
      end
    end
  end

  // Dispatch into the checks
  assign check_hit = abort_active && target_match(
      target_is_wq, target_index, check_handle, check_wq
  );

  lgz_job_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (disp_take),
      .in_ready    (check_ready),
      .in_words    (disp_desc[255:0]),
      .in_encode   (enc_disp_take),
      .in_pasid    (disp_pasid),
      .in_handle   (disp_handle),
      .abort_hit   (check_hit),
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
      .DEPTH (JOB_NUM),
      .WIDTH (DESC_W),
      .ADDR_W(JOB_W)
  ) u_desc_ram (
      .clk  (clk),
      .re   (rdm_issue || dec_issue || enc_issue),
      .raddr(rdm_issue ? rdm_idx : (dec_issue ? dec_idx : enc_idx)),
      .rdata(desc_rdata),
      .we   (disp_take),
      .waddr(alloc_entry),
      .wdata(disp_desc)
  );

  // Keep each engine's jobs in dispatch order
  lgz_job_order #(
      .WALKS(2),
      .PICKS(2)
  ) u_dec_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(check_valid && !check_enc),
      .push_entry(check_entry),
      .pop_valid (rec_retire && !rec_enc),
      .count     (dec_count),
      .head_valid(dec_head_valid),
      .head_entry(dec_head_entry),
      .walk_step (dec_walk_step),
      .walk_has  (dec_walk_has),
      .walk_entry(dec_walk_entry),
      .pick_mask (dec_pick_mask),
      .pick_valid(dec_pick_valid),
      .pick_entry(dec_pick_entry)
  );

  lgz_job_order #(
      .WALKS(1),
      .PICKS(1)
  ) u_enc_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(check_valid && check_enc),
      .push_entry(check_entry),
      .pop_valid (rec_retire && rec_enc),
      .count     (enc_count),
      .head_valid(enc_head_valid),
      .head_entry(enc_head_entry),
      .walk_step (enc_walk_step),
      .walk_has  (enc_walk_has),
      .walk_entry(enc_walk_entry),
      .pick_mask (enc_stop_mask),
      .pick_valid(enc_pick_valid),
      .pick_entry(enc_pick_entry)
  );

  // Abort hits and presence of the target
  genvar g;
  generate
    for (g = 0; g < JOB_NUM; g = g + 1) begin : g_entry
      assign present[g] = (entry_state[g] != E_FREE) && target_match(
          target_is_wq, target_index, entry_handle[g], entry_wq[g]
      );
      assign hit[g] = abort_active && present[g];
      assign rdm_presented[g] = (rdm_start_valid || rdm_loading) && (rdm_start_job == g);
      assign dec_presented[g] = (dec_start_valid || dec_loading) && (dec_start_job == g);
      assign enc_presented[g] = (enc_start_valid || enc_loading) && (enc_start_job == g);
      assign wait_abort[g] = hit[g] && (((entry_state[g] == E_WAIT_RDM) && !rdm_presented[g]) ||
                                        ((entry_state[g] == E_WAIT_DEC) && !dec_presented[g]) ||
                                        ((entry_state[g] == E_WAIT_ENC) && !enc_presented[g]));
      assign rdm_stop_mask[g] = (entry_state[g] == E_RDM) && (entry_abort[g] || hit[g]);
      assign dec_stop_mask[g] = (entry_state[g] == E_DEC) && (entry_abort[g] || hit[g]);
      assign enc_stop_mask[g] = (entry_state[g] == E_ENC) && (entry_abort[g] || hit[g]);
    end
  endgenerate

  assign owner_sel[0] = ONE_HOT << buf_owner[0];
  assign owner_sel[1] = ONE_HOT << buf_owner[1];

  assign target_present = blk_active && ((|present) || ((check_busy || check_valid) && target_match(
      target_is_wq, target_index, check_handle, check_wq
  )) || (dec_disp_valid && target_match(
      target_is_wq, target_index, dec_disp_handle, dec_disp_wq
  )) || (enc_disp_valid && target_match(
      target_is_wq, target_index, enc_disp_handle, enc_disp_wq
  )));

  // Cancel the oldest stopped job of each engine
  assign dec_pick_mask = {dec_stop_mask, rdm_stop_mask};
  assign rdm_cancel = dec_pick_valid[0];
  assign rdm_cancel_job = dec_pick_entry[0+:JOB_W];
  assign dec_cancel = dec_pick_valid[1];
  assign dec_cancel_job = dec_pick_entry[JOB_W+:JOB_W];
  assign enc_cancel = enc_pick_valid;
  assign enc_cancel_job = enc_pick_entry;

  // Choose the next engine starts
  assign rdm_entry_ready = rdm_has && (entry_state[rdm_idx] == E_WAIT_RDM) &&
                           !entry_abort[rdm_idx] && !hit[rdm_idx];
  assign dec_entry_ready = dec_has && (entry_state[dec_idx] == E_WAIT_DEC) &&
                           !entry_abort[dec_idx] && !hit[dec_idx];
  assign enc_entry_ready = enc_has && (entry_state[enc_idx] == E_WAIT_ENC) &&
                           !entry_abort[enc_idx] && !hit[enc_idx];
  assign buf_choice = buf_busy[0];
  assign rdm_issue = rdm_entry_ready && !(&buf_busy) && !rdm_start_valid && !rdm_loading;
  assign dec_issue = dec_entry_ready && !dec_start_valid && !dec_loading && !rdm_issue;
  assign enc_issue = enc_entry_ready && !enc_start_valid && !enc_loading && !rdm_issue &&
                     !dec_issue;
  assign rdm_take = rdm_start_valid && rdm_start_ready;
  assign dec_take = dec_start_valid && dec_start_ready;
  assign enc_take = enc_start_valid && enc_start_ready;
  assign rdm_done_aborted = entry_abort[rdm_done_job] || hit[rdm_done_job] ||
                            (rdm_done_status == DMA_CANCELLED);
  assign dec_done_aborted = entry_abort[dec_done_job] || hit[dec_done_job] ||
                            (dec_done_status == DMA_CANCELLED);
  assign enc_done_aborted = entry_abort[enc_done_job] || hit[enc_done_job] ||
                            (enc_done_status == DMA_CANCELLED);

  // Load the start ports
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdm_start_valid <= 1'b0;
      rdm_start_job <= {JOB_W{1'b0}};
      rdm_start_buf <= 1'b0;
      rdm_loading <= 1'b0;
      dec_start_valid <= 1'b0;
      dec_start_job <= {JOB_W{1'b0}};
      dec_start_buf <= 1'b0;
      dec_loading <= 1'b0;
      enc_start_valid <= 1'b0;
      enc_start_job <= {JOB_W{1'b0}};
      enc_loading <= 1'b0;
    end else begin
      rdm_loading <= rdm_issue;
      dec_loading <= dec_issue;
      enc_loading <= enc_issue;
      if (rdm_issue) begin
        rdm_start_job <= rdm_idx;
        rdm_start_buf <= buf_choice;
      end
      if (dec_issue) begin
        dec_start_job <= dec_idx;
        dec_start_buf <= entry_buf[dec_idx];
      end
      if (enc_issue) enc_start_job <= enc_idx;
      if (rdm_loading) rdm_start_valid <= 1'b1;
      else if (rdm_take) rdm_start_valid <= 1'b0;
      if (dec_loading) dec_start_valid <= 1'b1;
      else if (dec_take) dec_start_valid <= 1'b0;
      if (enc_loading) enc_start_valid <= 1'b1;
      else if (enc_take) enc_start_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rdm_loading) begin
      rdm_start_desc  <= desc_rdata;
      rdm_start_pasid <= entry_pasid[rdm_start_job];
      rdm_start_priv  <= entry_priv[rdm_start_job];
    end
    if (dec_loading) begin
      dec_start_desc  <= desc_rdata;
      dec_start_pasid <= entry_pasid[dec_start_job];
      dec_start_priv  <= entry_priv[dec_start_job];
    end
    if (enc_loading) begin
      enc_start_desc  <= desc_rdata;
      enc_start_pasid <= entry_pasid[enc_start_job];
      enc_start_priv  <= entry_priv[enc_start_job];
    end
  end

  // Step the start walks past taken and finished jobs
  assign dec_walk_step[0] = rdm_take || (rdm_has && (entry_state[rdm_idx] == E_DONE));
  assign dec_walk_step[1] = dec_take || (dec_has && (entry_state[dec_idx] == E_DONE));
  assign enc_walk_step = enc_take || (enc_has && (entry_state[enc_idx] == E_DONE));

  // Release buffers of jobs the core will not read
  always @(*) begin
    for (i = 0; i < JOB_NUM; i = i + 1) begin
      release_buf[i] = 1'b0;
      if (hit[i] && (entry_state[i] == E_WAIT_DEC) && !dec_presented[i]) release_buf[i] = 1'b1;
      if (rdm_done_valid && rdm_done_sel[i] && (entry_state[i] == E_RDM) &&
          ((rdm_done_status != DMA_OK) || rdm_done_aborted))
        release_buf[i] = 1'b1;
      if (dec_done_valid && dec_done_sel[i] && (entry_state[i] == E_DEC)) release_buf[i] = 1'b1;
    end
    for (b = 0; b < 2; b = b + 1) begin
      buf_clear[b] = dec_buf_free && (dec_buf_free_idx == b[0]);
      for (i = 0; i < JOB_NUM; i = i + 1) begin
        if (release_buf[i] && (entry_buf[i] == b[0]) && owner_sel[b][i]) buf_clear[b] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_busy <= 2'b00;
    end else begin
      buf_busy <= buf_busy & ~buf_clear;
      if (rdm_issue) buf_busy[buf_choice] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rdm_issue) buf_owner[buf_choice] <= rdm_idx;
  end

  // Move entries through their states
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < JOB_NUM; i = i + 1) entry_state[i] <= E_FREE;
      entry_abort <= {JOB_NUM{1'b0}};
    end else begin
      for (i = 0; i < JOB_NUM; i = i + 1) begin
        if (wait_abort[i]) entry_state[i] <= E_DONE;
        else if (hit[i] && (entry_state[i] != E_FREE) && (entry_state[i] != E_DONE))
          entry_abort[i] <= 1'b1;
        if (check_valid && check_sel[i]) begin
          entry_state[i] <= (check_status != ST_OK) ? E_DONE : (check_enc ? E_WAIT_ENC : E_WAIT_RDM);
          entry_abort[i] <= 1'b0;
        end
        if (rdm_take && rdm_start_sel[i]) entry_state[i] <= E_RDM;
        if (rdm_done_valid && rdm_done_sel[i] && (entry_state[i] == E_RDM)) begin
          entry_state[i] <= ((rdm_done_status == DMA_OK) && !rdm_done_aborted) ? E_WAIT_DEC : E_DONE;
        end
        if (dec_take && dec_start_sel[i]) entry_state[i] <= E_DEC;
        if (dec_done_valid && dec_done_sel[i] && (entry_state[i] == E_DEC))
          entry_state[i] <= E_DONE;
        if (enc_take && enc_start_sel[i]) entry_state[i] <= E_ENC;
        if (enc_done_valid && enc_done_sel[i] && (entry_state[i] == E_ENC))
          entry_state[i] <= E_DONE;
        if (rec_retire && rec_sel[i]) entry_state[i] <= E_FREE;
      end
    end
  end

  // Record each job's outcome
  always @(posedge clk) begin
    for (i = 0; i < JOB_NUM; i = i + 1) begin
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
      if (wait_abort[i]) entry_status[i] <= ST_ABORTED;
      if (check_valid && check_sel[i]) begin
        entry_status[i] <= check_status;
        entry_field[i] <= check_field;
        entry_flags[i] <= 4'd0;
        entry_half_iters[i] <= {HI_W{1'b0}};
        entry_bytes[i] <= 32'd0;
        entry_addr[i] <= {ADDR_W{1'b0}};
        entry_cycles[i] <= 32'd0;
      end
      if (rdm_issue && rdm_sel[i]) entry_buf[i] <= buf_choice;
      if (rdm_done_valid && rdm_done_sel[i] && (entry_state[i] == E_RDM)) begin
        if (rdm_done_aborted) begin
          entry_status[i] <= ST_ABORTED;
        end else if (rdm_done_status == DMA_FAULT) begin
          entry_status[i] <= ST_FAULT;
          entry_field[i]  <= rdm_done_stream;
          entry_bytes[i]  <= rdm_done_bytes;
          entry_addr[i]   <= rdm_done_addr;
        end else if (rdm_done_status == DMA_BUS_ERROR) begin
          entry_status[i] <= ST_BUS_ERROR;
          entry_field[i]  <= rdm_done_stream;
        end
      end
      if (dec_done_valid && dec_done_sel[i] && (entry_state[i] == E_DEC)) begin
        if (dec_done_aborted) begin
          entry_status[i] <= ST_ABORTED;
        end else if (dec_done_status == DMA_FAULT) begin
          entry_status[i] <= ST_FAULT;
          entry_field[i]  <= STREAM_OUTPUT;
          entry_bytes[i]  <= dec_done_bytes;
          entry_addr[i]   <= dec_done_addr;
        end else if (dec_done_status == DMA_BUS_ERROR) begin
          entry_status[i] <= ST_BUS_ERROR;
          entry_field[i]  <= STREAM_OUTPUT;
        end else begin
          entry_status[i] <= ST_OK;
          entry_flags[i] <= dec_done_flags;
          entry_half_iters[i] <= dec_done_half_iters;
          entry_cycles[i] <= dec_done_cycles;
          entry_bytes[i] <= dec_done_bytes;
        end
      end
      if (enc_done_valid && enc_done_sel[i] && (entry_state[i] == E_ENC)) begin
        if (enc_done_aborted) begin
          entry_status[i] <= ST_ABORTED;
        end else if (enc_done_status == DMA_FAULT) begin
          entry_status[i] <= ST_FAULT;
          entry_field[i]  <= enc_done_stream;
          entry_bytes[i]  <= enc_done_bytes;
          entry_addr[i]   <= enc_done_addr;
        end else if (enc_done_status == DMA_BUS_ERROR) begin
          entry_status[i] <= ST_BUS_ERROR;
          entry_field[i]  <= enc_done_stream;
        end else begin
          entry_status[i] <= ST_OK;
          entry_cycles[i] <= enc_done_cycles;
          entry_bytes[i]  <= enc_done_bytes;
        end
      end
    end
  end

  // Track the work queue of the checked job
  always @(posedge clk) begin
    if (disp_take) check_wq <= disp_wq;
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

  // Retire the oldest finished job of either engine, alternating on a tie
  assign dec_head_done = dec_head_valid && (entry_state[dec_head_entry] == E_DONE);
  assign enc_head_done = enc_head_valid && (entry_state[enc_head_entry] == E_DONE);
  assign rec_pick_enc = enc_head_done && (!dec_head_done || rec_prefer_enc);
  assign rec_pick = rec_pick_enc ? enc_head_entry : dec_head_entry;
  assign rec_start = (dec_head_done || enc_head_done) && rec_start_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_enc <= 1'b0;
      rec_entry <= {JOB_W{1'b0}};
      rec_prefer_enc <= 1'b0;
    end else if (rec_start) begin
      rec_enc <= rec_pick_enc;
      rec_entry <= rec_pick;
      rec_prefer_enc <= !rec_pick_enc;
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
      .job_status     (entry_status[rec_pick]),
      .job_field      (entry_field[rec_pick]),
      .job_flags      (entry_flags[rec_pick]),
      .job_half_iters (entry_half_iters[rec_pick]),
      .job_bytes      (entry_bytes[rec_pick]),
      .job_addr       (entry_addr[rec_pick]),
      .job_cycles     (entry_cycles[rec_pick]),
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
