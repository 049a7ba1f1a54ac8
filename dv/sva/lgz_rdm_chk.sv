// Rate dematcher checkers

module lgz_rdm_chk (
    input logic clk,
    input logic rst_n,
    input logic [2:0] state,
    input logic job_buf,
    input logic rdm_start_valid,
    input logic rdm_start_ready,
    input logic [2:0] rdm_start_job,
    input logic rdm_done_valid,
    input logic [2:0] rdm_done_job,
    input logic [2:0] job_id,
    input logic inw_valid,
    input logic inw_buf,
    input logic tail_valid,
    input logic tail_buf,
    input logic rin_cmd_valid,
    input logic rin_cmd_ready,
    input logic [118:0] rin_cmd_bits,
    input logic rin_cancel,
    input logic rin_ok,
    input logic hrd_cmd_valid,
    input logic hrd_cmd_ready,
    input logic [118:0] hrd_cmd_bits,
    input logic hrd_cancel,
    input logic hwr_cmd_valid,
    input logic hwr_cmd_ready,
    input logic [118:0] hwr_cmd_bits,
    input logic hwr_cancel,
    input logic hwr_done_valid,
    input logic hwr_open,
    input logic write_tail,
    input logic hwr_wr_valid,
    input logic hwr_wr_ready,
    input logic [511:0] hwr_wr_data
);
  localparam logic [2:0] ST_IDLE = 3'd1;
  int failures = 0;

  // Commands hold until taken
  a_rin_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    rin_cmd_valid && !rin_cmd_ready |=> rin_cmd_valid && $stable(
      rin_cmd_bits
  ))
  else begin
    failures++;
    $error("input stream command dropped or changed before it was taken");
  end
  a_hrd_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    hrd_cmd_valid && !hrd_cmd_ready |=> hrd_cmd_valid && $stable(
      hrd_cmd_bits
  ))
  else begin
    failures++;
    $error("HARQ read command dropped or changed before it was taken");
  end
  a_hwr_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    hwr_cmd_valid && !hwr_cmd_ready |=> hwr_cmd_valid && $stable(
      hwr_cmd_bits
  ))
  else begin
    failures++;
    $error("HARQ write command dropped or changed before it was taken");
  end

  // Write beats hold until taken, unless the stream is cancelled
  a_hwr_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    hwr_wr_valid && !hwr_wr_ready && !hwr_cancel |=>
      hwr_cancel || (hwr_wr_valid && $stable(
      hwr_wr_data
  )))
  else begin
    failures++;
    $error("HARQ write beat dropped or changed before it was taken");
  end

  // Open the HARQ write stream only after the input stream ended well
  a_harq_after_input :
  assert property (@(posedge clk) disable iff (!rst_n) hwr_cmd_valid |-> rin_ok)
  else begin
    failures++;
    $error("HARQ write stream opened before the input stream ended");
  end

  // Track the buffer lent by the job unit, which the done of an earlier job
  // does not return
  logic owned;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owned <= 1'b0;
    else if (rdm_start_valid && rdm_start_ready) owned <= 1'b1;
    else if (rdm_done_valid && rdm_done_job == job_id) owned <= 1'b0;
  end

  // Track the job whose HARQ write stream is open
  logic write_open;
  logic [2:0] write_job;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open <= 1'b0;
      write_job  <= 3'd0;
    end else if (hwr_cmd_valid && hwr_cmd_ready) begin
      write_open <= 1'b1;
      write_job  <= job_id;
    end else if (hwr_done_valid) begin
      write_open <= 1'b0;
    end
  end

  // Read a HARQ image only after the earlier job's writes have their responses
  a_harq_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    hrd_cmd_valid && hrd_cmd_ready |-> !(write_open && write_job != job_id))
  else begin
    failures++;
    $error("HARQ read opened while job %0d still waits for HARQ write responses", write_job);
  end

  // Report the jobs in the order they started
  logic [2:0] order[4];
  logic [2:0] order_head;
  logic [2:0] order_tail;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head <= 3'd0;
      order_tail <= 3'd0;
    end else begin
      if (rdm_start_valid && rdm_start_ready) begin
        order[order_tail[1:0]] <= rdm_start_job;
        order_tail <= order_tail + 3'd1;
      end
      if (rdm_done_valid) order_head <= order_head + 3'd1;
    end
  end

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdm_done_valid |-> (order_head != order_tail) && (order[order_head[1:0]] == rdm_done_job))
  else begin
    failures++;
    $error("done for job %0d out of start order", rdm_done_job);
  end

  a_two_jobs_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) (order_tail - order_head) <= 3'd2)
  else begin
    failures++;
    $error("more than two jobs between start and done");
  end

  // A job left to the write tail still has its HARQ write stream open
  a_tail_stream_open :
  assert property (@(posedge clk) disable iff (!rst_n) write_tail |-> hwr_open)
  else begin
    failures++;
    $error("write tail without an open HARQ write stream");
  end

  cover_start_before_done :
  cover property (@(posedge clk) rdm_start_valid && rdm_start_ready && owned);

  // Write only the buffer of the running job
  a_inw_owner :
  assert property (@(posedge clk) disable iff (!rst_n) inw_valid |-> owned && (inw_buf == job_buf))
  else begin
    failures++;
    $error("input buffer written outside the job's own buffer");
  end
  a_tail_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    tail_valid |-> owned && (tail_buf == job_buf))
  else begin
    failures++;
    $error("tail values written outside the job's own buffer");
  end

  // One job at a time
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rdm_done_valid |=> !rdm_done_valid)
  else begin
    failures++;
    $error("done held for more than one cycle");
  end
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rdm_start_ready |-> (state == ST_IDLE))
  else begin
    failures++;
    $error("start taken outside the idle state");
  end
