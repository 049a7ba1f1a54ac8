// Translation cache

module lgz_atc (
    clk,
    rst_n,
    lk_valid,
    lk_client,
    lk_pasid,
    lk_priv,
    lk_vpn,
    lk_write,
    lk_force,
    res_valid,
    res_client,
    res_kind,
    res_ppn,
    res_entry,
    res_slot,
    wake_cpl_valid,
    wake_cpl_slot,
    wake_cpl_fault,
    wake_inst_valid,
    wake_inst_slot,
    ret_rd_valid,
    ret_rd_entry,
    ret_wr_valid,
    ret_wr_entry,
    xreq_valid,
    xreq_ready,
    xreq_tag,
    xreq_pasid,
    xreq_priv,
    xreq_vpn,
    xcpl_valid,
    xcpl_ready,
    xcpl_tag,
    xcpl_ok,
    xcpl_ppn,
    xcpl_size2m,
    xcpl_read,
    xcpl_write,
    inv_req_valid,
    inv_req_ready,
    inv_req_tag,
    inv_req_pasid,
    inv_req_all,
    inv_req_vpn_first,
    inv_req_vpn_last,
    inv_cpl_valid,
    inv_cpl_ready,
    inv_cpl_tag
);
  `include "lgz_params.vh"
  `include "lgz_mem.vh"

  input wire clk;
  input wire rst_n;

  input wire lk_valid;
  input wire [CLIENT_W-1:0] lk_client;
  input wire [PASID_W-1:0] lk_pasid;
  input wire lk_priv;
  input wire [VPN_W-1:0] lk_vpn;
  input wire lk_write;
  input wire lk_force;

  output wire res_valid;
  output wire [CLIENT_W-1:0] res_client;
  output reg [XL_KIND_W-1:0] res_kind;
  output wire [VPN_W-1:0] res_ppn;
  output wire [ATC_ENTRY_W-1:0] res_entry;
  output wire [XTAG_W-1:0] res_slot;

  output wire wake_cpl_valid;
  output wire [XTAG_W-1:0] wake_cpl_slot;
  output wire wake_cpl_fault;
  output wire wake_inst_valid;
  output wire [XTAG_W-1:0] wake_inst_slot;

  input wire ret_rd_valid;
  input wire [ATC_ENTRY_W-1:0] ret_rd_entry;
  input wire ret_wr_valid;
  input wire [ATC_ENTRY_W-1:0] ret_wr_entry;

  output reg xreq_valid;
  input wire xreq_ready;
  output reg [XTAG_W-1:0] xreq_tag;
  output reg [PASID_W-1:0] xreq_pasid;
  output reg xreq_priv;
  output reg [VPN_W-1:0] xreq_vpn;

  input wire xcpl_valid;
  output wire xcpl_ready;
  input wire [XTAG_W-1:0] xcpl_tag;
  input wire xcpl_ok;
  input wire [VPN_W-1:0] xcpl_ppn;
  input wire xcpl_size2m;
  input wire xcpl_read;
  input wire xcpl_write;

  input wire inv_req_valid;
  output wire inv_req_ready;
  input wire [ITAG_W-1:0] inv_req_tag;
  input wire [PASID_W-1:0] inv_req_pasid;
  input wire inv_req_all;
  input wire [VPN_W-1:0] inv_req_vpn_first;
  input wire [VPN_W-1:0] inv_req_vpn_last;

  output wire inv_cpl_valid;
  input wire inv_cpl_ready;
  output wire [ITAG_W-1:0] inv_cpl_tag;

  localparam SLOT_STATE_W = 2;
  localparam [SLOT_STATE_W-1:0] SLOT_FREE = 2'd0;
  localparam [SLOT_STATE_W-1:0] SLOT_REQ = 2'd1;
  localparam [SLOT_STATE_W-1:0] SLOT_SENT = 2'd2;
  localparam [SLOT_STATE_W-1:0] SLOT_PARKED = 2'd3;

  localparam INV_STATE_W = 2;
  localparam [INV_STATE_W-1:0] INV_APPLY = 2'd1;

  localparam VPN_HIGH_W = VPN_W - PAGE_2M_W;

  // Find the lowest set bit
  function [ATC_ENTRY_W-1:0] entry_index;
    input [ATC_ENTRIES-1:0] vector;
    integer i;
    begin
      entry_index = {ATC_ENTRY_W{1'b0}};
      for (i = ATC_ENTRIES - 1; i >= 0; i = i - 1) begin
        if (vector[i]) entry_index = i[ATC_ENTRY_W-1:0];
      end
    end
  endfunction

  function [XTAG_W-1:0] slot_index;
    input [ATC_SLOTS-1:0] vector;
    integer i;
    begin
      slot_index = {XTAG_W{1'b0}};
      for (i = ATC_SLOTS - 1; i >= 0; i = i - 1) begin
        if (vector[i]) slot_index = i[XTAG_W-1:0];
      end
    end
  endfunction

  // Entries
  reg [ATC_ENTRIES-1:0] ent_valid;
  reg [ATC_ENTRIES-1:0] ent_visible;
  reg [ATC_ENTRIES-1:0] ent_matched;
  reg [ATC_USE_W-1:0] ent_inuse[0:ATC_ENTRIES-1];
  reg [PASID_W-1:0] ent_pasid[0:ATC_ENTRIES-1];
  reg [ATC_ENTRIES-1:0] ent_priv;
  reg [VPN_W-1:0] ent_vpn[0:ATC_ENTRIES-1];
  reg [VPN_W-1:0] ent_ppn[0:ATC_ENTRIES-1];
  reg [ATC_ENTRIES-1:0] ent_size2m;
  reg [ATC_ENTRIES-1:0] ent_read;
  reg [ATC_ENTRIES-1:0] ent_write;

  // Request slots
  reg [SLOT_STATE_W-1:0] slot_state[0:ATC_SLOTS-1];
  reg [ATC_SLOTS-1:0] slot_stale;
  reg [ATC_SLOTS-1:0] slot_forced;
  reg [PASID_W-1:0] slot_pasid[0:ATC_SLOTS-1];
  reg [ATC_SLOTS-1:0] slot_priv;
  reg [VPN_W-1:0] slot_vpn[0:ATC_SLOTS-1];
  reg [VPN_W-1:0] slot_ppn[0:ATC_SLOTS-1];
  reg [ATC_SLOTS-1:0] slot_size2m;
  reg [ATC_SLOTS-1:0] slot_read;
  reg [ATC_SLOTS-1:0] slot_write;

  // Lookup stage 2
  reg l2_valid;
  reg [CLIENT_W-1:0] l2_client;
  reg [PASID_W-1:0] l2_pasid;
  reg l2_priv;
  reg [VPN_W-1:0] l2_vpn;
  reg l2_write;
  reg l2_force;
  reg l2_hit;
  reg [ATC_ENTRY_W-1:0] l2_entry;
  reg [ATC_ENTRIES-1:0] l2_entry_vec;
  reg l2_killed;

  // Invalidation
  wire [INV_STATE_W-1:0] inv_state;
  wire [PASID_W-1:0] inv_pasid;
  wire inv_all;
  wire [VPN_W-1:0] inv_first;
  wire [VPN_W-1:0] inv_last;
  wire inv_drained;
  reg live;

  wire [ATC_ENTRIES-1:0] l1_match;
  wire l1_hit;
  wire [ATC_ENTRY_W-1:0] l1_entry;
  wire [ATC_ENTRIES-1:0] inv_entry_match;
  wire [ATC_SLOTS-1:0] inv_slot_match;
  wire [ATC_SLOTS-1:0] slot_merge_match;
  wire [ATC_SLOTS-1:0] slot_free_vec;
  wire [ATC_SLOTS-1:0] slot_req_vec;
  wire [ATC_SLOTS-1:0] slot_parked_vec;
  wire [ATC_SLOTS-1:0] slot_pending_stale;
  wire [ATC_SLOTS-1:0] force_slot_match;
  wire [ATC_SLOTS-1:0] force_mark;
  wire [ATC_ENTRIES-1:0] inst_over;
  wire [PASID_W-1:0] inst_pasid;
  wire inst_priv;
  wire [VPN_W-1:0] inst_vpn;
  wire inst_size2m;
  wire [ATC_ENTRIES-1:0] victim_free;
  wire [ATC_ENTRIES-1:0] victim_idle;
  wire [ATC_ENTRIES-1:0] victim_req;
  reg [ATC_ENTRIES-1:0] victim_req_q;
  reg [ATC_ENTRIES-1:0] victim_pick;
  wire [ATC_GROUPS-1:0] group_any;
  wire [ATC_GROUPS-1:0] group_grant;
  wire victim_ok;
  wire [ATC_ENTRIES-1:0] victim_grant;
  wire [ATC_ENTRY_W-1:0] victim_entry;

  wire l2_visible;
  wire l2_hit_ok;
  wire l2_perm;
  wire l2_use;
  wire l2_merge;
  wire [XTAG_W-1:0] l2_merge_slot;
  wire l2_alloc;
  wire [XTAG_W-1:0] l2_alloc_slot;
  wire [ATC_SLOTS-1:0] slot_freed_now;

  wire cpl_take;
  wire cpl_resend;
  wire cpl_free;
  wire inst_any;
  wire [XTAG_W-1:0] inst_slot;
  wire inst_stale;
  wire install;
  wire drop;
  wire inst_resend;
  wire xreq_load;
  wire [XTAG_W-1:0] xreq_slot;

  wire [ATC_ENTRIES-1:0] use_vec;
  wire [ATC_ENTRIES-1:0] ret_rd_vec;
  wire [ATC_ENTRIES-1:0] ret_wr_vec;
  wire [ATC_SLOTS-1:0] alloc_vec;
  wire [ATC_SLOTS-1:0] load_vec;
  wire [ATC_SLOTS-1:0] cpl_vec;
  wire [ATC_SLOTS-1:0] done_vec;
  wire [ATC_SLOTS-1:0] resend_vec;

  genvar e;
  genvar s;
  genvar g;

  // Decode the per-entry and per-slot events
  assign use_vec = l2_use ? {{(ATC_ENTRIES - 1) {1'b0}}, 1'b1} << l2_entry : {ATC_ENTRIES{1'b0}};
  assign ret_rd_vec = ret_rd_valid ? {{(ATC_ENTRIES - 1) {1'b0}}, 1'b1} << ret_rd_entry : {ATC_ENTRIES{1'b0}};
  assign ret_wr_vec = ret_wr_valid ? {{(ATC_ENTRIES - 1) {1'b0}}, 1'b1} << ret_wr_entry : {ATC_ENTRIES{1'b0}};
  assign alloc_vec = l2_alloc ? {{(ATC_SLOTS - 1) {1'b0}}, 1'b1} << l2_alloc_slot : {ATC_SLOTS{1'b0}};
  assign load_vec = xreq_load ? {{(ATC_SLOTS - 1) {1'b0}}, 1'b1} << xreq_slot : {ATC_SLOTS{1'b0}};
  assign cpl_vec = cpl_take ? {{(ATC_SLOTS - 1) {1'b0}}, 1'b1} << xcpl_tag : {ATC_SLOTS{1'b0}};
  assign done_vec = install || drop ? {{(ATC_SLOTS - 1) {1'b0}}, 1'b1} << inst_slot : {ATC_SLOTS{1'b0}};
  assign resend_vec = (cpl_resend ? cpl_vec : {ATC_SLOTS{1'b0}}) |
      (inst_resend ? {{(ATC_SLOTS - 1) {1'b0}}, 1'b1} << inst_slot : {ATC_SLOTS{1'b0}});

  // Compare tags in stage 1
  generate
    for (e = 0; e < ATC_ENTRIES; e = e + 1) begin : g_match
      wire [VPN_W-1:0] low_page;
      wire [VPN_W-1:0] high_page;

      assign l1_match[e] = ent_valid[e] && ent_visible[e] && (ent_pasid[e] == lk_pasid) &&
          (ent_priv[e] == lk_priv) &&
          (ent_vpn[e][VPN_W-1:PAGE_2M_W] == lk_vpn[VPN_W-1:PAGE_2M_W]) &&
          (ent_size2m[e] || (ent_vpn[e][PAGE_2M_W-1:0] == lk_vpn[PAGE_2M_W-1:0]));

      // Match the invalidation range against the page span
      assign low_page = ent_size2m[e] ? {ent_vpn[e][VPN_W-1:PAGE_2M_W], {PAGE_2M_W{1'b0}}} :
          ent_vpn[e];
      assign high_page = ent_size2m[e] ? {ent_vpn[e][VPN_W-1:PAGE_2M_W], {PAGE_2M_W{1'b1}}} :
          ent_vpn[e];
      // An entry that a newer install hid may still be counted, so the
      // invalidation matches it too.
      assign inv_entry_match[e] = ent_valid[e] && (ent_pasid[e] == inv_pasid) &&
          (inv_all || ((low_page <= inv_last) && (high_page >= inv_first)));

      // Hide the visible entries that overlap the span being installed
      assign inst_over[e] = ent_valid[e] && ent_visible[e] && (ent_pasid[e] == inst_pasid) &&
          (ent_priv[e] == inst_priv) &&
          (ent_vpn[e][VPN_W-1:PAGE_2M_W] == inst_vpn[VPN_W-1:PAGE_2M_W]) &&
          (ent_size2m[e] || inst_size2m ||
           (ent_vpn[e][PAGE_2M_W-1:0] == inst_vpn[PAGE_2M_W-1:0]));

      // Pick victims among idle visible entries, never the one stage 2 counts
      assign victim_free[e] = !ent_valid[e] && !l2_entry_vec[e];
      assign victim_idle[e] = ent_valid[e] && ent_visible[e] &&
          (ent_inuse[e] == {ATC_USE_W{1'b0}}) && !l2_entry_vec[e];
    end
  endgenerate

  assign l1_hit   = |l1_match;
  assign l1_entry = entry_index(l1_match);

  // Compare the request slots
  generate
    for (s = 0; s < ATC_SLOTS; s = s + 1) begin : g_slot
      wire [VPN_HIGH_W-1:0] region;

      assign slot_free_vec[s] = (slot_state[s] == SLOT_FREE);
      assign slot_req_vec[s] = (slot_state[s] == SLOT_REQ);
      assign slot_parked_vec[s] = (slot_state[s] == SLOT_PARKED);
      assign slot_merge_match[s] = !l2_force && !slot_free_vec[s] && !slot_stale[s] &&
          (slot_pasid[s] == l2_pasid) && (slot_priv[s] == l2_priv) && (slot_vpn[s] == l2_vpn);
      assign slot_pending_stale[s] = slot_stale[s] &&
          ((slot_state[s] == SLOT_REQ) || (slot_state[s] == SLOT_SENT));

      // A completion may return a 2 MB page, so the whole 2 MB region of the
      // request is compared with the range.
      assign region = slot_vpn[s][VPN_W-1:PAGE_2M_W];
      assign inv_slot_match[s] = !slot_free_vec[s] && (slot_pasid[s] == inv_pasid) &&
          (inv_all || (({region, {PAGE_2M_W{1'b0}}} <= inv_last) &&
                       ({region, {PAGE_2M_W{1'b1}}} >= inv_first)));

      // Mark the older requests whose answer may cover the forced page
      assign force_slot_match[s] = !slot_free_vec[s] && (slot_pasid[s] == l2_pasid) &&
          (region == l2_vpn[VPN_W-1:PAGE_2M_W]);
      assign force_mark[s] = l2_alloc && l2_force && force_slot_match[s] && !alloc_vec[s];

      assign slot_freed_now[s] = (cpl_free && cpl_vec[s]) || done_vec[s];
    end
  endgenerate

  // Check the hit again in stage 2
  assign l2_visible = ent_visible[l2_entry];
  assign l2_hit_ok = l2_valid && l2_hit && !l2_killed && l2_visible && !l2_force;
  assign l2_perm = l2_write ? ent_write[l2_entry] : ent_read[l2_entry];
  assign l2_use = l2_hit_ok && l2_perm;
  assign l2_merge = l2_valid && !l2_hit_ok && (|slot_merge_match);
  assign l2_merge_slot = slot_index(slot_merge_match);
  assign l2_alloc = l2_valid && !l2_hit_ok && !l2_merge && (|slot_free_vec);
  assign l2_alloc_slot = slot_index(slot_free_vec);

  // Answer in stage 2
  always @(*) begin
    if (l2_hit_ok) res_kind = l2_perm ? XL_HIT : XL_FAULT;
    else if (l2_merge) res_kind = slot_freed_now[l2_merge_slot] ? XL_RETRY : XL_WAIT;
    else if (l2_alloc) res_kind = XL_WAIT;
    else res_kind = XL_RETRY;
  end

  assign res_valid = l2_valid;
  assign res_client = l2_client;
  assign res_entry = l2_entry;
  assign res_slot = l2_merge ? l2_merge_slot : l2_alloc_slot;
  assign res_ppn = ent_size2m[l2_entry] ?
      {ent_ppn[l2_entry][VPN_W-1:PAGE_2M_W], l2_vpn[PAGE_2M_W-1:0]} : ent_ppn[l2_entry];

  // Take translation completions
  assign xcpl_ready = live;
  assign cpl_take = xcpl_valid && live;
  assign cpl_resend = cpl_take && slot_stale[xcpl_tag] && slot_forced[xcpl_tag];
  assign cpl_free = cpl_take && !cpl_resend && (slot_stale[xcpl_tag] || !xcpl_ok);
  assign wake_cpl_valid = cpl_free;
  assign wake_cpl_slot = xcpl_tag;
  assign wake_cpl_fault = !slot_stale[xcpl_tag];

  // Install or drop one parked completion
  assign victim_req = (|victim_free) ? victim_free : victim_idle;
  assign inst_any = |slot_parked_vec;
  assign inst_slot = slot_index(slot_parked_vec);
  assign inst_stale = slot_stale[inst_slot];
  assign drop = inst_any && inst_stale && !slot_forced[inst_slot];
  assign inst_resend = inst_any && inst_stale && slot_forced[inst_slot];
  assign victim_entry = entry_index(victim_pick);
  assign victim_ok = (|victim_pick) && (victim_free[victim_entry] || victim_idle[victim_entry]);
  assign install = inst_any && !inst_stale && victim_ok && (inv_state != INV_APPLY);
  assign wake_inst_valid = install || drop;
  assign wake_inst_slot = inst_slot;

  // Select the tag of the slot being installed
  assign inst_pasid = slot_pasid[inst_slot];
  assign inst_priv = slot_priv[inst_slot];
  assign inst_vpn = slot_vpn[inst_slot];
  assign inst_size2m = slot_size2m[inst_slot];

  // Pick the victim over two cycles and check the pick again when it is
  // used. This keeps the entry state and the install decision out of the
  // arbiter's carry chains, and only delays an install.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_req_q <= {ATC_ENTRIES{1'b0}};
      victim_pick  <= {ATC_ENTRIES{1'b0}};
    end else begin
      victim_req_q <= victim_req;
      victim_pick  <= install ? {ATC_ENTRIES{1'b0}} : victim_grant;
    end
  end

  // Arbitrate in groups of eight to keep the carry chains short
  lgz_rr_arb #(
      .N(ATC_GROUPS)
  ) u_victim_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (group_any),
      .grant (group_grant),
      .accept(install)
  );

  generate
    for (g = 0; g < ATC_GROUPS; g = g + 1) begin : g_group
      wire [ATC_GROUP_SIZE-1:0] member_grant;

      assign group_any[g] = |victim_req_q[g*ATC_GROUP_SIZE+:ATC_GROUP_SIZE];
      assign victim_grant[g*ATC_GROUP_SIZE+:ATC_GROUP_SIZE] =
          member_grant & {ATC_GROUP_SIZE{group_grant[g]}};

      lgz_rr_arb #(
          .N(ATC_GROUP_SIZE)
      ) u_member_arb (
          .clk   (clk),
          .rst_n (rst_n),
          .req   (victim_req_q[g*ATC_GROUP_SIZE+:ATC_GROUP_SIZE]),
          .grant (member_grant),
          .accept(install && group_grant[g])
      );
    end
  endgenerate

  // Load stage 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_valid <= 1'b0;
      l2_force <= 1'b0;
      l2_hit <= 1'b0;
      l2_killed <= 1'b0;
      l2_entry <= {ATC_ENTRY_W{1'b0}};
      l2_entry_vec <= {ATC_ENTRIES{1'b0}};
    end else begin
      l2_valid <= lk_valid;
      l2_force <= lk_valid && lk_force;
      l2_hit <= lk_valid && l1_hit;
      l2_entry <= l1_entry;
      l2_entry_vec <= lk_valid ? (l1_match & (~l1_match + 1'b1)) : {ATC_ENTRIES{1'b0}};
      l2_killed <= install && l1_hit && (l1_entry == victim_entry);
    end
  end

  always @(posedge clk) begin
    l2_client <= lk_client;
    l2_pasid <= lk_pasid;
    l2_priv <= lk_priv;
    l2_vpn <= lk_vpn;
    l2_write <= lk_write;
  end

  // Update entry state and counts
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid   <= {ATC_ENTRIES{1'b0}};
      ent_visible <= {ATC_ENTRIES{1'b0}};
      ent_matched <= {ATC_ENTRIES{1'b0}};
      for (i = 0; i < ATC_ENTRIES; i = i + 1) ent_inuse[i] <= {ATC_USE_W{1'b0}};
    end else begin
      for (i = 0; i < ATC_ENTRIES; i = i + 1) begin
        if (install && victim_pick[i]) begin
          ent_valid[i]   <= 1'b1;
          ent_visible[i] <= 1'b1;
          ent_matched[i] <= 1'b0;
        end else if ((inv_state == INV_APPLY) && inv_entry_match[i]) begin
          {ent_visible[i], ent_matched[i]} <= 2'b01;
        end else if (install && inst_over[i]) begin
          ent_visible[i] <= 1'b0;
        end else if (ent_valid[i] && !ent_visible[i] &&
                     (ent_inuse[i] == {ATC_USE_W{1'b0}})) begin
          ent_valid[i]   <= 1'b0;
          ent_matched[i] <= 1'b0;
        end
        ent_inuse[i] <= ent_inuse[i]
            + {{(ATC_USE_W - 1) {1'b0}}, use_vec[i]}
            - {{(ATC_USE_W - 1) {1'b0}}, ret_rd_vec[i]}
            - {{(ATC_USE_W - 1) {1'b0}}, ret_wr_vec[i]};
      end
    end
  end

  // Write entry contents
  always @(posedge clk) begin
    if (install) begin
      ent_pasid[victim_entry] <= slot_pasid[inst_slot];
      ent_priv[victim_entry] <= slot_priv[inst_slot];
      ent_vpn[victim_entry] <= slot_vpn[inst_slot];
      ent_ppn[victim_entry] <= slot_ppn[inst_slot];
      ent_size2m[victim_entry] <= slot_size2m[inst_slot];
      ent_read[victim_entry] <= slot_read[inst_slot];
      ent_write[victim_entry] <= slot_write[inst_slot];
    end
  end

  // Update slot state
  integer j;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < ATC_SLOTS; j = j + 1) slot_state[j] <= SLOT_FREE;
      slot_stale  <= {ATC_SLOTS{1'b0}};
      slot_forced <= {ATC_SLOTS{1'b0}};
    end else begin
      for (j = 0; j < ATC_SLOTS; j = j + 1) begin
        if (alloc_vec[j]) begin
          slot_state[j]  <= SLOT_REQ;
          slot_stale[j]  <= 1'b0;
          slot_forced[j] <= l2_force;
        end else if (resend_vec[j]) begin
          // Send a stale forced request again and keep its waiters, which
          // must not fall back on an entry older than their page response
          slot_state[j] <= SLOT_REQ;
          slot_stale[j] <= 1'b0;
        end else begin
          if (load_vec[j]) slot_state[j] <= SLOT_SENT;
          else if (cpl_vec[j]) slot_state[j] <= cpl_free ? SLOT_FREE : SLOT_PARKED;
          else if (done_vec[j]) slot_state[j] <= SLOT_FREE;
          if (((inv_state == INV_APPLY) && inv_slot_match[j]) || force_mark[j]) begin
            slot_stale[j] <= 1'b1;
          end
        end
      end
    end
  end

  // Write slot contents
  always @(posedge clk) begin
    if (l2_alloc) begin
      slot_pasid[l2_alloc_slot] <= l2_pasid;
      slot_priv[l2_alloc_slot]  <= l2_priv;
      slot_vpn[l2_alloc_slot]   <= l2_vpn;
    end
    if (cpl_take) begin
      slot_ppn[xcpl_tag] <= xcpl_ppn;
      slot_size2m[xcpl_tag] <= xcpl_size2m;
      slot_read[xcpl_tag] <= xcpl_read;
      slot_write[xcpl_tag] <= xcpl_write;
    end
  end

  // Send translation requests
  assign xreq_slot = slot_index(slot_req_vec);
  assign xreq_load = live && (|slot_req_vec) && (!xreq_valid || xreq_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
      xreq_valid <= 1'b0;
      xreq_tag <= {XTAG_W{1'b0}};
    end else begin
      live <= 1'b1;
      if (xreq_load) begin
        xreq_valid <= 1'b1;
        xreq_tag   <= xreq_slot;
      end else if (xreq_ready) begin
        xreq_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (xreq_load) begin
      xreq_pasid <= slot_pasid[xreq_slot];
      xreq_priv  <= slot_priv[xreq_slot];
      xreq_vpn   <= slot_vpn[xreq_slot];
    end
  end

  // Run the invalidations
  assign inv_drained = !(|(ent_valid & ent_matched)) && !(|slot_pending_stale);

  lgz_atc_inv u_inv (
      .clk              (clk),
      .rst_n            (rst_n),
      .live             (live),
      .inv_req_valid    (inv_req_valid),
      .inv_req_ready    (inv_req_ready),
      .inv_req_tag      (inv_req_tag),
      .inv_req_pasid    (inv_req_pasid),
      .inv_req_all      (inv_req_all),
      .inv_req_vpn_first(inv_req_vpn_first),
      .inv_req_vpn_last (inv_req_vpn_last),
      .inv_cpl_valid    (inv_cpl_valid),
      .inv_cpl_ready    (inv_cpl_ready),
      .inv_cpl_tag      (inv_cpl_tag),
      .drained          (inv_drained),
      .inv_state        (inv_state),
      .inv_pasid        (inv_pasid),
      .inv_all          (inv_all),
      .inv_first        (inv_first),
      .inv_last         (inv_last)
  );

endmodule
