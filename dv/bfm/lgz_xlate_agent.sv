// Translation and invalidation agent

module lgz_xlate_agent #(
    parameter int DEC_NUM = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic        xreq_valid,
    output logic        xreq_ready,
    input  logic [ 2:0] xreq_tag,
    input  logic [19:0] xreq_pasid,
    input  logic        xreq_priv,
    input  logic [51:0] xreq_vpn,

    output logic        xcpl_valid,
    input  logic        xcpl_ready,
    output logic [ 2:0] xcpl_tag,
    output logic        xcpl_ok,
    output logic [51:0] xcpl_ppn,
    output logic        xcpl_size2m,
    output logic        xcpl_read,
    output logic        xcpl_write,

    output logic        inv_req_valid,
    input  logic        inv_req_ready,
    output logic [ 7:0] inv_req_tag,
    output logic [19:0] inv_req_pasid,
    output logic        inv_req_all,
    output logic [51:0] inv_req_vpn_first,
    output logic [51:0] inv_req_vpn_last,

    input  logic       inv_cpl_valid,
    output logic       inv_cpl_ready,
    input  logic [7:0] inv_cpl_tag,

    input  logic        preq_valid,
    output logic        preq_ready,
    input  logic [ 3:0] preq_tag,
    input  logic [19:0] preq_pasid,
    input  logic        preq_priv,
    input  logic [51:0] preq_vpn,
    input  logic        preq_write,

    output logic       prsp_valid,
    input  logic       prsp_ready,
    output logic [3:0] prsp_tag,
    output logic [1:0] prsp_code
);
  import lgz_bfm_pkg::*;

  // Usage
  //   Translations are answered from the page tables of lgz_bfm_pkg, in random
  //   order after a random latency; a missing or denied page is answered with
  //   xcpl_ok low. Call invalidate() to queue an invalidation and
  //   wait_invalidation() to wait for its completion. At each completion the
  //   agent retires the translations that the invalidation matched and checks
  //   that no access on those pages is still outstanding at the memory model.
  //   hold_page() keeps requests for one page unanswered until release_pages(),
  //   and release_oldest() lets the oldest held request of a page go. With
  //   snapshot_page() a request is answered as the page was when it arrived.
  //   Page requests are checked against the stream table, PR_ALLOC (pr_alloc,
  //   which the testbench follows) and the translations delivered, and are
  //   answered after pr_latency_min to pr_latency_max cycles as the page's
  //   page_answer_t in lgz_bfm_pkg gives. When reset falls, every page request
  //   outstanding is dropped without an answer. send_stray() sends a response
  //   whose tag has no request.
  int unsigned latency_min = 2;
  int unsigned latency_max = 30;
  int unsigned ready_percent = 80;
  int unsigned answer_percent = 85;
  int unsigned pr_latency_min = 50;
  int unsigned pr_latency_max = 5000;
  int unsigned pr_ready_percent = 80;
  int unsigned pr_alloc = 1;

  typedef struct {
    logic [2:0] tag;
    int unsigned pasid;
    longint unsigned vpn;
    longint ready_time;
    bit released;
    bit snapshot;
    bit snap_ok;
    pte_t snap_pte;
    bit snap_size2m;
  } request_t;

  typedef struct {
    logic [3:0] tag;
    int unsigned pasid;
    bit priv;
    longint unsigned vpn;
    bit write;
    longint sent_cycle;
    longint answer_time;
    page_answer_t answer;
    bit inv_queued;
    logic [7:0] inv_tag;
    bit released;
  } page_request_t;

  // Page request port as sampled at an edge
  typedef struct {
    logic valid;
    logic ready;
    logic [3:0] tag;
    logic [19:0] pasid;
    logic priv;
    logic [51:0] vpn;
    logic write;
  } page_port_t;

  // Page request seen, answered or dropped, for the tests
  typedef struct {
    logic [3:0] tag;
    int unsigned pasid;
    longint unsigned vpn;
    bit write;
    longint sent_cycle;
    longint valid_cycle;
    longint answer_cycle;
    bit [1:0] code;
    bit dropped;
  } page_event_t;

  typedef struct {
    logic [7:0] tag;
    int unsigned pasid;
    bit all_pages;
    longint unsigned vpn_first;
    longint unsigned vpn_last;
    longint request_time;
  } invalidation_t;

  request_t pending[$];
  bit tag_busy[8];
  bit cpl_hold;
  request_t cpl_current;
  invalidation_t inv_send_q[$];
  invalidation_t inv_wait_q[$];
  bit inv_done[int unsigned];
  logic [7:0] next_inv_tag = 0;
  int unsigned requests_seen;
  int unsigned denials_sent;
  int unsigned invalidations_done;
  int unsigned max_pending;
  bit held_page[page_key_t];
  bit snapshot_pages[page_key_t];
  int unsigned requests_by_page[page_key_t];
  longint xreq_cycles[page_key_t][$];
  logic [2:0] xreq_tags[page_key_t][$];
  longint lacked_read[page_key_t];
  longint lacked_write[page_key_t];
  longint cycle;

  logic preq_ready_q;
  page_request_t pr_pending[$];
  bit pr_tag_busy[16];
  bit prsp_hold;
  page_request_t prsp_current;
  bit prsp_stray;
  logic [5:0] stray_q[$];
  page_event_t pr_events[$];
  int unsigned pr_sent;
  int unsigned pr_failed;
  int unsigned pr_answered;
  int unsigned pr_dropped;
  int unsigned pr_strays_sent;
  int unsigned pr_max_outstanding;
  longint preq_valid_since;
  longint last_prsp_cycle;

  // Queue an invalidation and return its tag
  function automatic logic [7:0] invalidate(int unsigned pasid, bit all_pages,
                                            longint unsigned vpn_first, longint unsigned vpn_last);
    invalidation_t entry;
    entry.tag = next_inv_tag;
    entry.pasid = pasid;
    entry.all_pages = all_pages;
    entry.vpn_first = vpn_first;
    entry.vpn_last = vpn_last;
    entry.request_time = 0;
    next_inv_tag++;
    inv_done[entry.tag] = 0;
    inv_send_q.push_back(entry);
    return entry.tag;
  endfunction

  task automatic wait_invalidation(logic [7:0] tag);
    while (!(inv_done.exists(tag) && inv_done[tag])) @(posedge clk);
  endtask

  // Hold back the answers for one page
  function automatic void hold_page(int unsigned pasid, longint unsigned vpn);
    held_page[key(pasid, vpn)] = 1;
  endfunction

  function automatic void release_pages();
    held_page.delete();
  endfunction

  // Let the oldest held request of a page be answered
  function automatic void release_oldest(int unsigned pasid, longint unsigned vpn);
    foreach (pending[i]) begin
      if (pending[i].pasid == pasid && pending[i].vpn == vpn && !pending[i].released) begin
        pending[i].released = 1;
        return;
      end
    end
  endfunction

  // Let the newest held request of a page be answered
  function automatic void release_newest(int unsigned pasid, longint unsigned vpn);
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (pending[i].pasid == pasid && pending[i].vpn == vpn && !pending[i].released) begin
        pending[i].released = 1;
        return;
      end
    end
  endfunction

  // Tags of the requests of a page still waiting for their answers, oldest first
  function automatic void pending_tags(int unsigned pasid, longint unsigned vpn,
                                       ref logic [2:0] tags[$]);
    tags.delete();
    foreach (pending[i]) if (pending[i].pasid == pasid && pending[i].vpn == vpn) tags.push_back(pending[i].tag);
  endfunction

  // Answer later requests for a page as the page was when each arrived
  function automatic void snapshot_page(int unsigned pasid, longint unsigned vpn);
    snapshot_pages[key(pasid, vpn)] = 1;
  endfunction

  function automatic int unsigned request_count(int unsigned pasid, longint unsigned vpn);
    return requests_by_page.exists(key(pasid, vpn)) ? requests_by_page[key(pasid, vpn)] : 0;
  endfunction

  function automatic int unsigned pending_for(int unsigned pasid, longint unsigned vpn);
    int unsigned count;
    foreach (pending[i]) if (pending[i].pasid == pasid && pending[i].vpn == vpn) count++;
    return count;
  endfunction

  // Page requests outstanding, and held answers let go
  function automatic int unsigned pr_outstanding();
    return pr_pending.size() + (prsp_hold && !prsp_stray ? 1 : 0);
  endfunction

  // Let every held page answer go, those of later requests too
  function automatic void release_page_answers();
    foreach (pr_pending[i]) pr_pending[i].released = 1;
    foreach (page_answers[page]) page_answers[page].hold = 0;
  endfunction

  function automatic void send_stray(logic [3:0] tag, bit [1:0] code);
    stray_q.push_back({code, tag});
  endfunction

  // Tell whether a tag is one of the build's page request streams, and its access
  function automatic bit pr_tag_valid(logic [3:0] tag);
    if (tag <= 4'd5) return 1;
    return DEC_NUM > 1 && tag >= 4'd8 && tag <= 4'd11;
  endfunction

  function automatic bit pr_tag_write(logic [3:0] tag);
    return tag[2:0] == 3'd2 || tag[2:0] == 3'd3 || tag == 4'd5;
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && !cpl_hold && inv_send_q.size() == 0 && inv_wait_q.size() == 0
        && pr_pending.size() == 0 && !prsp_hold;
  endfunction

  // Drop every page request outstanding when reset falls, without an answer
  function automatic void drop_page_requests();
    foreach (pr_events[e]) begin
      if (pr_events[e].answer_cycle == 0 && !pr_events[e].dropped) begin
        pr_events[e].dropped = 1;
        pr_dropped++;
      end
    end
    pr_pending.delete();
    foreach (pr_tag_busy[i]) pr_tag_busy[i] = 0;
    prsp_hold = 0;
    prsp_stray = 0;
    stray_q.delete();
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      foreach (tag_busy[i]) tag_busy[i] = 0;
      cpl_hold = 0;
      inv_send_q.delete();
      inv_wait_q.delete();
      xreq_ready <= 0;
      xcpl_valid <= 0;
      xcpl_tag <= '0;
      xcpl_ok <= 0;
      xcpl_ppn <= '0;
      xcpl_size2m <= 0;
      xcpl_read <= 0;
      xcpl_write <= 0;
      inv_req_valid <= 0;
      inv_req_tag <= '0;
      inv_req_pasid <= '0;
      inv_req_all <= 0;
      inv_req_vpn_first <= '0;
      inv_req_vpn_last <= '0;
      inv_cpl_ready <= 0;
      drop_page_requests();
      lacked_read.delete();
      lacked_write.delete();
      pr_alloc = 1;
      pr_sent = 0;
      pr_failed = 0;
      preq_valid_since = -1;
      prsp_valid <= 0;
      prsp_tag <= '0;
      prsp_code <= '0;
    end else begin
      request_t request;
      invalidation_t entry;
      pte_t pte;
      bit size2m;
      bit ok;
      int index;

      // Take a translation request
      if (xreq_valid && xreq_ready) begin
        if (tag_busy[xreq_tag]) begin
          report_error($sformatf("translation: request tag %0d reused while outstanding", xreq_tag
                       ));
        end
        tag_busy[xreq_tag] = 1;
        request.tag = xreq_tag;
        request.pasid = xreq_pasid;
        request.vpn = xreq_vpn;
        request.ready_time = cycle + longint'($urandom_range(latency_max, latency_min));
        request.released = 0;
        request.snapshot = snapshot_pages.exists(key(xreq_pasid, xreq_vpn));
        request.snap_ok = lookup(xreq_pasid, xreq_vpn, request.snap_pte, request.snap_size2m);
        pending.push_back(request);
        requests_seen++;
        if (!requests_by_page.exists(key(xreq_pasid, xreq_vpn)))
          requests_by_page[key(xreq_pasid, xreq_vpn)] = 0;
        requests_by_page[key(xreq_pasid, xreq_vpn)]++;
        xreq_cycles[key(xreq_pasid, xreq_vpn)].push_back(cycle);
        xreq_tags[key(xreq_pasid, xreq_vpn)].push_back(xreq_tag);
        if (pending.size() > max_pending) max_pending = pending.size();
      end

      // Deliver a completion
      if (xcpl_valid && xcpl_ready) begin
        cpl_hold = 0;
        tag_busy[cpl_current.tag] = 0;
        if (xcpl_ok) begin
          note_delivery(cpl_current.pasid, cpl_current.vpn, xcpl_ppn, xcpl_size2m, xcpl_read,
                        xcpl_write, $time);
        end

        // Note the cycle of an answer without an access, which a page request may follow
        if (!xcpl_ok || !xcpl_read) lacked_read[key(cpl_current.pasid, cpl_current.vpn)] = cycle;
        if (!xcpl_ok || !xcpl_write) lacked_write[key(cpl_current.pasid, cpl_current.vpn)] = cycle;
      end

      // Send an invalidation request
      if (inv_req_valid && inv_req_ready) begin
        entry = inv_send_q.pop_front();
        entry.request_time = $time;
        inv_wait_q.push_back(entry);
      end

      // Take an invalidation completion
      if (inv_cpl_valid && inv_cpl_ready) begin
        if (inv_wait_q.size() == 0) begin
          report_error($sformatf(
                       "translation: invalidation completion tag %0d with none pending", inv_cpl_tag
                       ));
        end else begin
          entry = inv_wait_q.pop_front();
          if (inv_cpl_tag != entry.tag) begin
            report_error(
                $sformatf(
                "translation: invalidation completion tag %0d, expected %0d", inv_cpl_tag, entry.tag
                ));
          end
          void'(kill_matching(
              entry.pasid, entry.all_pages, entry.vpn_first, entry.vpn_last, entry.request_time
          ));
          void'(uncovered_outstanding(
              $sformatf(
                  "translation: invalidation %0d of pasid %h pages %h..%h completed while an access",
                  entry.tag,
                  entry.pasid,
                  entry.vpn_first,
                  entry.vpn_last)
          ));
          inv_done[entry.tag] = 1;
          invalidations_done++;
        end
      end

      // Offer the next completion in random order
      if (!cpl_hold) begin
        int due[$];
        due.delete();
        foreach (pending[i]) begin
          if (pending[i].ready_time <= cycle &&
              (pending[i].released || !held_page.exists(key(pending[i].pasid, pending[i].vpn))))
            due.push_back(i);
        end
        if (due.size() != 0 && $urandom_range(99, 0) < answer_percent) begin
          index = due[$urandom_range(due.size()-1, 0)];
          cpl_current = pending[index];
          pending.delete(index);
          cpl_hold = 1;
          ok = lookup(cpl_current.pasid, cpl_current.vpn, pte, size2m);
          if (cpl_current.snapshot) begin
            ok = cpl_current.snap_ok;
            pte = cpl_current.snap_pte;
            size2m = cpl_current.snap_size2m;
          end
          if (!ok) denials_sent++;
          xcpl_valid <= 1;
          xcpl_tag <= cpl_current.tag;
          xcpl_ok <= ok;
          xcpl_size2m <= ok && size2m;
          xcpl_read <= ok && pte.read;
          xcpl_write <= ok && pte.write;

          // Put noise in the ignored low bits of a 2 MB page number
          xcpl_ppn <= !ok ? '0 : size2m ? (pte.ppn[51:0] | 52'($urandom_range(
              511, 0
          ))) : pte.ppn[51:0];
        end else begin
          xcpl_valid <= 0;
        end
      end

      // Offer the next invalidation request
      if (!(inv_req_valid && !inv_req_ready) && inv_send_q.size() != 0) begin
        inv_req_valid <= 1;
        inv_req_tag <= inv_send_q[0].tag;
        inv_req_pasid <= inv_send_q[0].pasid[19:0];
        inv_req_all <= inv_send_q[0].all_pages;
        inv_req_vpn_first <= inv_send_q[0].vpn_first[51:0];
        inv_req_vpn_last <= inv_send_q[0].vpn_last[51:0];
      end else if (!(inv_req_valid && !inv_req_ready)) begin
        inv_req_valid <= 0;
      end

      xreq_ready <= $urandom_range(99, 0) < ready_percent;
      inv_cpl_ready <= $urandom_range(99, 0) < ready_percent;

      // Pass the page ports to the tasks as arguments. The coverage build keeps
      // tasks out of line, and there a port read only inside a task may be
      // sampled after this edge's updates.
      take_page_request('{valid: preq_valid, ready: preq_ready_q, tag: preq_tag,
                        pasid: preq_pasid, priv: preq_priv, vpn: preq_vpn, write: preq_write});
      answer_page_requests(prsp_valid && prsp_ready);
    end
  end

  // Count every edge, in reset too, as the testbench does
  always @(posedge clk) cycle++;

  // Take a page request and check it against the port rules
  task automatic take_page_request(page_port_t port);
    page_request_t entry;
    page_event_t event_info;
    page_key_t page;
    if (port.valid && preq_valid_since < 0) preq_valid_since = cycle;
    if (!(port.valid && port.ready)) return;
    page = key(port.pasid, port.vpn);
    if (!pr_tag_valid(port.tag))
      report_error($sformatf("page request: tag %0d names no stream of the build", port.tag));
    else if (port.write !== pr_tag_write(port.tag))
      report_error($sformatf("page request: tag %0d asks for %s access, its stream needs %s",
                             port.tag, port.write ? "write" : "read",
                             pr_tag_write(port.tag) ? "write" : "read"));
    if (pr_tag_busy[port.tag])
      report_error($sformatf("page request: tag %0d sent again before its response", port.tag));
    if (pr_outstanding() >= pr_alloc)
      report_error($sformatf("page request: tag %0d makes %0d outstanding, PR_ALLOC is %0d",
                             port.tag, pr_outstanding() + 1, pr_alloc));
    if (port.write ? !lacked_write.exists(page) : !lacked_read.exists(page))
      report_error($sformatf(
                   "page request: tag %0d for vpn %h of pasid %h (%s), whose translation never lacked the access",
                   port.tag, port.vpn, port.pasid, port.write ? "write" : "read"));
    entry.tag = port.tag;
    entry.pasid = port.pasid;
    entry.priv = port.priv;
    entry.vpn = port.vpn;
    entry.write = port.write;
    entry.sent_cycle = cycle;
    entry.answer = page_answer_of(port.pasid, port.vpn);
    entry.answer_time = cycle + (entry.answer.latency != 0 ? longint'(entry.answer.latency) :
        longint'($urandom_range(pr_latency_max, pr_latency_min)));
    entry.inv_queued = 0;
    entry.inv_tag = 0;
    entry.released = !entry.answer.hold;
    pr_pending.push_back(entry);
    pr_tag_busy[port.tag] = 1;
    pr_sent++;
    if (pr_outstanding() > pr_max_outstanding) pr_max_outstanding = pr_outstanding();
    event_info.tag = port.tag;
    event_info.pasid = port.pasid;
    event_info.vpn = port.vpn;
    event_info.write = port.write;
    event_info.sent_cycle = cycle;
    event_info.valid_cycle = preq_valid_since;
    event_info.answer_cycle = 0;
    event_info.code = 0;
    event_info.dropped = 0;
    pr_events.push_back(event_info);
    preq_valid_since = -1;
  endtask

  // Answer due page requests, invalidating the page first where the answer asks for it
  task automatic answer_page_requests(bit response_taken);
    int due[$];
    int index;
    if (response_taken) begin
      prsp_hold = 0;
      last_prsp_cycle = cycle;
      if (prsp_stray) begin
        prsp_stray = 0;
        pr_strays_sent++;
      end else begin
        pr_tag_busy[prsp_current.tag] = 0;
        pr_answered++;
        if (prsp_current.answer.code != PR_SUCCESS) pr_failed++;
        foreach (pr_events[e]) begin
          if (pr_events[e].tag == prsp_current.tag && pr_events[e].sent_cycle ==
              prsp_current.sent_cycle) begin
            pr_events[e].answer_cycle = cycle;
            pr_events[e].code = prsp_current.answer.code;
          end
        end
      end
    end

    // Start the invalidations of answers that need one
    foreach (pr_pending[i]) begin
      if (pr_pending[i].answer_time <= cycle && pr_pending[i].released &&
          pr_pending[i].answer.invalidate && !pr_pending[i].inv_queued) begin
        pr_pending[i].inv_tag = invalidate(pr_pending[i].pasid, pr_pending[i].answer.invalidate_all,
                                           pr_pending[i].vpn, pr_pending[i].vpn);
        pr_pending[i].inv_queued = 1;
      end
    end

    if (prsp_hold) return;
    if (stray_q.size() != 0) begin
      logic [5:0] stray;
      stray = stray_q.pop_front();
      prsp_hold = 1;
      prsp_stray = 1;
      prsp_valid <= 1;
      prsp_tag <= stray[3:0];
      prsp_code <= stray[5:4];
      return;
    end
    foreach (pr_pending[i]) begin
      if (pr_pending[i].answer_time <= cycle && pr_pending[i].released &&
          (!pr_pending[i].answer.invalidate ||
           (pr_pending[i].inv_queued && inv_done[pr_pending[i].inv_tag])))
        due.push_back(i);
    end
    if (due.size() == 0) begin
      prsp_valid <= 0;
      return;
    end

    // Make the page present before a SUCCESS is sent
    index = due[$urandom_range(due.size()-1, 0)];
    prsp_current = pr_pending[index];
    pr_pending.delete(index);
    if (prsp_current.answer.code == PR_SUCCESS)
      grant_page(prsp_current.pasid, prsp_current.vpn, prsp_current.write,
                 prsp_current.answer.grant);
    prsp_hold = 1;
    prsp_valid <= 1;
    prsp_tag <= prsp_current.tag;
    prsp_code <= prsp_current.answer.code;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) preq_ready_q <= 0;
    else preq_ready_q <= $urandom_range(99, 0) < pr_ready_percent;
  end
  assign preq_ready = preq_ready_q;

endmodule
