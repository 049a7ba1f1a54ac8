// Scheduler flow order harness

module lgz_sfq_prop #(
    parameter int WQ_NUM = 2,
    parameter int WQ_W = 1,
    parameter int HANDLE_W = 1,
    parameter int SLOT_NUM = 8,
    parameter int BUCKET_NUM = 64
) (
    input logic clk,
    input logic rst_n,
    input logic enq_valid,
    input logic [WQ_W-1:0] enq_wq,
    input logic [HANDLE_W-1:0] enq_handle,
    input logic enq_priv,
    input logic [7:0] tag_in,
    input logic [4:0] half_iters_in,
    input logic overlap_in,
    input logic dec_disp_ready,
    input logic enc_disp_ready,
    input logic [WQ_NUM-1:0] engine_in,
    input logic [WQ_NUM*8-1:0] weight_in,
    input logic [WQ_NUM*24-1:0] quantum_in,
    input logic [15:0] period_in,
    input logic [19:0] pasid_in_0,
    input logic [19:0] pasid_in_1,
    input logic [WQ_W-1:0] watch_wq_in,
    input logic [HANDLE_W-1:0] watch_handle_in,
    input logic rebind_in,
    input logic [WQ_W-1:0] rebind_wq_in,
    input logic ret_in
);
  localparam int TAG_LSB = 16;

  logic [19:0] enq_pasid;
  logic [127:0] enq_desc;
  logic deq_dec_valid;
  logic [WQ_W-1:0] deq_dec_wq;
  logic deq_enc_valid;
  logic [WQ_W-1:0] deq_enc_wq;
  logic dec_disp_valid;
  logic [127:0] dec_disp_desc;
  logic [HANDLE_W-1:0] dec_disp_handle;
  logic [19:0] dec_disp_pasid;
  logic dec_disp_priv;
  logic [WQ_W-1:0] dec_disp_wq;
  logic enc_disp_valid;
  logic [127:0] enc_disp_desc;
  logic [HANDLE_W-1:0] enc_disp_handle;
  logic [19:0] enc_disp_pasid;
  logic enc_disp_priv;
  logic [WQ_W-1:0] enc_disp_wq;
  logic [WQ_NUM-1:0] cfg_wq_engine;
  logic [WQ_NUM*8-1:0] cfg_wq_weight;
  logic [WQ_NUM*24-1:0] cfg_wq_quantum;
  logic [15:0] cfg_salt_period;
  logic [19:0] row_pasid[2];
  logic hold_ret_valid;
  logic [WQ_W-1:0] hold_ret_wq;
  logic [HANDLE_W-1:0] hold_ret_handle;

  lgz_sfq #(
      .BUCKET_NUM(BUCKET_NUM)
  ) u_sfq (
      .clk            (clk),
      .rst_n          (rst_n),
      .enq_valid      (enq_valid),
      .enq_wq         (enq_wq),
      .enq_handle     (enq_handle),
      .enq_pasid      (enq_pasid),
      .enq_priv       (enq_priv),
      .enq_desc       (enq_desc),
      .deq_dec_valid  (deq_dec_valid),
      .deq_dec_wq     (deq_dec_wq),
      .deq_enc_valid  (deq_enc_valid),
      .deq_enc_wq     (deq_enc_wq),
      .dec_disp_valid (dec_disp_valid),
      .dec_disp_ready (dec_disp_ready),
      .dec_disp_desc  (dec_disp_desc),
      .dec_disp_handle(dec_disp_handle),
      .dec_disp_pasid (dec_disp_pasid),
      .dec_disp_priv  (dec_disp_priv),
      .dec_disp_wq    (dec_disp_wq),
      .enc_disp_valid (enc_disp_valid),
      .enc_disp_ready (enc_disp_ready),
      .enc_disp_desc  (enc_disp_desc),
      .enc_disp_handle(enc_disp_handle),
      .enc_disp_pasid (enc_disp_pasid),
      .enc_disp_priv  (enc_disp_priv),
      .enc_disp_wq    (enc_disp_wq),
      .hold_ret_valid (hold_ret_valid),
      .hold_ret_wq    (hold_ret_wq),
      .hold_ret_handle(hold_ret_handle),
      .cfg_wq_engine  (cfg_wq_engine),
      .cfg_wq_weight  (cfg_wq_weight),
      .cfg_wq_quantum (cfg_wq_quantum),
      .cfg_salt_period(cfg_salt_period),
      .cfg_wq_pr_enable('0),
      .dec_pr_full    (1'b0),
      .enc_pr_full    (1'b0)
  );

  logic started;
  logic turn_unfound;
  logic [WQ_W-1:0] watch_wq;
  logic [HANDLE_W-1:0] watch_handle;

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Note a search that ended with no bucket to serve
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) turn_unfound <= 1'b0;
    else turn_unfound <= (u_sfq.state == 4'd1) && !u_sfq.sfq_keep_s1 && u_sfq.map_empty;
  end

  // Take the configuration, the rows' PASIDs and the watched flow in the first
  // cycle and hold them, because the SystemVerilog reader ignores anyconst.
  // A work queue may be bound to the other engine in any later cycle.
  always @(posedge clk) begin
    if (started && rebind_in) cfg_wq_engine[rebind_wq_in] <= !cfg_wq_engine[rebind_wq_in];
    if (!started) begin
      cfg_wq_engine <= engine_in;
      cfg_wq_weight <= weight_in;
      cfg_wq_quantum <= quantum_in;
      cfg_salt_period <= period_in;
      row_pasid[0] <= pasid_in_0;
      row_pasid[1] <= pasid_in_1;
      watch_wq <= watch_wq_in;
      watch_handle <= watch_handle_in;
    end
  end

  // Build descriptors that vary in the tag, half-iterations and overlap.
  // The tag sits in bits that the scheduler never reads.
  always @(*) begin
    enq_desc = '0;
    enq_desc[TAG_LSB+:8] = tag_in;
    enq_desc[56+:5] = half_iters_in;
    enq_desc[8] = overlap_in;
  end

  // A row keeps its PASID, and the portal never overfills the store
  assign enq_pasid = row_pasid[enq_handle];

  logic [4:0] stored;

  // Retire the taken decode jobs in the order of their takes, whenever the
  // environment chooses, and give their flows back
  logic [WQ_W+HANDLE_W-1:0] taken_flow[SLOT_NUM];
  logic [4:0] taken_count;
  logic take_dec;
  logic take_enc;
  logic ret_fire;

  assign take_dec = dec_disp_valid && dec_disp_ready;
  assign take_enc = enc_disp_valid && enc_disp_ready;
  assign ret_fire = ret_in && (taken_count != '0);
  assign hold_ret_valid = ret_fire;
  assign {hold_ret_wq, hold_ret_handle} = taken_flow[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count <= '0;
    end else begin
      logic [4:0] count;
      count = taken_count;
      if (ret_fire) begin
        for (int i = 0; i < SLOT_NUM - 1; i++) taken_flow[i] <= taken_flow[i+1];
        count = count - 5'd1;
      end
      if (take_dec && count < 5'(SLOT_NUM)) begin
        taken_flow[count] <= {dec_disp_wq, dec_disp_handle};
        count = count + 5'd1;
      end
      taken_count <= count;
    end
  end

  // Take one job per cycle, as the job unit does
  always @(*) if (started && rst_n) assume (!(take_dec && take_enc));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stored <= '0;
    else stored <= stored + 5'(enq_valid) - 5'(deq_dec_valid) - 5'(deq_enc_valid);
  end

  always @(*) if (started && rst_n) assume (!enq_valid || (stored < 5'(SLOT_NUM)));

  // Number the watched flow's jobs in the tag field as they arrive
  logic watch_enq;
  logic watch_dec;
  logic watch_enc;
  logic [7:0] enq_seq;
  logic [7:0] disp_seq;

  assign watch_enq = enq_valid && (enq_wq == watch_wq) && (enq_handle == watch_handle);
  assign watch_dec = dec_disp_valid && dec_disp_ready && (dec_disp_wq == watch_wq) &&
      (dec_disp_handle == watch_handle);
  assign watch_enc = enc_disp_valid && enc_disp_ready && (enc_disp_wq == watch_wq) &&
      (enc_disp_handle == watch_handle);

  always @(*) if (started && rst_n) assume (!watch_enq || (enq_desc[TAG_LSB+:8] == enq_seq));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_seq  <= '0;
      disp_seq <= '0;
    end else begin
      enq_seq  <= enq_seq + 8'(watch_enq);
      disp_seq <= disp_seq + 8'(watch_dec) + 8'(watch_enc);
    end
  end

  // Check that the flow leaves in arrival order, each job once
  always @(*) begin
    if (started && rst_n) begin
      a_flow_dec : assert (!watch_dec || ((disp_seq < enq_seq) && (dec_disp_desc[TAG_LSB+:8] == disp_seq)));
      a_flow_enc : assert (!watch_enc || ((disp_seq < enq_seq) && (enc_disp_desc[TAG_LSB+:8] == disp_seq)));
      a_one_engine : assert (!(watch_dec && watch_enc));
      a_stored : assert (stored <= 5'(SLOT_NUM));
      // Dispatch a decode job only while its flow holds fewer than the limit,
      // and queue every retirement
      a_hold_limit : assert (!u_sfq.w_disp || u_sfq.w_engine || (u_sfq.rec_hold < u_sfq.HOLD_FULL));
      a_ret_room : assert (!u_sfq.sfq_ret_valid_s1 || u_sfq.ret_in_ready);
      // Take no bucket at its limit into a decoder search, start no turn after
      // a search that found none, and choose no work queue whose job waits in
      // the other engine's output register. These fail a few cycles before
      // the dispatch that would break the limit or the flow order, which lies
      // beyond the proof's depth.
      a_turn_open : assert ((u_sfq.state != 4'd7) || u_sfq.fsm_engine ||
          ((u_sfq.fsm_map & u_sfq.bucket_full[u_sfq.fsm_wq*BUCKET_NUM+:BUCKET_NUM]) == '0));
      a_turn_found : assert (!turn_unfound || (u_sfq.state == 4'd0));
      a_pick_dec : assert (!((u_sfq.state == 4'd0) && (u_sfq.can_dec || u_sfq.can_enc) &&
          !u_sfq.pick_engine && enc_disp_valid && (enc_disp_wq == u_sfq.pick_wq)));
      a_pick_enc : assert (!((u_sfq.state == 4'd0) && (u_sfq.can_dec || u_sfq.can_enc) &&
          u_sfq.pick_engine && dec_disp_valid && (dec_disp_wq == u_sfq.pick_wq)));
    end
  end

`ifdef SFQ_ROTATION
  // Check that no job is lost: with every bucket empty and no update under
  // way, the scheduler holds no job, because a parked job always waits behind
  // a busy bucket. Only the rotation tasks check it, because it made the
  // order proof at 64 buckets twice as slow.
  logic lists_empty;

  assign lists_empty = (u_sfq.bucket_busy == '0) && !u_sfq.arrival_valid && !u_sfq.w_enq &&
      !u_sfq.w_disp;

  always @(*) begin
    if (started && rst_n) begin
      a_none_lost : assert (!lists_empty || (stored == '0));
    end
  end
`endif

  // Count cycles since reset for the environments below
  logic [7:0] env_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) env_cycle <= '0;
    else if (env_cycle != 8'hFF) env_cycle <= env_cycle + 8'd1;
  end

`ifdef SFQ_ROTATION
  // Fix the configuration and the rows' PASIDs, so that the real hash moves
  // the flows at every rotation. Take enqueues on work queue 0 only, in the
  // first 16 cycles after reset and with at most three jobs held. The proof
  // needs these limits to reach a parked job's dispatch within its time.
  always @(*) begin
    if (!started) begin
      assume (period_in == 16'd1 && engine_in == '0 && weight_in == {WQ_NUM{8'd1}});
      assume (quantum_in == {WQ_NUM{24'd4000}} && pasid_in_0 == 20'h00011 && pasid_in_1 == 20'h00ABC);
      assume (watch_wq_in == '0 && watch_handle_in == '0);
    end else begin
      assume (rst_n);
    end
    assume (dec_disp_ready && enc_disp_ready && (enq_wq == '0));
    assume (!enq_valid || ((env_cycle <= 8'd16) && (stored < 5'd3)));
    assume (!rebind_in);
  end
`endif

`ifdef SFQ_COVER
  // Drive one scenario for the cover: the watched flow queues two jobs, the
  // first dispatch rotates the salt, and a third job arrives while the second
  // still waits in the old bucket, so it is parked. PASID 0x00011 moves from
  // bucket 1 to bucket 38 of work queue 0 at the first rotation, and from
  // bucket 0 to bucket 4 at 8 buckets.
  always @(*) begin
    if (!started) begin
      assume (period_in == 16'd1 && engine_in == '0 && weight_in == {WQ_NUM{8'd1}});
      assume (quantum_in == {WQ_NUM{24'd4000}} && pasid_in_0 == 20'h00011 && pasid_in_1 == 20'h00ABC);
      assume (watch_wq_in == '0 && watch_handle_in == '0);
    end
    assume (dec_disp_ready && enc_disp_ready && !enq_priv && (half_iters_in == 5'd2) && !overlap_in);
    assume ((enq_wq == '0) && (enq_handle == '0));
    assume (!rebind_in);
    assume (enq_valid == (rst_n && ((env_cycle == 8'd1) || (env_cycle == 8'd2) || (env_cycle == 8'd15))));
  end
`endif

  // Number the watched flow's jobs as they reach the write stage, and keep
  // the number of the first one that is parked and whether the work queue's
  // salt had left its reset value by then
  logic [7:0] write_seq;
  logic parked_seen;
  logic [7:0] parked_tag;
  logic parked_rotated;
  logic watch_write;
  logic salt_moved;

  assign watch_write = u_sfq.w_enq && (u_sfq.w_wq == watch_wq) && (u_sfq.w_handle == watch_handle);
  assign salt_moved = (u_sfq.salt[watch_wq] != (16'hACE1 ^ 16'(watch_wq)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_seq <= '0;
      parked_seen <= 1'b0;
      parked_tag <= '0;
      parked_rotated <= 1'b0;
    end else begin
      write_seq <= write_seq + 8'(watch_write);
      if (watch_write && u_sfq.park && !parked_seen) begin
        parked_seen <= 1'b1;
        parked_tag <= write_seq;
        parked_rotated <= salt_moved;
      end
    end
  end

  // Show that a job parked after a salt rotation leaves
  always @(*) begin
    if (started && rst_n) begin
      c_parked_dispatch : cover (parked_seen && parked_rotated && watch_dec &&
                                 (dec_disp_desc[TAG_LSB+:8] == parked_tag));
    end
  end

endmodule