endmodule

module lgz_rdm_dibuf_chk (
    input logic clk,
    input logic rst_n,
    input logic p1_valid,
    input logic [31:0] p1_mask,
    input logic [98:0] hit_next,
    input logic f1_valid,
    input logic [5:0] f1_len,
    input logic [32:0] f_hit_next,
    input logic sweep,
    input logic fold_mode,
    input logic [98:0] p3_hit
);
  int failures = 0;

  // Every slot lands in a bank of its own
  a_place_banks :
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid |-> ($countones(
      hit_next
  ) == $countones(
      p1_mask
  )))
  else begin
    failures++;
    $error("a placed group does not hit one distinct bank per LLR");
  end

  // Every fold position reads a bank of its own
  a_fold_banks :
  assert property (@(posedge clk) disable iff (!rst_n) f1_valid |-> ($countones(
      f_hit_next
  ) == f1_len))
  else begin
    failures++;
    $error("a fold segment does not hit one distinct bank per position");
  end

  // Front-end writes stay out of the sweep and the fold
  a_front_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (sweep || fold_mode) |-> (p3_hit == '0))
  else begin
    failures++;
    $error("front-end write during the sweep or the fold");
  end
endmodule

bind lgz_rdm lgz_rdm_chk u_rdm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .state          (state),
    .job_buf        (job_buf),
    .rdm_start_valid(rdm_start_valid),
    .rdm_start_ready(rdm_start_ready),
    .rdm_start_job  (rdm_start_job),
    .rdm_done_valid (rdm_done_valid),
    .rdm_done_job   (rdm_done_job),
    .job_id         (job_id),
    .inw_valid      (inw_valid),
    .inw_buf        (inw_buf),
    .tail_valid     (tail_valid),
    .tail_buf       (tail_buf),
    .rin_cmd_valid  (rin_cmd_valid),
    .rin_cmd_ready  (rin_cmd_ready),
    .rin_cmd_bits   ({rin_cmd_pasid, rin_cmd_priv, rin_cmd_addr, rin_cmd_len, 2'b00}),
    .rin_cancel     (rin_cancel),
    .rin_ok         (rin_ok),
    .hrd_cmd_valid  (hrd_cmd_valid),
    .hrd_cmd_ready  (hrd_cmd_ready),
    .hrd_cmd_bits   ({hrd_cmd_pasid, hrd_cmd_priv, hrd_cmd_addr, hrd_cmd_len, 2'b00}),
    .hrd_cancel     (hrd_cancel),
    .hwr_cmd_valid  (hwr_cmd_valid),
    .hwr_cmd_ready  (hwr_cmd_ready),
    .hwr_cmd_bits   ({hwr_cmd_pasid, hwr_cmd_priv, hwr_cmd_addr, hwr_cmd_len, 2'b00}),
    .hwr_cancel     (hwr_cancel),
    .hwr_done_valid (hwr_done_valid),
    .hwr_open       (hwr_open),
    .write_tail     (write_tail),
    .hwr_wr_valid   (hwr_wr_valid),
    .hwr_wr_ready   (hwr_wr_ready),
    .hwr_wr_data    (hwr_wr_data)
);

bind lgz_rdm_dibuf lgz_rdm_dibuf_chk u_dibuf_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .p1_valid  (p1_valid),
    .p1_mask   (p1_mask),
    .hit_next  (hit_next),
    .f1_valid  (f1_valid),
    .f1_len    (f1_len),
    .f_hit_next(f_hit_next),
    .sweep     (sweep),
    .fold_mode (fold_mode),
    .p3_hit    (p3_hit)
);
