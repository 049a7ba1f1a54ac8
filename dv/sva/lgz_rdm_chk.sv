// Rate dematcher checkers

module lgz_rdm_chk (
    input logic clk,
    input logic rst_n,
    input logic [2:0] state,
    input logic job_buf,
    input logic rdm_start_valid,
    input logic rdm_start_ready,
    input logic [3:0] rdm_start_job,
    input logic [19:0] rdm_start_pasid,
    input logic start_harq_in,
    input logic start_harq_out,
    input logic [12:0] start_k,
    input logic [63:0] start_harq_addr,
    input logic rdm_done_valid,
    input logic [3:0] rdm_done_job,
    input logic [3:0] job_id,
    input logic inw_valid,
    input logic inw_buf,
    input logic tail_valid,
    input logic tail_buf,
    input logic rin_cmd_valid,
    input logic rin_cmd_ready,
    input logic [118:0] rin_cmd_bits,
    input logic rin_cancel,
    input logic rin_done_valid,
    input logic [1:0] rin_done_status,
    input logic hrd_done_valid,
    input logic [1:0] hrd_done_status,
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
    input logic [3:0] tail_job,
    input logic hwr_wr_valid,
    input logic hwr_wr_ready,
    input logic [511:0] hwr_wr_data,
    input logic fold_start,
    input logic start_block,
    input logic job_block,
    input logic rin_cmd_block,
    input logic hrd_cmd_block,
    input logic hwr_cmd_block,
    input logic rin_pr_wait,
    input logic hrd_pr_wait,
    input logic hwr_pr_wait,
    input logic rdm_pr_wait,
    input logic [1:0] rdm_done_status,
    input logic [1:0] rdm_done_pr
);
  localparam logic [2:0] ST_SWEEP = 3'd0;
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
    lgz_check_pkg::fail();
    $error("input stream command dropped or changed before it was taken");
  end
  a_hrd_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    hrd_cmd_valid && !hrd_cmd_ready |=> hrd_cmd_valid && $stable(
      hrd_cmd_bits
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("HARQ read command dropped or changed before it was taken");
  end
  a_hwr_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    hwr_cmd_valid && !hwr_cmd_ready |=> hwr_cmd_valid && $stable(
      hwr_cmd_bits
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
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
    lgz_check_pkg::fail();
    $error("HARQ write beat dropped or changed before it was taken");
  end

  // Note which reads of the running job have ended with OK
  logic job_harq_in;
  logic input_ok;
  logic harq_read_ok;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_harq_in <= 1'b0;
      input_ok <= 1'b0;
      harq_read_ok <= 1'b0;
    end else if (rdm_start_valid && rdm_start_ready) begin
      job_harq_in <= start_harq_in;
      input_ok <= 1'b0;
      harq_read_ok <= 1'b0;
    end else begin
      if (rin_done_valid && (rin_done_status == 2'd0)) input_ok <= 1'b1;
      if (hrd_done_valid && (hrd_done_status == 2'd0)) harq_read_ok <= 1'b1;
    end
  end

  // Offer no HARQ write command or beat before both reads of the job ended with OK
  a_harq_write_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    hwr_cmd_valid || hwr_wr_valid |-> input_ok && (!job_harq_in || harq_read_ok))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("HARQ write %s offered before the input and HARQ read ended with OK",
           hwr_cmd_valid ? "command" : "beat");
  end

  // Track the buffer lent by the job unit, which the done of an earlier job
  // does not return
  logic owned;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owned <= 1'b0;
    else if (rdm_start_valid && rdm_start_ready) owned <= 1'b1;
    else if (rdm_done_valid && rdm_done_job == job_id) owned <= 1'b0;
  end

  // Overlap of two byte ranges, either of which may wrap past the top of the address space.
  // Each range is unrolled to 66 bits and also tried one address space higher.
  function automatic logic overlaps(logic [63:0] first_a, logic [63:0] last_a, logic [63:0] first_b,
                                    logic [63:0] last_b);
    logic [65:0] a_first = {2'b00, first_a};
    logic [65:0] a_last = {1'b0, last_a < first_a, last_a};
    logic [65:0] b_first = {2'b00, first_b};
    logic [65:0] b_last = {1'b0, last_b < first_b, last_b};
    logic [65:0] space = 66'h1_0000_0000_0000_0000;
    return ((a_first <= b_last) && (b_first <= a_last)) ||
        ((a_first + space <= b_last) && (b_first <= a_last + space)) ||
        ((a_first <= b_last + space) && (b_first + space <= a_last));
  endfunction

  // Track the HARQ write stream that is open, with its job and range
  logic write_open;
  logic [3:0] write_job;
  logic [19:0] write_pasid;
  logic [63:0] write_first;
  logic [63:0] write_last;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open  <= 1'b0;
      write_job   <= 4'd0;
      write_pasid <= 20'd0;
      write_first <= 64'd0;
      write_last  <= 64'd0;
    end else if (hwr_cmd_valid && hwr_cmd_ready) begin
      write_open  <= 1'b1;
      write_job   <= job_id;
      write_pasid <= hwr_cmd_bits[118:99];
      write_first <= hwr_cmd_bits[97:34];
      write_last  <= hwr_cmd_bits[97:34] + 64'(hwr_cmd_bits[33:2]) - 64'd1;
    end else if (hwr_done_valid) begin
      write_open <= 1'b0;
    end
  end

  // Read a HARQ image only after an earlier job's overlapping writes of the same PASID have
  // their responses
  logic [63:0] read_last;
  logic read_conflict;
  assign read_last = hrd_cmd_bits[97:34] + 64'(hrd_cmd_bits[33:2]) - 64'd1;
  assign read_conflict = write_open && (write_job != job_id) &&
      (write_pasid == hrd_cmd_bits[118:99]) &&
      overlaps(
      write_first, write_last, hrd_cmd_bits[97:34], read_last
  );

  a_harq_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    hrd_cmd_valid && hrd_cmd_ready |-> !read_conflict)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("HARQ read opened while job %0d still waits for HARQ write responses on the image",
           write_job);
  end

  // Report the jobs in the order they started
  logic [3:0] order[4];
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
    lgz_check_pkg::fail();
    $error("done for job %0d out of start order", rdm_done_job);
  end

  a_two_jobs_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) (order_tail - order_head) <= 3'd2)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("more than two jobs between start and done");
  end

  // A job left to the write tail still has its HARQ write stream open
  a_tail_stream_open :
  assert property (@(posedge clk) disable iff (!rst_n) write_tail |-> hwr_open)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("write tail without an open HARQ write stream");
  end

  cover_start_before_done :
  cover property (@(posedge clk) rdm_start_valid && rdm_start_ready && owned);

  // Write only the buffer of the running job
  a_inw_owner :
  assert property (@(posedge clk) disable iff (!rst_n) inw_valid |-> owned && (inw_buf == job_buf))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("input buffer written outside the job's own buffer");
  end
  a_tail_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    tail_valid |-> owned && (tail_buf == job_buf))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("tail values written outside the job's own buffer");
  end

  // One done for each job. The done of a job in the write tail and that of the cancelled job
  // behind it can fall in consecutive cycles.
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdm_done_valid |=> !rdm_done_valid || (rdm_done_job != $past(rdm_done_job)))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("done of job %0d held for more than one cycle", rdm_done_job);
  end
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rdm_start_ready |-> (state == ST_IDLE))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("start taken outside the idle state");
  end

  // Give every stream command the job's block_on_fault bit
  logic block_of_start;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) block_of_start <= 1'b0;
    else if (rdm_start_valid && rdm_start_ready) block_of_start <= start_block;
  end

  a_block_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state != ST_IDLE) && (state != ST_SWEEP) |-> job_block == block_of_start)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("job holds block_on_fault %0d, its start gave %0d", job_block, block_of_start);
  end

  a_cmd_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!rin_cmd_valid || rin_cmd_block == job_block) && (!hrd_cmd_valid || hrd_cmd_block == job_block) &&
      (!hwr_cmd_valid || hwr_cmd_block == job_block))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("stream command without the job's block_on_fault bit");
  end

  // Report a page wait of any of the three streams
  a_pr_wait_or :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdm_pr_wait == (rin_pr_wait || hrd_pr_wait || hwr_pr_wait))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("rdm_pr_wait is %0d with stream waits %b", rdm_pr_wait,
           {rin_pr_wait, hrd_pr_wait, hwr_pr_wait});
  end

  // Give a page request outcome only with a FAULT
  a_done_pr_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdm_done_valid && rdm_done_pr != 2'd0 |-> rdm_done_status == 2'd1)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("done of job %0d with page request outcome %0d and status %0d", rdm_done_job,
           rdm_done_pr, rdm_done_status);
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
    lgz_check_pkg::fail();
    $error("a placed group does not hit one distinct bank per LLR");
  end

  // Every fold position reads a bank of its own
  a_fold_banks :
  assert property (@(posedge clk) disable iff (!rst_n) f1_valid |-> ($countones(
      f_hit_next
  ) == f1_len))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("a fold segment does not hit one distinct bank per position");
  end

  // Front-end writes stay out of the sweep and the fold
  a_front_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (sweep || fold_mode) |-> (p3_hit == '0))
  else begin
    failures++;
    lgz_check_pkg::fail();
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
    .rdm_start_pasid(rdm_start_pasid),
    .start_harq_in  (rdm_start_desc[DESC_HARQ_IN]),
    .start_harq_out (rdm_start_desc[DESC_HARQ_OUT]),
    .start_k        (rdm_start_desc[DESC_K_LSB+:K_W]),
    .start_harq_addr(rdm_start_desc[DESC_HARQ_ADDR_LSB+:ADDR_W]),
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
    .rin_done_valid (rin_done_valid),
    .rin_done_status(rin_done_status),
    .hrd_done_valid (hrd_done_valid),
    .hrd_done_status(hrd_done_status),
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
    .tail_job       (tail_job),
    .hwr_wr_valid   (hwr_wr_valid),
    .hwr_wr_ready   (hwr_wr_ready),
    .hwr_wr_data    (hwr_wr_data),
    .fold_start     (fold_start),
    .start_block    (rdm_start_desc[DESC_BLOCK_ON_FAULT]),
    .job_block      (job_block),
    .rin_cmd_block  (rin_cmd_block),
    .hrd_cmd_block  (hrd_cmd_block),
    .hwr_cmd_block  (hwr_cmd_block),
    .rin_pr_wait    (rin_pr_wait),
    .hrd_pr_wait    (hrd_pr_wait),
    .hwr_pr_wait    (hwr_pr_wait),
    .rdm_pr_wait    (rdm_pr_wait),
    .rdm_done_status(rdm_done_status),
    .rdm_done_pr    (rdm_done_pr)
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
