// Scheduler checker

module lgz_sfq_chk (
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
    input wire disp_bucket_full,
    input wire ret_valid,
    input wire ret_bucket_empty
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
  else $error("enqueue with no free descriptor slot");

  a_enq_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> !slot_queued[alloc_slot])
  else $error("slot %0d handed out while still queued", $sampled(alloc_slot));

  // Release only queued slots
  a_release_queued :
  assert property (@(posedge clk) disable iff (!rst_n) w_disp |-> slot_queued[w_slot])
  else $error("slot %0d released while free", $sampled(w_slot));

  // Leave each flow in its enqueue order
  a_flow_order :
  assert property (@(posedge clk) disable iff (!rst_n) w_disp |-> slot_seq[w_slot] == flow_out[w_flow])
  else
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

  // Hold no job once every bucket is empty and no update is under way
  a_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !lists_busy && !enq_valid && !w_enq && !w_disp
                   |-> slot_queued == '0)
  else $error("%0d jobs held with every bucket empty", $countones($sampled(slot_queued)));

  // Show a job that left the queue count at the engine port in the next cycle
  a_dec_follows_deq :
  assert property (@(posedge clk) disable iff (!rst_n) deq_dec_valid |=> dec_disp_valid)
  else $error("decoder job left the queue count but is not offered in the next cycle");

  a_enc_follows_deq :
  assert property (@(posedge clk) disable iff (!rst_n) deq_enc_valid |=> enc_disp_valid)
  else $error("encoder job left the queue count but is not offered in the next cycle");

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
  else $error("decoder dispatch changed before it was taken");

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
  else $error("encoder dispatch changed before it was taken");

  // Choose no page request work queue of an engine whose pool is full or that
  // still holds a page request job the job unit has not taken
  a_dec_pool_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && !pick_engine && cfg_wq_pr_enable[pick_wq] |->
      !dec_pr_full && !(dec_disp_valid && cfg_wq_pr_enable[dec_disp_wq]))
  else $error("decoder work queue %0d chosen with its page request pool closed", $sampled(pick_wq));

  a_enc_pool_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && pick_engine && cfg_wq_pr_enable[pick_wq] |->
      !enc_pr_full && !(enc_disp_valid && cfg_wq_pr_enable[enc_disp_wq]))
  else $error("encoder work queue %0d chosen with its page request pool closed", $sampled(pick_wq));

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

  // Dispatch no decode job from a bucket at its limit, and give back only held jobs
  a_hold_limit :
  assert property (@(posedge clk) disable iff (!rst_n) w_disp && !w_engine |-> !disp_bucket_full)
  else $error("decode job dispatched from a bucket that holds its limit");

  a_hold_return :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> !ret_bucket_empty)
  else $error("retirement given back to a bucket that holds no job");

endmodule

bind lgz_sfq lgz_sfq_chk u_sfq_chk (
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
    .disp_bucket_full(bucket_full[hold_add_qbucket]),
    .ret_valid      (sfq_ret_valid_s1),
    .ret_bucket_empty(hold_count[sfq_ret_qbucket_s1*HOLD_W+:HOLD_W] == {HOLD_W{1'b0}})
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
  else $error("free list holds %0d slots with %0d handed out", $sampled(held), $sampled(taken));

  a_alloc_valid :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> alloc_valid)
  else $error("slot taken from an empty free list");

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
