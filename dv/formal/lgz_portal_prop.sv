// Portal proof harness

module lgz_portal_prop (
    input logic clk,
    input logic rst_n,
    input logic s_awvalid,
    input logic [7:0] s_awid,
    input logic [15:0] s_awaddr,
    input logic [7:0] s_awlen,
    input logic [2:0] s_awsize,
    input logic [1:0] s_awburst,
    input logic [21:0] s_awuser,
    input logic s_wvalid,
    input logic [511:0] s_wdata,
    input logic [63:0] s_wstrb,
    input logic s_wlast,
    input logic s_bready,
    input logic s_arvalid,
    input logic [7:0] s_arid,
    input logic [15:0] s_araddr,
    input logic [7:0] s_arlen,
    input logic [2:0] s_arsize,
    input logic [1:0] s_arburst,
    input logic s_rready,
    input logic [7:0] cfg_wq_enable,
    input logic [7:0] cfg_wq_engine,
    input logic [79:0] cfg_wq_limit,
    input logic ptab_req,
    input logic ptab_write,
    input logic [7:0] ptab_row,
    input logic ptab_wvalid,
    input logic [19:0] ptab_wpasid,
    input logic ptab_wenable,
    input logic ptab_wpriv,
    input logic [7:0] ptab_wopc,
    input logic [7:0] ptab_wwqmask,
    input logic [9:0] ptab_wquota,
    input logic ret_valid,
    input logic [7:0] ret_handle,
    input logic blk_valid,
    input logic blk_is_wq,
    input logic [7:0] blk_index,
    input logic deq_dec_valid,
    input logic [2:0] deq_dec_wq,
    input logic deq_enc_valid,
    input logic [2:0] deq_enc_wq,
    input logic [7:0] watch_in
);
  logic s_awready;
  logic s_wready;
  logic s_bvalid;
  logic [7:0] s_bid;
  logic [1:0] s_bresp;
  logic s_buser;
  logic s_arready;
  logic s_rvalid;
  logic [7:0] s_rid;
  logic [511:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast;
  logic ptab_ack;
  logic ptab_refused;
  logic ptab_rvalid;
  logic [19:0] ptab_rpasid;
  logic ptab_renable;
  logic ptab_rpriv;
  logic [7:0] ptab_ropc;
  logic [7:0] ptab_rwqmask;
  logic [9:0] ptab_rquota;
  logic [9:0] ptab_rcount;
  logic [79:0] wq_depth;
  logic enq_valid;
  logic [2:0] enq_wq;
  logic [7:0] enq_handle;
  logic [19:0] enq_pasid;
  logic enq_priv;
  logic [511:0] enq_desc;
  logic ev_accept;
  logic ev_retry;
  logic ev_malformed;
  logic ev_drop;
  logic plog_valid;
  logic [7:0] plog_code;
  logic [3:0] plog_reason;
  logic [2:0] plog_wq;
  logic [19:0] plog_pasid;

  lgz_portal u_portal (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_awvalid    (s_awvalid),
      .s_awready    (s_awready),
      .s_awid       (s_awid),
      .s_awaddr     (s_awaddr),
      .s_awlen      (s_awlen),
      .s_awsize     (s_awsize),
      .s_awburst    (s_awburst),
      .s_awuser     (s_awuser),
      .s_wvalid     (s_wvalid),
      .s_wready     (s_wready),
      .s_wdata      (s_wdata),
      .s_wstrb      (s_wstrb),
      .s_wlast      (s_wlast),
      .s_bvalid     (s_bvalid),
      .s_bready     (s_bready),
      .s_bid        (s_bid),
      .s_bresp      (s_bresp),
      .s_buser      (s_buser),
      .s_arvalid    (s_arvalid),
      .s_arready    (s_arready),
      .s_arid       (s_arid),
      .s_araddr     (s_araddr),
      .s_arlen      (s_arlen),
      .s_arsize     (s_arsize),
      .s_arburst    (s_arburst),
      .s_rvalid     (s_rvalid),
      .s_rready     (s_rready),
      .s_rid        (s_rid),
      .s_rdata      (s_rdata),
      .s_rresp      (s_rresp),
      .s_rlast      (s_rlast),
      .cfg_wq_enable(cfg_wq_enable),
      .cfg_wq_engine(cfg_wq_engine),
      .cfg_wq_limit (cfg_wq_limit),
      .ptab_req     (ptab_req),
      .ptab_write   (ptab_write),
      .ptab_row     (ptab_row),
      .ptab_wvalid  (ptab_wvalid),
      .ptab_wpasid  (ptab_wpasid),
      .ptab_wenable (ptab_wenable),
      .ptab_wpriv   (ptab_wpriv),
      .ptab_wopc    (ptab_wopc),
      .ptab_wwqmask (ptab_wwqmask),
      .ptab_wquota  (ptab_wquota),
      .ptab_ack     (ptab_ack),
      .ptab_refused (ptab_refused),
      .ptab_rvalid  (ptab_rvalid),
      .ptab_rpasid  (ptab_rpasid),
      .ptab_renable (ptab_renable),
      .ptab_rpriv   (ptab_rpriv),
      .ptab_ropc    (ptab_ropc),
      .ptab_rwqmask (ptab_rwqmask),
      .ptab_rquota  (ptab_rquota),
      .ptab_rcount  (ptab_rcount),
      .wq_depth     (wq_depth),
      .ret_valid    (ret_valid),
      .ret_handle   (ret_handle),
      .blk_valid    (blk_valid),
      .blk_is_wq    (blk_is_wq),
      .blk_index    (blk_index),
      .enq_valid    (enq_valid),
      .enq_wq       (enq_wq),
      .enq_handle   (enq_handle),
      .enq_pasid    (enq_pasid),
      .enq_priv     (enq_priv),
      .enq_desc     (enq_desc),
      .deq_dec_valid(deq_dec_valid),
      .deq_dec_wq   (deq_dec_wq),
      .deq_enc_valid(deq_enc_valid),
      .deq_enc_wq   (deq_enc_wq),
      .ev_accept    (ev_accept),
      .ev_retry     (ev_retry),
      .ev_malformed (ev_malformed),
      .ev_drop      (ev_drop),
      .plog_valid   (plog_valid),
      .plog_code    (plog_code),
      .plog_reason  (plog_reason),
      .plog_wq      (plog_wq),
      .plog_pasid   (plog_pasid)
  );

  logic started;
  logic [7:0] watch;
  logic [9:0] row_count;
  logic [9:0] used_slots;
  logic [10:0] shadow_row;
  logic [10:0] shadow_slots;
  logic [10:0] shadow_wq[0:7];
  logic [13:0] depth_sum;
  logic ret_watch;
  logic refused_write;
  logic quiet;
  logic past_ok;
  logic past_refused;
  logic past_enq;
  logic past_quiet;
  logic past_enq_watch;
  logic [2:0] past_enq_wq;
  logic [9:0] past_row_count;
  logic [9:0] past_used_slots;
  logic [79:0] past_depth;

  // Read the row and slot counts through the hierarchy, because no port carries them
  assign row_count = u_portal.u_table.row_count[watch];
  assign used_slots = u_portal.used_slots;
  assign ret_watch = ret_valid && (ret_handle == watch);
  assign refused_write = ev_retry || ev_malformed;
  assign quiet = !ret_valid && !deq_dec_valid && !deq_enc_valid;

  always @(*) begin
    depth_sum = '0;
    for (int q = 0; q < 8; q++) depth_sum = depth_sum + 14'(wq_depth[q*10+:10]);
  end

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Take the watched row from an input in the first cycle and hold it, because the
  // SystemVerilog reader ignores the anyconst attribute
  always @(posedge clk) if (!started) watch <= watch_in;

  // Retire and dequeue only what was accepted
  always @(*) begin
    if (started && rst_n) begin
      assume (!ret_watch || (shadow_row != '0));
      assume (!deq_dec_valid || (wq_depth[deq_dec_wq*10+:10] != '0));
      assume (!deq_enc_valid || (wq_depth[deq_enc_wq*10+:10] != '0));
      assume (!(deq_dec_valid && deq_enc_valid && (deq_dec_wq == deq_enc_wq)));
    end
  end

  // Count accepts, retirements and dequeues
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_row   <= '0;
      shadow_slots <= '0;
      for (int q = 0; q < 8; q++) shadow_wq[q] <= '0;
    end else begin
      shadow_row   <= shadow_row + 11'(enq_valid && (enq_handle == watch)) - 11'(ret_watch);
      shadow_slots <= shadow_slots + 11'(enq_valid) - 11'(deq_dec_valid) - 11'(deq_enc_valid);
      for (int q = 0; q < 8; q++) begin
        shadow_wq[q] <= shadow_wq[q] + 11'(enq_valid && (enq_wq == q)) - 11'(deq_dec_valid && (deq_dec_wq == q)) -
            11'(deq_enc_valid && (deq_enc_wq == q));
      end
    end
  end

  // Keep the previous cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_ok <= 1'b0;
      past_refused <= 1'b0;
      past_enq <= 1'b0;
      past_quiet <= 1'b0;
      past_enq_watch <= 1'b0;
      past_enq_wq <= '0;
      past_row_count <= '0;
      past_used_slots <= '0;
      past_depth <= '0;
    end else begin
      past_ok <= started;
      past_refused <= refused_write;
      past_enq <= enq_valid;
      past_quiet <= quiet;
      past_enq_watch <= enq_valid && (enq_handle == watch);
      past_enq_wq <= enq_wq;
      past_row_count <= row_count;
      past_used_slots <= used_slots;
      past_depth <= wq_depth;
    end
  end

  // Check the counts
  always @(*) begin
    if (started && rst_n) begin
      a_row_count : assert ((shadow_row < 11'd1024) && (11'(row_count) == shadow_row));
      a_slot_count : assert ((used_slots <= 10'd512) && (11'(used_slots) == shadow_slots));
      a_slot_sum : assert (14'(used_slots) == depth_sum);
      a_accept_only : assert (enq_valid == ev_accept);
    end
  end

  for (genvar q = 0; q < 8; q++) begin : g_wq
    always @(*) begin
      if (started && rst_n) a_wq_count : assert (11'(wq_depth[q*10+:10]) == shadow_wq[q]);
    end
  end

  // Check what one decision changed
  always @(*) begin
    if (started && rst_n && past_ok && past_quiet) begin
      a_retry_keeps :
      assert (!past_refused ||
          ((row_count == past_row_count) && (used_slots == past_used_slots) && (wq_depth == past_depth)));
      a_commit_all :
      assert (!past_enq ||
          ((row_count == past_row_count + 10'(past_enq_watch)) && (used_slots == past_used_slots + 1'b1) &&
           (wq_depth[past_enq_wq*10+:10] == past_depth[past_enq_wq*10+:10] + 1'b1)));
    end
  end

  // Reach a retry and an accept on the watched row
  always @(*) begin
    if (started && rst_n) begin
      c_accept_watch : cover (enq_valid && (enq_handle == watch) && (row_count != '0));
      c_retry_busy : cover (ev_retry && (row_count != '0) && (used_slots != '0));
    end
  end

endmodule
