// Job table order harness

module lgz_job_prop (
    input logic clk,
    input logic rst_n,
    input logic dec_disp_valid,
    input logic [511:0] dec_disp_desc,
    input logic [7:0] dec_disp_handle,
    input logic [19:0] dec_disp_pasid,
    input logic dec_disp_priv,
    input logic [2:0] dec_disp_wq,
    input logic enc_disp_valid,
    input logic [511:0] enc_disp_desc,
    input logic [7:0] enc_disp_handle,
    input logic [19:0] enc_disp_pasid,
    input logic enc_disp_priv,
    input logic [2:0] enc_disp_wq,
    input logic cmd_valid,
    input logic [1:0] cmd_op,
    input logic cmd_is_wq,
    input logic [7:0] cmd_index,
    input logic [10:0] cfg_err_vector,
    input logic cfg_err_enable,
    input logic [1:0] rdm_start_ready,
    input logic [1:0] rdm_done_pick,
    input logic [3:0] rdm_done_status,
    input logic [15:0] rdm_done_stream,
    input logic [63:0] rdm_done_bytes,
    input logic [127:0] rdm_done_addr,
    input logic [1:0] dec_start_ready,
    input logic [1:0] dec_buf_free,
    input logic [1:0] dec_buf_free_idx,
    input logic [1:0] dec_done_pick,
    input logic [3:0] dec_done_status,
    input logic [7:0] dec_done_flags,
    input logic [9:0] dec_done_half_iters,
    input logic [63:0] dec_done_cycles,
    input logic [63:0] dec_done_bytes,
    input logic [127:0] dec_done_addr,
    input logic [47:0] dec_done_crc,
    input logic [47:0] dec_done_shift,
    input logic enc_start_ready,
    input logic enc_done_pick,
    input logic [1:0] enc_done_status,
    input logic [7:0] enc_done_stream,
    input logic [31:0] enc_done_cycles,
    input logic [31:0] enc_done_bytes,
    input logic [63:0] enc_done_addr,
    input logic rec_cmd_ready,
    input logic rec_wr_ready,
    input logic rec_done_pick,
    input logic [1:0] rec_done_status,
    input logic [31:0] rec_done_bytes,
    input logic [63:0] rec_done_addr,
    input logic irq_ready,
    input logic [7:0] cfg_wq_pr_enable,
    input logic [3:0] cfg_pr_pool_dec,
    input logic [3:0] cfg_pr_pool_enc,
    input logic [3:0] rdm_done_pr,
    input logic [1:0] rdm_pr_wait,
    input logic [3:0] dec_done_pr,
    input logic [1:0] dec_pr_wait,
    input logic [1:0] enc_done_pr,
    input logic enc_pr_wait,
    input logic pick
);
  localparam int DEC_NUM = 2;
  localparam int ENTRY_NUM = 4;

  logic dec_disp_ready;
  logic enc_disp_ready;
  logic ret_valid;
  logic [7:0] ret_handle;
  logic blk_valid;
  logic blk_is_wq;
  logic [7:0] blk_index;
  logic cmd_busy;
  logic cmd_done;
  logic ev_record;
  logic [7:0] ev_status;
  logic [4:0] ev_half_iters;
  logic jlog_valid;
  logic [7:0] jlog_code;
  logic [3:0] jlog_reason;
  logic [2:0] jlog_wq;
  logic [19:0] jlog_pasid;
  logic [1:0] rdm_start_valid;
  logic [7:0] rdm_start_job;
  logic [1:0] rdm_start_buf;
  logic [1023:0] rdm_start_desc;
  logic [39:0] rdm_start_pasid;
  logic [1:0] rdm_start_priv;
  logic [1:0] rdm_done_valid;
  logic [7:0] rdm_done_job;
  logic [1:0] rdm_cancel;
  logic [7:0] rdm_cancel_job;
  logic [1:0] dec_start_valid;
  logic [7:0] dec_start_job;
  logic [1:0] dec_start_buf;
  logic [1023:0] dec_start_desc;
  logic [39:0] dec_start_pasid;
  logic [1:0] dec_start_priv;
  logic [47:0] dec_start_ctx;
  logic [1:0] dec_done_valid;
  logic [7:0] dec_done_job;
  logic [1:0] dec_cancel;
  logic [7:0] dec_cancel_job;
  logic [1:0] stat_dec_start;
  logic [1:0] stat_dec_busy;
  logic enc_start_valid;
  logic [3:0] enc_start_job;
  logic [511:0] enc_start_desc;
  logic [19:0] enc_start_pasid;
  logic enc_start_priv;
  logic enc_done_valid;
  logic [3:0] enc_done_job;
  logic enc_cancel;
  logic [3:0] enc_cancel_job;
  logic [511:0] dec_desc;
  logic [511:0] enc_desc;
  logic rec_cmd_valid;
  logic [19:0] rec_cmd_pasid;
  logic rec_cmd_priv;
  logic [63:0] rec_cmd_addr;
  logic [31:0] rec_cmd_len;
  logic rec_wr_valid;
  logic [511:0] rec_wr_data;
  logic rec_done_valid;
  logic rec_cancel;
  logic irq_valid;
  logic [10:0] irq_vector;
  logic [19:0] irq_pasid;
  logic dec_pr_full;
  logic enc_pr_full;

  // The harness holds HARQ addresses below 256, so 16 image bits cover
  // every image
  lgz_job #(
      .DEC_NUM  (DEC_NUM),
      .ENTRY_NUM(ENTRY_NUM),
      .IMAGE_W  (16)
  ) u_job (
      .clk                (clk),
      .rst_n              (rst_n),
      .dec_disp_valid     (dec_disp_valid),
      .dec_disp_ready     (dec_disp_ready),
      .dec_disp_desc      (dec_desc),
      .dec_disp_handle    (dec_disp_handle),
      .dec_disp_pasid     (dec_disp_pasid),
      .dec_disp_priv      (dec_disp_priv),
      .dec_disp_wq        (dec_disp_wq),
      .enc_disp_valid     (enc_disp_valid),
      .enc_disp_ready     (enc_disp_ready),
      .enc_disp_desc      (enc_desc),
      .enc_disp_handle    (enc_disp_handle),
      .enc_disp_pasid     (enc_disp_pasid),
      .enc_disp_priv      (enc_disp_priv),
      .enc_disp_wq        (enc_disp_wq),
      .ret_valid          (ret_valid),
      .ret_handle         (ret_handle),
      .hold_ret_valid     (),
      .hold_ret_wq        (),
      .hold_ret_handle    (),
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
      .rec_done_bytes     (rec_done_bytes),
      .rec_done_addr      (rec_done_addr),
      .rec_cancel         (rec_cancel),
      .irq_valid          (irq_valid),
      .irq_ready          (irq_ready),
      .irq_vector         (irq_vector),
      .irq_pasid          (irq_pasid)
  );

  logic started;

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Rows 0 and 1 and work queues 0 and 1 only, so that flows meet
  always @(*) begin
    assume (dec_disp_handle[7:1] == 7'd0);
    assume (enc_disp_handle[7:1] == 7'd0);
    assume (dec_disp_wq[2:1] == 2'd0);
    assume (enc_disp_wq[2:1] == 2'd0);
  end

  // Engines: each ends its started jobs in start order. A queue of four
  // holds every job that the table can start, so no count is assumed.
  // Engines 0 and 1 are the rate dematchers, 2 and 3 the cores, 4 the encoder.
  localparam int ENGINES = 5;
  localparam int ENC = 4;

  logic [ENGINES-1:0][3:0][3:0] held_job;
  logic [ENGINES-1:0][2:0] held_count;
  logic [ENGINES-1:0] engine_take;
  logic [ENGINES-1:0] engine_done;
  logic [ENGINES-1:0][3:0] engine_start_job;
  logic [ENGINES-1:0] engine_pick;

  assign engine_take = {enc_start_valid && enc_start_ready, dec_start_valid & dec_start_ready,
                        rdm_start_valid & rdm_start_ready};
  assign engine_start_job[0] = rdm_start_job[3:0];
  assign engine_start_job[1] = rdm_start_job[7:4];
  assign engine_start_job[2] = dec_start_job[3:0];
  assign engine_start_job[3] = dec_start_job[7:4];
  assign engine_start_job[ENC] = enc_start_job;
  assign engine_pick = {enc_done_pick, dec_done_pick, rdm_done_pick};

  always @(*) begin
    for (int e = 0; e < ENGINES; e++) engine_done[e] = engine_pick[e] && (held_count[e] != 3'd0);
  end

  assign rdm_done_valid = engine_done[1:0];
  assign rdm_done_job = {held_job[1][0], held_job[0][0]};
  assign dec_done_valid = engine_done[3:2];
  assign dec_done_job = {held_job[3][0], held_job[2][0]};
  assign enc_done_valid = engine_done[ENC];
  assign enc_done_job = held_job[ENC][0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        held_count[e] <= held_count[e] - 3'(engine_done[e]) + 3'(engine_take[e]);
      end
    end
  end

  always @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (engine_done[e]) begin
        for (int k = 0; k < 3; k++) held_job[e][k] <= held_job[e][k+1];
        if (engine_take[e]) held_job[e][2'(held_count[e]-3'd1)] <= engine_start_job[e];
      end else if (engine_take[e]) begin
        held_job[e][2'(held_count[e])] <= engine_start_job[e];
      end
    end
  end

  // Record writes: the memory path answers a command after its data beat
  logic rec_open;
  logic rec_data;

  assign rec_done_valid = rec_done_pick && rec_open && rec_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_open <= 1'b0;
      rec_data <= 1'b0;
    end else if (rec_done_valid) begin
      rec_open <= 1'b0;
      rec_data <= 1'b0;
    end else begin
      if (rec_cmd_valid && rec_cmd_ready) rec_open <= 1'b1;
      if (rec_wr_valid && rec_wr_ready) rec_data <= 1'b1;
    end
  end

  // Number every job in its tag: bits [3:0] count the jobs of its flow (row
  // and work queue, named in bits [5:4]), bit 6 names the engine and bits
  // [10:8] count all jobs.
  // The unit never reads the tag and only copies it into the record, so this
  // leaves every behaviour of the unit possible and names the job of each
  // record. Contexts 0 and 1 only, so that CBs of one context meet.
  localparam int TAG_LSB = 192;
  localparam int REC_TAG_LSB = 160;
  localparam int REC_PASID_LSB = 192;
  localparam int TB_CTX_LSB = 24;
  localparam int SLOTS = 8;
  localparam int HARQ_LSB = 320;
  localparam int K_LSB = 32;

  logic dec_accept;
  logic enc_accept;
  logic [1:0] dec_flow;
  logic [1:0] enc_flow;
  logic [3:0][3:0] flow_accepted;
  logic [3:0][3:0] flow_recorded;
  logic [2:0] accepted;

  assign dec_accept = dec_disp_valid && dec_disp_ready;
  assign enc_accept = enc_disp_valid && enc_disp_ready;
  assign dec_flow = {dec_disp_handle[0], dec_disp_wq[0]};
  assign enc_flow = {enc_disp_handle[0], enc_disp_wq[0]};

  always @(*) begin
    dec_desc = dec_disp_desc;
    dec_desc[TB_CTX_LSB+1+:3] = 3'd0;
    dec_desc[HARQ_LSB+8+:56] = 56'd0;
    dec_desc[TAG_LSB+:11] = {accepted, 2'b00, dec_flow, flow_accepted[dec_flow]};
    enc_desc = enc_disp_desc;
    enc_desc[HARQ_LSB+8+:56] = 56'd0;
    enc_desc[TAG_LSB+:11] = {accepted, 2'b01, enc_flow, flow_accepted[enc_flow]};
  end

  // Count accepted jobs, records and retirements per flow
  logic command;
  logic record;
  logic [1:0] record_flow;
  logic [3:0] record_number;
  logic [4:0] records;
  logic [4:0] retired;
  logic command_open;
  logic [63:0] command_addr;
  logic [19:0] command_pasid;

  assign command = rec_cmd_valid && rec_cmd_ready;
  assign record = rec_wr_valid && rec_wr_ready;
  assign record_flow = rec_wr_data[REC_TAG_LSB+4+:2];
  assign record_number = rec_wr_data[REC_TAG_LSB+:4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_accepted <= '0;
      flow_recorded <= '0;
      accepted <= '0;
      records <= '0;
      retired <= '0;
      command_open <= 1'b0;
    end else begin
      if (dec_accept) flow_accepted[dec_flow] <= flow_accepted[dec_flow] + 4'd1;
      if (enc_accept) flow_accepted[enc_flow] <= flow_accepted[enc_flow] + 4'd1;
      if (dec_accept || enc_accept) accepted <= accepted + 3'd1;
      if (record) begin
        flow_recorded[record_flow] <= flow_recorded[record_flow] + 4'd1;
        records <= records + 5'd1;
      end
      retired <= retired + 5'(ret_valid);
      if (command) command_open <= 1'b1;
      else if (record) command_open <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (command) begin
      command_addr  <= rec_cmd_addr;
      command_pasid <= rec_cmd_pasid;
    end
  end

  // Follow one chosen job of either engine to its record and its retirement
  logic watching;
  logic [2:0] watch_flow;
  logic [3:0] watch_number;
  logic [7:0] watch_handle;
  logic [19:0] watch_pasid;
  logic [63:0] watch_addr;
  logic watch_recorded;
  logic watch_record;
  logic [2:0] watch_total;

  assign watch_record = watching && !watch_recorded && record &&
                        (rec_wr_data[REC_TAG_LSB+4+:3] == watch_flow) &&
                        (record_number == watch_number);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching <= 1'b0;
      watch_recorded <= 1'b0;
    end else if (!watching) begin
      watch_recorded <= 1'b0;
      if ((dec_accept || enc_accept) && pick) begin
        watching <= 1'b1;
        watch_flow <= enc_accept ? {1'b1, enc_flow} : {1'b0, dec_flow};
        watch_number <= enc_accept ? flow_accepted[enc_flow] : flow_accepted[dec_flow];
        watch_handle <= enc_accept ? enc_disp_handle : dec_disp_handle;
        watch_pasid <= enc_accept ? enc_disp_pasid : dec_disp_pasid;
        watch_addr <= enc_accept ? enc_disp_desc[448+:64] : dec_disp_desc[448+:64];
        watch_total <= accepted;
      end
    end else begin
      if (watch_record) watch_recorded <= 1'b1;
      if (watch_recorded && ret_valid) watching <= 1'b0;
    end
  end

  // Mark the engines that hold the chosen job, found by its tag at their start
  logic [ENGINES-1:0] watch_held;
  logic [ENGINES-1:0][3:0] watch_entry;
  logic [ENGINES-1:0] watch_start;
  logic [ENGINES-1:0][6:0] engine_start_tag;

  assign engine_start_tag[0] = rdm_start_desc[TAG_LSB+:7];
  assign engine_start_tag[1] = rdm_start_desc[512+TAG_LSB+:7];
  assign engine_start_tag[2] = dec_start_desc[TAG_LSB+:7];
  assign engine_start_tag[3] = dec_start_desc[512+TAG_LSB+:7];
  assign engine_start_tag[ENC] = enc_start_desc[TAG_LSB+:7];

  always @(*) begin
    for (int e = 0; e < ENGINES; e++) begin
      watch_start[e] = watching && engine_take[e] &&
                       (engine_start_tag[e] == {watch_flow, watch_number});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_held <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (!watching) watch_held[e] <= 1'b0;
        else if (watch_start[e]) watch_held[e] <= 1'b1;
        else if (engine_done[e] && (held_job[e][0] == watch_entry[e])) watch_held[e] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (watch_start[e]) watch_entry[e] <= engine_start_job[e];
    end
  end

  // Follow every decode job by its number: its context, its pipeline and
  // where it is, so that a last CB's decode start can be checked against
  // the earlier CBs of its context
  logic [SLOTS-1:0] slot_tb;
  logic [SLOTS-1:0] slot_ctx;
  logic [SLOTS-1:0][7:0] slot_handle;
  logic [SLOTS-1:0][2:0] slot_wq;
  logic [SLOTS-1:0] slot_filling;
  logic [SLOTS-1:0] slot_filled;
  logic [SLOTS-1:0] slot_decoding;
  logic [SLOTS-1:0] slot_pipe;
  logic [SLOTS-1:0] slot_hit;
  logic [SLOTS-1:0] slot_stopped;
  logic [SLOTS-1:0] slot_held;
  logic [1:0][2:0] rdm_take_number;
  logic [1:0][2:0] dec_take_number;
  logic [1:0][2:0] rdm_done_number;
  logic [1:0][2:0] dec_done_number;
  logic [1:0] rdm_take;
  logic [1:0] dec_take;
  logic [1:0] dec_take_last;
  logic [1:0] dec_take_ctx;
  logic abort_mode;
  logic [ENTRY_NUM-1:0][2:0] entry_number;
  logic [SLOTS-1:0] slot_harq;
  logic [SLOTS-1:0][19:0] slot_pasid;
  logic [SLOTS-1:0][8:0] slot_first;
  logic [SLOTS-1:0][15:0] slot_last;
  logic [SLOTS-1:0] slot_ended;
  logic [SLOTS-1:0] slot_image_done;
  logic [SLOTS-1:0][3:0] slot_fill_seq;
  logic [3:0] fill_count;
  logic [1:0][4:0] dec_last_fill;
  logic [ENTRY_NUM-1:0][2:0] alloc_number;
  logic [ENTRY_NUM-1:0] pool_dec;
  logic [ENTRY_NUM-1:0] pool_enc;
  logic [ENTRY_NUM-1:0] past_free;
  logic [2:0] pool_dec_count;
  logic [2:0] pool_enc_count;
  logic [2:0] past_pool_dec_count;
  logic [2:0] past_pool_enc_count;
  logic [3:0] past_pool_dec;
  logic [3:0] past_pool_enc;
  logic [3:0] seen_pool_dec;
  logic [3:0] seen_pool_enc;
  logic [7:0] seen_pr_enable;
  logic dec_pool_moved;
  logic enc_pool_moved;
  logic [7:0] dec_pr_moved;
  logic [7:0] enc_pr_moved;
  logic [7:0] pr_enable_moved;
  logic dec_excused;
  logic enc_excused;
  logic past_dec_excused;
  logic past_enc_excused;
  logic dec_kept;
  logic enc_kept;
  logic [2:0] past_dec_wq;
  logic [2:0] past_enc_wq;
  logic past_dec_pr_held;
  logic past_enc_pr_held;

  assign rdm_take = rdm_start_valid & rdm_start_ready;
  assign dec_take = dec_start_valid & dec_start_ready;

  always @(*) begin
    for (int p = 0; p < DEC_NUM; p++) begin
      rdm_take_number[p] = rdm_start_desc[p*512+TAG_LSB+8+:3];
      dec_take_number[p] = dec_start_desc[p*512+TAG_LSB+8+:3];
      rdm_done_number[p] = entry_number[rdm_done_job[p*4+:2]];
      dec_done_number[p] = entry_number[dec_done_job[p*4+:2]];
      dec_take_last[p] = dec_start_desc[p*512+22] && dec_start_desc[p*512+19] &&
                         !dec_start_desc[p*512+18];
      dec_take_ctx[p] = dec_start_desc[p*512+TB_CTX_LSB];
    end
    for (int n = 0; n < SLOTS; n++) begin
      slot_hit[n] = blk_valid && abort_mode &&
                    (blk_is_wq ? (slot_wq[n] == blk_index[2:0]) : (slot_handle[n] == blk_index));
      slot_held[n] = slot_filling[n] || (slot_filled[n] && !slot_hit[n]) || slot_decoding[n];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_filling <= '0;
      slot_filled <= '0;
      slot_decoding <= '0;
      slot_stopped <= '0;
      abort_mode <= 1'b0;
      slot_ended <= '0;
      slot_image_done <= '0;
      fill_count <= '0;
      dec_last_fill <= '0;
      pool_dec <= '0;
      pool_enc <= '0;
      past_free <= '1;
      past_pool_dec_count <= '0;
      past_pool_enc_count <= '0;
      past_pool_dec <= '0;
      past_pool_enc <= '0;
    end else begin
      past_pool_dec <= cfg_pr_pool_dec;
      past_pool_enc <= cfg_pr_pool_enc;
      past_free <= u_job.entry_free;
      past_pool_dec_count <= pool_dec_count;
      past_pool_enc_count <= pool_enc_count;

      // Jobs end at a failed check, a failed or aborted fill, a decode end
      // or their record; their image is free from their fill's end on
      if (dec_accept || enc_accept) begin
        slot_ended[accepted] <= 1'b0;
        slot_image_done[accepted] <= 1'b0;
      end
      if (u_job.check_valid && (u_job.check_status != 8'd0)) begin
        slot_ended[alloc_number[u_job.check_entry]] <= 1'b1;
        slot_image_done[alloc_number[u_job.check_entry]] <= 1'b1;
      end
      if (record) begin
        slot_ended[rec_wr_data[REC_TAG_LSB+8+:3]] <= 1'b1;
        slot_image_done[rec_wr_data[REC_TAG_LSB+8+:3]] <= 1'b1;
      end
      for (int n = 0; n < SLOTS; n++) begin
        if (slot_hit[n] && !slot_filling[n] && !slot_decoding[n]) begin
          slot_ended[n] <= 1'b1;
          slot_image_done[n] <= 1'b1;
        end
      end
      for (int p = 0; p < DEC_NUM; p++) begin
        if (rdm_done_valid[p]) begin
          slot_image_done[rdm_done_number[p]] <= 1'b1;
          if ((rdm_done_status[p*2+:2] != 2'd0) || slot_hit[rdm_done_number[p]] ||
              slot_stopped[rdm_done_number[p]])
            slot_ended[rdm_done_number[p]] <= 1'b1;
        end
        if (dec_done_valid[p]) slot_ended[dec_done_number[p]] <= 1'b1;
        if (rdm_take[p]) begin
          slot_fill_seq[rdm_take_number[p]] <= fill_count;
          fill_count <= fill_count + 4'd1;
        end
        if (dec_take[p]) dec_last_fill[p] <= {1'b1, slot_fill_seq[dec_take_number[p]]};
      end

      // Page request pool members from the cycle after the handshake
      pool_dec <= pool_dec & ~(u_job.entry_free & ~past_free);
      pool_enc <= pool_enc & ~(u_job.entry_free & ~past_free);
      if (dec_accept && cfg_wq_pr_enable[dec_disp_wq]) pool_dec[u_job.alloc_entry] <= 1'b1;
      if (enc_accept && cfg_wq_pr_enable[enc_disp_wq]) pool_enc[u_job.alloc_entry] <= 1'b1;

      if (cmd_valid && (cmd_op != 2'd0)) abort_mode <= (cmd_op == 2'd1);
      // An abort hit stays with the job, as it does in the unit
      slot_stopped <= slot_stopped | slot_hit;
      if (dec_accept || enc_accept) slot_stopped[accepted] <= 1'b0;
      for (int n = 0; n < SLOTS; n++) begin
        if (slot_filled[n] && slot_hit[n]) slot_filled[n] <= 1'b0;
      end
      for (int p = 0; p < DEC_NUM; p++) begin
        if (rdm_done_valid[p]) begin
          slot_filling[rdm_done_number[p]] <= 1'b0;
          slot_filled[rdm_done_number[p]] <= (rdm_done_status[p*2+:2] == 2'd0) &&
              !slot_hit[rdm_done_number[p]] && !slot_stopped[rdm_done_number[p]];
        end
        if (dec_done_valid[p]) slot_decoding[dec_done_number[p]] <= 1'b0;
        if (rdm_take[p]) begin
          slot_filling[rdm_take_number[p]] <= 1'b1;
          slot_pipe[rdm_take_number[p]] <= p[0];
        end
        if (dec_take[p]) begin
          slot_filled[dec_take_number[p]] <= 1'b0;
          slot_decoding[dec_take_number[p]] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (dec_accept) begin
      slot_tb[accepted] <= dec_disp_desc[22];
      slot_ctx[accepted] <= dec_disp_desc[TB_CTX_LSB];
      slot_handle[accepted] <= dec_disp_handle;
      slot_wq[accepted] <= dec_disp_wq;
    end
    if (enc_accept) slot_tb[accepted] <= 1'b0;
    if (dec_accept) begin
      slot_harq[accepted] <= dec_disp_desc[10] || dec_disp_desc[11];
      slot_pasid[accepted] <= dec_disp_pasid;
      slot_first[accepted] <= {1'b0, dec_desc[HARQ_LSB+:8]};
      slot_last[accepted] <= {8'd0, dec_desc[HARQ_LSB+:8]} + 16'(3 * dec_desc[K_LSB+:13]) + 16'd11;
    end
    if (enc_accept) slot_harq[accepted] <= 1'b0;
    if (dec_accept || enc_accept) alloc_number[u_job.alloc_entry] <= accepted;
    for (int p = 0; p < DEC_NUM; p++) begin
      if (rdm_take[p]) entry_number[rdm_start_job[p*4+:2]] <= rdm_take_number[p];
    end
  end

  // An earlier CB of the same context still held by a pipeline
  function automatic logic earlier_held(logic [2:0] number, logic ctx);
    earlier_held = 1'b0;
    for (int n = 0; n < SLOTS; n++) begin
      if ((3'(n) < number) && slot_tb[n] && (slot_ctx[n] == ctx) && slot_held[n]) earlier_held = 1'b1;
    end
  endfunction

  // An earlier CB of the same context that has not ended
  function automatic logic earlier_open(logic [2:0] number, logic ctx);
    earlier_open = 1'b0;
    for (int n = 0; n < SLOTS; n++) begin
      if ((3'(n) < number) && slot_tb[n] && (slot_ctx[n] == ctx) && !slot_ended[n])
        earlier_open = 1'b1;
    end
  endfunction

  // An earlier job of the same PASID on an overlapping HARQ image that has
  // not finished with it
  function automatic logic earlier_image(logic [2:0] number);
    earlier_image = 1'b0;
    for (int n = 0; n < SLOTS; n++) begin
      if ((3'(n) < number) && slot_harq[number] && slot_harq[n] && !slot_image_done[n] &&
          (slot_pasid[n] == slot_pasid[number]) && ({7'd0, slot_first[n]} <= slot_last[number]) &&
          ({7'd0, slot_first[number]} <= slot_last[n]))
        earlier_image = 1'b1;
    end
  endfunction

  // Decode starts per pipeline: in fill order, and a last CB after every
  // earlier CB of its context
  logic [1:0] fill_order_ok;
  logic [1:0] ctx_read_ok;
  logic [1:0] start_clear_ok;
  logic [1:0] image_clear_ok;

  always @(*) begin
    for (int p = 0; p < DEC_NUM; p++) begin
      fill_order_ok[p] = !dec_take[p] || ((slot_pipe[dec_take_number[p]] == p[0]) &&
                                          (!dec_last_fill[p][4] ||
                                           (slot_fill_seq[dec_take_number[p]] > dec_last_fill[p][3:0])));
      start_clear_ok[p] = !rdm_take[p] || (!(rdm_start_desc[p*512+22] && rdm_start_desc[p*512+19] &&
                                             !rdm_start_desc[p*512+18]) ||
                                           !earlier_open(rdm_take_number[p],
                                                         rdm_start_desc[p*512+TB_CTX_LSB]));
      image_clear_ok[p] = !rdm_take[p] || !earlier_image(rdm_take_number[p]);
      ctx_read_ok[p] = !(dec_take[p] && dec_take_last[p]) ||
                       !earlier_held(dec_take_number[p], dec_take_ctx[p]);
    end
  end

  // Work ahead of each pipeline: the decoder cost of the microarchitecture
  // (section Cost functions) of the jobs in its buffers, falling by one in
  // each cycle of their decodes. A buffer is free again when the unit frees it.
  function automatic logic [15:0] spec_cost(logic [511:0] desc);
    logic [12:0] k;
    logic [15:0] half_iters;
    logic [15:0] window;
    logic [15:0] sub_half;
    logic [15:0] border;
    logic [15:0] latency;
    k = desc[K_LSB+:13];
    half_iters = 16'(desc[56+:5]);
    window = 16'(desc[120+:7]);
    if (k % 32 == 0) sub_half = 16'(k) / 32;
    else if (k % 16 == 0) sub_half = 16'(k) / 16;
    else sub_half = 16'(k) / 8;
    border = (window / 4 < sub_half) ? window / 4 : sub_half;
    latency = window / 2 + 16'd20;
    if (desc[8]) spec_cost = half_iters * (sub_half + border) + latency + 16'd24;
    else spec_cost = border + half_iters * (sub_half + latency) + 16'd24;
  endfunction

  logic [1:0][1:0][15:0] spec_work;
  logic [1:0][1:0] spec_decoding;
  logic [1:0][17:0] spec_ahead;
  logic [1:0] spec_eligible;
  logic [1:0] spec_open;
  logic [1:0] spec_near;
  logic [1:0][8:0] spec_busy;
  logic [1:0] spec_fresh;
  logic choice_ok;
  logic fill_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_work <= '0;
      spec_decoding <= '0;
    end else begin
      for (int p = 0; p < DEC_NUM; p++) begin
        for (int b = 0; b < 2; b++) begin
          if (u_job.u_start.buf_clear[2*p+b]) begin
            spec_work[p][b] <= '0;
            spec_decoding[p][b] <= 1'b0;
          end else begin
            if (dec_take[p] && (dec_start_buf[p] == b[0])) spec_decoding[p][b] <= 1'b1;
            if (rdm_take[p] && (rdm_start_buf[p] == b[0]) && u_job.u_start.buf_busy[2*p+b])
              spec_work[p][b] <= spec_cost(rdm_start_desc[p*512+:512]);
            else if (spec_decoding[p][b] && (spec_work[p][b] != '0))
              spec_work[p][b] <= spec_work[p][b] - 16'd1;
          end
        end
      end
    end
  end

  // Issue a fill to an open pipeline with the least work ahead among the
  // open ones, and never more than 1,024 cycles above an eligible one. Both
  // bounds allow the two countdown steps of the cycle that the choice is
  // registered in.
  always @(*) begin
    for (int p = 0; p < DEC_NUM; p++) begin
      spec_ahead[p] = 18'(spec_work[p][0]) + 18'(spec_work[p][1]);
      spec_eligible[p] = !rdm_pr_wait[p] && !dec_pr_wait[p] && !u_job.u_start.pipe_bof[p];
      spec_open[p] = spec_eligible[p] && rdm_start_ready[p] &&
                     !(u_job.u_start.buf_busy[2*p] && u_job.u_start.buf_busy[2*p+1]);
    end
    choice_ok = 1'b1;
    for (int p = 0; p < DEC_NUM; p++) begin
      if (u_job.u_start.rdm_pipe_sel[p] && spec_open[1-p] &&
          (spec_ahead[p] > spec_ahead[1-p] + 18'd2))
        choice_ok = 1'b0;
      if (u_job.u_start.rdm_pipe_sel[p] && spec_eligible[1-p] &&
          (spec_ahead[p] > spec_ahead[1-p] + 18'd1026))
        choice_ok = 1'b0;
    end
  end

  // Count each rate dematcher's busy stretch, up to 258
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_busy <= '0;
    end else begin
      for (int p = 0; p < DEC_NUM; p++) begin
        if (rdm_start_ready[p]) spec_busy[p] <= '0;
        else if (spec_busy[p] != 9'd258) spec_busy[p] <= spec_busy[p] + 9'd1;
      end
    end
  end

  // A rate dematcher is fresh in the first 256 cycles of its busy stretch.
  // The check counts it fresh for two cycles more as slack.
  always @(*) begin
    for (int p = 0; p < DEC_NUM; p++) spec_fresh[p] = !rdm_start_ready[p] && (spec_busy[p] < 9'd258);
  end

  // Find an open pipeline within 1,024 cycles of the least eligible work
  // ahead, less the slack, where every lighter eligible pipeline that cannot
  // take the job has a rate dematcher that is not fresh, while a fill could
  // issue. It must not be held.
  always @(*) begin
    for (int p = 0; p < DEC_NUM; p++) begin
      spec_near[p] = spec_open[p] &&
                     (!spec_eligible[1-p] ||
                      ((spec_ahead[p] + 18'd2 <= spec_ahead[1-p] + 18'd1024) &&
                       ((spec_ahead[p] + 18'd2 <= spec_ahead[1-p]) || spec_open[1-p] || !spec_fresh[1-p])));
    end
    fill_due = u_job.u_start.rdm_go && !u_job.u_start.rdm_loading && (rdm_start_valid == 2'b00) &&
               !u_job.u_start.work_stale && (spec_near != 2'b00);
  end

  // Check counts and order
  always @(*) begin
    if (started && rst_n) begin
      a_record_per_job :
      assert (!record || (flow_recorded[record_flow] != flow_accepted[record_flow]));
      a_record_order : assert (!record || (record_number == flow_recorded[record_flow]));
      a_record_first : assert (!record || command_open);
      a_record_fields :
      assert (!watch_record || ((command_addr == watch_addr) && (command_pasid == watch_pasid) &&
                                (rec_wr_data[REC_PASID_LSB+:20] == watch_pasid)));
      a_record_done : assert (!watch_record || (watch_held == '0));
      a_retire_after_record : assert (!ret_valid || (retired < records));
      a_retire_order : assert (!(watching && watch_recorded && ret_valid) || (ret_handle == watch_handle));
      a_rdm_one_start : assert (!(rdm_take[0] && rdm_take[1]));
      a_dec_fill_order : assert (&fill_order_ok);
      a_ctx_read_order : assert (&ctx_read_ok);
      a_start_ctx_clear : assert (&start_clear_ok);
      a_start_image_clear : assert (&image_clear_ok);
      a_no_assign_in_page_wait :
      assert (!u_job.u_start.rdm_issue ||
              !(|(u_job.u_start.rdm_pipe_sel & (rdm_pr_wait | dec_pr_wait))));
      a_no_encode_in_page_wait : assert (!(u_job.u_start.enc_issue && enc_pr_wait));
      a_pipe_choice : assert (!u_job.u_start.rdm_issue || choice_ok);
      a_pipe_no_hold : assert (!fill_due || u_job.u_start.rdm_issue);
      a_pool_dec_bound :
      assert ((pool_dec_count <= past_pool_dec_count) ||
              ({1'b0, past_pool_dec_count} < past_pool_dec) || past_dec_excused);
      a_pool_enc_bound :
      assert ((pool_enc_count <= past_pool_enc_count) ||
              ({1'b0, past_pool_enc_count} < past_pool_enc) || past_enc_excused);
    end
  end

  // Count the pool members
  always @(*) begin
    pool_dec_count = 3'($countones(pool_dec & ~(u_job.entry_free & ~past_free)));
    pool_enc_count = 3'($countones(pool_enc & ~(u_job.entry_free & ~past_free)));
  end

  // Track changes of the pools and of pr_enable since each port's last take.
  // The scheduler chooses a descriptor for a port only while the port is
  // empty, so a descriptor that a change excuses was chosen before it.
  always @(posedge clk) begin
    seen_pool_dec <= cfg_pr_pool_dec;
    seen_pool_enc <= cfg_pr_pool_enc;
    seen_pr_enable <= cfg_wq_pr_enable;
    past_dec_wq <= dec_disp_wq;
    past_enc_wq <= enc_disp_wq;
  end

  always @(*) begin
    pr_enable_moved = started ? (cfg_wq_pr_enable ^ seen_pr_enable) : 8'd0;
    dec_excused = dec_pool_moved || (started && (cfg_pr_pool_dec != seen_pool_dec)) ||
                  dec_pr_moved[dec_disp_wq] || pr_enable_moved[dec_disp_wq];
    enc_excused = enc_pool_moved || (started && (cfg_pr_pool_enc != seen_pool_enc)) ||
                  enc_pr_moved[enc_disp_wq] || pr_enable_moved[enc_disp_wq];
    dec_kept = past_dec_pr_held && (dec_disp_wq == past_dec_wq);
    enc_kept = past_enc_pr_held && (enc_disp_wq == past_enc_wq);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_pool_moved <= 1'b0;
      enc_pool_moved <= 1'b0;
      dec_pr_moved <= '0;
      enc_pr_moved <= '0;
      past_dec_excused <= 1'b0;
      past_enc_excused <= 1'b0;
      past_dec_pr_held <= 1'b0;
      past_enc_pr_held <= 1'b0;
    end else begin
      dec_pool_moved <= !dec_accept && (dec_pool_moved || (cfg_pr_pool_dec != seen_pool_dec));
      enc_pool_moved <= !enc_accept && (enc_pool_moved || (cfg_pr_pool_enc != seen_pool_enc));
      dec_pr_moved <= dec_accept ? 8'd0 : (dec_pr_moved | pr_enable_moved);
      enc_pr_moved <= enc_accept ? 8'd0 : (enc_pr_moved | pr_enable_moved);
      past_dec_excused <= dec_excused;
      past_enc_excused <= enc_excused;
      past_dec_pr_held <= dec_disp_valid && !dec_disp_ready && cfg_wq_pr_enable[dec_disp_wq];
      past_enc_pr_held <= enc_disp_valid && !enc_disp_ready && cfg_wq_pr_enable[enc_disp_wq];
    end
  end

  // Scheduler: a descriptor of a page request work queue reaches a port only
  // while the engine's pool is not full, unless a change excuses it. One that
  // waits at the port stays allowed, as the count only falls until it is taken.
  always @(*) begin
    if (started && rst_n) begin
      assume (!(dec_disp_valid && cfg_wq_pr_enable[dec_disp_wq]) || !dec_pr_full || dec_excused ||
              dec_kept);
      assume (!(enc_disp_valid && cfg_wq_pr_enable[enc_disp_wq]) || !enc_pr_full || enc_excused ||
              enc_kept);
    end
  end

  // Pools of 1 to 3 entries, so that a small table fills them
  always @(*) begin
    assume ((cfg_pr_pool_dec >= 4'd1) && (cfg_pr_pool_dec <= 4'd3));
    assume ((cfg_pr_pool_enc >= 4'd1) && (cfg_pr_pool_enc <= 4'd3));
  end

  // Numbers stay within the slots over the bound
  always @(*) begin
    if (started && rst_n) assume (!(dec_accept || enc_accept) || (accepted != 3'd7));
  end

  // Reach the record of a job while an older job of another flow still
  // waits for its record, a last CB's decode start after an earlier CB
  // of its context decoded on the other pipeline, a take that a change
  // lets pass a full pool, and a fill to the pipeline with more work ahead
  always @(*) begin
    if (started && rst_n) begin
      c_flow_passes : cover (watch_record && (watch_total != 3'd0) && (records == 5'd0));
      c_pool_excused :
      cover (past_dec_excused && (pool_dec_count > past_pool_dec_count) &&
             ({1'b0, past_pool_dec_count} >= past_pool_dec));
      c_pipe_lighter : cover (u_job.u_start.rdm_issue && u_job.u_start.rdm_pipe_sel[1] &&
                              (spec_ahead[0] != 18'd0) && spec_eligible[0]);
      c_ctx_other_pipe :
      cover ((dec_take[1] && dec_take_last[1]) && (slot_pipe[0] == 1'b0) && slot_tb[0] &&
             (slot_ctx[0] == dec_take_ctx[1]) && !slot_decoding[0] && !slot_filled[0]);
    end
  end

endmodule
