// Host memory and page tables shared by the bus models

package lgz_bfm_pkg;

  // Page table entry of one PASID
  typedef struct packed {
    bit [19:0] pasid;
    bit [51:0] vpn;
  } page_key_t;

  typedef struct {
    longint unsigned ppn;
    bit read;
    bit write;
    bit denied;
  } pte_t;

  // Translation handed to the block
  typedef struct packed {
    bit [19:0] pasid;
    bit [51:0] vpn;
    bit [51:0] ppn;
    bit size2m;
    bit read;
    bit write;
  } xlat_key_t;

  // Access on the memory master that has not retired
  typedef struct {
    int unsigned pasid;
    longint unsigned addr;
    int unsigned beats;
    bit is_write;
    longint issue_time;
  } access_t;

  // Write burst that got its B response
  typedef struct {
    int unsigned pasid;
    longint unsigned addr;
    int unsigned beats;
    bit [1:0] resp;
    longint time_done;
  } write_event_t;

  // Host's answer to a page request for one page. A SUCCESS grants the access
  // asked for (GRANT_ASKED), read and write, read alone or nothing; with
  // invalidate set the host invalidates the page (or, with invalidate_all, the
  // whole PASID) and waits for the completion before it answers. A latency of
  // 0 takes the agent's random latency, and a held answer waits for
  // release_page_answers().
  localparam bit [1:0] PR_SUCCESS = 2'd0;
  localparam bit [1:0] PR_INVALID = 2'd1;
  localparam bit [1:0] PR_FAILURE = 2'd2;
  localparam bit [1:0] PR_CODE_3 = 2'd3;
  localparam bit [1:0] GRANT_ASKED = 2'd0;
  localparam bit [1:0] GRANT_ALL = 2'd1;
  localparam bit [1:0] GRANT_READ = 2'd2;
  localparam bit [1:0] GRANT_NONE = 2'd3;

  typedef struct {
    bit [1:0] code;
    bit [1:0] grant;
    bit invalidate;
    bit invalidate_all;
    int unsigned latency;
    bit hold;
  } page_answer_t;

  // Portal write answer, in the order of the B responses
  typedef struct {
    int unsigned id;
    logic [15:0] addr;
    logic [21:0] user;
    logic [1:0] bresp;
    logic buser;
    longint cycle;
  } portal_answer_t;

  localparam longint unsigned PAGE_4K = 64'd4096;
  localparam longint unsigned PAGE_2M = 64'd2097152;

  // Physical memory in 64-byte lines
  bit [511:0] phys_line[longint unsigned];

  // Page tables by (PASID, VPN) and by (PASID, VPN >> 9) for 2 MB pages
  pte_t pt_4k[page_key_t];
  pte_t pt_2m[page_key_t];

  // Pages of one PASID that the translation agent denies
  bit denied_4k[page_key_t];

  // Answers to page requests by page, SUCCESS with GRANT_ALL where none is set
  page_answer_t page_answers[page_key_t];

  // Live translations and their cover counts by (PASID, physical page)
  longint xlat_time[xlat_key_t];
  int unsigned cover_read[page_key_t];
  int unsigned cover_write[page_key_t];

  // Outstanding accesses by serial number
  access_t outstanding[int unsigned];
  int unsigned access_serial;

  // Completed write bursts, consumed by the scoreboard
  write_event_t write_events[$];

  // Physical pages returning an error response (2 SLVERR, 3 DECERR)
  bit [1:0] error_page[longint unsigned];

  // Allocation state
  longint unsigned next_ppn = 64'h0010_0000;
  longint unsigned next_ppn_2m = 64'h0080_0000;
  longint unsigned next_va[int unsigned];
  int unsigned check_errors;

  // Set by a self-test that provokes a violation on purpose
  bit expect_violations;
  int unsigned violations_seen;

  function automatic page_key_t key(int unsigned pasid, longint unsigned vpn);
    page_key_t result;
    result.pasid = pasid[19:0];
    result.vpn   = vpn[51:0];
    return result;
  endfunction

  function automatic void report_error(string text);
    if (expect_violations) begin
      violations_seen++;
      $display("expected violation: %s", text);
    end else begin
      check_errors++;
      $error("%s", text);
    end
  endfunction

  // Clear memory, tables and records
  function automatic void reset_all();
    phys_line.delete();
    pt_4k.delete();
    pt_2m.delete();
    denied_4k.delete();
    page_answers.delete();
    xlat_time.delete();
    cover_read.delete();
    cover_write.delete();
    outstanding.delete();
    write_events.delete();
    error_page.delete();
    next_va.delete();
  endfunction

  // Forget translations and accesses after a reset
  function automatic void reset_block_side();
    xlat_time.delete();
    cover_read.delete();
    cover_write.delete();
    outstanding.delete();
  endfunction

  // Physical byte access
  function automatic void phys_write8(longint unsigned addr, byte unsigned value);
    bit [511:0] line;
    line = phys_line.exists(addr >> 6) ? phys_line[addr>>6] : '0;
    line[8*addr[5:0]+:8] = value;
    phys_line[addr>>6] = line;
  endfunction

  function automatic byte unsigned phys_read8(longint unsigned addr);
    if (!phys_line.exists(addr >> 6)) return 8'h00;
    return phys_line[addr>>6][8*addr[5:0]+:8];
  endfunction

  function automatic bit [511:0] phys_read_line(longint unsigned addr);
    if (!phys_line.exists(addr >> 6)) return '0;
    return phys_line[addr>>6];
  endfunction

  function automatic void phys_write_line(longint unsigned addr, bit [511:0] data,
                                          bit [63:0] strobe);
    bit [511:0] line;
    line = phys_read_line(addr);
    for (int i = 0; i < 64; i++) begin
      if (strobe[i]) line[8*i+:8] = data[8*i+:8];
    end
    phys_line[addr>>6] = line;
  endfunction

  // Page table edits
  function automatic void map_4k(int unsigned pasid, longint unsigned vpn, longint unsigned ppn,
                                 bit read = 1, bit write = 1);
    pte_t entry;
    entry.ppn = ppn;
    entry.read = read;
    entry.write = write;
    entry.denied = 0;
    pt_4k[key(pasid, vpn)] = entry;
  endfunction

  function automatic void map_2m(int unsigned pasid, longint unsigned vpn, longint unsigned ppn,
                                 bit read = 1, bit write = 1);
    pte_t entry;
    entry.ppn = ppn & ~64'd511;
    entry.read = read;
    entry.write = write;
    entry.denied = 0;
    pt_2m[key(pasid, vpn>>9)] = entry;
  endfunction

  function automatic void unmap_4k(int unsigned pasid, longint unsigned vpn);
    pt_4k.delete(key(pasid, vpn));
  endfunction

  function automatic void deny_4k(int unsigned pasid, longint unsigned vpn);
    denied_4k[key(pasid, vpn)] = 1;
  endfunction

  // Set the access of a mapped 4 KB page, none meaning not present
  function automatic void set_page_access(int unsigned pasid, longint unsigned vpn, bit read,
                                          bit write);
    if (!pt_4k.exists(key(pasid, vpn))) begin
      report_error($sformatf("memory: access set on unmapped vpn %h of pasid %h", vpn, pasid));
      return;
    end
    pt_4k[key(pasid, vpn)].read  = read;
    pt_4k[key(pasid, vpn)].write = write;
    if (read || write) denied_4k.delete(key(pasid, vpn));
    else denied_4k[key(pasid, vpn)] = 1;
  endfunction

  function automatic bit [1:0] page_access(int unsigned pasid, longint unsigned vpn);
    pte_t entry;
    bit size2m;
    if (!lookup(pasid, vpn, entry, size2m)) return 2'b00;
    return {entry.write, entry.read};
  endfunction

  function automatic void set_page_answer(int unsigned pasid, longint unsigned vpn,
                                          page_answer_t answer);
    page_answers[key(pasid, vpn)] = answer;
  endfunction

  function automatic page_answer_t page_answer_of(int unsigned pasid, longint unsigned vpn);
    page_answer_t answer;
    if (page_answers.exists(key(pasid, vpn))) return page_answers[key(pasid, vpn)];
    answer = '{code: PR_SUCCESS, grant: GRANT_ALL, invalidate: 0, invalidate_all: 0, latency: 0,
               hold: 0};
    return answer;
  endfunction

  // Make a page present with what a SUCCESS grants for a read or write request
  function automatic void grant_page(int unsigned pasid, longint unsigned vpn, bit write_access,
                                     bit [1:0] grant);
    bit [1:0] access;
    access = page_access(pasid, vpn);
    case (grant)
      GRANT_ASKED: access |= write_access ? 2'b11 : 2'b01;
      GRANT_ALL: access = 2'b11;
      GRANT_READ: access |= 2'b01;
      default: ;
    endcase
    if (pt_4k.exists(key(pasid, vpn))) set_page_access(pasid, vpn, access[0], access[1]);
    else if (access != 0) begin
      report_error($sformatf("memory: page request granted for unmapped vpn %h of pasid %h", vpn,
                             pasid));
    end
  endfunction

  function automatic longint unsigned alloc_ppn();
    longint unsigned ppn;

    // Scatter physical pages so that a virtual address used as physical shows up
    ppn = next_ppn + 64'($urandom_range(3, 1));
    next_ppn = ppn + 1;
    return ppn;
  endfunction

  function automatic longint unsigned alloc_ppn_2m();
    longint unsigned ppn;
    ppn = next_ppn_2m;
    next_ppn_2m += 64'd512 * 64'($urandom_range(2, 1));
    return ppn;
  endfunction

  // Look a page up as the translation agent does
  function automatic bit lookup(int unsigned pasid, longint unsigned vpn, output pte_t entry,
                                output bit size2m);
    size2m = 0;
    entry  = '{ppn: 0, read: 0, write: 0, denied: 1};
    if (denied_4k.exists(key(pasid, vpn))) return 0;
    if (pt_4k.exists(key(pasid, vpn))) begin
      entry = pt_4k[key(pasid, vpn)];
      return !entry.denied;
    end
    if (pt_2m.exists(key(pasid, vpn >> 9))) begin
      entry  = pt_2m[key(pasid, vpn>>9)];
      size2m = 1;
      return !entry.denied;
    end
    return 0;
  endfunction

  function automatic bit va_to_pa(int unsigned pasid, longint unsigned va,
                                  output longint unsigned pa);
    pa = 0;
    if (pt_4k.exists(key(pasid, va >> 12))) begin
      pa = (pt_4k[key(pasid, va>>12)].ppn << 12) + (va & (PAGE_4K - 1));
      return 1;
    end
    if (pt_2m.exists(key(pasid, va >> 21))) begin
      pa = (pt_2m[key(pasid, va>>21)].ppn << 12) + (va & (PAGE_2M - 1));
      return 1;
    end
    return 0;
  endfunction

  // Access bytes by virtual address, denied pages included
  function automatic void va_write8(int unsigned pasid, longint unsigned va, byte unsigned value);
    longint unsigned pa;
    if (!va_to_pa(pasid, va, pa)) begin
      report_error($sformatf("memory: write to unmapped va %h of pasid %h", va, pasid));
      return;
    end
    phys_write8(pa, value);
  endfunction

  function automatic byte unsigned va_read8(int unsigned pasid, longint unsigned va);
    longint unsigned pa;
    if (!va_to_pa(pasid, va, pa)) begin
      report_error($sformatf("memory: read of unmapped va %h of pasid %h", va, pasid));
      return 0;
    end
    return phys_read8(pa);
  endfunction

  // Map a buffer at a random offset
  function automatic longint unsigned alloc_buffer(int unsigned pasid, longint unsigned bytes,
                                                   bit use_2m = 0, bit aligned = 0, bit read = 1,
                                                   bit write = 1);
    longint unsigned base;
    longint unsigned va;
    longint unsigned first;
    longint unsigned last;
    if (!next_va.exists(pasid)) next_va[pasid] = 64'h0000_7F00_0000_0000 + (64'(pasid) << 32);
    if (use_2m) begin
      base = (next_va[pasid] + PAGE_2M - 1) & ~(PAGE_2M - 1);
      va = aligned ? base : base + 64'($urandom_range(4095, 0));
      first = va >> 21;
      last = (va + bytes - 1) >> 21;
      for (longint unsigned page = first; page <= last; page++) begin
        map_2m(pasid, page << 9, alloc_ppn_2m(), read, write);
      end
      next_va[pasid] = (last + 1) << 21;
    end else begin
      base = next_va[pasid];
      va = aligned ? base : base + 64'($urandom_range(4095, 0));
      first = va >> 12;
      last = (va + bytes - 1) >> 12;
      for (longint unsigned page = first; page <= last; page++) begin
        map_4k(pasid, page, alloc_ppn(), read, write);
      end

      // Leave one unmapped page after each buffer so that an overrun faults
      next_va[pasid] = (last + 2) << 12;
    end
    return va;
  endfunction

  // Note a delivered translation
  function automatic void note_delivery(int unsigned pasid, longint unsigned vpn,
                                        longint unsigned ppn, bit size2m, bit read, bit write,
                                        longint now);
    xlat_key_t xkey;
    int unsigned pages;
    longint unsigned base;
    xkey.pasid = pasid[19:0];
    xkey.vpn = size2m ? (vpn & ~64'd511) : vpn;
    xkey.ppn = size2m ? (ppn & ~64'd511) : ppn;
    xkey.size2m = size2m;
    xkey.read = read;
    xkey.write = write;
    if (!xlat_time.exists(xkey)) begin
      pages = size2m ? 512 : 1;
      base  = xkey.ppn;
      for (int unsigned i = 0; i < pages; i++) begin
        if (read) cover_read[key(pasid, base+i)]++;
        if (write) cover_write[key(pasid, base+i)]++;
      end
    end
    xlat_time[xkey] = now;
  endfunction

  // Kill translations older than an invalidation
  function automatic int unsigned kill_matching(int unsigned pasid, bit all_pages,
                                                longint unsigned vpn_first,
                                                longint unsigned vpn_last, longint request_time);
    xlat_key_t victims[$];
    int unsigned pages;
    longint unsigned span_last;
    foreach (xlat_time[xkey]) begin
      span_last = xkey.size2m ? xkey.vpn + 511 : xkey.vpn;
      if (xkey.pasid != pasid[19:0]) continue;
      if (xlat_time[xkey] > request_time) continue;
      if (all_pages || (xkey.vpn <= vpn_last && span_last >= vpn_first)) victims.push_back(xkey);
    end
    foreach (victims[i]) begin
      pages = victims[i].size2m ? 512 : 1;
      for (int unsigned page = 0; page < pages; page++) begin
        if (victims[i].read) cover_read[key(pasid, victims[i].ppn+page)]--;
        if (victims[i].write) cover_write[key(pasid, victims[i].ppn+page)]--;
      end
      xlat_time.delete(victims[i]);
    end
    return victims.size();
  endfunction

  function automatic bit is_covered(int unsigned pasid, longint unsigned addr, bit is_write);
    page_key_t page;
    page = key(pasid, addr >> 12);
    if (is_write) return cover_write.exists(page) && cover_write[page] != 0;
    return cover_read.exists(page) && cover_read[page] != 0;
  endfunction

  // Record an access at issue and check its translation
  function automatic int unsigned access_issue(int unsigned pasid, longint unsigned addr,
                                               int unsigned beats, bit is_write, longint now);
    access_t entry;
    if (!is_covered(pasid, addr, is_write)) begin
      report_error($sformatf(
                   "memory: %s at pa %h (%0d beats) of pasid %h without a live translation",
                   is_write ? "write" : "read",
                   addr,
                   beats,
                   pasid
                   ));
    end
    entry.pasid = pasid;
    entry.addr = addr;
    entry.beats = beats;
    entry.is_write = is_write;
    entry.issue_time = now;
    access_serial++;
    outstanding[access_serial] = entry;
    return access_serial;
  endfunction

  function automatic void access_retire(int unsigned serial);
    outstanding.delete(serial);
  endfunction

  // Report uncovered outstanding accesses
  function automatic int unsigned uncovered_outstanding(string context_text);
    int unsigned count;
    foreach (outstanding[serial]) begin
      if (!is_covered(
              outstanding[serial].pasid, outstanding[serial].addr, outstanding[serial].is_write
          )) begin
        count++;
        report_error($sformatf(
                     "%s: %s at pa %h of pasid %h issued at %0t is still outstanding",
                     context_text,
                     outstanding[serial].is_write ? "write" : "read",
                     outstanding[serial].addr,
                     outstanding[serial].pasid,
                     outstanding[serial].issue_time
                     ));
      end
    end
    return count;
  endfunction

  // Error response for a physical page
  function automatic void inject_error(longint unsigned pa, bit [1:0] resp);
    error_page[pa>>12] = resp;
  endfunction

  function automatic void clear_error(longint unsigned pa);
    error_page.delete(pa >> 12);
  endfunction

  function automatic bit [1:0] response_for(longint unsigned pa);
    if (error_page.exists(pa >> 12)) return error_page[pa>>12];
    return 2'b00;
  endfunction

endpackage
