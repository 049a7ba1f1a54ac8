// Translation cache checker

module lgz_atc_chk (
    input logic clk,
    input logic rst_n,
    input logic [63:0] ent_valid,
    input logic [63:0] ent_visible,
    input logic [63:0] ent_matched,
    input logic [6:0] ent_inuse[0:63],
    input logic [19:0] ent_pasid[0:63],
    input logic [63:0] ent_priv,
    input logic [51:0] ent_vpn[0:63],
    input logic [63:0] ent_size2m,
    input logic [63:0] use_vec,
    input logic [63:0] ret_rd_vec,
    input logic [63:0] ret_wr_vec,
    input logic install,
    input logic [5:0] victim_entry,
    input logic l2_use,
    input logic [5:0] l2_entry,
    input logic l2_valid,
    input logic l2_force,
    input logic [1:0] res_kind,
    input logic [7:0] alloc_vec,
    input logic [7:0] slot_forced,
    input logic cpl_take,
    input logic wake_cpl_valid,
    input logic wake_inst_valid,
    input logic [2:0] wake_inst_slot,
    input logic [1:0] slot_state[0:7],
    input logic [7:0] slot_stale,
    input logic [7:0] inv_slot_match,
    input logic [2:0] inst_slot,
    input logic inv_apply,
    input logic xreq_valid,
    input logic xreq_ready,
    input logic [2:0] xreq_tag,
    input logic [19:0] xreq_pasid,
    input logic [51:0] xreq_vpn,
    input logic xcpl_valid,
    input logic xcpl_ready,
    input logic [2:0] xcpl_tag,
    input logic inv_req_valid,
    input logic inv_req_ready,
    input logic [7:0] inv_req_tag,
    input logic inv_cpl_valid,
    input logic inv_cpl_ready,
    input logic [7:0] inv_cpl_tag
);
  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_SENT = 2'd2;
  localparam logic [1:0] XL_HIT = 2'd0;

  logic install_q;
  logic [5:0] installed_q;
  logic [63:0] overlap;

  logic [7:0] inv_order[$];
  bit   [7:0] tag_out;

  // Handshakes
  lgz_hs_chk #(
      .WIDTH(3 + 20 + 52)
  ) u_xreq_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(xreq_valid),
      .ready(xreq_ready),
      .data ({xreq_tag, xreq_pasid, xreq_vpn})
  );

  lgz_hs_chk #(
      .WIDTH(8)
  ) u_inv_cpl_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(inv_cpl_valid),
      .ready(inv_cpl_ready),
      .data (inv_cpl_tag)
  );

  // Counts never wrap
  for (genvar e = 0; e < 64; e++) begin : g_entry
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(ent_inuse[e]) + int'(use_vec[e]) >= int'(ret_rd_vec[e]) + int'(ret_wr_vec[e]))
    else begin
      lgz_check_pkg::fail();
      $error("entry %0d: retire notice with an in-use count of %0d", e, ent_inuse[e]);
    end

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) !(use_vec[e] && ent_inuse[e] == 7'h7F))
    else begin
      lgz_check_pkg::fail();
      $error("entry %0d: in-use count overflows", e);
    end

    a_free_unused :
    assert property (@(posedge clk) disable iff (!rst_n) !ent_valid[e] |-> ent_inuse[e] == 7'd0)
    else begin
      lgz_check_pkg::fail();
      $error("entry %0d: free with an in-use count of %0d", e, ent_inuse[e]);
    end

    a_matched_hidden :
    assert property (@(posedge clk) disable iff (!rst_n) ent_matched[e] |-> !ent_visible[e])
    else begin
      lgz_check_pkg::fail();
      $error("entry %0d: matched by an invalidation but still visible", e);
    end
  end

  // Compare each entry with the one installed in the last cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) install_q <= 1'b0;
    else install_q <= install;
    installed_q <= victim_entry;
  end

  always_comb begin
    for (int e = 0; e < 64; e++) begin
      overlap[e] = (e != installed_q) && ent_valid[e] && ent_visible[e] &&
          (ent_pasid[e] == ent_pasid[installed_q]) && (ent_priv[e] == ent_priv[installed_q]) &&
          (ent_vpn[e][51:9] == ent_vpn[installed_q][51:9]) &&
          (ent_size2m[e] || ent_size2m[installed_q] || (ent_vpn[e][8:0] == ent_vpn[installed_q][8:0]));
    end
  end

  // One visible entry per page, checked where entries become visible
  a_one_visible :
  assert property (@(posedge clk) disable iff (!rst_n) install_q |-> overlap == '0)
  else begin
    lgz_check_pkg::fail();
    $error("entry %0d installed beside visible entries %h of its page", installed_q, overlap);
  end

  // Forced lookups
  a_force_no_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    l2_valid && l2_force |-> !l2_use && res_kind != XL_HIT)
  else begin
    lgz_check_pkg::fail();
    $error("forced lookup answered from the cache");
  end

  a_force_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    l2_valid && l2_force && (alloc_vec == '0) |-> res_kind != 2'd1)
  else begin
    lgz_check_pkg::fail();
    $error("forced lookup waits on a slot it did not take");
  end

  for (genvar s = 0; s < 8; s++) begin : g_slot
    a_forced_keeps_waiters :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_forced[s] && slot_stale[s] && slot_state[s] != SLOT_FREE |->
        !(wake_inst_valid && wake_inst_slot == s))
    else begin
      lgz_check_pkg::fail();
      $error("stale forced slot %0d woke its waiters", s);
    end
  end

  a_forced_cpl_no_wake :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_take && slot_forced[xcpl_tag] && slot_stale[xcpl_tag] |-> !wake_cpl_valid)
  else begin
    lgz_check_pkg::fail();
    $error("stale forced slot %0d woke its waiters on its completion", xcpl_tag);
  end

  // Uses and replacements
  a_use_visible :
  assert property (@(posedge clk) disable iff (!rst_n) l2_use |-> ent_visible[l2_entry])
  else begin
    lgz_check_pkg::fail();
    $error("entry %0d counted for a hit while invisible", l2_entry);
  end

  a_victim_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    install |-> !ent_valid[victim_entry] ||
                (ent_visible[victim_entry] && ent_inuse[victim_entry] == 7'd0))
  else begin
    lgz_check_pkg::fail();
    $error("entry %0d replaced while in use or reserved", victim_entry);
  end

  a_install_lands :
  assert property (@(posedge clk) disable iff (!rst_n) install |=> ent_valid[$past(
      victim_entry
  )] && ent_visible[$past(
      victim_entry
  )] && !ent_matched[$past(
      victim_entry
  )])
  else begin
    lgz_check_pkg::fail();
    $error("installed entry %0d is not valid and visible", $past(victim_entry));
  end

  a_no_stale_install :
  assert property (@(posedge clk) disable iff (!rst_n)
    install |-> !slot_stale[inst_slot] && !(inv_apply && inv_slot_match[inst_slot]))
  else begin
    lgz_check_pkg::fail();
    $error("slot %0d installed although an invalidation overlapped it", inst_slot);
  end

  a_victim_not_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(install && l2_use && victim_entry == l2_entry))
  else begin
    lgz_check_pkg::fail();
    $error("entry %0d replaced in the cycle of a counted hit", victim_entry);
  end

  // Completions match waiting slots
  a_cpl_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    xcpl_valid && xcpl_ready |-> slot_state[xcpl_tag] == SLOT_SENT)
  else begin
    lgz_check_pkg::fail();
    $error("translation completion for slot %0d, which is not waiting", xcpl_tag);
  end

  a_inv_drained :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      inv_cpl_valid
  ) |-> !(|($past(
      ent_valid
  ) & $past(
      ent_matched
  ))))
  else begin
    lgz_check_pkg::fail();
    $error("invalidation completed with matched entries left");
  end

  // Invalidation completions in request order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_order.delete();
    end else begin
      if (inv_cpl_valid && inv_cpl_ready) begin
        if (inv_order.size() == 0) begin
          lgz_check_pkg::fail();
          $error("invalidation completion %0d with none taken", inv_cpl_tag);
        end else begin
          tag_out = inv_order.pop_front();
          if (tag_out != inv_cpl_tag) begin
            lgz_check_pkg::fail();
            $error("invalidation completion %0d, expected %0d", inv_cpl_tag, tag_out);
          end
        end
      end
      if (inv_req_valid && inv_req_ready) inv_order.push_back(inv_req_tag);
    end
  end

