// Encoder checkers

module lgz_enc_rsc_chk (
    input logic clk,
    input logic rst_n,
    input logic issue,
    input logic qpp_mod8,
    input logic [103:0] lane_pos,
    input logic [23:0] bank_lane,
    input logic [12:0] cur_k,
    input logic rm_job_valid,
    input logic rm_job_ready,
    input logic [65:0] rm_job_bits,
    input logic cw_valid,
    input logic [9:0] cw_index,
    input logic cw_tail_valid,
    input logic rm_load_drop,
    input logic [1:0] state
);
  int failures = 0;
  logic [9:0] next_group;
  logic loading;

  function automatic logic distinct_banks(logic [103:0] pos);
    logic [7:0] seen = '0;
    for (int lane = 0; lane < 8; lane++) seen[pos[13*lane+:3]] = 1'b1;
    return &seen;
  endfunction

  function automatic logic routed(logic [103:0] pos, logic [23:0] map);
    logic ok = 1'b1;
    for (int lane = 0; lane < 8; lane++) begin
      if (map[3*pos[13*lane+:3]+:3] != lane[2:0]) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic in_range(logic [103:0] pos, logic [12:0] k);
    logic ok = 1'b1;
    for (int lane = 0; lane < 8; lane++) begin
      if (pos[13*lane+:13] >= k) ok = 1'b0;
    end
    return ok;
  endfunction

  // The eight interleaved positions of a cycle fall in distinct banks (a QPP
  // maps distinct residues mod 8 exactly when f1 is odd and f2 even)
  a_distinct_banks :
  assert property (@(posedge clk) disable iff (!rst_n) issue && qpp_mod8 |-> distinct_banks(
      lane_pos
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("two lanes read one bank in the same cycle");
  end

  // Each bank is read at the address of the lane whose position it holds
  a_bank_routing :
  assert property (@(posedge clk) disable iff (!rst_n) issue && qpp_mod8 |-> routed(
      lane_pos, bank_lane
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("a bank is read for a lane whose position it does not hold");
  end

  // The recursion keeps every position below K
  a_positions_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> in_range(lane_pos, cur_k))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("an interleaved position reached K or beyond");
  end

  // The claim holds until taken
  a_claim_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    rm_job_valid && !rm_job_ready |=> rm_job_valid && $stable(
      rm_job_bits
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("rate matcher claim dropped or changed before it was taken");
  end

  // Groups come in ascending order after the claim, then the tail
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_group <= '0;
      loading <= 1'b0;
    end else begin
      if (rm_job_valid && rm_job_ready) begin
        next_group <= '0;
        loading <= 1'b1;
      end
      if (cw_valid) next_group <= next_group + 1'b1;
      if (cw_tail_valid || rm_load_drop) loading <= 1'b0;
    end
  end

  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n) cw_valid |-> loading && (cw_index == next_group))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("group %0d out of order or outside a claimed job", cw_index);
  end

  a_tail_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    cw_tail_valid |-> loading && !cw_valid && ({next_group, 3'b000} == cur_k))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("tail before the last group or outside a claimed job");
  end

  a_drop_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) rm_load_drop |-> loading && !cw_valid && !cw_tail_valid)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("load drop without a claimed job, or with data in the same cycle");
  end

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(state))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("RSC state unknown");
  end
endmodule

module lgz_enc_chk #(
    parameter int JOBS = 16,
    parameter int JOB_BITS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic enc_start_valid,
    input logic enc_start_ready,
    input logic [JOB_BITS-1:0] enc_start_job,
    input logic enc_done_valid,
    input logic [JOB_BITS-1:0] enc_done_job,
    input logic [JOBS-1:0] live,
    input logic report,
    input logic [JOB_BITS-1:0] head_job,
    input logic start_pending,
    input logic [JOB_BITS-1:0] start_job,
    input logic size_pending,
    input logic [JOB_BITS-1:0] size_job,
    input logic erd_cmd_valid,
    input logic erd_cmd_ready,
    input logic [116:0] erd_cmd_bits,
    input logic erd_cancel,
    input logic ewr_cmd_valid,
    input logic ewr_cmd_ready,
    input logic [116:0] ewr_cmd_bits,
    input logic ewr_cancel,
    input logic ewr_wr_valid,
    input logic ewr_wr_ready,
    input logic [511:0] ewr_wr_data,
    input logic in_pass,
    input logic full_ready,
    input logic rmq_push,
    input logic rmq_ready,
    input logic om_ready,
    input logic [2:0] out_state,
    input logic [1:0] buf_busy,
    input logic erd_rd_ready
);
  int failures = 0;

  // Skip the first edge
  logic armed;
  lgz_first_edge u_first_edge (
      .clk  (clk),
      .armed(armed)
  );

  // No port takes or offers a transfer while in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) armed && !rst_n |-> !enc_start_ready && !enc_done_valid && !erd_cmd_valid &&
      !erd_rd_ready && !ewr_cmd_valid && !ewr_wr_valid)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("a port is active during reset");
  end

  // A job is taken only when its entry is free, and reported only once
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_start_valid && enc_start_ready |-> !live[enc_start_job])
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("job %0d started while the encoder still holds it", enc_start_job);
  end

  logic [JOBS-1:0] live_before;
  always @(posedge clk) live_before <= live;

  a_done_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_done_valid |-> !live[enc_done_job] && live_before[enc_done_job])
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("job %0d reported while not held", enc_done_job);
  end

  // A report never reads a cycle figure that is still being written
  a_cost_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    report |-> !(start_pending && head_job == start_job) && !(size_pending && head_job == size_job))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("job %0d reported before its cycle figure was written", head_job);
  end

  // Stream commands hold until taken
  a_erd_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    erd_cmd_valid && !erd_cmd_ready |=> erd_cmd_valid && $stable(
      erd_cmd_bits
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("input stream command dropped or changed before it was taken");
  end

  a_ewr_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    ewr_cmd_valid && !ewr_cmd_ready |=> ewr_cmd_valid && $stable(
      ewr_cmd_bits
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("output stream command dropped or changed before it was taken");
  end

  // Output beats hold until taken, unless the stream is cancelled
  a_ewr_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    ewr_wr_valid && !ewr_wr_ready && !ewr_cancel |=> ewr_cancel || (ewr_wr_valid && $stable(
      ewr_wr_data
  )))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("output beat dropped or changed before it was taken");
  end

  // Neither internal queue overflows
  a_full_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_pass |-> full_ready)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("filled-buffer queue overflow");
  end

  a_rmq_room :
  assert property (@(posedge clk) disable iff (!rst_n) rmq_push |-> rmq_ready)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("rate matcher job queue overflow");
  end

  // Words are taken only while the output stream is open
  a_words_streaming :
  assert property (@(posedge clk) disable iff (!rst_n) om_ready |-> (out_state == 3'd2))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("rate matcher word taken outside the output stream");
  end

  a_states_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_state, buf_busy, live}))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("encoder control state unknown");
  end
