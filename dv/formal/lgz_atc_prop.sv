// Translation cache proof harness

module lgz_atc_prop #(
    parameter int ENTRIES = 4,
    parameter int ENTRY_W = 2,
    parameter int USE_W   = 4
) (
    input logic clk,
    input logic rst_n,
    input logic lk_valid,
    input logic [2:0] lk_client,
    input logic [19:0] lk_pasid,
    input logic lk_priv,
    input logic [51:0] lk_vpn,
    input logic lk_write,
    input logic lk_force,
    input logic ret_rd_valid,
    input logic [ENTRY_W-1:0] ret_rd_entry,
    input logic ret_wr_valid,
    input logic [ENTRY_W-1:0] ret_wr_entry,
    input logic xreq_ready,
    input logic xcpl_valid,
    input logic [2:0] xcpl_tag,
    input logic xcpl_ok,
    input logic [51:0] xcpl_ppn,
    input logic xcpl_size2m,
    input logic xcpl_read,
    input logic xcpl_write,
    input logic inv_req_valid,
    input logic [7:0] inv_req_tag,
    input logic [19:0] inv_req_pasid,
    input logic inv_req_all,
    input logic [51:0] inv_req_vpn_first,
    input logic [51:0] inv_req_vpn_last,
    input logic inv_cpl_ready,
    input logic [ENTRY_W-1:0] watch_in
);
  localparam logic [1:0] HIT = 2'd0;
  localparam logic [1:0] SLOT_SENT = 2'd2;
  localparam logic [1:0] INV_APPLY = 2'd1;
  localparam logic [1:0] INV_WAIT = 2'd2;
  localparam logic [1:0] INV_CPL = 2'd3;

  logic res_valid;
  logic [2:0] res_client;
  logic [1:0] res_kind;
  logic [51:0] res_ppn;
  logic [ENTRY_W-1:0] res_entry;
  logic [2:0] res_slot;
  logic wake_cpl_valid;
  logic [2:0] wake_cpl_slot;
  logic wake_cpl_fault;
  logic wake_inst_valid;
  logic [2:0] wake_inst_slot;
  logic xreq_valid;
  logic [2:0] xreq_tag;
  logic [19:0] xreq_pasid;
  logic xreq_priv;
  logic [51:0] xreq_vpn;
  logic xcpl_ready;
  logic inv_req_ready;
  logic inv_cpl_valid;
  logic [7:0] inv_cpl_tag;

  lgz_atc u_atc (
      .clk              (clk),
      .rst_n            (rst_n),
      .lk_valid         (lk_valid),
      .lk_client        (lk_client),
      .lk_pasid         (lk_pasid),
      .lk_priv          (lk_priv),
      .lk_vpn           (lk_vpn),
      .lk_write         (lk_write),
      .lk_force         (lk_force),
      .res_valid        (res_valid),
      .res_client       (res_client),
      .res_kind         (res_kind),
      .res_ppn          (res_ppn),
      .res_entry        (res_entry),
      .res_slot         (res_slot),
      .wake_cpl_valid   (wake_cpl_valid),
      .wake_cpl_slot    (wake_cpl_slot),
      .wake_cpl_fault   (wake_cpl_fault),
      .wake_inst_valid  (wake_inst_valid),
      .wake_inst_slot   (wake_inst_slot),
      .ret_rd_valid     (ret_rd_valid),
      .ret_rd_entry     (ret_rd_entry),
      .ret_wr_valid     (ret_wr_valid),
      .ret_wr_entry     (ret_wr_entry),
      .xreq_valid       (xreq_valid),
      .xreq_ready       (xreq_ready),
      .xreq_tag         (xreq_tag),
      .xreq_pasid       (xreq_pasid),
      .xreq_priv        (xreq_priv),
      .xreq_vpn         (xreq_vpn),
      .xcpl_valid       (xcpl_valid),
      .xcpl_ready       (xcpl_ready),
      .xcpl_tag         (xcpl_tag),
      .xcpl_ok          (xcpl_ok),
      .xcpl_ppn         (xcpl_ppn),
      .xcpl_size2m      (xcpl_size2m),
      .xcpl_read        (xcpl_read),
      .xcpl_write       (xcpl_write),
      .inv_req_valid    (inv_req_valid),
      .inv_req_ready    (inv_req_ready),
      .inv_req_tag      (inv_req_tag),
      .inv_req_pasid    (inv_req_pasid),
      .inv_req_all      (inv_req_all),
      .inv_req_vpn_first(inv_req_vpn_first),
      .inv_req_vpn_last (inv_req_vpn_last),
      .inv_cpl_valid    (inv_cpl_valid),
      .inv_cpl_ready    (inv_cpl_ready),
      .inv_cpl_tag      (inv_cpl_tag)
  );

  logic started;
  logic [ENTRY_W-1:0] watch;
  logic [7:0] shadow_use;
  logic use_watch;
  logic [1:0] ret_watch;
  logic [51:0] low_page;
  logic [51:0] high_page;
  logic inv_match;
  logic pending;
  logic waited;
  logic [ENTRIES-1:0] same_page;

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Take the watched entry from an input in the first cycle and hold it, because the
  // SystemVerilog reader ignores the anyconst attribute
  always @(posedge clk) if (!started) watch <= watch_in;

  assign use_watch = res_valid && (res_kind == HIT) && (res_entry == watch);
  assign ret_watch = 2'(ret_rd_valid && (ret_rd_entry == watch)) + 2'(ret_wr_valid && (ret_wr_entry == watch));

  // Complete only sent requests and retire only what was used
  always @(*) begin
    if (started && rst_n) begin
      assume (!xcpl_valid || (u_atc.slot_state[xcpl_tag] == SLOT_SENT));
      assume (8'(ret_watch) <= shadow_use);
      assume (shadow_use < 8'd12);
    end
  end

  // Count the watched entry's bursts in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_use <= '0;
    else shadow_use <= shadow_use + 8'(use_watch) - 8'(ret_watch);
  end

  // Match the watched entry against the invalidation being applied
  assign low_page = u_atc.ent_size2m[watch] ? {u_atc.ent_vpn[watch][51:9], 9'h000} : u_atc.ent_vpn[watch];
  assign high_page = u_atc.ent_size2m[watch] ? {u_atc.ent_vpn[watch][51:9], 9'h1ff} : u_atc.ent_vpn[watch];
  assign inv_match = u_atc.ent_valid[watch] && (u_atc.ent_pasid[watch] == u_atc.inv_pasid) &&
      (u_atc.inv_all || ((low_page <= u_atc.inv_last) && (high_page >= u_atc.inv_first)));

  // Remember a match until its bursts retire or the invalidation completes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= 1'b0;
    else if ((u_atc.inv_state == INV_APPLY) && inv_match) pending <= 1'b1;
    else if ((shadow_use == '0) || (inv_cpl_valid && inv_cpl_ready)) pending <= 1'b0;
  end

  // Note a completion that had to wait for the watched entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) waited <= 1'b0;
    else if (inv_cpl_valid && inv_cpl_ready) waited <= 1'b0;
    else if (pending && (shadow_use != '0)) waited <= 1'b1;
  end

  // Check replacement and invalidation
  always @(*) begin
    if (started && rst_n) begin
      a_inuse_count : assert (8'(u_atc.ent_inuse[watch]) == shadow_use);
      a_victim_idle :
      assert (!(u_atc.install && (u_atc.victim_entry == watch) && ((shadow_use != '0) || use_watch)));
      a_inv_drained : assert (!(inv_cpl_valid && pending && (shadow_use != '0)));
    end
  end

  // Compare the watched entry's span with every other entry's
  always @(*) begin
    for (int e = 0; e < ENTRIES; e++) begin
      same_page[e] = (e != watch) && u_atc.ent_valid[e] && u_atc.ent_visible[e] &&
          (u_atc.ent_pasid[e] == u_atc.ent_pasid[watch]) && (u_atc.ent_priv[e] == u_atc.ent_priv[watch]) &&
          (u_atc.ent_vpn[e][51:9] == u_atc.ent_vpn[watch][51:9]) &&
          (u_atc.ent_size2m[e] || u_atc.ent_size2m[watch] ||
           (u_atc.ent_vpn[e][8:0] == u_atc.ent_vpn[watch][8:0]));
    end
  end

  // Keep one visible entry per page, and never answer a forced lookup from an entry
  always @(*) begin
    if (started && rst_n) begin
      a_one_visible : assert (!(u_atc.ent_valid[watch] && u_atc.ent_visible[watch] && (|same_page)));
      a_force_no_use : assert (!(u_atc.l2_force && u_atc.l2_use));
    end
  end

  // Hold the invariants that the induction needs
  always @(*) begin
    if (started && rst_n) begin
      a_pending_step :
      assert (!pending || (u_atc.inv_state == INV_WAIT) || (u_atc.inv_state == INV_CPL));
      a_pending_held :
      assert (!pending || (shadow_use == '0) ||
                               (u_atc.ent_valid[watch] && u_atc.ent_matched[watch] && !u_atc.ent_visible[watch]));
      a_cpl_state : assert (inv_cpl_valid == (u_atc.inv_state == INV_CPL));
      a_cpl_drained :
      assert (!((u_atc.inv_state == INV_CPL) && u_atc.ent_valid[watch] && u_atc.ent_matched[watch]));
      a_matched_hidden : assert (!u_atc.ent_matched[watch] || !u_atc.ent_visible[watch]);
      a_free_unused : assert (u_atc.ent_valid[watch] || (shadow_use == '0));
      a_visible_valid : assert (!u_atc.ent_visible[watch] || u_atc.ent_valid[watch]);
      a_stage2_entry :
      assert (u_atc.l2_entry_vec[watch] == (u_atc.l2_hit && (u_atc.l2_entry == watch)));
    end
  end

  // Reach an eviction and a completion that waited
  always @(*) begin
    if (started && rst_n) begin
      c_evict_used :
      cover (u_atc.install && (u_atc.victim_entry == watch) && u_atc.ent_valid[watch]);
      c_inv_waited : cover (inv_cpl_valid && waited);
      c_install_over : cover (u_atc.install && u_atc.inst_over[watch] && (shadow_use != '0));
    end
  end

endmodule
