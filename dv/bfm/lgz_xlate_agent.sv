// Translation and invalidation agent

module lgz_xlate_agent (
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
  //   hold_page() keeps requests for one page unanswered until release_pages().
  int unsigned latency_min = 2;
  int unsigned latency_max = 30;
  int unsigned ready_percent = 80;
  int unsigned answer_percent = 85;

  typedef struct {
    logic [2:0] tag;
    int unsigned pasid;
    longint unsigned vpn;
    longint ready_time;
  } request_t;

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
  longint cycle;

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

  function automatic bit idle();
    return pending.size() == 0 && !cpl_hold && inv_send_q.size() == 0 && inv_wait_q.size() == 0;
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
    end else begin
      request_t request;
      invalidation_t entry;
      pte_t pte;
      bit size2m;
      bit ok;
      int index;

      cycle++;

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
        pending.push_back(request);
        requests_seen++;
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
          if (pending[i].ready_time <= cycle && !held_page.exists(key(pending[i].pasid, pending[i].vpn)))
            due.push_back(i);
        end
        if (due.size() != 0 && $urandom_range(99, 0) < answer_percent) begin
          index = due[$urandom_range(due.size()-1, 0)];
          cpl_current = pending[index];
          pending.delete(index);
          cpl_hold = 1;
          ok = lookup(cpl_current.pasid, cpl_current.vpn, pte, size2m);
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
    end
  end

  // Page requests: taken, never answered yet
  assign preq_ready = rst_n;
  assign prsp_valid = 1'b0;
  assign prsp_tag = '0;
  assign prsp_code = '0;

endmodule