endmodule

bind lgz_enc_rsc lgz_enc_rsc_chk u_enc_rsc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .issue(issue),
    .qpp_mod8(cur_f1[0] && !cur_f2[0]),
    .lane_pos({
      lane_pos[7],
      lane_pos[6],
      lane_pos[5],
      lane_pos[4],
      lane_pos[3],
      lane_pos[2],
      lane_pos[1],
      lane_pos[0]
    }),
    .bank_lane({
      bank_lane[7],
      bank_lane[6],
      bank_lane[5],
      bank_lane[4],
      bank_lane[3],
      bank_lane[2],
      bank_lane[1],
      bank_lane[0]
    }),
    .cur_k(cur_k),
    .rm_job_valid(rm_job_valid),
    .rm_job_ready(rm_job_ready),
    .rm_job_bits({rm_job_k, rm_job_f, rm_job_e, rm_job_k0, rm_job_ncb}),
    .cw_valid(cw_valid),
    .cw_index(cw_index),
    .cw_tail_valid(cw_tail_valid),
    .rm_load_drop(rm_load_drop),
    .state(state)
);

bind lgz_enc lgz_enc_chk #(
    .JOBS    (JOB_NUM),
    .JOB_BITS(JOB_W)
) u_enc_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .enc_start_valid(enc_start_valid),
    .enc_start_ready(enc_start_ready),
    .enc_start_job  (enc_start_job),
    .enc_done_valid (enc_done_valid),
    .enc_done_job   (enc_done_job),
    .live           (ctx_live),
    .report         (report),
    .head_job       (head_job),
    .start_pending  (start_s1),
    .start_job      (start_job_s1),
    .size_pending   (size_pending),
    .size_job       (size_job),
    .erd_cmd_valid  (erd_cmd_valid),
    .erd_cmd_ready  (erd_cmd_ready),
    .erd_cmd_bits   ({erd_cmd_pasid, erd_cmd_priv, erd_cmd_addr, erd_cmd_len}),
    .erd_cancel     (erd_cancel),
    .ewr_cmd_valid  (ewr_cmd_valid),
    .ewr_cmd_ready  (ewr_cmd_ready),
    .ewr_cmd_bits   ({ewr_cmd_pasid, ewr_cmd_priv, ewr_cmd_addr, ewr_cmd_len}),
    .ewr_cancel     (ewr_cancel),
    .ewr_wr_valid   (ewr_wr_valid),
    .ewr_wr_ready   (ewr_wr_ready),
    .ewr_wr_data    (ewr_wr_data),
    .in_pass        (in_pass),
    .full_ready     (full_count != 2'd2),
    .rmq_push       (rsc_done && !rsc_dropped),
    .rmq_ready      (rmq_count != 3'd4),
    .om_ready       (om_ready),
    .out_state      (out_state),
    .buf_busy       (buf_busy),
    .erd_rd_ready   (erd_rd_ready)
);

// Page request signals of the encoder
module lgz_enc_pr_chk (
    input logic clk,
    input logic rst_n,
    input logic erd_pr_wait,
    input logic ewr_pr_wait,
    input logic enc_pr_wait,
    input logic enc_done_valid,
    input logic [1:0] enc_done_status,
    input logic [1:0] enc_done_pr
);
  a_pr_wait_or :
  assert property (@(posedge clk) disable iff (!rst_n) enc_pr_wait == (erd_pr_wait || ewr_pr_wait))
  else begin
    lgz_check_pkg::fail();
    $error("enc_pr_wait is %0d with stream waits %b", enc_pr_wait, {erd_pr_wait, ewr_pr_wait});
  end

  a_done_pr_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_done_valid && enc_done_pr != 2'd0 |-> enc_done_status == 2'd1)
  else begin
    lgz_check_pkg::fail();
    $error("done with page request outcome %0d and status %0d", enc_done_pr, enc_done_status);
  end
endmodule

bind lgz_enc lgz_enc_pr_chk u_enc_pr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .erd_pr_wait    (erd_pr_wait),
    .ewr_pr_wait    (ewr_pr_wait),
    .enc_pr_wait    (enc_pr_wait),
    .enc_done_valid (enc_done_valid),
    .enc_done_status(enc_done_status),
    .enc_done_pr    (enc_done_pr)
);
