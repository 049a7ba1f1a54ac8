// Stochastic fair queue

module lgz_sfq (
    clk,
    rst_n,
    enq_valid,
    enq_wq,
    enq_handle,
    enq_pasid,
    enq_priv,
    enq_desc,
    deq_dec_valid,
    deq_dec_wq,
    deq_enc_valid,
    deq_enc_wq,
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
    hold_ret_valid,
    hold_ret_wq,
    hold_ret_handle,
    cfg_wq_engine,
    cfg_wq_weight,
    cfg_wq_quantum,
    cfg_salt_period,
    cfg_wq_pr_enable,
    dec_pr_full,
    enc_pr_full
);
  `include "lgz_params.vh"
  `include "lgz_sfq.vh"

  // Buckets per work queue, a power of two from 4 on
  parameter BUCKET_NUM = 64;

  localparam BUCKET_W = $clog2(BUCKET_NUM);

  input wire clk;
  input wire rst_n;
  input wire enq_valid;
  input wire [WQ_W-1:0] enq_wq;
  input wire [HANDLE_W-1:0] enq_handle;
  input wire [PASID_W-1:0] enq_pasid;
  input wire enq_priv;
  input wire [DESC_W-1:0] enq_desc;
  output wire deq_dec_valid;
  output wire [WQ_W-1:0] deq_dec_wq;
  output wire deq_enc_valid;
  output wire [WQ_W-1:0] deq_enc_wq;
  output reg dec_disp_valid;
  input wire dec_disp_ready;
  output reg [DESC_W-1:0] dec_disp_desc;
  output reg [HANDLE_W-1:0] dec_disp_handle;
  output reg [PASID_W-1:0] dec_disp_pasid;
  output reg dec_disp_priv;
  output reg [WQ_W-1:0] dec_disp_wq;
  output reg enc_disp_valid;
  input wire enc_disp_ready;
  output reg [DESC_W-1:0] enc_disp_desc;
  output reg [HANDLE_W-1:0] enc_disp_handle;
  output reg [PASID_W-1:0] enc_disp_pasid;
  output reg enc_disp_priv;
  output reg [WQ_W-1:0] enc_disp_wq;
  input wire hold_ret_valid;
  input wire [WQ_W-1:0] hold_ret_wq;
  input wire [HANDLE_W-1:0] hold_ret_handle;
  input wire [WQ_NUM-1:0] cfg_wq_engine;
  input wire [WQ_NUM*WEIGHT_W-1:0] cfg_wq_weight;
  input wire [WQ_NUM*QUANTUM_W-1:0] cfg_wq_quantum;
  input wire [PERIOD_W-1:0] cfg_salt_period;
  input wire [WQ_NUM-1:0] cfg_wq_pr_enable;
  input wire dec_pr_full;
  input wire enc_pr_full;

  // Buckets of all work queues
  localparam QBUCKET_NUM = WQ_NUM * BUCKET_NUM;
  localparam QBUCKET_W = WQ_W + BUCKET_W;

  // Flow record fields
  localparam REC_BUCKET_LSB = 0;
  localparam REC_COUNT_LSB = REC_BUCKET_LSB + BUCKET_W;
  localparam REC_PCOUNT_LSB = REC_COUNT_LSB + FLOW_COUNT_W;
  localparam REC_PBUCKET_LSB = REC_PCOUNT_LSB + FLOW_COUNT_W;
  localparam REC_PHEAD_LSB = REC_PBUCKET_LSB + BUCKET_W;
  localparam REC_PTAIL_LSB = REC_PHEAD_LSB + SLOT_W;
  localparam REC_HOLD_LSB = REC_PTAIL_LSB + SLOT_W;
  localparam FLOW_REC_W = REC_HOLD_LSB + HOLD_W;

  // Dispatch states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_IDLE = 4'd0;
  localparam [STATE_W-1:0] S_TURN = 4'd1;
  localparam [STATE_W-1:0] S_DEFICIT = 4'd2;
  localparam [STATE_W-1:0] S_HEAD = 4'd3;
  localparam [STATE_W-1:0] S_EVAL = 4'd4;
  localparam [STATE_W-1:0] S_COMMIT = 4'd5;
  localparam [STATE_W-1:0] S_DONE = 4'd6;
  localparam [STATE_W-1:0] S_SCAN = 4'd7;
  localparam [STATE_W-1:0] S_LOAD = 4'd8;

  // Bucket search in groups of eight, or in two groups below 16 buckets
  localparam GROUP_SIZE = (BUCKET_NUM < 16) ? BUCKET_NUM / 2 : 8;
  localparam GROUP_NUM = BUCKET_NUM / GROUP_SIZE;
  localparam MEMBER_W = $clog2(GROUP_SIZE);
  localparam GROUP_W = BUCKET_W - MEMBER_W;

  localparam [FLOW_COUNT_W-1:0] COUNT_ONE = 1;
  localparam [HOLD_W-1:0] HOLD_ONE = 1;
  localparam [HOLD_W-1:0] HOLD_FULL = BUCKET_HOLD_MAX;
  localparam [BUCKET_HELD_W-1:0] HELD_ONE = 1;
  localparam [BUCKET_HELD_W-1:0] HELD_FULL = BUCKET_HOLD_MAX;
  localparam [WQ_NUM-1:0] WQ_ONE = 1;

  // Bucket lists
  // Heads and tails are wide registers, not RAMs, because the write stage
  // reads and writes up to two buckets of each in one cycle.
  reg [QBUCKET_NUM*SLOT_W-1:0] bucket_head;
  reg [QBUCKET_NUM*SLOT_W-1:0] bucket_tail;
  reg [QBUCKET_NUM-1:0] bucket_busy;
  reg [QBUCKET_NUM-1:0] deficit_valid;
  reg [FLOW_NUM-1:0] flow_valid;

  // Per work queue scheduling state
  reg [SALT_W-1:0] salt[0:WQ_NUM-1];
  reg [PERIOD_W-1:0] rotate_count[0:WQ_NUM-1];
  reg [BUCKET_W-1:0] drr_bucket[0:WQ_NUM-1];
  reg [WQ_NUM-1:0] drr_turn;
  reg [DEFICIT_W-1:0] drr_deficit[0:WQ_NUM-1];
  reg [WQ_W-1:0] wrr_wq[0:1];
  reg [WEIGHT_W-1:0] wrr_credit[0:1];
  reg last_engine;

  // Dispatch state machine
  reg [STATE_W-1:0] state;
  reg fsm_engine;
  reg [WQ_W-1:0] fsm_wq;
  reg [BUCKET_W-1:0] fsm_bucket;
  reg [SLOT_W-1:0] fsm_slot;
  reg [HANDLE_W-1:0] fsm_handle;
  reg [COST_W-1:0] fsm_cost;
  reg snoop_hit;
  reg [SLOT_W-1:0] snoop_slot;

  // Bucket search, registered in S_SCAN and finished in S_TURN
  reg [BUCKET_NUM-1:0] sfq_map_s1;
  reg [BUCKET_NUM-1:0] sfq_after_s1;
  reg [GROUP_NUM-1:0] sfq_map_groups_s1;
  reg [GROUP_NUM-1:0] sfq_after_groups_s1;
  reg [BUCKET_W-1:0] sfq_from_s1;
  reg sfq_keep_s1;

  // Arrival register
  reg arrival_valid;
  reg [WQ_W-1:0] arrival_wq;
  reg [HANDLE_W-1:0] arrival_handle;
  reg [PASID_W-1:0] arrival_pasid;
  reg arrival_priv;
  reg [DESC_W-1:0] arrival_desc;
  reg [BUCKET_W-1:0] arrival_bucket;
  reg arrival_engine;
  wire [COST_W-1:0] arrival_cost;
  wire [BUCKET_W-1:0] enq_bucket;

  // Update pipeline, read stage
  wire disp_req;
  wire disp_grant;
  wire ret_grant;
  wire r_valid;
  wire [FLOW_W-1:0] r_flow;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only, because the portal counts the slots
  wire alloc_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] alloc_slot;
  wire [SLOT_W-1:0] next_eff;

  // Update pipeline, write stage
  reg w_enq;
  reg w_disp;
  reg w_ret;
  reg [FLOW_W-1:0] w_flow;
  reg w_flow_valid;
  reg [WQ_W-1:0] w_wq;
  reg [HANDLE_W-1:0] w_handle;
  reg [BUCKET_W-1:0] w_bucket;
  reg [COST_W-1:0] w_cost;
  reg [SLOT_W-1:0] w_slot;
  reg [SLOT_W-1:0] w_next;
  reg w_engine;
  reg fwd_valid;
  reg [FLOW_W-1:0] fwd_flow;
  reg [FLOW_REC_W-1:0] fwd_rec;
  wire [FLOW_REC_W-1:0] flow_rdata;
  wire [FLOW_REC_W-1:0] rec_in;
  reg [FLOW_REC_W-1:0] rec_out;
  wire [BUCKET_W-1:0] rec_bucket;
  wire [FLOW_COUNT_W-1:0] rec_count;
  wire [FLOW_COUNT_W-1:0] rec_pcount;
  wire [BUCKET_W-1:0] rec_pbucket;
  wire [SLOT_W-1:0] rec_phead;
  wire [SLOT_W-1:0] rec_ptail;
  wire [HOLD_W-1:0] rec_hold;
  wire [QBUCKET_W-1:0] enq_qbucket;
  wire [QBUCKET_W-1:0] disp_qbucket;
  wire [QBUCKET_W-1:0] splice_qbucket;
  wire [SLOT_W-1:0] enq_tail;
  wire [SLOT_W-1:0] disp_tail;
  wire [SLOT_W-1:0] splice_tail;
  wire [SLOT_W-1:0] fsm_head;
  wire park;
  wire last_in_bucket;
  wire splice;
  wire next_we;
  wire [SLOT_W-1:0] next_waddr;
  wire [SLOT_W-1:0] next_wdata;
  wire [SLOT_W-1:0] next_rdata;
  wire [META_W-1:0] meta_rdata;
  wire [STORE_W-1:0] store_rdata;
  wire [DEFICIT_W-1:0] deficit_rdata;

  // Decode jobs held by the flows of each bucket, and the retirements
  // waiting for the update pipeline
  reg [QBUCKET_NUM*BUCKET_HELD_W-1:0] bucket_held;
  reg sfq_ret_valid_s1;
  reg [FLOW_W-1:0] sfq_ret_flow_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only, because the job unit bounds the returns
  wire ret_in_ready;
  wire [RET_W:0] ret_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ret_pending;
  wire [FLOW_W-1:0] ret_flow;
  wire move;
  wire transfer;
  wire hold_inc;
  wire held_add_en;
  wire held_sub_en;
  wire [BUCKET_W-1:0] held_to;
  wire [QBUCKET_W-1:0] held_add_qbucket;
  wire [QBUCKET_W-1:0] held_sub_qbucket;
  wire [BUCKET_HELD_W-1:0] held_add;
  wire [BUCKET_HELD_W-1:0] held_sub;
  wire [QBUCKET_NUM-1:0] bucket_full;
  wire [QBUCKET_NUM-1:0] bucket_open;

  // Dispatch selection
  wire [WQ_NUM-1:0] wq_busy;
  wire [WQ_NUM-1:0] wq_open;
  wire [WQ_NUM-1:0] dec_holds_wq;
  wire [WQ_NUM-1:0] enc_holds_wq;
  reg sfq_dec_pr_taken_s1;
  reg sfq_enc_pr_taken_s1;
  wire dec_pr_block;
  wire enc_pr_block;
  wire [WQ_NUM-1:0] wq_ready_dec;
  wire [WQ_NUM-1:0] wq_ready_enc;
  wire [WQ_NUM-1:0] eligible_dec;
  wire [WQ_NUM-1:0] eligible_enc;
  wire can_dec;
  wire can_enc;
  wire pick_engine;
  wire [WQ_NUM-1:0] pick_eligible;
  wire [WQ_W-1:0] pick_current;
  wire pick_keep;
  wire [WQ_W-1:0] pick_wq;
  wire [WEIGHT_W-1:0] pick_weight;
  wire [QBUCKET_W-1:0] fsm_qbucket;
  wire [BUCKET_NUM-1:0] fsm_map;
  wire [BUCKET_W-1:0] fsm_from;
  wire [BUCKET_NUM-1:0] fsm_after;
  wire map_empty;
  wire [BUCKET_W-1:0] turn_next;
  wire [QUANTUM_W-1:0] fsm_quantum;
  wire [DEFICIT_W-1:0] fsm_deficit;
  wire [QUANTUM_W-1:0] quantum_eff;
  wire deficit_we;
  wire deficit_re;
  wire meta_re;
  integer index;

  // Stop elaboration at an illegal bucket count
  // The check instances a module that does not exist, which every tool
  // refuses, because Verilog-2005 has no elaboration-time error task.
  generate
    if ((BUCKET_NUM < 4) || (BUCKET_W > PASID_W) || (BUCKET_NUM != (1 << BUCKET_W)) ||
        (GROUP_NUM != (1 << GROUP_W)) || (GROUP_SIZE != (1 << MEMBER_W))) begin : g_illegal_size
      lgz_sfq_illegal_bucket_num u_stop ();
    end
  endgenerate

  // Mark every group that has a set bit
  function [GROUP_NUM-1:0] group_summary;
    input [BUCKET_NUM-1:0] map;
    integer group;
    begin
      for (group = 0; group < GROUP_NUM; group = group + 1) begin
        group_summary[group] = |map[group*GROUP_SIZE+:GROUP_SIZE];
      end
    end
  endfunction

  // Find the lowest set bit, first among the groups and then in the group
  function [BUCKET_W-1:0] first_bucket;
    input [BUCKET_NUM-1:0] map;
    input [GROUP_NUM-1:0] groups;
    reg [GROUP_W-1:0] group;
    reg [GROUP_SIZE-1:0] members;
    reg [MEMBER_W-1:0] member;
    integer index_g;
    integer index_m;
    begin
      group = {GROUP_W{1'b0}};
      for (index_g = GROUP_NUM - 1; index_g >= 0; index_g = index_g - 1) begin
        if (groups[index_g]) group = index_g[GROUP_W-1:0];
      end
      members = map[group*GROUP_SIZE+:GROUP_SIZE];
      member  = {MEMBER_W{1'b0}};
      for (index_m = GROUP_SIZE - 1; index_m >= 0; index_m = index_m - 1) begin
        if (members[index_m]) member = index_m[MEMBER_W-1:0];
      end
      first_bucket = {group, member};
    end
  endfunction

  function [WQ_W-1:0] next_wq;
    input [WQ_NUM-1:0] map;
    input [WQ_W-1:0] from;
    reg found;
    reg [WQ_W-1:0] probe;
    integer step;
    begin
      found   = 1'b0;
      next_wq = from;
      for (step = 1; step <= WQ_NUM; step = step + 1) begin
        probe = from + step[WQ_W-1:0];
        if (!found && map[probe]) begin
          found   = 1'b1;
          next_wq = probe;
        end
      end
    end
  endfunction

  // Step the salt LFSR
  function [SALT_W-1:0] salt_step;
    input [SALT_W-1:0] value;
    begin
      salt_step = {value[SALT_W-2:0], value[15] ^ value[13] ^ value[12] ^ value[10]};
    end
  endfunction

  // Hash the enqueue at the port
  lgz_sfq_hash #(
      .BUCKET_W(BUCKET_W)
  ) u_hash (
      .pasid (enq_pasid),
      .salt  (salt[enq_wq]),
      .bucket(enq_bucket)
  );

  // Register the enqueue before the store
  // The valid and handle come late from the portal's decision, so the
  // enqueue enters the read stage one cycle after the port. The data
  // registers load every cycle to keep the valid off their enables.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) arrival_valid <= 1'b0;
    else arrival_valid <= enq_valid;
  end

  always @(posedge clk) begin
    arrival_wq <= enq_wq;
    arrival_handle <= enq_handle;
    arrival_pasid <= enq_pasid;
    arrival_priv <= enq_priv;
    arrival_desc <= enq_desc;
    arrival_bucket <= enq_bucket;
    arrival_engine <= cfg_wq_engine[enq_wq];
  end

  // Cost the job from the arrival register
  // The cost logic takes most of a cycle, so it starts from a register
  // rather than behind the port's input delay.
  lgz_sfq_cost u_cost (
      .desc  (arrival_desc),
      .engine(arrival_engine),
      .cost  (arrival_cost)
  );

  // Give the read stage to an enqueue first, then to a retirement
  assign disp_req = (state == S_COMMIT);
  assign ret_grant = ret_pending && !arrival_valid;
  assign disp_grant = disp_req && !arrival_valid && !ret_pending;
  assign r_valid = arrival_valid || ret_grant || disp_grant;
  assign r_flow = arrival_valid ? {arrival_wq, arrival_handle} : ret_pending ? ret_flow : {fsm_wq, fsm_handle};

  lgz_sfq_free u_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (arrival_valid),
      .alloc_valid  (alloc_valid),
      .alloc_slot   (alloc_slot),
      .release_valid(w_disp),
      .release_slot (w_slot)
  );

  lgz_ram_sp #(
      .DEPTH (SLOT_NUM),
      .WIDTH (STORE_W),
      .ADDR_W(SLOT_W)
  ) u_store (
      .clk  (clk),
      .ce   (arrival_valid || disp_grant),
      .we   (arrival_valid),
      .addr (arrival_valid ? alloc_slot : fsm_slot),
      .wdata({arrival_priv, arrival_pasid, arrival_desc}),
      .rdata(store_rdata)
  );

  lgz_ram_1r1w #(
      .DEPTH (FLOW_NUM),
      .WIDTH (FLOW_REC_W),
      .ADDR_W(FLOW_W)
  ) u_flow (
      .clk  (clk),
      .re   (r_valid),
      .raddr(r_flow),
      .rdata(flow_rdata),
      .we   (w_enq || w_disp || w_ret),
      .waddr(w_flow),
      .wdata(rec_out)
  );

  // Take a next pointer written in this cycle, then one written since the read
  assign next_eff = (next_we && (next_waddr == fsm_slot)) ? next_wdata :
                    snoop_hit ? snoop_slot : next_rdata;

  // Register the read stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_enq  <= 1'b0;
      w_disp <= 1'b0;
      w_ret  <= 1'b0;
    end else begin
      w_enq  <= arrival_valid;
      w_disp <= disp_grant;
      w_ret  <= ret_grant;
    end
  end

  always @(posedge clk) begin
    if (r_valid) begin
      w_flow <= r_flow;
      w_flow_valid <= flow_valid[r_flow];
    end
    if (arrival_valid) begin
      w_wq <= arrival_wq;
      w_handle <= arrival_handle;
      w_bucket <= arrival_bucket;
      w_cost <= arrival_cost;
      w_slot <= alloc_slot;
    end else if (disp_grant) begin
      w_wq <= fsm_wq;
      w_handle <= fsm_handle;
      w_bucket <= fsm_bucket;
      w_slot <= fsm_slot;
      w_next <= next_eff;
      w_engine <= fsm_engine;
    end else if (ret_grant) begin
      w_wq <= ret_flow[FLOW_W-1-:WQ_W];
    end
  end

  // Forward the record written in the cycle of this record's read
  assign rec_in = (fwd_valid && (fwd_flow == w_flow)) ? fwd_rec :
                  w_flow_valid ? flow_rdata : {FLOW_REC_W{1'b0}};
  assign rec_bucket = rec_in[REC_BUCKET_LSB+:BUCKET_W];
  assign rec_count = rec_in[REC_COUNT_LSB+:FLOW_COUNT_W];
  assign rec_pcount = rec_in[REC_PCOUNT_LSB+:FLOW_COUNT_W];
  assign rec_pbucket = rec_in[REC_PBUCKET_LSB+:BUCKET_W];
  assign rec_phead = rec_in[REC_PHEAD_LSB+:SLOT_W];
  assign rec_ptail = rec_in[REC_PTAIL_LSB+:SLOT_W];
  assign rec_hold = rec_in[REC_HOLD_LSB+:HOLD_W];

  // Look up the buckets of this update
  assign enq_tail = bucket_tail[enq_qbucket*SLOT_W+:SLOT_W];
  assign disp_tail = bucket_tail[disp_qbucket*SLOT_W+:SLOT_W];
  assign splice_tail = bucket_tail[splice_qbucket*SLOT_W+:SLOT_W];
  assign fsm_head = bucket_head[fsm_qbucket*SLOT_W+:SLOT_W];

  // Park behind the flow's old bucket or behind earlier parked jobs
  assign enq_qbucket = {w_wq, w_bucket};
  assign park = ((rec_count != {FLOW_COUNT_W{1'b0}}) && (rec_bucket != w_bucket)) ||
                (rec_pcount != {FLOW_COUNT_W{1'b0}});

  // Splice the parked list when the old bucket's last job leaves
  assign disp_qbucket = {w_wq, w_bucket};
  assign splice_qbucket = {w_wq, rec_pbucket};
  assign last_in_bucket = (disp_tail == w_slot);
  assign splice = (rec_count == COUNT_ONE) && (rec_pcount != {FLOW_COUNT_W{1'b0}});

  // Link one next pointer
  assign next_we = (w_enq && park && (rec_pcount != {FLOW_COUNT_W{1'b0}})) ||
                   (w_enq && !park && bucket_busy[enq_qbucket]) ||
                   (w_disp && splice && bucket_busy[splice_qbucket]);
  assign next_waddr = w_enq ? (park ? rec_ptail : enq_tail) : splice_tail;
  assign next_wdata = w_enq ? w_slot : rec_phead;

  lgz_ram_1r1w #(
      .DEPTH (SLOT_NUM),
      .WIDTH (SLOT_W),
      .ADDR_W(SLOT_W)
  ) u_next (
      .clk  (clk),
      .re   (meta_re),
      .raddr(fsm_head),
      .rdata(next_rdata),
      .we   (next_we),
      .waddr(next_waddr),
      .wdata(next_wdata)
  );

  lgz_ram_1r1w #(
      .DEPTH (SLOT_NUM),
      .WIDTH (META_W),
      .ADDR_W(SLOT_W)
  ) u_meta (
      .clk  (clk),
      .re   (meta_re),
      .raddr(fsm_head),
      .rdata(meta_rdata),
      .we   (w_enq),
      .waddr(w_slot),
      .wdata({w_handle, w_cost})
  );

  // Build the new flow record
  always @(*) begin
    rec_out = rec_in;
    if (w_enq) begin
      if (park) begin
        if (rec_pcount == {FLOW_COUNT_W{1'b0}}) begin
          rec_out[REC_PHEAD_LSB+:SLOT_W] = w_slot;
          rec_out[REC_PBUCKET_LSB+:BUCKET_W] = w_bucket;
        end
        rec_out[REC_PTAIL_LSB+:SLOT_W] = w_slot;
        rec_out[REC_PCOUNT_LSB+:FLOW_COUNT_W] = rec_pcount + 1'b1;
      end else begin
        rec_out[REC_BUCKET_LSB+:BUCKET_W] = w_bucket;
        rec_out[REC_COUNT_LSB+:FLOW_COUNT_W] = rec_count + 1'b1;
      end
    end else if (w_disp) begin
      if (splice) begin
        rec_out[REC_BUCKET_LSB+:BUCKET_W] = rec_pbucket;
        rec_out[REC_COUNT_LSB+:FLOW_COUNT_W] = rec_pcount;
        rec_out[REC_PCOUNT_LSB+:FLOW_COUNT_W] = {FLOW_COUNT_W{1'b0}};
      end else begin
        rec_out[REC_COUNT_LSB+:FLOW_COUNT_W] = rec_count - 1'b1;
      end
      if (hold_inc) rec_out[REC_HOLD_LSB+:HOLD_W] = rec_hold + HOLD_ONE;
    end else begin
      rec_out[REC_HOLD_LSB+:HOLD_W] = rec_hold - HOLD_ONE;
    end
  end

  // Update heads and tails
  always @(posedge clk) begin
    if (w_enq && !park) begin
      if (!bucket_busy[enq_qbucket]) bucket_head[enq_qbucket*SLOT_W+:SLOT_W] <= w_slot;
      bucket_tail[enq_qbucket*SLOT_W+:SLOT_W] <= w_slot;
    end
    if (w_disp) begin
      if (!last_in_bucket) bucket_head[disp_qbucket*SLOT_W+:SLOT_W] <= w_next;
      if (splice) begin
        if (!bucket_busy[splice_qbucket]) bucket_head[splice_qbucket*SLOT_W+:SLOT_W] <= rec_phead;
        bucket_tail[splice_qbucket*SLOT_W+:SLOT_W] <= rec_ptail;
      end
    end
  end

  // Update occupancy, flow validity and the forwarding register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_busy <= {QBUCKET_NUM{1'b0}};
      flow_valid <= {FLOW_NUM{1'b0}};
      fwd_valid <= 1'b0;
      fwd_flow <= {FLOW_W{1'b0}};
      fwd_rec <= {FLOW_REC_W{1'b0}};
    end else begin
      if (w_enq && !park) bucket_busy[enq_qbucket] <= 1'b1;
      if (w_disp && last_in_bucket) bucket_busy[disp_qbucket] <= 1'b0;
      if (w_disp && splice) bucket_busy[splice_qbucket] <= 1'b1;
      if (w_enq || w_disp) flow_valid[w_flow] <= 1'b1;
      fwd_valid <= w_enq || w_disp || w_ret;
      fwd_flow  <= w_flow;
      fwd_rec   <= rec_out;
    end
  end

  // Rotate the salt every period of dispatches
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < WQ_NUM; index = index + 1) begin
        salt[index] <= SALT_SEED ^ index[SALT_W-1:0];
        rotate_count[index] <= {PERIOD_W{1'b0}};
      end
    end else if (w_disp && (cfg_salt_period != {PERIOD_W{1'b0}})) begin
      if (rotate_count[w_wq] + 1'b1 >= cfg_salt_period) begin
        salt[w_wq] <= salt_step(salt[w_wq]);
        rotate_count[w_wq] <= {PERIOD_W{1'b0}};
      end else begin
        rotate_count[w_wq] <= rotate_count[w_wq] + 1'b1;
      end
    end
  end

  // Report the freed slot to the portal
  assign deq_dec_valid = w_disp && !w_engine;
  assign deq_dec_wq = w_wq;
  assign deq_enc_valid = w_disp && w_engine;
  assign deq_enc_wq = w_wq;

  // Register the retirements from the job unit and queue them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sfq_ret_valid_s1 <= 1'b0;
    else sfq_ret_valid_s1 <= hold_ret_valid;
  end

  always @(posedge clk) begin
    sfq_ret_flow_s1 <= {hold_ret_wq, hold_ret_handle};
  end

  // Size the queue for every decode job that can be counted at once
  // A dispatch enters the read stage only with the queue empty, and no job
  // is counted between dispatches without one, so the queue never holds
  // more than the output register and the job unit's decoder entries.
  lgz_fifo #(
      .WIDTH (FLOW_W),
      .DEPTH (RET_NUM),
      .ADDR_W(RET_W)
  ) u_ret (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sfq_ret_valid_s1),
      .in_ready (ret_in_ready),
      .in_data  (sfq_ret_flow_s1),
      .out_valid(ret_pending),
      .out_ready(ret_grant),
      .out_data (ret_flow),
      .count    (ret_count)
  );

  // Count each bucket's held decode jobs in the flows' present buckets
  // A flow that moves at an enqueue or a splice takes its held jobs along,
  // and a decoder dispatch adds one in the bucket the flow ends in. The
  // count of a bucket is at most the 15 decode jobs that the output
  // register and the job unit's decoder entries can hold.
  assign move = w_enq && !park && (rec_bucket != w_bucket);
  assign transfer = move || (w_disp && splice);
  assign hold_inc = w_disp && !w_engine;
  assign held_add_en = transfer || hold_inc;
  assign held_sub_en = transfer || w_ret;
  assign held_to = (w_disp && splice) ? rec_pbucket : w_bucket;
  assign held_add_qbucket = {w_wq, held_to};
  assign held_sub_qbucket = {w_wq, rec_bucket};
  assign held_add = (transfer ? {{(BUCKET_HELD_W - HOLD_W) {1'b0}}, rec_hold} : {BUCKET_HELD_W{1'b0}}) +
      (hold_inc ? HELD_ONE : {BUCKET_HELD_W{1'b0}});
  assign held_sub = transfer ? {{(BUCKET_HELD_W - HOLD_W) {1'b0}}, rec_hold} : HELD_ONE;

  genvar qbucket;
  generate
    for (qbucket = 0; qbucket < QBUCKET_NUM; qbucket = qbucket + 1) begin : g_held
      localparam [QBUCKET_W-1:0] INDEX = qbucket;
      wire add_hit = held_add_en && (held_add_qbucket == INDEX);
      wire sub_hit = held_sub_en && (held_sub_qbucket == INDEX);
      wire [BUCKET_HELD_W-1:0] count = bucket_held[qbucket*BUCKET_HELD_W+:BUCKET_HELD_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) bucket_held[qbucket*BUCKET_HELD_W+:BUCKET_HELD_W] <= {BUCKET_HELD_W{1'b0}};
        else if (add_hit || sub_hit)
          bucket_held[qbucket*BUCKET_HELD_W+:BUCKET_HELD_W] <= count +
              (add_hit ? held_add : {BUCKET_HELD_W{1'b0}}) - (sub_hit ? held_sub : {BUCKET_HELD_W{1'b0}});
      end

      assign bucket_full[qbucket] = (count >= HELD_FULL);
    end
  endgenerate

  assign bucket_open = bucket_busy & ~bucket_full;

  // Flag the work queues with jobs, and those with a bucket open to the decoder
  genvar queue;
  generate
    for (queue = 0; queue < WQ_NUM; queue = queue + 1) begin : g_wq_busy
      assign wq_busy[queue] = |bucket_busy[queue*BUCKET_NUM+:BUCKET_NUM];
      assign wq_open[queue] = |bucket_open[queue*BUCKET_NUM+:BUCKET_NUM];
    end
  endgenerate

  // Note each page request job that the job unit takes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfq_dec_pr_taken_s1 <= 1'b0;
      sfq_enc_pr_taken_s1 <= 1'b0;
    end else begin
      sfq_dec_pr_taken_s1 <= dec_disp_valid && dec_disp_ready && cfg_wq_pr_enable[dec_disp_wq];
      sfq_enc_pr_taken_s1 <= enc_disp_valid && enc_disp_ready && cfg_wq_pr_enable[enc_disp_wq];
    end
  end

  // Hold back page request work queues while their engine's pool is full
  // A descriptor in the output register is not yet in the job unit's count,
  // so it blocks the pool as well, and so does one taken in the cycle before,
  // which keeps the count within the pool even if the full flag comes from a
  // register.
  assign dec_pr_block = dec_pr_full || sfq_dec_pr_taken_s1 ||
                        (dec_disp_valid && cfg_wq_pr_enable[dec_disp_wq]);
  assign enc_pr_block = enc_pr_full || sfq_enc_pr_taken_s1 ||
                        (enc_disp_valid && cfg_wq_pr_enable[enc_disp_wq]);
  assign wq_ready_dec = ~(cfg_wq_pr_enable & {WQ_NUM{dec_pr_block}});
  assign wq_ready_enc = ~(cfg_wq_pr_enable & {WQ_NUM{enc_pr_block}});

  // Hold back a work queue while the other engine's output holds one of its jobs
  // A rebound work queue would otherwise pass its older job to the other engine,
  // and the job unit orders a flow only among the jobs in its table.
  assign dec_holds_wq = dec_disp_valid ? (WQ_ONE << dec_disp_wq) : {WQ_NUM{1'b0}};
  assign enc_holds_wq = enc_disp_valid ? (WQ_ONE << enc_disp_wq) : {WQ_NUM{1'b0}};

  // Choose an engine with a free output and a waiting work queue
  assign eligible_dec = wq_open & ~cfg_wq_engine & wq_ready_dec & ~enc_holds_wq;
  assign eligible_enc = wq_busy & cfg_wq_engine & wq_ready_enc & ~dec_holds_wq;
  assign can_dec = (|eligible_dec) && !dec_disp_valid;
  assign can_enc = (|eligible_enc) && !enc_disp_valid;
  assign pick_engine = (can_dec && can_enc) ? !last_engine : can_enc;

  // Stay on the current work queue while it has credit
  assign pick_eligible = pick_engine ? eligible_enc : eligible_dec;
  assign pick_current = wrr_wq[pick_engine];
  assign pick_keep = pick_eligible[pick_current] && (wrr_credit[pick_engine] != {WEIGHT_W{1'b0}});
  assign pick_wq = pick_keep ? pick_current : next_wq(pick_eligible, pick_current);
  assign pick_weight = cfg_wq_weight[pick_wq*WEIGHT_W+:WEIGHT_W];

  // Look at the current bucket of the chosen work queue
  assign fsm_qbucket = {fsm_wq, fsm_bucket};
  assign fsm_map = fsm_engine ? bucket_busy[fsm_wq*BUCKET_NUM+:BUCKET_NUM] :
                   bucket_open[fsm_wq*BUCKET_NUM+:BUCKET_NUM];
  assign fsm_from = drr_bucket[fsm_wq];

  // Keep the busy buckets above the current one
  assign fsm_after = fsm_map & (({BUCKET_NUM{1'b1}} << fsm_from) << 1);

  // Take the next open bucket in index order, wrapping round to the lowest
  // The map was taken in S_SCAN, and a flow that moves at an enqueue can
  // close a bucket in any cycle, so the map can be empty although S_IDLE
  // saw an open bucket. S_TURN then ends the pass without a turn. A bucket
  // that closes after S_SCAN still serves its head, because that flow's
  // held jobs were below the limit in the map and only its own dispatch
  // raises them.
  assign map_empty = !(|sfq_map_groups_s1);
  assign turn_next = (|sfq_after_groups_s1) ? first_bucket(sfq_after_s1, sfq_after_groups_s1) :
                     first_bucket(sfq_map_s1, sfq_map_groups_s1);
  assign fsm_quantum = cfg_wq_quantum[fsm_wq*QUANTUM_W+:QUANTUM_W];
  assign fsm_deficit = drr_deficit[fsm_wq];

  // Treat a zero quantum as one cycle, so a turn always makes progress
  assign quantum_eff = (fsm_quantum == {QUANTUM_W{1'b0}}) ? {{(QUANTUM_W - 1) {1'b0}}, 1'b1} : fsm_quantum;

  assign deficit_re = (state == S_DEFICIT);
  assign deficit_we = (state == S_EVAL) && (fsm_deficit < {{(DEFICIT_W - COST_W) {1'b0}}, meta_rdata[COST_W-1:0]});
  assign meta_re = (state == S_HEAD);

  lgz_ram_1r1w #(
      .DEPTH (QBUCKET_NUM),
      .WIDTH (DEFICIT_W),
      .ADDR_W(QBUCKET_W)
  ) u_deficit (
      .clk  (clk),
      .re   (deficit_re),
      .raddr(fsm_qbucket),
      .rdata(deficit_rdata),
      .we   (deficit_we),
      .waddr(fsm_qbucket),
      .wdata(fsm_deficit)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      fsm_engine <= 1'b0;
      fsm_wq <= {WQ_W{1'b0}};
      fsm_bucket <= {BUCKET_W{1'b0}};
      fsm_slot <= {SLOT_W{1'b0}};
      fsm_handle <= {HANDLE_W{1'b0}};
      fsm_cost <= {COST_W{1'b0}};
      snoop_hit <= 1'b0;
      snoop_slot <= {SLOT_W{1'b0}};
      sfq_map_s1 <= {BUCKET_NUM{1'b0}};
      sfq_after_s1 <= {BUCKET_NUM{1'b0}};
      sfq_map_groups_s1 <= {GROUP_NUM{1'b0}};
      sfq_after_groups_s1 <= {GROUP_NUM{1'b0}};
      sfq_from_s1 <= {BUCKET_W{1'b0}};
      sfq_keep_s1 <= 1'b0;
      last_engine <= 1'b0;
      drr_turn <= {WQ_NUM{1'b0}};
      deficit_valid <= {QBUCKET_NUM{1'b0}};
      for (index = 0; index < WQ_NUM; index = index + 1) begin
        drr_bucket[index]  <= {BUCKET_W{1'b0}};
        drr_deficit[index] <= {DEFICIT_W{1'b0}};
      end
      for (index = 0; index < 2; index = index + 1) begin
        wrr_wq[index] <= {WQ_W{1'b0}};
        wrr_credit[index] <= {WEIGHT_W{1'b0}};
      end
    end else begin
      // Watch for a write to the next pointer of the slot in hand
      if (state == S_HEAD) begin
        snoop_hit  <= next_we && (next_waddr == fsm_head);
        snoop_slot <= next_wdata;
      end else if (next_we && (next_waddr == fsm_slot)) begin
        snoop_hit  <= 1'b1;
        snoop_slot <= next_wdata;
      end

      case (state)
        // Pick an engine and a work queue
        S_IDLE: begin
          if (can_dec || can_enc) begin
            fsm_engine <= pick_engine;
            fsm_wq <= pick_wq;
            last_engine <= pick_engine;
            wrr_wq[pick_engine] <= pick_wq;
            if (!pick_keep)
              wrr_credit[pick_engine] <= (pick_weight == {WEIGHT_W{1'b0}}) ? 1 : pick_weight;
            state <= S_SCAN;
          end
        end

        // Take the work queue's busy buckets and their group summaries
        S_SCAN: begin
          sfq_map_s1 <= fsm_map;
          sfq_after_s1 <= fsm_after;
          sfq_map_groups_s1 <= group_summary(fsm_map);
          sfq_after_groups_s1 <= group_summary(fsm_after);
          sfq_from_s1 <= fsm_from;
          sfq_keep_s1 <= drr_turn[fsm_wq] && fsm_map[fsm_from];
          state <= S_TURN;
        end

        // Keep the bucket while its turn lasts, else move on
        // A bucket that reached its limit loses its deficit like one that
        // emptied. Keeping it would let the deficit grow by a quantum on every
        // turn that the limit cuts short.
        S_TURN: begin
          if (sfq_keep_s1) begin
            fsm_bucket <= sfq_from_s1;
            state <= S_HEAD;
          end else begin
            if (drr_turn[fsm_wq]) deficit_valid[{fsm_wq, sfq_from_s1}] <= 1'b0;
            drr_turn[fsm_wq] <= 1'b0;
            if (map_empty) begin
              state <= S_IDLE;
            end else begin
              drr_bucket[fsm_wq] <= turn_next;
              fsm_bucket <= turn_next;
              state <= S_DEFICIT;
            end
          end
        end

        // Read the deficit that the new bucket carried
        S_DEFICIT: begin
          state <= S_LOAD;
        end

        // Start a turn with the carried deficit plus one quantum
        S_LOAD: begin
          drr_deficit[fsm_wq] <= (deficit_valid[fsm_qbucket] ? deficit_rdata : {DEFICIT_W{1'b0}}) +
              {1'b0, quantum_eff};
          drr_turn[fsm_wq] <= 1'b1;
          state <= S_HEAD;
        end

        // Read the head's cost and successor
        S_HEAD: begin
          fsm_slot <= fsm_head;
          state <= S_EVAL;
        end

        // Serve the head, or save the deficit and end the turn
        S_EVAL: begin
          if (deficit_we) begin
            deficit_valid[fsm_qbucket] <= 1'b1;
            drr_turn[fsm_wq] <= 1'b0;
            state <= S_SCAN;
          end else begin
            fsm_handle <= meta_rdata[COST_W+:HANDLE_W];
            fsm_cost <= meta_rdata[COST_W-1:0];
            state <= S_COMMIT;
          end
        end

        // Wait for a cycle without an enqueue
        S_COMMIT: begin
          if (disp_grant) begin
            drr_deficit[fsm_wq] <= fsm_deficit - {{(DEFICIT_W - COST_W) {1'b0}}, fsm_cost};
            wrr_credit[fsm_engine] <= wrr_credit[fsm_engine] - 1'b1;
            state <= S_DONE;
          end
        end

        // Let the write stage fill the output register
        default: begin
          state <= S_IDLE;
        end
      endcase
    end
  end

  // Hold each dispatch until it is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_disp_valid <= 1'b0;
      enc_disp_valid <= 1'b0;
    end else begin
      if (w_disp && !w_engine) dec_disp_valid <= 1'b1;
      else if (dec_disp_ready) dec_disp_valid <= 1'b0;
      if (w_disp && w_engine) enc_disp_valid <= 1'b1;
      else if (enc_disp_ready) enc_disp_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w_disp && !w_engine) begin
      dec_disp_desc <= store_rdata[DESC_W-1:0];
      dec_disp_pasid <= store_rdata[DESC_W+:PASID_W];
      dec_disp_priv <= store_rdata[STORE_W-1];
      dec_disp_handle <= w_handle;
      dec_disp_wq <= w_wq;
    end
    if (w_disp && w_engine) begin
      enc_disp_desc <= store_rdata[DESC_W-1:0];
      enc_disp_pasid <= store_rdata[DESC_W+:PASID_W];
      enc_disp_priv <= store_rdata[STORE_W-1];
      enc_disp_handle <= w_handle;
      enc_disp_wq <= w_wq;
    end
  end

endmodule
