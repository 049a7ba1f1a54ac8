// Scheduler checker

module lgz_sfq_chk #(
    parameter int QBUCKET_NUM = 512,
    parameter int HELD_W = 5
) (
    input wire clk,
    input wire rst_n,
    input wire enq_valid,
    input wire [2:0] enq_wq,
    input wire [7:0] enq_handle,
    input wire alloc_valid,
    input wire [8:0] alloc_slot,
    input wire w_disp,
    input wire w_engine,
    input wire [8:0] w_slot,
    input wire [10:0] w_flow,
    input wire w_enq,
    input wire lists_busy,
    input wire deq_dec_valid,
    input wire deq_enc_valid,
    input wire dec_disp_valid,
    input wire dec_disp_ready,
    input wire [511:0] dec_disp_desc,
    input wire [7:0] dec_disp_handle,
    input wire [19:0] dec_disp_pasid,
    input wire [2:0] dec_disp_wq,
    input wire enc_disp_valid,
    input wire enc_disp_ready,
    input wire [511:0] enc_disp_desc,
    input wire [7:0] enc_disp_handle,
    input wire [19:0] enc_disp_pasid,
    input wire [2:0] enc_disp_wq,
    input wire [7:0] cfg_wq_pr_enable,
    input wire dec_pr_full,
    input wire enc_pr_full,
    input wire pick_valid,
    input wire pick_engine,
    input wire [2:0] pick_wq,
    input wire disp_flow_full,
    input wire disp_own_bucket,
    input wire w_ret,
    input wire ret_flow_empty,
    input wire ret_in_valid,
    input wire ret_in_ready,
    input wire hold_inc,
    input wire [QBUCKET_NUM*HELD_W-1:0] bucket_held
);

  // Shadow of queued slots and per-flow sequence numbers
  bit [511:0] slot_queued;
  int unsigned slot_seq[512];
  int unsigned flow_in[2048];
  int unsigned flow_out[2048];
  wire [10:0] enq_flow = {enq_wq, enq_handle};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_queued <= '0;
      for (int f = 0; f < 2048; f++) begin
        flow_in[f]  <= 0;
        flow_out[f] <= 0;
      end
    end else begin
      if (enq_valid) begin
        slot_queued[alloc_slot] <= 1'b1;
        slot_seq[alloc_slot] <= flow_in[enq_flow];
        flow_in[enq_flow] <= flow_in[enq_flow] + 1;
      end
      if (w_disp) begin
        slot_queued[w_slot] <= 1'b0;
        flow_out[w_flow] <= flow_out[w_flow] + 1;
      end
    end
  end

  // Enqueue only into a free slot
  a_enq_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> alloc_valid)
  else begin
    lgz_check_pkg::fail();
    $error("enqueue with no free descriptor slot");
  end

  a_enq_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> !slot_queued[alloc_slot])
  else begin
    lgz_check_pkg::fail();
    $error("slot %0d handed out while still queued", $sampled(alloc_slot));
  end

  // Release only queued slots
  a_release_queued :
  assert property (@(posedge clk) disable iff (!rst_n) w_disp |-> slot_queued[w_slot])
  else begin
    lgz_check_pkg::fail();
    $error("slot %0d released while free", $sampled(w_slot));
  end

  // Leave each flow in its enqueue order
  a_flow_order :
  assert property (@(posedge clk) disable iff (!rst_n) w_disp |-> slot_seq[w_slot] == flow_out[w_flow])
  else begin
    lgz_check_pkg::fail();
    $error(
        "flow %0d dispatched job %0d of its sequence, expected %0d",
        $sampled(
            w_flow
        ),
        $sampled(
            slot_seq[w_slot]
        ),
        $sampled(
            flow_out[w_flow]
        )
        );
  end

  // Hold no job once every bucket is empty and no update is under way
  a_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !lists_busy && !enq_valid && !w_enq && !w_disp
                   |-> slot_queued == '0)
  else begin
    lgz_check_pkg::fail();
    $error("%0d jobs held with every bucket empty", $countones($sampled(slot_queued)));
  end

  // Show a job that left the queue count at the engine port in the next cycle
  a_dec_follows_deq :
  assert property (@(posedge clk) disable iff (!rst_n) deq_dec_valid |=> dec_disp_valid)
  else begin
    lgz_check_pkg::fail();
    $error("decoder job left the queue count but is not offered in the next cycle");
  end

  a_enc_follows_deq :
  assert property (@(posedge clk) disable iff (!rst_n) deq_enc_valid |=> enc_disp_valid)
  else begin
    lgz_check_pkg::fail();
    $error("encoder job left the queue count but is not offered in the next cycle");
  end

  // Hold each dispatch until it is taken
  a_dec_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dec_disp_valid && !dec_disp_ready |=>
                   dec_disp_valid && $stable(
      dec_disp_desc
  ) && $stable(
      dec_disp_handle
  ) && $stable(
      dec_disp_pasid
  ) && $stable(
      dec_disp_wq
  ))
  else begin
    lgz_check_pkg::fail();
    $error("decoder dispatch changed before it was taken");
  end

  a_enc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) enc_disp_valid && !enc_disp_ready |=>
                   enc_disp_valid && $stable(
      enc_disp_desc
  ) && $stable(
      enc_disp_handle
  ) && $stable(
      enc_disp_pasid
  ) && $stable(
      enc_disp_wq
  ))
  else begin
    lgz_check_pkg::fail();
    $error("encoder dispatch changed before it was taken");
  end

  // Choose no page request work queue of an engine whose pool is full or that
  // still holds a page request job the job unit has not taken
  a_dec_pool_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && !pick_engine && cfg_wq_pr_enable[pick_wq] |->
      !dec_pr_full && !(dec_disp_valid && cfg_wq_pr_enable[dec_disp_wq]))
  else begin
    lgz_check_pkg::fail();
    $error("decoder work queue %0d chosen with its page request pool closed", $sampled(pick_wq));
  end

  a_enc_pool_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && pick_engine && cfg_wq_pr_enable[pick_wq] |->
      !enc_pr_full && !(enc_disp_valid && cfg_wq_pr_enable[enc_disp_wq]))
  else begin
    lgz_check_pkg::fail();
    $error("encoder work queue %0d chosen with its page request pool closed", $sampled(pick_wq));
  end

  // Choose no work queue for an engine while the other engine's output
  // register holds one of its jobs
  a_dec_after_enc :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && !pick_engine |-> !(enc_disp_valid && (enc_disp_wq == pick_wq)))
  else $error("work queue %0d chosen for the decoder with its job in the encoder register", $sampled(pick_wq));

  a_enc_after_dec :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && pick_engine |-> !(dec_disp_valid && (dec_disp_wq == pick_wq)))
  else $error("work queue %0d chosen for the encoder with its job in the decoder register", $sampled(pick_wq));

  // Dispatch no decode job of a flow that holds its limit, and give back only held jobs
  a_hold_limit :
  assert property (@(posedge clk) disable iff (!rst_n) w_disp && !w_engine |-> !disp_flow_full)
  else begin
    lgz_check_pkg::fail();
    $error("decode job dispatched for flow %0d, which holds its limit", $sampled(w_flow));
  end

  a_hold_return :
  assert property (@(posedge clk) disable iff (!rst_n) w_ret |-> !ret_flow_empty)
  else begin
    lgz_check_pkg::fail();
    $error("retirement given back to flow %0d, which holds no job", $sampled(w_flow));
  end

  // Dispatch a job only from its flow's present bucket
  a_disp_own_bucket :
  assert property (@(posedge clk) disable iff (!rst_n) w_disp |-> disp_own_bucket)
  else begin
    lgz_check_pkg::fail();
    $error("flow %0d dispatched from a bucket other than its own", $sampled(w_flow));
  end

  // Queue every retirement
  a_ret_room :
  assert property (@(posedge clk) disable iff (!rst_n) ret_in_valid |-> ret_in_ready)
  else begin
    lgz_check_pkg::fail();
    $error("retirement queue overflows");
  end

  // Keep the bucket counts equal to the decode jobs held in all, and that sum
  // within the output register and the job unit's 14 decoder entries, so no
  // count wraps
  localparam int HELD_BOUND = 15;
  int held_total;
  int held_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_total <= 0;
    else held_total <= held_total + (hold_inc ? 1 : 0) - (w_ret ? 1 : 0);
  end

  always @(*) begin
    held_sum = 0;
    for (int b = 0; b < QBUCKET_NUM; b++) held_sum += int'(bucket_held[b*HELD_W+:HELD_W]);
  end

  a_held_sum :
  assert property (@(posedge clk) disable iff (!rst_n) held_sum == held_total)
  else begin
    lgz_check_pkg::fail();
    $error("buckets count %0d held decode jobs, %0d dispatched and not retired", $sampled(held_sum),
           $sampled(held_total));
  end

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_total <= HELD_BOUND)
  else begin
    lgz_check_pkg::fail();
    $error("%0d decode jobs held, above %0d", $sampled(held_total), HELD_BOUND);
  end

