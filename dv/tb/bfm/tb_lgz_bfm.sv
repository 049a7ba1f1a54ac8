// Bus model self-test

module tb_lgz_bfm;
  import lgz_bfm_pkg::*;

  logic clk = 0;
  logic rst_n = 0;
  longint cycle;
  int unsigned errors;

  always #1 clk = ~clk;
  always @(posedge clk) cycle++;

  // Watchdog
  initial begin
    #400000;
    $fatal(1, "watchdog: test still running after %0d cycles", cycle);
  end

  // Portal side
  logic s_awvalid, s_awready, s_wvalid, s_wready, s_wlast, s_bvalid, s_bready, s_buser;
  logic s_arvalid, s_arready, s_rvalid, s_rready, s_rlast;
  logic [7:0] s_awid, s_awlen, s_bid, s_arid, s_arlen, s_rid;
  logic [15:0] s_awaddr, s_araddr;
  logic [2:0] s_awsize, s_arsize;
  logic [1:0] s_awburst, s_arburst, s_bresp, s_rresp;
  logic [21:0] s_awuser;
  logic [511:0] s_wdata, s_rdata;
  logic [63:0] s_wstrb;

  lgz_portal_bfm portal (.*);

  // Memory side
  logic m_awvalid, m_awready, m_wvalid, m_wready, m_wlast, m_bvalid, m_bready;
  logic m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;
  logic [3:0] m_awid, m_bid, m_arid, m_rid;
  logic [63:0] m_awaddr, m_araddr, m_wstrb;
  logic [7:0] m_awlen, m_arlen;
  logic [2:0] m_awsize, m_arsize;
  logic [1:0] m_awburst, m_arburst, m_bresp, m_rresp;
  logic [20:0] m_awuser, m_aruser;
  logic [511:0] m_wdata, m_rdata;

  lgz_mem_bfm memory (.*);

  logic xreq_valid, xreq_ready, xreq_priv, xcpl_valid, xcpl_ready, xcpl_ok, xcpl_size2m;
  logic xcpl_read, xcpl_write;
  logic [2:0] xreq_tag, xcpl_tag;
  logic [19:0] xreq_pasid, inv_req_pasid;
  logic [51:0] xreq_vpn, xcpl_ppn, inv_req_vpn_first, inv_req_vpn_last;
  logic inv_req_valid, inv_req_ready, inv_req_all, inv_cpl_valid, inv_cpl_ready;
  logic [7:0] inv_req_tag, inv_cpl_tag;
  logic preq_valid, preq_ready, preq_priv, preq_write, prsp_valid, prsp_ready;
  logic [3:0] preq_tag, prsp_tag;
  logic [19:0] preq_pasid;
  logic [51:0] preq_vpn;
  logic [1:0] prsp_code;

  lgz_xlate_agent xlate (.*);

  // Portal responder: accept at random, refuse malformed writes
  typedef struct {
    logic [7:0] id;
    logic [1:0] resp;
    logic user;
    logic [511:0] data;
    logic [21:0] awuser;
  } portal_resp_t;

  portal_resp_t portal_aw[$];
  portal_resp_t portal_b[$];
  logic [511:0] portal_w[$];
  logic [63:0] portal_strb[$];
  int unsigned portal_w_beats[$];
  int unsigned accept_percent = 50;
  logic [511:0] accepted_log[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_awready <= 0;
      s_wready  <= 0;
      s_bvalid  <= 0;
      s_arready <= 0;
      s_rvalid  <= 0;
      portal_aw.delete();
      portal_b.delete();
      portal_w.delete();
    end else begin
      portal_resp_t entry;
      if (s_awvalid && s_awready) begin
        entry.id = s_awid;
        entry.awuser = s_awuser;
        entry.resp = (s_awlen != 0 || s_awsize != 6 || s_awaddr[5:0] != 0 || s_awaddr[15]) ?
            2'b10 : 2'b00;
        portal_w_beats.push_back(s_awlen + 1);
        portal_aw.push_back(entry);
      end
      if (s_wvalid && s_wready) begin
        portal_w.push_back(s_wdata);
        portal_strb.push_back(s_wstrb);
      end
      if (portal_aw.size() != 0 && portal_w.size() >= portal_w_beats[0]) begin
        entry = portal_aw.pop_front();
        entry.data = portal_w[0];
        if (portal_strb[0] != '1) entry.resp = 2'b10;
        repeat (portal_w_beats.pop_front()) begin
          void'(portal_w.pop_front());
          void'(portal_strb.pop_front());
        end
        entry.user = entry.resp == 2'b00 && $urandom_range(99, 0) < accept_percent;
        portal_b.push_back(entry);
      end
      if (s_bvalid && s_bready) begin
        entry = portal_b.pop_front();
        if (entry.user && entry.awuser[21:20] == 2'b10) accepted_log.push_back(entry.data);
      end
      if (portal_b.size() != 0) begin
        s_bvalid <= 1;
        s_bid <= portal_b[0].id;
        s_bresp <= portal_b[0].resp;
        s_buser <= portal_b[0].user;
      end else s_bvalid <= 0;
      s_awready <= $urandom_range(99, 0) < 70;
      s_wready  <= $urandom_range(99, 0) < 70;

      // Reads of the portal answer SLVERR
      s_arready <= 1;
      if (s_arvalid && s_arready) begin
        s_rvalid <= 1;
        s_rid <= s_arid;
        s_rresp <= 2'b10;
        s_rdata <= '0;
        s_rlast <= 1;
      end else if (s_rvalid && s_rready) s_rvalid <= 0;
    end
  end

  // Memory master: translate, then read or write. The test process alone drives
  // these signals, through the tasks below.
  task automatic quiet_master();
    preq_valid = 0;
    preq_tag = 0;
    preq_pasid = 0;
    preq_priv = 0;
    preq_vpn = 0;
    preq_write = 0;
    prsp_ready = 0;
    m_awvalid = 0;
    m_wvalid = 0;
    m_arvalid = 0;
    m_bready = 0;
    m_rready = 0;
    xreq_valid = 0;
    xcpl_ready = 0;
  endtask

  typedef struct {
    bit ok;
    longint unsigned ppn;
    bit size2m;
    bit read;
    bit write;
  } answer_t;

  answer_t answers[8];
  bit answered[8];

  always @(posedge clk) begin
    if (xcpl_valid && xcpl_ready) begin
      answers[xcpl_tag] = '{
          ok: xcpl_ok,
          ppn: xcpl_ppn,
          size2m: xcpl_size2m,
          read: xcpl_read,
          write: xcpl_write
      };
      answered[xcpl_tag] = 1;
    end
  end

  task automatic translate(int unsigned pasid, longint unsigned va, logic [2:0] tag,
                           output answer_t answer);
    answered[tag] = 0;
    xreq_valid <= 1;
    xreq_tag   <= tag;
    xreq_pasid <= pasid[19:0];
    xreq_priv  <= 0;
    xreq_vpn   <= va[63:12];
    do @(posedge clk); while (!xreq_ready);
    xreq_valid <= 0;
    xcpl_ready <= 1;
    while (!answered[tag]) @(posedge clk);
    answer = answers[tag];
  endtask

  function automatic longint unsigned physical(answer_t answer, longint unsigned va);
    if (answer.size2m) return ((answer.ppn & ~64'd511) << 12) + (va & 64'h1F_FFFF);
    return (answer.ppn << 12) + (va & 64'hFFF);
  endfunction

  logic [511:0] read_beats[16][$];
  logic [1:0] read_resp[16][$];
  int unsigned read_order[$];

  always @(posedge clk) begin
    if (m_rvalid && m_rready) begin
      read_beats[m_rid].push_back(m_rdata);
      read_resp[m_rid].push_back(m_rresp);
      read_order.push_back(m_rid);
    end
  end

  task automatic issue_read(logic [3:0] id, int unsigned pasid, longint unsigned pa,
                            int unsigned beats);
    m_arvalid <= 1;
    m_arid <= id;
    m_araddr <= pa;
    m_arlen <= 8'(beats - 1);
    m_arsize <= 3'd6;
    m_arburst <= 2'b01;
    m_aruser <= {1'b0, pasid[19:0]};
    do @(posedge clk); while (!m_arready);
    m_arvalid <= 0;
  endtask

  task automatic write_burst(logic [3:0] id, int unsigned pasid, longint unsigned pa,
                             logic [511:0] data[$], output logic [1:0] resp);
    m_awvalid <= 1;
    m_awid <= id;
    m_awaddr <= pa;
    m_awlen <= 8'(data.size() - 1);
    m_awsize <= 3'd6;
    m_awburst <= 2'b01;
    m_awuser <= {1'b0, pasid[19:0]};
    do @(posedge clk); while (!m_awready);
    m_awvalid <= 0;
    foreach (data[beat]) begin
      m_wvalid <= 1;
      m_wdata  <= data[beat];
      m_wstrb  <= '1;
      m_wlast  <= beat == data.size() - 1;
      do @(posedge clk); while (!m_wready);
    end
    m_wvalid <= 0;
    m_bready <= 1;
    do @(posedge clk); while (!m_bvalid);
    resp = m_bresp;
  endtask

  function automatic void check(bit condition, string text);
    if (!condition) begin
      errors++;
      $error("%s", text);
    end
  endfunction

  // Portal self-test
  task automatic portal_test();
    int status;
    int unsigned order[string][$];
    logic [1:0] bresp;
    logic buser;
    logic [1:0] rresp[$];
    logic [511:0] rdata[$];
    logic rlast[$];
    logic [7:0] rid[$];

    $display("portal: 60 writes on 6 threads with random retries");
    for (int i = 0; i < 60; i++) begin
      portal.post(i, 20'h100 + i % 3, 0, 1, i % 2, {16{32'(i)}});
      order[$sformatf("%0d/%0d", i%3, i%2)].push_back(i);
    end
    for (int i = 0; i < 60; i++) begin
      portal.wait_result(i, status);
      check(status == portal.RESULT_ACCEPTED, $sformatf("portal: write %0d ended %0d", i, status));
    end
    check(portal.accepted_ids.size() == 60, $sformatf(
          "portal: %0d accepted, expected 60", portal.accepted_ids.size()));
    check(portal.retries > 0, "portal: no retry was exercised");
    foreach (portal.accepted_ids[i]) begin
      int unsigned id;
      string thread;
      id = portal.accepted_ids[i];
      thread = $sformatf("%0d/%0d", id % 3, id % 2);
      check(order[thread].pop_front() == id, $sformatf(
            "portal: write %0d accepted out of its thread's order", id));
    end
    check(accepted_log.size() == 60, "portal: responder log size");
    foreach (accepted_log[i]) begin
      check(accepted_log[i] == {16{32'(portal.accepted_ids[i])}}, $sformatf(
            "portal: accepted write %0d carried the wrong data", i));
    end
    $display("portal: %0d retries, order per thread kept", portal.retries);

    $display("portal: non-deferrable writes are dropped when refused");
    accept_percent = 0;
    portal.post(100, 20'h200, 0, 0, 3, '0);
    portal.wait_result(100, status);
    check(status == portal.RESULT_DROPPED, $sformatf("portal: write 100 ended %0d", status));
    accept_percent = 50;

    $display("portal: malformed burst and strobes");
    portal.write_raw(16'h1000, 8'd1, 3'd6, '1, 22'h200100, '0, bresp, buser);
    check(bresp == 2'b10 && !buser, $sformatf("portal: burst got %0d/%0d", bresp, buser));
    portal.write_raw(16'h1000, 8'd0, 3'd6, 64'hFFFF_FFFF_FFFF_FFFE, 22'h200100, '0, bresp, buser);
    check(bresp == 2'b10 && !buser, $sformatf("portal: strobes got %0d/%0d", bresp, buser));

    $display("portal: a read gets SLVERR");
    portal.read_raw(16'h0040, 8'd0, 8'h5A, rresp, rdata, rlast, rid);
    check(rresp.size() == 1 && rresp[0] == 2'b10 && rlast[0] && rid[0] == 8'h5A,
          "portal: read response");
  endtask

  // Memory and translation self-test
  task automatic memory_test();
    longint unsigned va_small;
    longint unsigned va_big;
    longint unsigned pa;
    longint unsigned pa_small;
    answer_t answer;
    logic [511:0] beats[$];
    logic [1:0] resp;
    logic [7:0] tag;
    int unsigned errors_before;

    $display("memory: buffers on 4 KB and 2 MB pages");
    va_small = alloc_buffer(7, 8192, 0, 1);
    va_big   = alloc_buffer(7, 8192, 1, 1);
    for (int i = 0; i < 8192; i++) begin
      va_write8(7, va_small + i, 8'(i * 7 + 1));
      va_write8(7, va_big + i, 8'(i * 3 + 5));
    end

    $display("memory: four reads on four IDs");
    translate(7, va_small, 0, answer);
    check(answer.ok && !answer.size2m, "memory: 4 KB translation");
    pa = physical(answer, va_small);
    pa_small = pa;
    check(pa == ((pt_4k[key(7, va_small>>12)].ppn << 12) | (va_small & 12'hFFF)),
          "memory: 4 KB physical address");
    translate(7, va_big + 4096, 1, answer);
    check(answer.ok && answer.size2m, "memory: 2 MB translation");
    for (int id = 0; id < 4; id++) begin
      read_beats[id].delete();
      read_resp[id].delete();
    end
    read_order.delete();
    m_rready <= 1;
    issue_read(0, 7, physical(answer, va_big), 16);
    issue_read(1, 7, physical(answer, va_big + 1024), 8);
    translate(7, va_small, 2, answer);
    issue_read(2, 7, physical(answer, va_small), 64);
    issue_read(3, 7, physical(answer, va_small + 64), 1);
    while (read_beats[0].size() + read_beats[1].size() + read_beats[2].size()
           + read_beats[3].size() < 89)
      @(posedge clk);
    for (int i = 0; i < 64; i++) begin
      check(read_beats[2][i][7:0] == 8'(64 * i * 7 + 1), $sformatf(
            "memory: read beat %0d byte 0 is %h", i, read_beats[2][i][7:0]));
    end
    check(read_beats[0][3][15:8] == 8'((3 * 64 + 1) * 3 + 5), "memory: 2 MB read data");
    begin
      bit reordered;
      for (int i = 1; i < read_order.size(); i++)
      if (read_order[i] < read_order[i-1]) reordered = 1;
      check(reordered, "memory: reads came back in issue order only");
    end

    $display("memory: write and read back");
    translate(7, va_small + 4096, 3, answer);
    beats.delete();
    for (int i = 0; i < 2; i++) beats.push_back({16{32'hC0DE_0000 + i}});
    write_burst(5, 7, physical(answer, va_small + 4096), beats, resp);
    @(posedge clk);
    check(resp == 2'b00, "memory: write response");
    check(va_read8(7, va_small + 4096 + 64) == 8'h01 && va_read8(7, va_small + 4097) == 8'h00,
          "memory: written data");
    check(write_events.size() == 1 && write_events[0].beats == 2, "memory: write event");
    write_events.delete();

    $display("memory: a held range answers late, and its lines are logged");
    begin
      longint start;
      longint unsigned held_pa;
      held_pa = physical(answer, va_small + 4096);
      memory.hold_b(held_pa & ~64'hFFF, held_pa | 64'hFFF, 300, 300);
      memory.log_lines = 1;
      start = cycle;
      write_burst(9, 7, held_pa, beats, resp);
      @(posedge clk);
      check(cycle - start >= 300, $sformatf("memory: held write answered after %0d cycles",
                                            cycle - start));
      check(memory.line_b_times.exists((held_pa >> 6) + 1) &&
                memory.line_b_times[(held_pa>>6)+1].size() == 1,
            "memory: B response of a held line not logged");
      translate(7, va_small, 6, answer);
      start = cycle;
      write_burst(10, 7, physical(answer, va_small), beats, resp);
      check(cycle - start < 200, $sformatf("memory: write outside the held range took %0d cycles",
                                           cycle - start));
      issue_read(11, 7, held_pa, 2);
      repeat (60) @(posedge clk);
      check(memory.line_read_times.exists(held_pa >> 6) &&
                memory.line_read_times[held_pa>>6].size() == 1,
            "memory: read of a held line not logged");
      memory.b_ranges.delete();
      memory.log_lines = 0;
      write_events.delete();
      translate(7, va_small + 4096, 3, answer);
    end

    $display("memory: error injection");
    inject_error(physical(answer, va_small + 4096), 2'b11);
    write_burst(6, 7, physical(answer, va_small + 4096), beats, resp);
    check(resp == 2'b11, $sformatf("memory: injected DECERR gave %0d", resp));
    clear_error(physical(answer, va_small + 4096));
    write_events.delete();

    $display("memory: denied page");
    deny_4k(7, (va_small >> 12) + 1);
    translate(7, va_small + 4096, 4, answer);
    check(!answer.ok, "memory: denied page translated");

    $display("memory: access without a live translation is flagged");
    errors_before = violations_seen;
    expect_violations = 1;
    tag = xlate.invalidate(7, 0, va_small >> 12, va_small >> 12);
    xlate.wait_invalidation(tag);
    issue_read(7, 7, pa_small, 1);
    repeat (60) @(posedge clk);
    expect_violations = 0;
    check(violations_seen == errors_before + 1, $sformatf(
          "memory: %0d violations flagged, expected 1", violations_seen - errors_before));

    $display("memory: invalidation completing under an outstanding write is flagged");
    translate(7, va_big, 5, answer);
    memory.write_latency_min = 200;
    memory.write_latency_max = 200;
    errors_before = violations_seen;
    expect_violations = 1;
    fork
      write_burst(8, 7, physical(answer, va_big), beats, resp);
      begin
        repeat (20) @(posedge clk);
        tag = xlate.invalidate(7, 1, 0, 0);
        xlate.wait_invalidation(tag);
      end
    join
    expect_violations = 0;
    check(violations_seen == errors_before + 1, $sformatf(
          "memory: %0d violations flagged, expected 1", violations_seen - errors_before));
    memory.write_latency_min = 4;
    memory.write_latency_max = 40;
  endtask

  // Page responses by tag, with the cycle of each
  logic [1:0] page_codes[16];
  longint page_answer_cycles[16];

  always @(posedge clk) begin
    if (prsp_valid && prsp_ready) begin
      page_codes[prsp_tag] = prsp_code;
      page_answer_cycles[prsp_tag] = cycle;
    end
  end

  // Send one page request and return at its handshake
  task automatic send_page_request(logic [3:0] tag, int unsigned pasid, longint unsigned vpn,
                                   bit write);
    page_answer_cycles[tag] = 0;
    preq_valid <= 1;
    preq_tag   <= tag;
    preq_pasid <= pasid[19:0];
    preq_priv  <= 0;
    preq_vpn   <= vpn[51:0];
    preq_write <= write;
    do @(posedge clk); while (!preq_ready);
    preq_valid <= 0;
  endtask

  task automatic wait_page_answer(logic [3:0] tag, int unsigned limit, string what);
    longint start;
    start = cycle;
    while (page_answer_cycles[tag] == 0 && cycle - start < limit) @(posedge clk);
    check(page_answer_cycles[tag] != 0, $sformatf("page request: %s never answered", what));
  endtask

  // Count the violations that a step makes the agent flag
  task automatic expect_flags(int unsigned flagged_before, int unsigned count, string what);
    check(violations_seen == flagged_before + count,
          $sformatf("page request: %s flagged %0d times, expected %0d", what,
                    violations_seen - flagged_before, count));
  endtask

  task automatic page_request_test();
    longint unsigned va;
    longint unsigned vpn;
    longint start;
    answer_t answer;
    page_answer_t page_answer;
    int unsigned flagged_before;
    int unsigned dropped;
    prsp_ready <= 1;
    va  = alloc_buffer(9, 12288, 0, 1);
    vpn = va >> 12;

    $display("page request: absent page made readable, then writable with an invalidation");
    set_page_access(9, vpn, 0, 0);
    page_answer = '{code: PR_SUCCESS, grant: GRANT_ASKED, invalidate: 0, invalidate_all: 0,
                    latency: 60, hold: 0};
    set_page_answer(9, vpn, page_answer);
    translate(9, va, 1, answer);
    check(!answer.ok, "page request: absent page translated");
    start = cycle;
    send_page_request(4'd0, 9, vpn, 0);
    wait_page_answer(4'd0, 200, "read request");
    check(page_codes[0] == PR_SUCCESS && page_answer_cycles[0] - start >= 60,
          $sformatf("page request: read answered %0d after %0d cycles", page_codes[0],
                    page_answer_cycles[0] - start));
    check(page_access(9, vpn) == 2'b01, "page request: read request did not grant read alone");
    translate(9, va, 2, answer);
    check(answer.ok && answer.read && !answer.write, "page request: page not read-only");
    page_answer.invalidate = 1;
    set_page_answer(9, vpn, page_answer);
    flagged_before = xlate.invalidations_done;
    send_page_request(4'd2, 9, vpn, 1);
    wait_page_answer(4'd2, 400, "write request");
    check(xlate.invalidations_done == flagged_before + 1, "page request: no invalidation flagged_before the answer");
    check(page_access(9, vpn) == 2'b11, "page request: write request did not grant write");

    $display("page request: INVALID and FAILURE change no page");
    set_page_access(9, vpn + 1, 0, 0);
    page_answer = '{code: PR_FAILURE, grant: GRANT_ALL, invalidate: 0, invalidate_all: 0,
                    latency: 50, hold: 0};
    set_page_answer(9, vpn + 1, page_answer);
    translate(9, va + 4096, 3, answer);
    send_page_request(4'd4, 9, vpn + 1, 0);
    wait_page_answer(4'd4, 200, "failed request");
    check(page_codes[4] == PR_FAILURE && page_access(9, vpn + 1) == 2'b00,
          "page request: FAILURE answer or page changed");

    $display("page request: port rule violations are flagged");
    expect_violations = 1;
    flagged_before = violations_seen;
    send_page_request(4'd7, 9, vpn + 1, 0);
    wait_page_answer(4'd7, 200, "request on tag 7");
    expect_flags(flagged_before, 1, "a tag of no stream");
    flagged_before = violations_seen;
    send_page_request(4'd1, 9, vpn + 1, 1);
    wait_page_answer(4'd1, 200, "write on a read stream");
    expect_flags(flagged_before, 1, "a write on a read stream");
    flagged_before = violations_seen;
    page_answer.latency = 50;
    set_page_answer(9, vpn + 2, page_answer);
    send_page_request(4'd3, 9, vpn + 2, 1);
    wait_page_answer(4'd3, 200, "request on an unseen page");
    expect_flags(flagged_before, 1, "a page never answered without the access");
    flagged_before = violations_seen;
    xlate.pr_alloc = 4;
    page_answer.latency = 300;
    set_page_answer(9, vpn + 1, page_answer);
    send_page_request(4'd0, 9, vpn + 1, 0);
    send_page_request(4'd0, 9, vpn + 1, 0);
    repeat (2) @(posedge clk);
    expect_flags(flagged_before, 1, "a tag sent twice");
    flagged_before = violations_seen;
    xlate.pr_alloc = 2;
    send_page_request(4'd8, 9, vpn + 1, 0);
    repeat (2) @(posedge clk);
    expect_flags(flagged_before, 1, "a request past PR_ALLOC");
    wait_page_answer(4'd8, 600, "request past PR_ALLOC");
    while (xlate.pr_outstanding() != 0) @(posedge clk);
    expect_violations = 0;

    $display("page request: stray response and drop at reset");
    xlate.send_stray(4'd11, PR_INVALID);
    wait_page_answer(4'd11, 50, "stray");
    check(xlate.pr_strays_sent == 1, "page request: stray not counted");
    send_page_request(4'd5, 9, vpn, 1);
    repeat (20) @(posedge clk);
    dropped = xlate.pr_dropped;
    rst_n = 0;
    repeat (4) @(posedge clk);
    rst_n = 1;
    repeat (400) @(posedge clk);
    check(xlate.pr_dropped == dropped + 1, "page request: outstanding request not dropped at reset");
    check(page_answer_cycles[5] == 0, "page request: answer sent after reset");
    check(xlate.pr_alloc == 1, "page request: PR_ALLOC not back to 1 after reset");
  endtask

  // Complete each invalidation a few cycles after its request, ignoring accesses
  logic [7:0] inv_tags[$];
  int unsigned inv_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_req_ready <= 0;
      inv_cpl_valid <= 0;
      inv_cpl_tag <= '0;
    end else begin
      inv_req_ready <= 1;
      if (inv_req_valid && inv_req_ready) inv_tags.push_back(inv_req_tag);
      if (inv_cpl_valid && inv_cpl_ready) begin
        void'(inv_tags.pop_front());
        inv_wait = 0;
      end
      if (inv_tags.size() != 0 && inv_wait >= 5) begin
        inv_cpl_valid <= 1;
        inv_cpl_tag   <= inv_tags[0];
      end else begin
        inv_cpl_valid <= 0;
        if (inv_tags.size() != 0) inv_wait++;
      end
    end
  end

  initial begin
    quiet_master();
    reset_all();
    repeat (5) @(posedge clk);
    rst_n = 1;
    repeat (3) @(posedge clk);
    portal_test();
    memory_test();
    page_request_test();
    check(xlate.idle(), "translation: agent still busy at the end");
    errors += check_errors;
    if (errors == 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d checker failures", errors, lgz_check_pkg::failures);
    $finish;
  end

endmodule
