// HARQ image store tests

// First input read per job
longint store_first_input[int unsigned];
int store_pipe[int unsigned];

// Memory requests since reset
int unsigned store_requests_after_reset;

// Error read beats
int unsigned store_error_beats;
int unsigned store_error_base;
int unsigned store_error_expected;

// Each job's last read beat as it stood at its first HARQ write, before later jobs on the
// same image could add theirs
longint store_reads_end_at_write[int unsigned];

// Write after read pair
int unsigned store_watch_reader;
int unsigned store_watch_writer;
bit store_watch_seen;
bit store_watch_read_done;

always @(posedge clk) begin
  int unsigned id;
  if (rst_n && m_arvalid && m_arready && order_is_input(m_arid) &&
      input_owner.exists(m_araddr >> 12)) begin
    id = input_owner[m_araddr>>12];
    if (!store_first_input.exists(id)) begin
      store_first_input[id] = cycle;
      store_pipe[id] = m_arid[3];
      if (id == store_watch_writer && store_watch_writer != 0) begin
        store_watch_seen = 1;
        store_watch_read_done = store_image_done(store_watch_reader);
      end
    end
  end
  foreach (order_first_write[write_id]) begin
    if (!store_reads_end_at_write.exists(write_id))
      store_reads_end_at_write[write_id] =
          order_reads_end.exists(write_id) ? order_reads_end[write_id] : -1;
  end
  if (rst_n && m_rvalid && m_rready && m_rresp != 2'b00) store_error_beats++;
  if (!rst_n) store_requests_after_reset = 0;
  else if (m_arvalid || m_awvalid || m_wvalid) store_requests_after_reset++;
end

// Copy a HARQ image
function automatic void store_snapshot(int unsigned id, ref byte unsigned image[$]);
  image.delete();
  for (int unsigned i = 0; i < jobs[id].harq_len; i++)
    image.push_back(va_read8(jobs[id].pasid, jobs[id].harq_va + i));
endfunction

// Check an image unchanged
function automatic void store_expect_unchanged(string test, int unsigned id,
                                               byte unsigned image[$]);
  int unsigned changed;
  foreach (image[i]) if (va_read8(jobs[id].pasid, jobs[id].harq_va + i) !== image[i]) changed++;
  $display("[%0d] %s: job %0d left %0d of %0d bytes of its HARQ image changed", cycle, test, id,
           changed, image.size());
  if (changed != 0)
    fail($sformatf("%s: %0d bytes of the HARQ image of job %0d changed", test, changed, id));
  if (order_write_bursts.exists(id) && order_write_bursts[id] != 0)
    fail($sformatf("%s: job %0d issued %0d HARQ write bursts", test, id, order_write_bursts[id]));
endfunction

// Compare the lines of a HARQ image with the model's memory, whatever jobs wrote it last. The
// bytes of its first and last lines outside the image show a write without its strobes.
function automatic void store_compare_image(string test, int unsigned id);
  int unsigned mismatches;
  longint unsigned first;
  longint unsigned length;
  first = jobs[id].harq_va & ~64'h3F;
  length = 64 * order_line_count(jobs[id].harq_va, jobs[id].harq_len);
  mismatches = compare_buffer(id, "harq lines", first, int'(length));
  $display("[%0d] %s: HARQ image at %h (%0d bytes in %0d lines) has %0d bytes unlike the model",
           cycle, test, jobs[id].harq_va, jobs[id].harq_len, length / 64, mismatches);
endfunction

// Copy host bytes into the model, for an image whose contents a reset left undefined
function automatic void store_sync_model(int unsigned id);
  for (int unsigned i = 0; i < jobs[id].harq_len; i++)
    lgz_model_mem_write8(jobs[id].pasid, jobs[id].harq_va + i,
                         va_read8(jobs[id].pasid, jobs[id].harq_va + i));
endfunction

// Test the image read end
function automatic bit store_image_done(int unsigned id);
  return order_lines_image.exists(id) &&
      order_lines_image[id].size() >= order_line_count(jobs[id].harq_va, jobs[id].harq_len);
endfunction

// Require that a job's first HARQ write came after its reads as they stood then
function automatic void store_expect_after_reads(string test, int unsigned id);
  if (!order_first_write.exists(id) || !store_reads_end_at_write.exists(id)) begin
    fail($sformatf("%s: job %0d shows no HARQ write at the memory port", test, id));
    return;
  end
  $display("[%0d] %s: job %0d read its last line at cycle %0d, first HARQ write at cycle %0d",
           cycle, test, id, store_reads_end_at_write[id], order_first_write[id]);
  if (order_first_write[id] <= store_reads_end_at_write[id])
    fail($sformatf("%s: HARQ write of job %0d at cycle %0d, before its last read beat at cycle %0d",
                   test, id, order_first_write[id], store_reads_end_at_write[id]));
endfunction

// Tell whether a job has delivered every line of its input and of its HARQ image
function automatic bit store_reads_done(int unsigned id);
  longint unsigned input_lines;
  longint unsigned image_lines;
  input_lines = order_line_count(jobs[id].in_va, jobs[id].in_len);
  image_lines = order_line_count(jobs[id].harq_va, jobs[id].harq_len);
  if (!order_lines_input.exists(id) || order_lines_input[id].size() < input_lines) return 0;
  if (jobs[id].code.harq_in &&
      (!order_lines_image.exists(id) || order_lines_image[id].size() < image_lines))
    return 0;
  return 1;
endfunction

// Wait until every HARQ write burst of a job has been issued
task automatic store_wait_writes_issued(string test, int unsigned id, int unsigned limit);
  longint start;
  longint unsigned lines;
  start = cycle;
  lines = order_line_count(jobs[id].harq_va, jobs[id].harq_len);
  while ((!order_lines_written.exists(id) || order_lines_written[id].size() < lines) &&
         cycle - start < limit)
    @(posedge clk);
  if (!order_lines_written.exists(id) || order_lines_written[id].size() < lines)
    fail($sformatf("%s: job %0d did not issue its %0d HARQ write lines within %0d cycles", test, id,
                   lines, limit));
endtask

// Map a page at each end of the address space and fill a HARQ image of a K that wraps past 0
function automatic longint unsigned store_wrapped_image(int unsigned pasid, int k,
                                                        int unsigned below_zero);
  longint unsigned va;
  longint unsigned length;
  longint unsigned pages;
  va = 64'd0 - 64'(below_zero);
  length = 3 * k + 12;
  pages = ((va & 64'hFFF) + length + 4095) >> 12;
  for (longint unsigned n = 0; n < pages; n++)
    map_4k(pasid, ((va >> 12) + n) & ORDER_VPN_MASK, alloc_ppn());
  for (longint unsigned i = 0; i < length; i++) host_write8(pasid, va + i, llr_value(LLR_RANDOM));
  return va;
endfunction

// Build a K=6144 job with the longest circular buffer and the longest input
function automatic code_t store_largest_code(int rv);
  code_t code;
  code = default_code(6144);
  code.ncb = 3 * 32 * rows_of(6144);
  code.e = 131071;
  code.k0 = k0_of(6144, code.ncb, rv);
  code.harq_in = 1;
  code.harq_out = 1;
  code.half_iters = 2;
  code.out_llr = 1;
  return code;
endfunction

// Give the first read burst of every page of an image its own latency
function automatic void store_slow_image(int unsigned id, int unsigned latency);
  longint unsigned pa;
  longint unsigned va;
  va = jobs[id].harq_va;
  for (longint unsigned n = 0; n <= ((va & 64'hFFF) + jobs[id].harq_len - 1) >> 12; n++) begin
    if (va_to_pa(jobs[id].pasid, (((va >> 12) + n) & ORDER_VPN_MASK) << 12, pa))
      memory.hold_read(pa & ~64'hFFF, pa | 64'hFFF, latency);
  end
endfunction

// Run the largest image, plainly and wrapping past address 0, with slow HARQ read data
task automatic test_harq_largest();
  string test;
  int unsigned ids[$];
  int unsigned first_a;
  int unsigned first_b;
  longint unsigned wrapped;
  test = "harq_largest";
  bring_up();
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h02);

  // Submit K 6144 with E 131071 and Ncb 18528 on a fresh image and on a wrapped one
  first_a = submit(PASID_A, 0, store_largest_code(0), LLR_CODEWORD, 1, 0, 0, 0, 1);
  store_slow_image(first_a, 5000);
  wrapped = store_wrapped_image(PASID_B, 6144, 9024);
  first_b = submit(PASID_B, 1, store_largest_code(0), LLR_CODEWORD, 1, 0, wrapped);
  store_slow_image(first_b, 5000);
  ids.push_back(first_a);
  ids.push_back(first_b);
  $display("[%0d] %s: job %0d image at %h, job %0d image from %h to %h, first HARQ burst of each page held 5000 cycles",
           cycle, test, first_a, jobs[first_a].harq_va, first_b, wrapped,
           wrapped + jobs[first_b].harq_len - 1);

  // Retransmit on both images at redundancy version 2
  ids.push_back(submit(PASID_A, 0, store_largest_code(2), LLR_CODEWORD, 1, 0,
                       jobs[first_a].harq_va));
  ids.push_back(submit(PASID_B, 1, store_largest_code(2), LLR_CODEWORD, 1, 0, wrapped));
  foreach (ids[i]) order_wait_checked(test, ids[i], 60000);

  // Check the order of each job's streams and both final images
  foreach (ids[i]) store_expect_after_reads(test, ids[i]);
  store_compare_image(test, first_a);
  store_compare_image(test, first_b);
  $display("[%0d] %s: %0d of %0d held read bursts met", cycle, test, memory.read_rules_applied,
           memory.read_rules.size());
  if (memory.read_rules_applied != memory.read_rules.size())
    fail($sformatf("%s: %0d HARQ read bursts were held, expected one for each of %0d image pages",
                   test, memory.read_rules_applied, memory.read_rules.size()));
  finish_test();
endtask

// Run one image through every combination of the HARQ flags, a write-after-read pair on a
// second image and images of other sizes that overlap the first one in part
task automatic test_harq_chain_mix();
  string test;
  code_t code;
  int unsigned id;
  int unsigned reader;
  int unsigned writer;
  int unsigned ids[$];
  longint unsigned image;
  longint unsigned second;
  longint unsigned pa;
  int unsigned image_len;
  bit flags_in[6] = '{0, 1, 1, 0, 1, 1};
  bit flags_out[6] = '{1, 1, 0, 1, 1, 0};
  int rvs[6] = '{0, 2, 3, 1, 0, 2};
  test = "harq_chain_mix";
  bring_up();
  add_pasid(PASID_A, 8'h03);
  add_pasid(PASID_B, 8'h04);
  memory.order_check = 1;
  memory.write_latency_min = 200;
  memory.write_latency_max = 900;

  // Fill a K 2048 image with 256 bytes of guard behind it, for the image that crosses its end
  image_len = 3 * 2048 + 12;
  image = alloc_buffer(PASID_A, image_len + 256);
  for (int unsigned i = 0; i < image_len + 256; i++)
    host_write8(PASID_A, image + i, llr_value(LLR_RANDOM));

  // Submit six jobs on the image back to back, alternating work queues
  $display("[%0d] %s: K 2048 on one image, harq_in %p harq_out %p", cycle, test, flags_in,
           flags_out);
  for (int n = 0; n < 6; n++) begin
    code = default_code(2048);
    code.e = 4200;
    code.k0 = k0_of(2048, code.ncb, rvs[n]);
    code.harq_in = flags_in[n];
    code.harq_out = flags_out[n];
    code.half_iters = 2;
    code.out_llr = 1;
    ids.push_back(submit(PASID_A, n % 2, code, LLR_CODEWORD, 1, 0, image));
  end

  // Overlap the first image in part with a K 1024 image and a K 40 image across its end. The
  // two share no 64-byte line, because they are disjoint and may be written and read at once,
  // which the memory model's line check would take for a read overtaking a write.
  code = default_code(1024);
  code.harq_in = 1;
  code.harq_out = 1;
  code.half_iters = 2;
  code.out_llr = 1;
  ids.push_back(submit(PASID_A, 0, code, LLR_CODEWORD, 1, 0, image + 2900));
  code = default_code(40);
  code.e = 90;
  code.harq_in = 1;
  code.harq_out = 1;
  code.half_iters = 2;
  code.out_llr = 1;
  ids.push_back(submit(PASID_A, 1, code, LLR_CODEWORD, 1, 0, image + image_len - 50));

  // Read a K 1056 image with its last line held, then write it from a job without harq_in
  code = default_code(1056, 11);
  code.harq_in = 1;
  code.half_iters = 2;
  code.out_llr = 1;
  reader = submit(PASID_B, 2, code, LLR_CODEWORD, 1, 0, 0, 0, 1);
  second = jobs[reader].harq_va;
  void'(va_to_pa(PASID_B, second + jobs[reader].harq_len - 1, pa));
  memory.hold_read(pa & ~64'h3F, pa | 64'h3F, 3000);
  code.harq_in = 0;
  code.harq_out = 1;
  code.k0 = k0_of(1056, code.ncb, 2);
  writer = submit(PASID_B, 2, code, LLR_CODEWORD, 1, 0, second);
  store_watch_reader = reader;
  store_watch_writer = writer;
  code.harq_in = 1;
  code.k0 = k0_of(1056, code.ncb, 3);
  ids.push_back(reader);
  ids.push_back(writer);
  ids.push_back(submit(PASID_B, 2, code, LLR_CODEWORD, 1, 0, second));
  $display("[%0d] %s: job %0d reads image %h with its last line held 3000 cycles, job %0d writes it",
           cycle, test, reader, second, writer);
  foreach (ids[i]) order_wait_checked(test, ids[i], 60000);

  // Check that the writer started only after the reader's HARQ read had ended
  if (!store_watch_seen)
    fail($sformatf("%s: no input read of job %0d seen", test, writer));
  else begin
    $display("[%0d] %s: job %0d started at %0d, job %0d %s its HARQ read then", cycle, test,
             writer, store_first_input[writer], reader,
             store_watch_read_done ? "had ended" : "had not ended");
    if (!store_watch_read_done)
      fail($sformatf("%s: job %0d started at %0d, before job %0d ended its HARQ read", test, writer,
                     store_first_input[writer], reader));
  end

  // Compare the whole images with the model's sequential combining
  store_compare_image(test, ids[0]);
  store_compare_image(test, ids[7]);
  store_compare_image(test, ids[ids.size()-1]);
  finish_test();
endtask

// HARQ read errors on the first or the last beat of the image, without and with a page wait
task automatic store_read_error_job(string test, int unsigned wq, bit block_on_fault,
                                    bit last_beat, int unsigned latency, bit [1:0] resp,
                                    longint unsigned harq_va, int k, output int unsigned id);
  code_t code;
  longint unsigned pa;
  longint unsigned line_va;
  code = order_code(k, block_on_fault);
  code.half_iters = 2;
  id = submit(PASID_A, wq, code, LLR_CODEWORD, 1, 0, harq_va, 0, 1);
  line_va = last_beat ? jobs[id].harq_va + jobs[id].harq_len - 1 : jobs[id].harq_va;
  void'(va_to_pa(PASID_A, line_va, pa));
  memory.hold_read(pa & ~64'h3F, pa | 64'h3F, latency, resp, 1, 1);
  store_error_base = store_error_beats;
  store_error_expected = 1;
  jobs[id].bus_error_stream = STREAM_HARQ_RD;
  jobs[id].expect_status = ST_BUS_ERROR;
  $display("[%0d] %s: job %0d (K %0d) gets %s on the HARQ line at va %h alone, %0d cycles late",
           cycle, test, id, k, resp == 2'b11 ? "DECERR" : "SLVERR", line_va, latency);
endtask

// Require the read beats with an error response that the failing job was given
function automatic void store_expect_one_error(string test, int unsigned id);
  if (store_error_beats - store_error_base != store_error_expected)
    fail($sformatf("%s: %0d read beats with an error response for job %0d, expected %0d", test,
                   store_error_beats - store_error_base, id, store_error_expected));
endfunction

// Fail the input on one beat, and the HARQ read on its first beat at once if asked
task automatic store_input_error_job(string test, bit last_beat, int unsigned latency,
                                     bit harq_error, output int unsigned id);
  code_t code;
  longint unsigned pa;
  code = order_code(2048);
  code.half_iters = 2;
  id = submit(PASID_A, PLAIN_WQ, code, LLR_CODEWORD, 1, 0, 0, 0, 1);
  void'(va_to_pa(PASID_A, last_beat ? jobs[id].in_va + jobs[id].in_len - 1 : jobs[id].in_va, pa));
  memory.hold_read(pa & ~64'h3F, pa | 64'h3F, latency, 2'b10, 1, 1);
  if (harq_error) begin
    void'(va_to_pa(PASID_A, jobs[id].harq_va, pa));
    memory.hold_read(pa & ~64'h3F, pa | 64'h3F, 0, 2'b11, 1, 1);
  end
  store_error_base = store_error_beats;
  store_error_expected = harq_error ? 2 : 1;
  jobs[id].bus_error_stream = STREAM_INPUT;
  jobs[id].expect_status = ST_BUS_ERROR;
  $display("[%0d] %s: job %0d gets SLVERR on its %s input line, %0d cycles late%s", cycle, test, id,
           last_beat ? "last" : "first", latency,
           harq_error ? ", and DECERR at once on its first HARQ line" : "");
endtask

// Follow a failed job with one that combines with the same image, which must be as it was
task automatic store_follow(string test, int unsigned failed, int unsigned wq);
  code_t code;
  byte unsigned image[$];
  int unsigned id;
  store_snapshot(failed, image);
  order_wait_checked(test, failed, 40000);
  repeat (500) @(posedge clk);
  store_expect_one_error(test, failed);
  store_expect_unchanged(test, failed, image);
  code = order_code(jobs[failed].code.k, jobs[failed].code.block_on_fault);
  code.half_iters = 2;
  code.out_llr = 1;
  id = submit(PASID_A, wq, code, LLR_CODEWORD, 1, 0, jobs[failed].harq_va);
  order_wait_checked(test, id, 40000);
endtask

task automatic test_harq_read_bus_error();
  string test;
  int unsigned id;
  int index;
  longint unsigned image;
  longint unsigned page;
  longint unsigned answered;
  byte unsigned snapshot[$];
  int unsigned late_requests;
  longint request_cycles[$];
  test = "harq_read_bus_error";
  pr_bring_up(test, 2);
  add_pasid(PASID_A, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  memory.latency_min = 2;
  memory.latency_max = 10;

  // Fail the first beat of the image with DECERR, late and at once
  store_read_error_job(test, PLAIN_WQ, 0, 0, 1500, 2'b11, 0, 1024, id);
  store_follow(test, id, PLAIN_WQ);
  store_read_error_job(test, PLAIN_WQ, 0, 0, 0, 2'b11, 0, 6144, id);
  store_follow(test, id, PLAIN_WQ);

  // Fail the last beat alone with SLVERR, at once and late
  store_read_error_job(test, PLAIN_WQ, 0, 1, 0, 2'b10, 0, 2048, id);
  store_follow(test, id, PLAIN_WQ);
  store_read_error_job(test, PLAIN_WQ, 0, 1, 2500, 2'b10, 0, 6144, id);
  store_follow(test, id, PLAIN_WQ);

  // Fail the input alone on its last beat, then both reads with the HARQ read failing first
  store_input_error_job(test, 1, 0, 0, id);
  store_follow(test, id, PLAIN_WQ);
  store_input_error_job(test, 0, 1500, 1, id);
  store_follow(test, id, PLAIN_WQ);

  // Let the HARQ read wait for its second page while a burst of its first page gets DECERR
  image = order_image(PASID_A, 1024, 2048);
  page = image >> 12;
  pr_page(PASID_A, page + 1, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0, 0, 1);
  store_read_error_job(test, PR_WQ, 1, 0, 3000, 2'b11, image, 1024, id);
  store_snapshot(id, snapshot);
  wait_pr_request(test, PASID_A, page + 1, 0, 20000, index);
  repeat (6000) @(posedge clk);
  if (jobs[id].state == JOB_DONE)
    fail($sformatf("%s: job %0d wrote its record while its page request was unanswered", test, id));
  xlate.release_page_answers();
  while (xlate.pr_events[index].answer_cycle == 0) @(posedge clk);
  answered = xlate.pr_events[index].answer_cycle;
  order_wait_checked(test, id, 40000);
  repeat (500) @(posedge clk);
  late_requests = 0;
  if (xlate.xreq_cycles.exists(key(PASID_A, page + 1))) begin
    request_cycles = xlate.xreq_cycles[key(PASID_A, page+1)];
    foreach (request_cycles[i]) if (request_cycles[i] > answered) late_requests++;
  end
  $display("[%0d] %s: page answered at %0d, record of job %0d at %0d, %0d translation requests for the page after the answer",
           cycle, test, answered, id, jobs[id].record_cycle, late_requests);
  if (jobs[id].record_cycle <= answered)
    fail($sformatf("%s: record of job %0d at %0d, before the answer to its page request at %0d",
                   test, id, jobs[id].record_cycle, answered));
  if (late_requests != 0)
    fail($sformatf("%s: job %0d asked for the translation of vpn %h after its stream ended", test,
                   id, page + 1));
  if (order_write_requests(PASID_A, image, jobs[id].harq_len) != 0)
    fail($sformatf("%s: job %0d sent a HARQ write page request", test, id));
  store_expect_one_error(test, id);
  store_expect_unchanged(test, id, snapshot);

  // Let the HARQ read resume after a late SUCCESS and fail on its last beat
  image = order_image(PASID_A, 1024, 2048);
  page = image >> 12;
  pr_page(PASID_A, page + 1, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0, 0, 1);
  store_read_error_job(test, PR_WQ, 1, 1, 0, 2'b10, image, 1024, id);
  wait_pr_request(test, PASID_A, page + 1, 0, 20000, index);
  repeat (3000) @(posedge clk);
  xlate.release_page_answers();
  store_follow(test, id, PR_WQ);
  if (order_write_requests(PASID_A, image, jobs[id].harq_len) != 0)
    fail($sformatf("%s: a HARQ write page request for the image of job %0d", test, id));
  finish_test();
endtask

// Find a PASID's row
function automatic int unsigned store_row(int unsigned pasid);
  return pasid_set(pasid) * 4;
endfunction

// Places of the held job's image
localparam int STORE_OWN_IMAGE = 0;
localparam int STORE_SAME_ADDRESS = 1;
localparam int STORE_NEXT_BYTE = 2;

// Hold job one's HARQ write responses, with SLVERR if asked, and let a job with a disjoint image
// on the same pipeline read its input and image behind it, so that its image waits in the store.
// The held job is of another PASID, on its own image or at the same address, or of the same
// PASID with an image that starts at the byte after job one's.
task automatic store_hold_behind(string test, bit write_error, int place,
                                 output int unsigned first, output int unsigned held,
                                 output int unsigned blocker);
  code_t code;
  longint start;
  longint unsigned pa;
  longint unsigned region;
  longint unsigned held_va;
  int unsigned length;
  code = default_code(2048);
  code.harq_in = !write_error;
  code.harq_out = 1;
  code.half_iters = 2;
  length = 3 * 2048 + 12;
  region = 0;
  if (place == STORE_NEXT_BYTE) begin
    region = alloc_buffer(PASID_A, 2 * length);
    for (int unsigned i = 0; i < 2 * length; i++)
      host_write8(PASID_A, region + i, llr_value(LLR_RANDOM));
  end
  first = submit(PASID_A, 0, code, LLR_CODEWORD, 1, 0, region, 0, 1);
  hold_image_b(first, 3000, 3000);
  if (write_error) begin
    for (longint unsigned page = jobs[first].harq_va >> 12;
         page <= (jobs[first].harq_va + jobs[first].harq_len - 1) >> 12; page++) begin
      if (va_to_pa(PASID_A, page << 12, pa)) inject_error(pa, 2'b10);
    end
    jobs[first].bus_error_stream = STREAM_HARQ_WR;
    jobs[first].expect_status = ST_BUS_ERROR;
  end
  wait_started(first);
  $display("[%0d] %s: job %0d started, the B responses of its HARQ writes held 3000 cycles%s",
           cycle, test, first, write_error ? " and answered SLVERR" : "");

  // Keep the other pipeline's rate dematcher on a job whose input translation waits
  blocker = 0;
  if (DEC_NUM > 1) begin
    blocker = submit(PASID_C, 2, default_code(1056, 11), LLR_CODEWORD);
    xlate.hold_page(PASID_C, jobs[blocker].in_va >> 12);
  end
  store_wait_writes_issued(test, first, 20000);
  $display("[%0d] %s: job %0d issued every HARQ write burst", cycle, test, first);
  repeat (200) @(posedge clk);

  // Place the held job's image
  held_va = 0;
  if (place == STORE_NEXT_BYTE) held_va = region + length;
  if (place == STORE_SAME_ADDRESS) begin
    held_va = jobs[first].harq_va;
    for (longint unsigned page = held_va >> 12; page <= (held_va + length - 1) >> 12; page++)
      map_4k(PASID_B, page, alloc_ppn());
    for (int unsigned i = 0; i < length; i++)
      host_write8(PASID_B, held_va + i, llr_value(LLR_RANDOM));
  end

  // Submit the held job and wait for the end of its reads
  code = default_code(2048);
  code.harq_in = 1;
  code.harq_out = 1;
  code.half_iters = 2;
  code.out_llr = 1;
  if (place == STORE_NEXT_BYTE) held = submit(PASID_A, 0, code, LLR_CODEWORD, 1, 0, held_va);
  else held = submit(PASID_B, 1, code, LLR_CODEWORD, 1, 0, held_va, 0, 1);
  $display("[%0d] %s: job %0d of pasid %h has its image at %h, job %0d at %h", cycle, test, held,
           jobs[held].pasid, jobs[held].harq_va, first, jobs[first].harq_va);
  start = cycle;
  while (!store_reads_done(held) && cycle - start < 6000) @(posedge clk);
  repeat (200) @(posedge clk);
  if (!store_reads_done(held))
    fail($sformatf("%s: job %0d did not read its input and image within 6000 cycles", test, held));
  if (!store_pipe.exists(held) || store_pipe[held] != 0)
    fail($sformatf("%s: job %0d did not run on pipeline 0 behind job %0d", test, held, first));
  $display("[%0d] %s: job %0d read its input and image behind job %0d, whose HARQ write responses are held",
           cycle, test, held, first);
  if (order_first_write.exists(held))
    fail($sformatf("%s: job %0d wrote its image at %0d, before the responses of job %0d", test,
                   held, order_first_write[held], first));
  if (jobs[first].state == JOB_DONE || order_last_write_b.exists(first))
    fail($sformatf("%s: job %0d had HARQ write responses before job %0d read its image", test,
                   first, held));
endtask

// Fail the HARQ write of the job ahead of a held image, abort a job whose image waits in the
// store, then reset while another one waits
task automatic test_harq_held_image();
  string test;
  code_t code;
  int unsigned first;
  int unsigned held;
  int unsigned blocker;
  int unsigned id;
  longint taken;
  longint done;
  byte unsigned image[$];
  longint start;
  longint unsigned first_vpn;
  longint unsigned last_vpn;
  logic [7:0] tag;
  test = "harq_held_image";
  bring_up();
  add_pasid(PASID_A, 8'h01, 16);
  add_pasid(PASID_B, 8'h02, 16);
  add_pasid(PASID_C, 8'h04, 16);

  // Let the held job write after SLVERR responses of the job ahead, and end well
  store_hold_behind(test, 1, STORE_SAME_ADDRESS, first, held, blocker);
  xlate.release_pages();
  order_wait_checked(test, first, 40000);
  order_wait_checked(test, held, 40000);
  if (blocker != 0) order_wait_checked(test, blocker, 40000);
  $display("[%0d] %s: job %0d ended with status %0d after the SLVERR responses of job %0d", cycle,
           test, held, jobs[held].status, first);
  for (longint unsigned page = jobs[first].harq_va >> 12;
       page <= (jobs[first].harq_va + jobs[first].harq_len - 1) >> 12; page++) begin
    longint unsigned pa;
    if (va_to_pa(PASID_A, page << 12, pa)) clear_error(pa);
  end
  memory.b_ranges.delete();
  store_compare_image(test, held);

  // Move the held image to new pages and invalidate them while it waits: its write must go there
  store_hold_behind(test, 0, STORE_OWN_IMAGE, first, held, blocker);
  first_vpn = jobs[held].harq_va >> 12;
  last_vpn = (jobs[held].harq_va + jobs[held].harq_len - 1) >> 12;
  for (longint unsigned vpn = first_vpn; vpn <= last_vpn; vpn++) move_page(PASID_B, vpn);
  tag = xlate.invalidate(PASID_B, 0, first_vpn, last_vpn);
  xlate.wait_invalidation(tag);
  $display("[%0d] %s: pages %h to %h of job %0d moved and invalidated while its image is held",
           cycle, test, first_vpn, last_vpn, held);
  if (jobs[first].state == JOB_DONE || order_first_write.exists(held))
    fail($sformatf("%s: the invalidation completed after the hold of job %0d had ended", test, held));
  xlate.release_pages();
  order_wait_checked(test, first, 40000);
  order_wait_checked(test, held, 40000);
  if (blocker != 0) order_wait_checked(test, blocker, 40000);
  memory.b_ranges.delete();
  store_compare_image(test, held);

  // Abort the job ahead while its write responses are held: the held job must still end well
  store_hold_behind(test, 0, STORE_OWN_IMAGE, first, held, blocker);
  jobs[first].allow_aborted = 1;
  jobs[first].expect_status = ST_ABORTED;
  run_abort(0, store_row(PASID_A), taken, done);
  $display("[%0d] %s: abort of row %0d, the row of job %0d ahead, done %0d cycles after the command",
           cycle, test, store_row(PASID_A), first, done - taken);
  if (jobs[first].state != JOB_DONE || jobs[first].status != ST_ABORTED)
    fail($sformatf("%s: job %0d has state %s status %0d after the abort, expected an ABORTED record",
                   test, first, jobs[first].state.name(), jobs[first].status));
  release_target(0, store_row(PASID_A));
  xlate.release_pages();
  order_wait_checked(test, held, 40000);
  if (blocker != 0) order_wait_checked(test, blocker, 40000);
  memory.b_ranges.delete();
  store_compare_image(test, held);

  // Abort the held job's row
  store_hold_behind(test, 0, STORE_OWN_IMAGE, first, held, blocker);
  jobs[held].allow_aborted = 1;
  jobs[held].expect_status = ST_ABORTED;
  store_snapshot(held, image);
  run_abort(0, store_row(PASID_B), taken, done);
  $display("[%0d] %s: abort of row %0d done %0d cycles after the command", cycle, test,
           store_row(PASID_B), done - taken);
  if (jobs[held].state != JOB_DONE || jobs[held].status != ST_ABORTED)
    fail($sformatf("%s: job %0d has state %s status %0d after the abort, expected an ABORTED record",
                   test, held, jobs[held].state.name(), jobs[held].status));
  release_target(0, store_row(PASID_B));
  xlate.release_pages();
  order_wait_checked(test, first, 40000);
  memory.b_ranges.delete();
  if (blocker != 0) begin
    order_wait_checked(test, blocker, 40000);
    $display("[%0d] %s: job %0d that held the other rate dematcher ran on pipeline %0d", cycle,
             test, blocker, store_pipe.exists(blocker) ? store_pipe[blocker] : -1);
  end
  repeat (500) @(posedge clk);
  store_expect_unchanged(test, held, image);

  // Combine with both images afterwards
  code = order_code(2048);
  code.half_iters = 2;
  code.out_llr = 1;
  id = submit(PASID_B, 1, code, LLR_CODEWORD, 1, 0, jobs[held].harq_va);
  order_wait_checked(test, id, 40000);
  code = order_code(2048);
  code.half_iters = 2;
  id = submit(PASID_A, 0, code, LLR_CODEWORD, 1, 0, jobs[first].harq_va);
  order_wait_checked(test, id, 40000);
  wait_all_done();

  // Reset while the next held job waits for the write responses of the job ahead of it
  store_hold_behind(test, 0, STORE_OWN_IMAGE, first, held, blocker);
  store_reset(test);
  store_after_reset(test, first, held);

  // Reset again once the held job has issued its first HARQ write burst, with slow write data
  add_pasid(PASID_C, 8'h04, 16);
  store_hold_behind(test, 0, STORE_NEXT_BYTE, first, held, blocker);
  memory.ready_percent = 15;
  start = cycle;
  while (!order_first_write.exists(held) && cycle - start < 20000) @(posedge clk);
  if (!order_first_write.exists(held))
    fail($sformatf("%s: job %0d issued no HARQ write within 20000 cycles", test, held));
  $display("[%0d] %s: job %0d issued its first HARQ write burst, %0d of its lines", cycle, test,
           held, order_lines_written.exists(held) ? order_lines_written[held].size() : 0);
  store_reset(test);
  memory.ready_percent = 80;
  store_after_reset(test, first, held);
  finish_test();
endtask

// Reset the block, and require no memory request in the 400 cycles after it
task automatic store_reset(string test);
  $display("[%0d] %s: reset with %0d jobs pending", cycle, test, pending_jobs());
  @(negedge clk);
  set_reset(0);
  abandon_jobs();
  repeat (8) @(posedge clk);
  xlate.release_pages();
  memory.b_ranges.delete();
  @(negedge clk);
  set_reset(1);
  clear_counts();
  repeat (400) @(posedge clk);
  $display("[%0d] %s: %0d memory request cycles in the 400 cycles after reset", cycle, test,
           store_requests_after_reset);
  if (store_requests_after_reset != 0)
    fail($sformatf("%s: %0d cycles with a memory request after reset, before any job", test,
                   store_requests_after_reset));
endtask

// Give the held image new bytes, take the other as the host holds it, and combine with both
task automatic store_after_reset(string test, int unsigned first, int unsigned held);
  code_t code;
  int unsigned ids[$];
  for (int wq = 0; wq < 8; wq++) setup_wq(wq);
  add_pasid(PASID_A, 8'h01, 16);
  add_pasid(PASID_B, 8'h02, 16);
  for (int unsigned i = 0; i < jobs[held].harq_len; i++)
    host_write8(jobs[held].pasid, jobs[held].harq_va + i, llr_value(LLR_RANDOM));
  store_sync_model(first);
  code = order_code(2048);
  code.half_iters = 2;
  code.out_llr = 1;
  ids.push_back(submit(jobs[held].pasid, jobs[held].wq, code, LLR_CODEWORD, 1, 0,
                       jobs[held].harq_va));
  code.out_llr = 0;
  ids.push_back(submit(PASID_A, 0, code, LLR_CODEWORD, 1, 0, jobs[first].harq_va));
  foreach (ids[i]) order_wait_checked(test, ids[i], 40000);
  store_compare_image(test, ids[0]);
  store_compare_image(test, ids[1]);
endtask
