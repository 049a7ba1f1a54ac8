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
    input logic cmd_valid,
    input logic [1:0] cmd_op,
    input logic cmd_is_wq,
    input logic [7:0] cmd_index,
    input logic [10:0] cfg_err_vector,
    input logic cfg_err_enable,
    input logic rdm_start_ready,
    input logic rdm_done_pick,
    input logic [1:0] rdm_done_status,
    input logic [7:0] rdm_done_stream,
    input logic [31:0] rdm_done_bytes,
    input logic [63:0] rdm_done_addr,
    input logic dec_start_ready,
    input logic dec_buf_free,
    input logic dec_buf_free_idx,
    input logic dec_done_pick,
    input logic [1:0] dec_done_status,
    input logic [3:0] dec_done_flags,
    input logic [4:0] dec_done_half_iters,
    input logic [31:0] dec_done_cycles,
    input logic [31:0] dec_done_bytes,
    input logic [63:0] dec_done_addr,
    input logic rec_cmd_ready,
    input logic rec_wr_ready,
    input logic rec_done_pick,
    input logic [1:0] rec_done_status,
    input logic [31:0] rec_done_bytes,
    input logic [63:0] rec_done_addr,
    input logic irq_ready,
    input logic pick
);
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
  logic rdm_start_valid;
  logic [2:0] rdm_start_job;
  logic rdm_start_buf;
  logic [511:0] rdm_start_desc;
  logic [19:0] rdm_start_pasid;
  logic rdm_start_priv;
  logic rdm_done_valid;
  logic [2:0] rdm_done_job;
  logic rdm_cancel;
  logic [2:0] rdm_cancel_job;
  logic dec_start_valid;
  logic [2:0] dec_start_job;
  logic dec_start_buf;
  logic [511:0] dec_start_desc;
  logic [19:0] dec_start_pasid;
  logic dec_start_priv;
  logic dec_done_valid;
  logic [2:0] dec_done_job;
  logic dec_cancel;
  logic [2:0] dec_cancel_job;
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

  lgz_job u_job (
      .clk               (clk),
      .rst_n             (rst_n),
      .dec_disp_valid    (dec_disp_valid),
      .dec_disp_ready    (dec_disp_ready),
      .dec_disp_desc     (dec_disp_desc),
      .dec_disp_handle   (dec_disp_handle),
      .dec_disp_pasid    (dec_disp_pasid),
      .dec_disp_priv     (dec_disp_priv),
      .dec_disp_wq       (dec_disp_wq),
      .enc_disp_valid    (1'b0),
      .enc_disp_ready    (enc_disp_ready),
      .enc_disp_desc     ('0),
      .enc_disp_handle   ('0),
      .enc_disp_pasid    ('0),
      .enc_disp_priv     (1'b0),
      .enc_disp_wq       ('0),
      .ret_valid         (ret_valid),
      .ret_handle        (ret_handle),
      .blk_valid         (blk_valid),
      .blk_is_wq         (blk_is_wq),
      .blk_index         (blk_index),
      .cmd_valid         (cmd_valid),
      .cmd_op            (cmd_op),
      .cmd_is_wq         (cmd_is_wq),
      .cmd_index         (cmd_index),
      .cmd_busy          (cmd_busy),
      .cmd_done          (cmd_done),
      .cfg_err_vector    (cfg_err_vector),
      .cfg_err_enable    (cfg_err_enable),
      .ev_record         (ev_record),
      .ev_status         (ev_status),
      .ev_half_iters     (ev_half_iters),
      .jlog_valid        (jlog_valid),
      .jlog_code         (jlog_code),
      .jlog_reason       (jlog_reason),
      .jlog_wq           (jlog_wq),
      .jlog_pasid        (jlog_pasid),
      .rdm_start_valid   (rdm_start_valid),
      .rdm_start_ready   (rdm_start_ready),
      .rdm_start_job     (rdm_start_job),
      .rdm_start_buf     (rdm_start_buf),
      .rdm_start_desc    (rdm_start_desc),
      .rdm_start_pasid   (rdm_start_pasid),
      .rdm_start_priv    (rdm_start_priv),
      .rdm_done_valid    (rdm_done_valid),
      .rdm_done_job      (rdm_done_job),
      .rdm_done_status   (rdm_done_status),
      .rdm_done_stream   (rdm_done_stream),
      .rdm_done_bytes    (rdm_done_bytes),
      .rdm_done_addr     (rdm_done_addr),
      .rdm_cancel        (rdm_cancel),
      .rdm_cancel_job    (rdm_cancel_job),
      .dec_start_valid   (dec_start_valid),
      .dec_start_ready   (dec_start_ready),
      .dec_start_job     (dec_start_job),
      .dec_start_buf     (dec_start_buf),
      .dec_start_desc    (dec_start_desc),
      .dec_start_pasid   (dec_start_pasid),
      .dec_start_priv    (dec_start_priv),
      .dec_buf_free      (dec_buf_free),
      .dec_buf_free_idx  (dec_buf_free_idx),
      .dec_done_valid    (dec_done_valid),
      .dec_done_job      (dec_done_job),
      .dec_done_status   (dec_done_status),
      .dec_done_flags    (dec_done_flags),
      .dec_done_half_iters(dec_done_half_iters),
      .dec_done_cycles   (dec_done_cycles),
      .dec_done_bytes    (dec_done_bytes),
      .dec_done_addr     (dec_done_addr),
      .dec_cancel        (dec_cancel),
      .dec_cancel_job    (dec_cancel_job),
      .rec_cmd_valid     (rec_cmd_valid),
      .rec_cmd_ready     (rec_cmd_ready),
      .rec_cmd_pasid     (rec_cmd_pasid),
      .rec_cmd_priv      (rec_cmd_priv),
      .rec_cmd_addr      (rec_cmd_addr),
      .rec_cmd_len       (rec_cmd_len),
      .rec_wr_valid      (rec_wr_valid),
      .rec_wr_ready      (rec_wr_ready),
      .rec_wr_data       (rec_wr_data),
      .rec_done_valid    (rec_done_valid),
      .rec_done_status   (rec_done_status),
      .rec_done_bytes    (rec_done_bytes),
      .rec_done_addr     (rec_done_addr),
      .rec_cancel        (rec_cancel),
      .irq_valid         (irq_valid),
      .irq_ready         (irq_ready),
      .irq_vector        (irq_vector),
      .irq_pasid         (irq_pasid)
  );

  logic started;

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Engines: each finishes its started jobs in start order, one done at a time
  logic [2:0] rdm_jobs[2];
  logic [1:0] rdm_count;
  logic [2:0] dec_jobs[2];
  logic [1:0] dec_count;
  logic rdm_take;
  logic dec_take;

  assign rdm_take = rdm_start_valid && rdm_start_ready;
  assign dec_take = dec_start_valid && dec_start_ready;
  assign rdm_done_valid = rdm_done_pick && (rdm_count != 2'd0);
  assign rdm_done_job = rdm_jobs[0];
  assign dec_done_valid = dec_done_pick && (dec_count != 2'd0);
  assign dec_done_job = dec_jobs[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdm_count <= '0;
      dec_count <= '0;
    end else begin
      if (rdm_done_valid) begin
        rdm_jobs[0] <= rdm_jobs[1];
        if (rdm_take) rdm_jobs[rdm_count - 2'd1] <= rdm_start_job;
        rdm_count <= rdm_count - 2'd1 + 2'(rdm_take);
      end else if (rdm_take) begin
        rdm_jobs[rdm_count[0]] <= rdm_start_job;
        rdm_count <= rdm_count + 2'd1;
      end
      if (dec_done_valid) begin
        dec_jobs[0] <= dec_jobs[1];
        if (dec_take) dec_jobs[dec_count - 2'd1] <= dec_start_job;
        dec_count <= dec_count - 2'd1 + 2'(dec_take);
      end else if (dec_take) begin
        dec_jobs[dec_count[0]] <= dec_start_job;
        dec_count <= dec_count + 2'd1;
      end
    end
  end

  always @(*) if (started && rst_n) assume ((rdm_count != 2'd2 || !rdm_take) && (dec_count != 2'd2 || !dec_take));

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

  // Count accepted jobs, record commands and retirements
  logic accept;
  logic record;
  logic [4:0] accepted;
  logic [4:0] records;
  logic [4:0] retired;

  assign accept = dec_disp_valid && dec_disp_ready;
  assign record = rec_cmd_valid && rec_cmd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= '0;
      records <= '0;
      retired <= '0;
    end else begin
      accepted <= accepted + 5'(accept);
      records <= records + 5'(record);
      retired <= retired + 5'(ret_valid);
    end
  end

  // Follow one chosen job to its record and its retirement
  logic watch_rec;
  logic watch_ret;
  logic [7:0] watch_handle;
  logic [19:0] watch_pasid;
  logic [63:0] watch_addr;
  logic [4:0] rec_ahead;
  logic [4:0] ret_ahead;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_rec <= 1'b0;
      watch_ret <= 1'b0;
    end else if (!watch_rec && !watch_ret) begin
      if (accept && pick) begin
        watch_rec <= 1'b1;
        watch_ret <= 1'b1;
        watch_handle <= dec_disp_handle;
        watch_pasid <= dec_disp_pasid;
        watch_addr <= dec_disp_desc[448+:64];
        rec_ahead <= accepted - records - 5'(record);
        ret_ahead <= accepted - retired - 5'(ret_valid);
      end
    end else begin
      if (watch_rec && record) begin
        if (rec_ahead == '0) watch_rec <= 1'b0;
        else rec_ahead <= rec_ahead - 1'b1;
      end
      if (watch_ret && ret_valid) begin
        if (ret_ahead == '0) watch_ret <= 1'b0;
        else ret_ahead <= ret_ahead - 1'b1;
      end
    end
  end

  // Check counts and order
  always @(*) begin
    if (started && rst_n) begin
      a_record_per_job : assert ((records <= accepted) && (accepted - records <= 5'd9));
      a_retire_after_record : assert (retired <= records);
      a_record_order :
      assert (!(watch_rec && record && (rec_ahead == '0)) ||
                ((rec_cmd_addr == watch_addr) && (rec_cmd_pasid == watch_pasid)));
      a_retire_order : assert (!(watch_ret && ret_valid && (ret_ahead == '0)) || (ret_handle == watch_handle));
      a_record_first : assert (!(watch_ret && ret_valid && (ret_ahead == '0)) || !watch_rec);
    end
  end

  // Reach the retirement of a job with another one behind it
  always @(*) begin
    if (started && rst_n) c_retire_watched : cover (watch_ret && ret_valid && (ret_ahead == '0) && (accepted - retired > 5'd1));
  end

endmodule
