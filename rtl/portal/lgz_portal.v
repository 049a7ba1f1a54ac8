// Work-queue portal

module lgz_portal (
    clk,
    rst_n,
    s_awvalid,
    s_awready,
    s_awid,
    s_awaddr,
    s_awlen,
    s_awsize,
    s_awburst,
    s_awuser,
    s_wvalid,
    s_wready,
    s_wdata,
    s_wstrb,
    s_wlast,
    s_bvalid,
    s_bready,
    s_bid,
    s_bresp,
    s_buser,
    s_arvalid,
    s_arready,
    s_arid,
    s_araddr,
    s_arlen,
    s_arsize,
    s_arburst,
    s_rvalid,
    s_rready,
    s_rid,
    s_rdata,
    s_rresp,
    s_rlast,
    cfg_wq_enable,
    cfg_wq_engine,
    cfg_wq_limit,
    ptab_req,
    ptab_write,
    ptab_row,
    ptab_wvalid,
    ptab_wpasid,
    ptab_wenable,
    ptab_wpriv,
    ptab_wopc,
    ptab_wwqmask,
    ptab_wquota,
    ptab_ack,
    ptab_refused,
    ptab_rvalid,
    ptab_rpasid,
    ptab_renable,
    ptab_rpriv,
    ptab_ropc,
    ptab_rwqmask,
    ptab_rquota,
    ptab_rcount,
    wq_depth,
    ret_valid,
    ret_handle,
    blk_valid,
    blk_is_wq,
    blk_index,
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
    ev_accept,
    ev_retry,
    ev_malformed,
    ev_drop,
    plog_valid,
    plog_code,
    plog_reason,
    plog_wq,
    plog_pasid
);
  `include "lgz_params.vh"
  `include "lgz_desc.vh"
  `include "lgz_rec.vh"
  `include "lgz_portal.vh"
  input wire clk;
  input wire rst_n;
  input wire s_awvalid;
  output wire s_awready;
  input wire [PORTAL_ID_W-1:0] s_awid;
  input wire [PORTAL_ADDR_W-1:0] s_awaddr;
  input wire [7:0] s_awlen;
  input wire [2:0] s_awsize;
  /* verilator lint_off UNUSEDSIGNAL */
  // Burst type and WLAST are ignored, the beat count comes from AWLEN
  input wire [1:0] s_awburst;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PORTAL_AWUSER_W-1:0] s_awuser;
  input wire s_wvalid;
  output wire s_wready;
  input wire [DESC_W-1:0] s_wdata;
  input wire [STRB_W-1:0] s_wstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire s_wlast;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire s_bvalid;
  input wire s_bready;
  output wire [PORTAL_ID_W-1:0] s_bid;
  output wire [1:0] s_bresp;
  output wire s_buser;
  input wire s_arvalid;
  output wire s_arready;
  input wire [PORTAL_ID_W-1:0] s_arid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Every read fails, so only the ID and length matter
  input wire [PORTAL_ADDR_W-1:0] s_araddr;
  input wire [2:0] s_arsize;
  input wire [1:0] s_arburst;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [7:0] s_arlen;
  output reg s_rvalid;
  input wire s_rready;
  output reg [PORTAL_ID_W-1:0] s_rid;
  output wire [DESC_W-1:0] s_rdata;
  output wire [1:0] s_rresp;
  output wire s_rlast;
  input wire [WQ_NUM-1:0] cfg_wq_enable;
  input wire [WQ_NUM-1:0] cfg_wq_engine;
  input wire [WQ_NUM*DEPTH_W-1:0] cfg_wq_limit;
  input wire ptab_req;
  input wire ptab_write;
  input wire [HANDLE_W-1:0] ptab_row;
  input wire ptab_wvalid;
  input wire [PASID_W-1:0] ptab_wpasid;
  input wire ptab_wenable;
  input wire ptab_wpriv;
  input wire [OPC_MASK_W-1:0] ptab_wopc;
  input wire [WQ_NUM-1:0] ptab_wwqmask;
  input wire [QUOTA_W-1:0] ptab_wquota;
  output wire ptab_ack;
  output wire ptab_refused;
  output wire ptab_rvalid;
  output wire [PASID_W-1:0] ptab_rpasid;
  output wire ptab_renable;
  output wire ptab_rpriv;
  output wire [OPC_MASK_W-1:0] ptab_ropc;
  output wire [WQ_NUM-1:0] ptab_rwqmask;
  output wire [QUOTA_W-1:0] ptab_rquota;
  output wire [QUOTA_W-1:0] ptab_rcount;
  output wire [WQ_NUM*DEPTH_W-1:0] wq_depth;
  input wire ret_valid;
  input wire [HANDLE_W-1:0] ret_handle;
  input wire blk_valid;
  input wire blk_is_wq;
  input wire [HANDLE_W-1:0] blk_index;
  output wire enq_valid;
  output wire [WQ_W-1:0] enq_wq;
  output wire [HANDLE_W-1:0] enq_handle;
  output wire [PASID_W-1:0] enq_pasid;
  output wire enq_priv;
  output wire [DESC_W-1:0] enq_desc;
  input wire deq_dec_valid;
  input wire [WQ_W-1:0] deq_dec_wq;
  input wire deq_enc_valid;
  input wire [WQ_W-1:0] deq_enc_wq;
  output wire ev_accept;
  output wire ev_retry;
  output wire ev_malformed;
  output wire ev_drop;
  output wire plog_valid;
  output wire [7:0] plog_code;
  output wire [3:0] plog_reason;
  output wire [WQ_W-1:0] plog_wq;
  output wire [PASID_W-1:0] plog_pasid;

  localparam AW_W = PORTAL_ID_W + PORTAL_ADDR_W + 8 + 3 + PORTAL_AWUSER_W;
  localparam W_W = DESC_W + 1;
  localparam B_W = PORTAL_ID_W + 3;

  // Address and data queues
  wire aw_in_ready;
  wire aw_valid;
  wire [AW_W-1:0] aw_data;
  wire aw_pop;
  wire w_in_ready;
  wire w_valid;
  wire [W_W-1:0] w_data;
  wire w_pop;
  wire [PORTAL_ID_W-1:0] aw_id;
  wire [PORTAL_ADDR_W-1:0] aw_addr;
  wire [7:0] aw_len;
  wire [2:0] aw_size;
  wire [PORTAL_AWUSER_W-1:0] aw_user;
  reg [7:0] beat_count;

  // Pairing stage
  /* verilator lint_off UNUSEDSIGNAL */
  // Always high when a write leaves the decision, because issue keeps room
  wire b_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [B_ADDR_W:0] b_count;
  wire room;
  wire last_beat;
  wire issue;
  wire issue_malformed;
  wire [PASID_W-1:0] issue_pasid;
  wire [SET_W-1:0] issue_set;

  // Decision stage
  reg p1_valid;
  reg [PORTAL_ID_W-1:0] p1_id;
  reg p1_malformed;
  reg [PASID_W-1:0] p1_pasid;
  reg p1_priv;
  reg p1_defer;
  reg [WQ_W-1:0] p1_wq;
  reg [SET_W-1:0] p1_set;
  reg [DESC_W-1:0] p1_desc;
  wire look_hit;
  wire [HANDLE_W-1:0] look_row;
  wire look_enable;
  wire look_priv;
  wire [OPC_MASK_W-1:0] look_opc;
  wire [WQ_NUM-1:0] look_wqmask;
  wire [QUOTA_W-1:0] look_quota;
  wire [QUOTA_W-1:0] look_count;
  wire [DESC_OPCODE_W-1:0] opcode;
  wire opcode_allowed;
  wire opcode_engine;
  wire [DEPTH_W-1:0] limit;
  wire [DEPTH_W-1:0] limit_eff;
  wire blocked;
  reg [3:0] reason;
  wire accept;
  wire well_formed;

  // Counts
  reg [DEPTH_W-1:0] queued[0:WQ_NUM-1];
  reg [DEPTH_W-1:0] used_slots;
  integer queue;

  // Read channel
  reg [7:0] read_left;

  // Hold the write channels off in reset
  assign s_awready = rst_n && aw_in_ready;
  assign s_wready  = rst_n && w_in_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  lgz_fifo #(
      .WIDTH (AW_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_awvalid && rst_n),
      .in_ready (aw_in_ready),
      .in_data  ({s_awid, s_awaddr, s_awlen, s_awsize, s_awuser}),
      .out_valid(aw_valid),
      .out_ready(aw_pop),
      .out_data (aw_data),
      .count    ()
  );

  lgz_fifo #(
      .WIDTH (W_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_wvalid && rst_n),
      .in_ready (w_in_ready),
      .in_data  ({&s_wstrb, s_wdata}),
      .out_valid(w_valid),
      .out_ready(w_pop),
      .out_data (w_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {aw_id, aw_addr, aw_len, aw_size, aw_user} = aw_data;

  // Keep room in the response queue for this write and the one in decision
  assign room = ({1'b0, b_count} + {{B_ADDR_W{1'b0}}, p1_valid}) < (B_DEPTH - 1);
  assign last_beat = (beat_count == aw_len);
  assign w_pop = aw_valid && w_valid && room;
  assign issue = w_pop && last_beat;
  assign aw_pop = issue;

  assign issue_malformed = (aw_len != 8'd0) || (aw_size != PORTAL_SIZE) || (aw_addr[5:0] != 6'd0) ||
                           aw_addr[PORTAL_ADDR_W-1] || !w_data[DESC_W];
  assign issue_pasid = aw_user[PASID_W-1:0];
  assign issue_set = issue_pasid[5:0] ^ issue_pasid[11:6] ^ issue_pasid[17:12] ^ {4'b0000, issue_pasid[19:18]};

  // Count the beats of a burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_count <= 8'd0;
    else if (w_pop) beat_count <= last_beat ? 8'd0 : beat_count + 1'b1;
  end

  // Register the write for its decision
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p1_valid <= 1'b0;
    else p1_valid <= issue;
  end

  always @(posedge clk) begin
    if (issue) begin
      p1_id <= aw_id;
      p1_malformed <= issue_malformed;
      p1_pasid <= issue_pasid;
      p1_priv <= aw_user[AWUSER_PRIV];
      p1_defer <= aw_user[AWUSER_DEFER];
      p1_wq <= aw_addr[14:12];
      p1_set <= issue_set;
      p1_desc <= w_data[DESC_W-1:0];
    end
  end

  // Look up the table
  lgz_portal_table u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (issue),
      .load_set    (issue_set),
      .look_set    (p1_set),
      .look_pasid  (p1_pasid),
      .look_hit    (look_hit),
      .look_row    (look_row),
      .look_enable (look_enable),
      .look_priv   (look_priv),
      .look_opc    (look_opc),
      .look_wqmask (look_wqmask),
      .look_quota  (look_quota),
      .look_count  (look_count),
      .accept      (accept),
      .ret_valid   (ret_valid),
      .ret_handle  (ret_handle),
      .ptab_req    (ptab_req),
      .ptab_write  (ptab_write),
      .ptab_row    (ptab_row),
      .ptab_wvalid (ptab_wvalid),
      .ptab_wpasid (ptab_wpasid),
      .ptab_wenable(ptab_wenable),
      .ptab_wpriv  (ptab_wpriv),
      .ptab_wopc   (ptab_wopc),
      .ptab_wwqmask(ptab_wwqmask),
      .ptab_wquota (ptab_wquota),
      .ptab_ack    (ptab_ack),
      .ptab_refused(ptab_refused),
      .ptab_rvalid (ptab_rvalid),
      .ptab_rpasid (ptab_rpasid),
      .ptab_renable(ptab_renable),
      .ptab_rpriv  (ptab_rpriv),
      .ptab_ropc   (ptab_ropc),
      .ptab_rwqmask(ptab_rwqmask),
      .ptab_rquota (ptab_rquota),
      .ptab_rcount (ptab_rcount)
  );

  // Match the opcode with the mask and with the queue's engine
  assign opcode = p1_desc[DESC_OPCODE_LSB+:DESC_OPCODE_W];
  assign opcode_allowed = (opcode < OPC_MASK_W) && look_opc[opcode[2:0]];
  assign opcode_engine = cfg_wq_engine[p1_wq] ? (opcode == OP_ENCODE) : (opcode == OP_DECODE);

  // A zero limit stands for the whole store
  assign limit = cfg_wq_limit[p1_wq*DEPTH_W+:DEPTH_W];
  assign limit_eff = (limit == {DEPTH_W{1'b0}}) ? STORE_SLOTS : limit;

  assign blocked = blk_valid && (blk_is_wq ? (blk_index[WQ_W-1:0] == p1_wq) : (blk_index == look_row));

  // Take the first failing check
  always @(*) begin
    if (!look_hit || !look_enable) reason = CHK_PASID;
    else if (look_priv && !p1_priv) reason = CHK_PRIV;
    else if (!opcode_allowed || !opcode_engine) reason = CHK_OPCODE;
    else if (!look_wqmask[p1_wq]) reason = CHK_WQ_MASK;
    else if (!cfg_wq_enable[p1_wq]) reason = CHK_WQ_DISABLED;
    else if (queued[p1_wq] >= limit_eff) reason = CHK_WQ_FULL;
    else if (used_slots >= STORE_SLOTS) reason = CHK_NO_SLOT;
    else if (look_count >= look_quota) reason = CHK_QUOTA;
    else if (blocked) reason = CHK_BLOCKED;
    else reason = CHK_OK;
  end

  assign well_formed = p1_valid && !p1_malformed;
  assign accept = well_formed && (reason == CHK_OK);

  // Hand the descriptor to the scheduler in the decision cycle
  assign enq_valid = accept;
  assign enq_wq = p1_wq;
  assign enq_handle = look_row;
  assign enq_pasid = p1_pasid;
  assign enq_priv = p1_priv;
  assign enq_desc = p1_desc;

  // Count queued descriptors per queue and used slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_slots <= {DEPTH_W{1'b0}};
      for (queue = 0; queue < WQ_NUM; queue = queue + 1) queued[queue] <= {DEPTH_W{1'b0}};
    end else begin
      used_slots <= used_slots + {{(DEPTH_W - 1) {1'b0}}, accept} - {{(DEPTH_W - 1) {1'b0}}, deq_dec_valid} -
          {{(DEPTH_W - 1) {1'b0}}, deq_enc_valid};
      for (queue = 0; queue < WQ_NUM; queue = queue + 1) begin
        queued[queue] <= queued[queue] + {{(DEPTH_W - 1) {1'b0}}, accept && (p1_wq == queue[WQ_W-1:0])} -
            {{(DEPTH_W - 1) {1'b0}}, deq_dec_valid && (deq_dec_wq == queue[WQ_W-1:0])} -
            {{(DEPTH_W - 1) {1'b0}}, deq_enc_valid && (deq_enc_wq == queue[WQ_W-1:0])};
      end
    end
  end

  genvar depth_index;
  generate
    for (depth_index = 0; depth_index < WQ_NUM; depth_index = depth_index + 1) begin : g_depth
      assign wq_depth[depth_index*DEPTH_W+:DEPTH_W] = queued[depth_index];
    end
  endgenerate

  // Report statistics and log entries
  assign ev_accept = accept;
  assign ev_retry = well_formed && !accept;
  assign ev_malformed = p1_valid && p1_malformed;
  assign ev_drop = p1_valid && !accept && !p1_defer;
  assign plog_valid = p1_valid && !accept && (p1_malformed || !p1_defer || (reason <= CHK_WQ_MASK));
  assign plog_code = p1_defer ? LOG_PORTAL_RETRY : LOG_PORTAL_DROP;
  assign plog_reason = p1_malformed ? CHK_MALFORMED : reason;
  assign plog_wq = p1_wq;
  assign plog_pasid = p1_pasid;

  // Return write responses in order
  /* verilator lint_off PINCONNECTEMPTY */
  lgz_fifo #(
      .WIDTH (B_W),
      .DEPTH (B_DEPTH),
      .ADDR_W(B_ADDR_W)
  ) u_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p1_valid),
      .in_ready (b_in_ready),
      .in_data  ({p1_id, p1_malformed ? RESP_SLVERR : RESP_OKAY, accept}),
      .out_valid(s_bvalid),
      .out_ready(s_bready),
      .out_data ({s_bid, s_bresp, s_buser}),
      .count    (b_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Fail every read with ARLEN + 1 beats
  assign s_arready = rst_n && !s_rvalid;
  assign s_rdata   = {DESC_W{1'b0}};
  assign s_rresp   = RESP_SLVERR;
  assign s_rlast   = (read_left == 8'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_rvalid <= 1'b0;
      s_rid <= {PORTAL_ID_W{1'b0}};
      read_left <= 8'd0;
    end else if (s_arvalid && s_arready) begin
      s_rvalid <= 1'b1;
      s_rid <= s_arid;
      read_left <= s_arlen;
    end else if (s_rvalid && s_rready) begin
      if (s_rlast) s_rvalid <= 1'b0;
      else read_left <= read_left - 1'b1;
    end
  end

endmodule
