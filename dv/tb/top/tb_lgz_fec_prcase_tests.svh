// Directed cases of the translation models' page request counterexamples

// Place a job's HARQ image at a chosen address before the job is posted
function automatic void place_harq(int unsigned id, longint unsigned va);
  job_t job;
  job = jobs[id];
  job.harq_va = va;
  for (int unsigned i = 0; i < job.harq_len; i++)
    host_write8(job.pasid, va + i, job.code.harq_in ? llr_value(LLR_RANDOM) : 8'h00);
  own_pages(id, job.pasid, va, job.harq_len);
  build_words(job.code, job.words[6], job.in_va, job.harq_va, job.out_va, job.rec_va, job.words);
  jobs[id] = job;
endfunction

// Wait until a page has this many translation requests waiting for their answers
task automatic wait_pending(string test, int unsigned pasid, longint unsigned vpn,
                            int unsigned count, int unsigned limit, output bit reached);
  longint start;
  start = cycle;
  while (xlate.pending_for(pasid, vpn) < count && cycle - start < limit) @(posedge clk);
  reached = xlate.pending_for(pasid, vpn) >= count;
  if (!reached)
    fail($sformatf("%s: %0d translation requests of vpn %h waiting after %0d cycles, expected %0d",
                   test, xlate.pending_for(pasid, vpn), vpn, limit, count));
endtask

// A waiting stream holds no count: the host invalidates the PASID, or the faulting page, while
// the B responses of the stream's earlier page are held back, and answers after the completion.
// The fault comes from a completion, and from a cached read-only entry.
task automatic test_pr_case_give_back();
  code_t code;
  int unsigned id;
  longint unsigned pa_first;
  longint unsigned pa_last;
  pr_bring_up("pr_case_give_back", 2);
  xlate.pr_latency_max = 600;
  add_pasid(PASID_A, PR_WQ_MASK);
  for (int variant = 0; variant < 4; variant++) begin
    code = pr_code(2048);
    code.harq_in = variant >= 2;
    code.harq_out = 1;
    id = submit(PASID_A, PR_WQ, code, LLR_CODEWORD, 1, 0, 0, 0, code.harq_in);
    pr_page(PASID_A, (jobs[id].harq_va >> 12) + 1, 1, 0, PR_SUCCESS, GRANT_ASKED, 1, variant % 2 == 0);
    void'(va_to_pa(PASID_A, jobs[id].harq_va, pa_first));
    pa_last = (pa_first | 64'hFFF);
    memory.hold_b(pa_first, pa_last, 1500, 1500);
    $display("[%0d] pr_case_give_back: job %0d, fault from %s, the host invalidates %s", cycle, id,
             variant >= 2 ? "a cached entry" : "a completion", variant % 2 == 0 ? "the PASID" :
             "the page");
    wait_job(id);
    memory.b_ranges.delete();
  end
  finish_test();
endtask

// A forced translation request takes its own tag beside an older outstanding request for the
// page, whose denied answer is not installed
task automatic test_pr_case_forced_slot();
  code_t code;
  int unsigned writer;
  int unsigned reader;
  longint unsigned page_va;
  longint unsigned vpn;
  logic [2:0] tags[$];
  logic [2:0] older_tag;
  int index;
  int unsigned asked;
  bit reached;
  pr_bring_up("pr_case_forced_slot", 2);
  add_pasid(PASID_A, PR_WQ_MASK);
  if (DEC_NUM < 2) fail("pr_case_forced_slot: the build has one decoder pipeline");
  page_va = alloc_buffer(PASID_A, 4096, 0, 1);
  vpn = page_va >> 12;
  code = pr_code(40);
  code.harq_out = 1;
  writer = submit(PASID_A, PR_WQ, code, LLR_CODEWORD, 1, 0, 0, 0, 0, 0, 0);
  place_harq(writer, page_va);
  reader = submit(PASID_A, PR_WQ, pr_code(40), LLR_CODEWORD, 1, 0, 0, 0, 0, 0, 0);
  place_input(reader, page_va + 2048);
  pr_page(PASID_A, vpn, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0, 50, 1);

  // The writer's HARQ write faults, then the reader's miss is answered denied and held
  post_job(writer);
  wait_pr_request("pr_case_forced_slot", PASID_A, vpn, 1, 40000, index);
  xlate.snapshot_page(PASID_A, vpn);
  xlate.hold_page(PASID_A, vpn);
  post_job(reader);
  wait_pending("pr_case_forced_slot", PASID_A, vpn, 1, 20000, reached);
  xlate.pending_tags(PASID_A, vpn, tags);
  older_tag = tags.size() != 0 ? tags[0] : 0;

  // SUCCESS: the forced request must come beside the older one, on a tag of its own
  asked = xlate.request_count(PASID_A, vpn);
  xlate.release_page_answers();
  wait_pending("pr_case_forced_slot", PASID_A, vpn, 2, 3000, reached);
  xlate.pending_tags(PASID_A, vpn, tags);
  if (reached && tags[1] == older_tag)
    fail($sformatf("pr_case_forced_slot: forced request on tag %0d, the older request's", tags[1]));
  else if (reached)
    $display("[%0d] pr_case_forced_slot: forced request on tag %0d beside tag %0d", cycle, tags[1],
             older_tag);

  // The older denied answer must not be installed: the reader asks again, alone or merged
  // into the forced request, and needs no page request
  xlate.release_oldest(PASID_A, vpn);
  repeat (150) @(posedge clk);
  xlate.release_pages();
  xlate.snapshot_pages.delete();
  wait_all_done();
  $display("pr_case_forced_slot: %0d translation requests of the page after SUCCESS",
           xlate.request_count(PASID_A, vpn) - asked);
  if (jobs[reader].pr_seen != 0) fail("pr_case_forced_slot: the reader sent a page request");
  finish_test();
endtask

// An older read-only answer that lands after the forced answer is not installed
task automatic test_pr_case_older_after();
  code_t code;
  int unsigned writer;
  int unsigned reader;
  int unsigned later;
  longint unsigned page_va;
  longint unsigned vpn;
  int index;
  bit reached;
  pr_bring_up("pr_case_older_after", 2);
  add_pasid(PASID_A, PR_WQ_MASK);
  if (DEC_NUM < 2) fail("pr_case_older_after: the build has one decoder pipeline");
  page_va = alloc_buffer(PASID_A, 4096, 0, 1);
  vpn = page_va >> 12;
  code = pr_code(40);
  code.harq_out = 1;
  writer = submit(PASID_A, PR_WQ, code, LLR_CODEWORD, 1, 0, 0, 0, 0, 0, 0);
  place_harq(writer, page_va);
  reader = submit(PASID_A, PR_WQ, pr_code(40), LLR_CODEWORD, 1, 0, 0, 0, 0, 0, 0);
  place_input(reader, page_va + 2048);
  pr_page(PASID_A, vpn, 1, 0, PR_SUCCESS, GRANT_ASKED, 0, 0, 50, 1);

  // The writer faults on the read-only page, and the reader's miss is held read-only
  post_job(writer);
  wait_pr_request("pr_case_older_after", PASID_A, vpn, 1, 40000, index);
  tag_invalidate_page(PASID_A, vpn);
  xlate.snapshot_page(PASID_A, vpn);
  xlate.hold_page(PASID_A, vpn);
  post_job(reader);
  wait_pending("pr_case_older_after", PASID_A, vpn, 1, 20000, reached);

  // Answer the forced request first, and the older read-only one after it
  xlate.release_page_answers();
  wait_pending("pr_case_older_after", PASID_A, vpn, 2, 3000, reached);
  xlate.release_newest(PASID_A, vpn);
  while (xlate.pending_for(PASID_A, vpn) > 1) @(posedge clk);
  repeat (100) @(posedge clk);
  xlate.release_oldest(PASID_A, vpn);
  repeat (150) @(posedge clk);
  xlate.release_pages();
  xlate.snapshot_pages.delete();
  wait_all_done();

  // A job without block_on_fault now writes the page: the cached entry must be writable
  code = pr_code(40);
  code.block_on_fault = 0;
  later = submit(PASID_A, PLAIN_WQ, code, LLR_CODEWORD, 1, 0, 0, 0, 0, 0, 0);
  place_output(later, page_va + 3000);
  post_job(later);
  $display("[%0d] pr_case_older_after: job %0d writes the page without block_on_fault", cycle, later);
  finish_test();
endtask

// Invalidate one page and wait for the completion
task automatic tag_invalidate_page(int unsigned pasid, longint unsigned vpn);
  logic [7:0] tag;
  tag = xlate.invalidate(pasid, 0, vpn, vpn);
  xlate.wait_invalidation(tag);
endtask

// Two forced requests for one page: the first, passed by the second, is sent again
task automatic test_pr_case_two_forced();
  code_t code;
  int unsigned ids[2];
  longint unsigned page_va;
  longint unsigned vpn;
  logic [2:0] tags[$];
  logic [2:0] first_tag;
  int index;
  int unsigned asked;
  bit reached;
  longint start;
  pr_bring_up("pr_case_two_forced", 2);
  add_pasid(PASID_A, PR_WQ_MASK);
  if (DEC_NUM < 2) fail("pr_case_two_forced: the build has one decoder pipeline");
  page_va = alloc_buffer(PASID_A, 4096, 0, 1);
  vpn = page_va >> 12;
  pr_page(PASID_A, vpn, 1, 0, PR_SUCCESS, GRANT_ASKED, 0, 0, 50, 1);

  // Both jobs read their images from the read-only page, then fault on their writes
  foreach (ids[i]) begin
    code = pr_code(40);
    code.harq_in = 1;
    code.harq_out = 1;
    ids[i] = submit(PASID_A, PR_WQ, code, LLR_CODEWORD, 1, 0, 0, 0, 0, 0, 0);
    place_harq(ids[i], page_va + 2048 * i);
    jobs[ids[i]].pr_shared = 1;
    post_job(ids[i]);
  end
  start = cycle;
  while (xlate.pr_pending.size() < 2 && cycle - start < 40000) @(posedge clk);
  if (xlate.pr_pending.size() < 2)
    fail($sformatf("pr_case_two_forced: %0d page requests outstanding, expected 2",
                   xlate.pr_pending.size()));

  // Answer both, hold the first forced answer until the second forced request is sent
  xlate.hold_page(PASID_A, vpn);
  asked = xlate.request_count(PASID_A, vpn);
  xlate.release_page_answers();
  wait_pending("pr_case_two_forced", PASID_A, vpn, 2, 3000, reached);
  xlate.pending_tags(PASID_A, vpn, tags);
  first_tag = tags.size() != 0 ? tags[0] : 0;
  $display("[%0d] pr_case_two_forced: forced requests on tags %0d and %0d", cycle, first_tag,
           tags.size() > 1 ? tags[1] : 0);
  xlate.release_oldest(PASID_A, vpn);

  // The first stream asks again after its stale answer, on a request of its own or merged into
  // the second forced request, which the interface allows; both jobs must end OK
  repeat (300) @(posedge clk);
  $display("[%0d] pr_case_two_forced: %0d translation requests of the page after SUCCESS, the last on tag %0d (first forced request on tag %0d)",
           cycle, xlate.request_count(PASID_A, vpn) - asked, xlate.xreq_tags[key(PASID_A, vpn)][$],
           first_tag);
  xlate.release_pages();
  finish_test();
endtask

// The forced answer for a page moved to a new physical page is installed over the old entry:
// no later access goes to the old physical page
longint unsigned old_page_ppn;
bit old_page_watch;

always @(posedge clk) begin
  if (rst_n && old_page_watch) begin
    if (m_arvalid && m_arready && (m_araddr >> 12) == old_page_ppn)
      fail($sformatf("pr_case_install_over: read at %h in the old physical page", m_araddr));
    if (m_awvalid && m_awready && (m_awaddr >> 12) == old_page_ppn)
      fail($sformatf("pr_case_install_over: write at %h in the old physical page", m_awaddr));
  end
end

task automatic test_pr_case_install_over();
  code_t code;
  int unsigned reader;
  int unsigned writer;
  int unsigned later;
  longint unsigned page_va;
  longint unsigned vpn;
  int index;
  pr_bring_up("pr_case_install_over", 2);
  add_pasid(PASID_A, PR_WQ_MASK);
  page_va = alloc_buffer(PASID_A, 4096, 0, 1);
  vpn = page_va >> 12;
  pr_page(PASID_A, vpn, 1, 0, PR_SUCCESS, GRANT_ASKED, 0, 0, 50, 1);

  // Cache the read-only page through a reader
  code = pr_code(40);
  code.block_on_fault = 0;
  reader = submit(PASID_A, PLAIN_WQ, code, LLR_CODEWORD, 1, 0, 0, 0, 0, 0, 0);
  place_input(reader, page_va + 2048);
  later = submit(PASID_A, PLAIN_WQ, code, LLR_CODEWORD, 1, 0, 0, 0, 0, 0, 0);
  place_input(later, page_va + 3000);
  post_job(reader);
  wait_job(reader);

  // The writer faults on the cached entry; the host moves the page and makes it writable
  writer = submit(PASID_A, PR_WQ, pr_code(40), LLR_CODEWORD, 1, 0, 0, 0, 0, 0, 0);
  place_output(writer, page_va + 64);
  post_job(writer);
  wait_pr_request("pr_case_install_over", PASID_A, vpn, 1, 40000, index);
  old_page_ppn = pt_4k[key(PASID_A, vpn)].ppn;
  move_page(PASID_A, vpn);
  $display("[%0d] pr_case_install_over: page moved from ppn %h to %h", cycle, old_page_ppn,
           pt_4k[key(PASID_A, vpn)].ppn);
  xlate.release_page_answers();
  while (xlate.pr_pending.size() != 0 || xlate.prsp_hold) @(posedge clk);
  old_page_watch = 1;
  wait_job(writer);

  // Another job reads the page afterwards
  post_job(later);
  wait_all_done();
  old_page_watch = 0;
  finish_test();
endtask

// An invalidation of a page whose old entry an install hid, while a read burst still counts on
// that entry: the completion waits for the burst's last beat
task automatic test_pr_case_inval_hidden();
  code_t code;
  int unsigned reader;
  int unsigned writer;
  longint unsigned page_va;
  longint unsigned vpn;
  longint unsigned ppn;
  int index;
  longint start;
  bit held;
  int unsigned asked;
  pr_bring_up("pr_case_inval_hidden", 2);
  add_pasid(PASID_A, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  page_va = alloc_buffer(PASID_A, 4096, 0, 1);
  vpn = page_va >> 12;
  pr_page(PASID_A, vpn, 1, 0, PR_SUCCESS, GRANT_ASKED, 0, 0, 50, 1);
  ppn = pt_4k[key(PASID_A, vpn)].ppn;

  // The writer faults on the read-only page, whose completion is cached
  writer = submit(PASID_A, PR_WQ, pr_code(40), LLR_CODEWORD, 1, 0, 0, 0, 0, 0, 0);
  place_output(writer, page_va + 64);
  post_job(writer);
  wait_pr_request("pr_case_inval_hidden", PASID_A, vpn, 1, 40000, index);

  // A reader issues a read burst to the page, held long by the memory
  memory.latency_min = 3000;
  memory.latency_max = 3000;
  reader = submit_encode(PASID_A, PLAIN_ENC_WQ, enc_code(40), 1, 0, -1, -1, 0, 0);
  place_input(reader, page_va + 2048);
  post_job(reader);
  start = cycle;
  held = 0;
  while (!held && cycle - start < 20000) begin
    @(posedge clk);
    foreach (outstanding[serial])
      if (!outstanding[serial].is_write && (outstanding[serial].addr >> 12) == ppn) held = 1;
  end
  memory.latency_min = 4;
  memory.latency_max = 40;
  if (!held) fail("pr_case_inval_hidden: the reader issued no read burst to the page");
  else $display("[%0d] pr_case_inval_hidden: the reader's read burst to the page is held", cycle);

  // SUCCESS: the forced answer is installed over the counted entry, then the host invalidates
  asked = xlate.request_count(PASID_A, vpn);
  xlate.release_page_answers();
  start = cycle;
  while (xlate.request_count(PASID_A, vpn) == asked && cycle - start < 2000) @(posedge clk);
  repeat (100) @(posedge clk);
  $display("[%0d] pr_case_inval_hidden: invalidation with the held read burst outstanding", cycle);
  tag_invalidate_page(PASID_A, vpn);
  $display("[%0d] pr_case_inval_hidden: invalidation complete", cycle);
  foreach (outstanding[serial])
    if ((outstanding[serial].addr >> 12) == ppn)
      fail("pr_case_inval_hidden: invalidation completed with the read burst outstanding");
  finish_test();
endtask