endmodule

bind lgz_atc lgz_atc_chk u_atc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ent_valid     (ent_valid),
    .ent_visible   (ent_visible),
    .ent_matched   (ent_matched),
    .ent_inuse     (ent_inuse),
    .ent_pasid     (ent_pasid),
    .ent_priv      (ent_priv),
    .ent_vpn       (ent_vpn),
    .ent_size2m    (ent_size2m),
    .use_vec       (use_vec),
    .ret_rd_vec    (ret_rd_vec),
    .ret_wr_vec    (ret_wr_vec),
    .install       (install),
    .victim_entry  (victim_entry),
    .l2_use        (l2_use),
    .l2_entry      (l2_entry),
    .l2_valid      (l2_valid),
    .l2_force      (l2_force),
    .res_kind      (res_kind),
    .alloc_vec     (alloc_vec),
    .slot_forced   (slot_forced),
    .cpl_take      (cpl_take),
    .wake_cpl_valid(wake_cpl_valid),
    .wake_inst_valid(wake_inst_valid),
    .wake_inst_slot(wake_inst_slot),
    .slot_state    (slot_state),
    .slot_stale    (slot_stale),
    .inv_slot_match(inv_slot_match),
    .inst_slot     (inst_slot),
    .inv_apply     (inv_state == 2'd1),
    .xreq_valid    (xreq_valid),
    .xreq_ready    (xreq_ready),
    .xreq_tag      (xreq_tag),
    .xreq_pasid    (xreq_pasid),
    .xreq_vpn      (xreq_vpn),
    .xcpl_valid    (xcpl_valid),
    .xcpl_ready    (xcpl_ready),
    .xcpl_tag      (xcpl_tag),
    .inv_req_valid (inv_req_valid),
    .inv_req_ready (inv_req_ready),
    .inv_req_tag   (inv_req_tag),
    .inv_cpl_valid (inv_cpl_valid),
    .inv_cpl_ready (inv_cpl_ready),
    .inv_cpl_tag   (inv_cpl_tag)
);