endmodule

bind lgz_sfq lgz_sfq_chk #(
    .QBUCKET_NUM(QBUCKET_NUM),
    .HELD_W     (BUCKET_HELD_W)
) u_sfq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .enq_valid      (arrival_valid),
    .enq_wq         (arrival_wq),
    .enq_handle     (arrival_handle),
    .alloc_valid    (alloc_valid),
    .alloc_slot     (alloc_slot),
    .w_disp         (w_disp),
    .w_engine       (w_engine),
    .w_slot         (w_slot),
    .deq_dec_valid  (deq_dec_valid),
    .deq_enc_valid  (deq_enc_valid),
    .w_flow         (w_flow),
    .w_enq          (w_enq),
    .lists_busy     (|bucket_busy),
    .dec_disp_valid (dec_disp_valid),
    .dec_disp_ready (dec_disp_ready),
    .dec_disp_desc  (dec_disp_desc),
    .dec_disp_handle(dec_disp_handle),
    .dec_disp_pasid (dec_disp_pasid),
    .dec_disp_wq    (dec_disp_wq),
    .enc_disp_valid (enc_disp_valid),
    .enc_disp_ready (enc_disp_ready),
    .enc_disp_desc  (enc_disp_desc),
    .enc_disp_handle(enc_disp_handle),
    .enc_disp_pasid (enc_disp_pasid),
    .enc_disp_wq    (enc_disp_wq),
    .cfg_wq_pr_enable(cfg_wq_pr_enable),
    .dec_pr_full    (dec_pr_full),
    .enc_pr_full    (enc_pr_full),
    .pick_valid     ((state == S_IDLE) && (can_dec || can_enc)),
    .pick_engine    (pick_engine),
    .pick_wq        (pick_wq),
    .disp_flow_full (rec_hold >= HOLD_FULL),
    .disp_own_bucket(rec_bucket == w_bucket),
    .w_ret          (w_ret),
    .ret_flow_empty (rec_hold == {HOLD_W{1'b0}}),
    .ret_in_valid   (sfq_ret_valid_s1),
    .ret_in_ready   (ret_in_ready),
    .hold_inc       (hold_inc),
    .bucket_held    (bucket_held)
);

// Free list checker

module lgz_sfq_free_chk (
    input wire clk,
    input wire rst_n,
    input wire alloc,
    input wire alloc_valid,
    input wire release_valid,
    input wire [9:0] fresh,
    input wire [9:0] stored,
    input wire [2:0] buffer_count,
    input wire read_pending
);

  // Slots handed out and not yet released
  int unsigned taken;
  wire [11:0] held = 12'd512 - fresh + stored + buffer_count + read_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken <= 0;
    else taken <= taken + (alloc ? 1 : 0) - (release_valid ? 1 : 0);
  end

  // Lose no slot and hand out none twice
  a_slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) held + taken == 512)
  else begin
    lgz_check_pkg::fail();
    $error("free list holds %0d slots with %0d handed out", $sampled(held), $sampled(taken));
  end

  a_alloc_valid :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> alloc_valid)
  else begin
    lgz_check_pkg::fail();
    $error("slot taken from an empty free list");
  end

endmodule

bind lgz_sfq_free lgz_sfq_free_chk u_free_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc        (alloc),
    .alloc_valid  (alloc_valid),
    .release_valid(release_valid),
    .fresh        (fresh),
    .stored       (stored),
    .buffer_count (buffer_count),
    .read_pending (read_pending)
);
