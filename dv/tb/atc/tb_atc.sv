// Translation cache unit testbench

module tb_atc;
  `include "lgz_params.vh"
  `include "lgz_mem.vh"

  localparam [PASID_W-1:0] PASID = 20'h00a5;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  reg lk_valid = 1'b0;
  reg [CLIENT_W-1:0] lk_client = '0;
  reg [PASID_W-1:0] lk_pasid = '0;
  reg lk_priv = 1'b0;
  reg [VPN_W-1:0] lk_vpn = '0;
  reg lk_write = 1'b0;
  reg lk_force = 1'b0;
  wire res_valid;
  wire [CLIENT_W-1:0] res_client;
  wire [XL_KIND_W-1:0] res_kind;
  wire [VPN_W-1:0] res_ppn;
  wire [ATC_ENTRY_W-1:0] res_entry;
  wire [XTAG_W-1:0] res_slot;
  wire wake_cpl_valid;
  wire [XTAG_W-1:0] wake_cpl_slot;
  wire wake_cpl_fault;
  wire wake_inst_valid;
  wire [XTAG_W-1:0] wake_inst_slot;
  reg ret_rd_valid = 1'b0;
  reg [ATC_ENTRY_W-1:0] ret_rd_entry = '0;
  reg ret_wr_valid = 1'b0;
  reg [ATC_ENTRY_W-1:0] ret_wr_entry = '0;
  wire xreq_valid;
  wire [XTAG_W-1:0] xreq_tag;
  wire [PASID_W-1:0] xreq_pasid;
  wire xreq_priv;
  wire [VPN_W-1:0] xreq_vpn;
  reg xcpl_valid = 1'b0;
  wire xcpl_ready;
  reg [XTAG_W-1:0] xcpl_tag = '0;
  reg xcpl_ok = 1'b0;
  reg [VPN_W-1:0] xcpl_ppn = '0;
  reg xcpl_size2m = 1'b0;
  reg xcpl_read = 1'b0;
  reg xcpl_write = 1'b0;
  reg inv_req_valid = 1'b0;
  wire inv_req_ready;
  reg [ITAG_W-1:0] inv_req_tag = '0;
  reg [PASID_W-1:0] inv_req_pasid = '0;
  reg inv_req_all = 1'b0;
  reg [VPN_W-1:0] inv_req_vpn_first = '0;
  reg [VPN_W-1:0] inv_req_vpn_last = '0;
  wire inv_cpl_valid;
  wire [ITAG_W-1:0] inv_cpl_tag;

  lgz_atc dut (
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
      .xreq_ready       (1'b1),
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
      .inv_cpl_ready    (1'b1),
      .inv_cpl_tag      (inv_cpl_tag)
  );

  int errors = 0;
  string test_name;

  // Record what the cache sends and wakes
  int requests[$];
  logic [VPN_W-1:0] request_vpn[8];
  int request_count[8];
  int request_cycle[8];
  bit woken[8];
  bit fault_woken[8];
  int inv_cpl_cycle;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (xreq_valid) begin
      requests.push_back(xreq_tag);
      request_vpn[xreq_tag] = xreq_vpn;
      request_count[xreq_tag]++;
      request_cycle[xreq_tag] = cycle;
      $display("%0d: request tag %0d page %h", cycle, xreq_tag, xreq_vpn);
    end
    if (wake_cpl_valid) begin
      woken[wake_cpl_slot] = 1'b1;
      fault_woken[wake_cpl_slot] = wake_cpl_fault;
    end
    if (wake_inst_valid) woken[wake_inst_slot] = 1'b1;
    if (inv_cpl_valid) begin
      inv_cpl_cycle = cycle;
      $display("%0d: invalidation %0d complete", cycle, inv_cpl_tag);
    end
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("ERROR: %s", what);
    end
  endtask

  // Look a page up and return the answer
  task automatic lookup(input logic [VPN_W-1:0] vpn, input bit write, input bit force_lookup,
                        output logic [XL_KIND_W-1:0] kind, output logic [VPN_W-1:0] ppn,
                        output logic [ATC_ENTRY_W-1:0] entry, output logic [XTAG_W-1:0] slot);
    @(negedge clk);
    lk_valid = 1'b1;
    lk_client = 4'd1;
    lk_pasid = PASID;
    lk_vpn = vpn;
    lk_write = write;
    lk_force = force_lookup;
    @(negedge clk);
    lk_valid = 1'b0;
    lk_force = 1'b0;
    while (!res_valid) @(negedge clk);
    kind = res_kind;
    ppn = res_ppn;
    entry = res_entry;
    slot = res_slot;
  endtask

  task automatic retire(input logic [ATC_ENTRY_W-1:0] entry);
    @(negedge clk);
    ret_rd_valid = 1'b1;
    ret_rd_entry = entry;
    @(negedge clk);
    ret_rd_valid = 1'b0;
  endtask

  // Wait for a request on a tag sent at or after cycle since
  task automatic wait_request(input logic [XTAG_W-1:0] tag, input int since);
    int waited = 0;
    while (request_cycle[tag] < since && waited < 50) begin
      @(negedge clk);
      waited++;
    end
    check(request_cycle[tag] >= since, $sformatf("no translation request on tag %0d", tag));
  endtask

  task automatic complete(input logic [XTAG_W-1:0] tag, input logic [VPN_W-1:0] ppn,
                          input bit write);
    @(negedge clk);
    xcpl_valid = 1'b1;
    xcpl_tag = tag;
    xcpl_ok = 1'b1;
    xcpl_ppn = ppn;
    xcpl_read = 1'b1;
    xcpl_write = write;
    @(negedge clk);
    while (!xcpl_ready) @(negedge clk);
    xcpl_valid = 1'b0;
  endtask

  task automatic wait_wake(input logic [XTAG_W-1:0] tag);
    int waited = 0;
    while (!woken[tag] && waited < 50) begin
      @(negedge clk);
      waited++;
    end
    check(woken[tag], $sformatf("slot %0d never woke its waiters", tag));
    woken[tag] = 1'b0;
  endtask

  task automatic invalidate(input logic [ITAG_W-1:0] tag, input logic [VPN_W-1:0] vpn);
    @(negedge clk);
    inv_req_valid = 1'b1;
    inv_req_tag = tag;
    inv_req_pasid = PASID;
    inv_req_all = 1'b0;
    inv_req_vpn_first = vpn;
    inv_req_vpn_last = vpn;
    @(negedge clk);
    while (!inv_req_ready) @(negedge clk);
    inv_req_valid = 1'b0;
  endtask

  // Bring page vpn in with a plain miss and return the hit
  task automatic fill(input logic [VPN_W-1:0] vpn, input logic [VPN_W-1:0] ppn, input bit write,
                      output logic [ATC_ENTRY_W-1:0] entry);
    logic [XL_KIND_W-1:0] kind;
    logic [VPN_W-1:0] got;
    logic [XTAG_W-1:0] slot;
    int since;
    since = cycle;
    lookup(vpn, 1'b0, 1'b0, kind, got, entry, slot);
    check(kind == XL_WAIT, $sformatf("fill of %h: answer %0d, expected WAIT", vpn, kind));
    wait_request(slot, since);
    complete(slot, ppn, write);
    wait_wake(slot);
    lookup(vpn, 1'b0, 1'b0, kind, got, entry, slot);
    check(kind == XL_HIT && got == ppn, $sformatf("fill of %h: answer %0d page %h", vpn, kind, got));
    retire(entry);
  endtask

  // A forced lookup passes a visible entry, and its answer is installed over it
  task automatic test_install_over();
    logic [XL_KIND_W-1:0] kind;
    logic [VPN_W-1:0] ppn;
    logic [ATC_ENTRY_W-1:0] entry;
    logic [ATC_ENTRY_W-1:0] held;
    logic [XTAG_W-1:0] slot;
    logic [XTAG_W-1:0] forced_slot;
    int since;

    $display("install_over: fill page 100 read-only");
    fill(52'h100, 52'haaa, 1'b0, entry);

    $display("install_over: forced lookup");
    since = cycle;
    lookup(52'h100, 1'b1, 1'b1, kind, ppn, entry, forced_slot);
    check(kind == XL_WAIT, $sformatf("forced lookup answered %0d, expected WAIT", kind));
    wait_request(forced_slot, since);
    check(request_vpn[forced_slot] == 52'h100, "forced request names another page");

    $display("install_over: old entry still answers, and a count is held on it");
    lookup(52'h100, 1'b0, 1'b0, kind, ppn, held, slot);
    check(kind == XL_HIT && ppn == 52'haaa, $sformatf("old entry: answer %0d page %h", kind, ppn));
    lookup(52'h100, 1'b1, 1'b0, kind, ppn, entry, slot);
    check(kind == XL_FAULT, $sformatf("write on the old entry: answer %0d, expected FAULT", kind));

    $display("install_over: complete the forced request writable");
    complete(forced_slot, 52'hbbb, 1'b1);
    wait_wake(forced_slot);
    lookup(52'h100, 1'b1, 1'b0, kind, ppn, entry, slot);
    check(kind == XL_HIT && ppn == 52'hbbb, $sformatf("new entry: answer %0d page %h", kind, ppn));
    check(entry != held, "new translation landed on the entry that a burst still counts");
    retire(entry);
    repeat (4) begin
      lookup(52'h100, 1'b0, 1'b0, kind, ppn, entry, slot);
      check(kind == XL_HIT && ppn == 52'hbbb, $sformatf("later read: answer %0d page %h", kind,
                                                        ppn));
      retire(entry);
    end
    retire(held);
  endtask

  // An invalidation waits for an entry that a newer install hid
  task automatic test_inval_hidden(input bit right_after);
    logic [XL_KIND_W-1:0] kind;
    logic [VPN_W-1:0] ppn;
    logic [ATC_ENTRY_W-1:0] entry;
    logic [ATC_ENTRY_W-1:0] held;
    logic [XTAG_W-1:0] slot;
    logic [XTAG_W-1:0] forced_slot;
    int since;
    int retire_cycle;
    logic [VPN_W-1:0] page;

    page = right_after ? 52'h1400 : 52'h1200;
    $display("inval_hidden: fill page %h and hold a count", page);
    fill(page, 52'hccc, 1'b1, entry);
    lookup(page, 1'b1, 1'b0, kind, ppn, held, slot);
    check(kind == XL_HIT && ppn == 52'hccc, $sformatf("held hit: answer %0d page %h", kind, ppn));

    $display("inval_hidden: forced retranslation installed over it");
    since = cycle;
    lookup(page, 1'b1, 1'b1, kind, ppn, entry, forced_slot);
    check(kind == XL_WAIT, $sformatf("forced lookup answered %0d, expected WAIT", kind));
    wait_request(forced_slot, since);
    complete(forced_slot, 52'hddd, 1'b1);
    since = cycle;
    if (!right_after) wait_wake(forced_slot);

    $display("inval_hidden: invalidate the page");
    inv_cpl_cycle = -1;
    invalidate(8'h40 + right_after, page);
    repeat (20) @(negedge clk);
    check(inv_cpl_cycle < 0, "invalidation completed while a burst counts on the hidden entry");
    retire_cycle = cycle;
    retire(held);
    repeat (10) @(negedge clk);
    check(inv_cpl_cycle > retire_cycle, "invalidation did not complete after the retirement");

    // The invalidation may have overlapped the parked forced answer, which
    // is then asked again
    if (right_after) begin
      if (request_cycle[forced_slot] >= since) complete(forced_slot, 52'heee, 1'b1);
      wait_wake(forced_slot);
    end

    since = cycle;
    lookup(page, 1'b0, 1'b0, kind, ppn, entry, slot);
    check(kind == XL_WAIT, $sformatf("lookup after the invalidation answered %0d", kind));
    wait_request(slot, since);
    complete(slot, 52'hfff, 1'b1);
    wait_wake(slot);
  endtask

  // Forced requests marked stale are sent again, and older answers are dropped
  task automatic test_forced_stale();
    logic [XL_KIND_W-1:0] kind;
    logic [VPN_W-1:0] ppn;
    logic [ATC_ENTRY_W-1:0] entry;
    logic [XTAG_W-1:0] slot;
    logic [XTAG_W-1:0] first;
    logic [XTAG_W-1:0] second;
    logic [XTAG_W-1:0] older;
    int since;

    $display("forced_stale: fill page 500 read-only");
    fill(52'h500, 52'h111, 1'b0, entry);

    $display("forced_stale: two forced lookups of the page");
    since = cycle;
    lookup(52'h500, 1'b1, 1'b1, kind, ppn, entry, first);
    check(kind == XL_WAIT, $sformatf("first forced lookup answered %0d", kind));
    lookup(52'h500, 1'b1, 1'b1, kind, ppn, entry, second);
    check(kind == XL_WAIT, $sformatf("second forced lookup answered %0d", kind));
    check(second != first, "second forced lookup merged into the first");
    wait_request(first, since);
    wait_request(second, since);

    $display("forced_stale: the first answer is stale and is asked again");
    woken[first] = 1'b0;
    since = cycle;
    complete(first, 52'h222, 1'b1);
    wait_request(first, since);
    check(!woken[first], "stale forced slot woke its waiters");
    check(request_vpn[first] == 52'h500, "request sent again for another page");

    $display("forced_stale: second answer installed");
    complete(second, 52'h333, 1'b1);
    wait_wake(second);
    lookup(52'h500, 1'b1, 1'b0, kind, ppn, entry, slot);
    check(kind == XL_HIT && ppn == 52'h333, $sformatf("after second: answer %0d page %h", kind,
                                                      ppn));
    retire(entry);

    $display("forced_stale: answer to the request sent again installed last");
    complete(first, 52'h444, 1'b1);
    wait_wake(first);
    lookup(52'h500, 1'b1, 1'b0, kind, ppn, entry, slot);
    check(kind == XL_HIT && ppn == 52'h444, $sformatf("after first: answer %0d page %h", kind,
                                                      ppn));
    retire(entry);

    $display("forced_stale: an older plain request is not installed");
    since = cycle;
    lookup(52'h600, 1'b0, 1'b0, kind, ppn, entry, older);
    check(kind == XL_WAIT, $sformatf("miss of page 600 answered %0d", kind));
    wait_request(older, since);
    lookup(52'h600, 1'b1, 1'b1, kind, ppn, entry, first);
    check(kind == XL_WAIT && first != older, "forced lookup did not take a slot of its own");
    woken[older] = 1'b0;
    complete(older, 52'h555, 1'b0);
    wait_wake(older);
    check(!fault_woken[older], "older waiters failed instead of asking again");
    lookup(52'h600, 1'b0, 1'b0, kind, ppn, entry, slot);
    check(kind == XL_WAIT && slot == first,
          $sformatf("older answer used: answer %0d slot %0d", kind, slot));
    complete(first, 52'h666, 1'b1);
    wait_wake(first);
    lookup(52'h600, 1'b1, 1'b0, kind, ppn, entry, slot);
    check(kind == XL_HIT && ppn == 52'h666, $sformatf("after forced: answer %0d page %h", kind,
                                                      ppn));
    retire(entry);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "install_over";
    $display("test %s: start", test_name);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    case (test_name)
      "install_over": test_install_over();
      "inval_hidden": begin
        test_inval_hidden(1'b0);
        test_inval_hidden(1'b1);
      end
      "forced_stale": test_forced_stale();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (10) @(negedge clk);
    if (errors == 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d checker failures", errors, lgz_check_pkg::failures);
    $finish;
  end

  // Stop a test that hangs
  initial begin
    #200000;
    $display("TEST FAILED: cycle watchdog");
    $finish;
  end

endmodule