// No invalidation completes while a burst that hit a matched entry is
// outstanding, with bursts counted at the ports
module lgz_atc_drain_chk (
    input logic clk,
    input logic rst_n,
    input logic res_hit,
    input logic [5:0] res_entry,
    input logic ret_rd_valid,
    input logic [5:0] ret_rd_entry,
    input logic ret_wr_valid,
    input logic [5:0] ret_wr_entry,
    input logic inv_apply,
    input logic [19:0] inv_pasid,
    input logic inv_all,
    input logic [51:0] inv_first,
    input logic [51:0] inv_last,
    input logic [63:0] ent_valid,
    input logic [63:0] ent_visible,
    input logic [63:0] ent_size2m,
    input logic [19:0] ent_pasid[0:63],
    input logic [51:0] ent_vpn[0:63],
    input logic inv_cpl_valid,
    input logic inv_cpl_ready
);
  int bursts[64];
  logic [63:0] pending;
  logic [63:0] matched;
  logic [63:0] busy;

  // Match each entry against the invalidation being applied
  always_comb begin
    for (int e = 0; e < 64; e++) begin
      logic [51:0] low_page;
      logic [51:0] high_page;
      low_page = ent_size2m[e] ? {ent_vpn[e][51:9], 9'h000} : ent_vpn[e];
      high_page = ent_size2m[e] ? {ent_vpn[e][51:9], 9'h1ff} : ent_vpn[e];
      matched[e] = ent_valid[e] && (ent_pasid[e] == inv_pasid) &&
          (inv_all || ((low_page <= inv_last) && (high_page >= inv_first)));
      busy[e] = pending[e] && (bursts[e] != 0);
    end
  end

  // Count bursts per entry from HIT answers and retirements
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < 64; e++) bursts[e] <= 0;
      pending <= '0;
    end else begin
      for (int e = 0; e < 64; e++) begin
        bursts[e] <= bursts[e] + ((res_hit && res_entry == e) ? 1 : 0)
            - ((ret_rd_valid && ret_rd_entry == e) ? 1 : 0)
            - ((ret_wr_valid && ret_wr_entry == e) ? 1 : 0);
        if (inv_apply && matched[e]) pending[e] <= 1'b1;
        else if ((bursts[e] == 0) || (inv_cpl_valid && inv_cpl_ready)) pending[e] <= 1'b0;
      end
    end
  end

  a_port_drained :
  assert property (@(posedge clk) disable iff (!rst_n) inv_cpl_valid |-> busy == '0)
  else begin
    lgz_check_pkg::fail();
    $error("invalidation completed with bursts outstanding on matched entries %h", $sampled(busy));
  end

  for (genvar e = 0; e < 64; e++) begin : g_entry
    a_retire_used :
    assert property (@(posedge clk) disable iff (!rst_n) bursts[e] >= 0)
    else begin
      lgz_check_pkg::fail();
      $error("entry %0d retired more bursts than it answered", e);
    end
  end
endmodule

bind lgz_atc lgz_atc_drain_chk u_atc_drain_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .res_hit      (res_valid && (res_kind == XL_HIT)),
    .res_entry    (res_entry),
    .ret_rd_valid (ret_rd_valid),
    .ret_rd_entry (ret_rd_entry),
    .ret_wr_valid (ret_wr_valid),
    .ret_wr_entry (ret_wr_entry),
    .inv_apply    (inv_state == INV_APPLY),
    .inv_pasid    (inv_pasid),
    .inv_all      (inv_all),
    .inv_first    (inv_first),
    .inv_last     (inv_last),
    .ent_valid    (ent_valid),
    .ent_visible  (ent_visible),
    .ent_size2m   (ent_size2m),
    .ent_pasid    (ent_pasid),
    .ent_vpn      (ent_vpn),
    .inv_cpl_valid(inv_cpl_valid),
    .inv_cpl_ready(inv_cpl_ready)
);
