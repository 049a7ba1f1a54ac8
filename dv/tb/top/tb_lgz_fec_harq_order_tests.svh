// HARQ read and write order tests

// Wait for a job's model check, and fail once the limit has passed
task automatic order_wait_checked(string test, int unsigned id, int unsigned limit);
  longint start;
  start = cycle;
  while (!jobs[id].checked && jobs[id].state != JOB_LOST && jobs[id].state != JOB_DROPPED &&
         cycle - start < limit)
    @(posedge clk);
  if (!jobs[id].checked) fail($sformatf("%s: job %0d not checked within %0d cycles", test, id, limit));
endtask

// Build a decode job that reads and writes its HARQ image
function automatic code_t order_code(int k, bit block_on_fault = 0);
  code_t code;
  code = default_code(k);
  code.harq_in = 1;
  code.harq_out = 1;
  code.half_iters = 4;
  code.block_on_fault = block_on_fault;
  return code;
endfunction

// Map a HARQ image of a K that starts at an offset of a fresh page, filled at random
function automatic longint unsigned order_image(int unsigned pasid, int k, int unsigned offset);
  longint unsigned va;
  va = alloc_buffer(pasid, offset + 3 * k + 12, 0, 1) + offset;
  for (int unsigned i = 0; i < 3 * k + 12; i++) host_write8(pasid, va + i, llr_value(LLR_RANDOM));
  return va;
endfunction

// Require that a job's first HARQ write request follows the last beat of its reads
function automatic void order_expect_after_reads(string test, int unsigned id);
  if (!order_first_write.exists(id) || !order_reads_end.exists(id)) begin
    fail($sformatf("%s: job %0d shows no HARQ write or no read at the memory port", test, id));
    return;
  end
  $display("[%0d] %s: job %0d read its last line at cycle %0d, first HARQ write at cycle %0d", cycle,
           test, id, order_reads_end[id], order_first_write[id]);
  if (order_first_write[id] <= order_reads_end[id])
    fail($sformatf("%s: HARQ write of job %0d at cycle %0d, before its last read beat at cycle %0d",
                   test, id, order_first_write[id], order_reads_end[id]));
endfunction

// Hold the last burst of the HARQ read for 3,000 cycles while memory answers the rest at once
task automatic test_harq_write_after_read();
  string test;
  code_t code;
  int unsigned id;
  longint unsigned pa;
  test = "harq_write_after_read";
  bring_up();
  add_pasid(PASID_A, 8'h01);
  memory.latency_min = 2;
  memory.latency_max = 6;
  memory.write_latency_min = 2;
  memory.write_latency_max = 6;

  // Submit K 1024 with harq_in and harq_out, image of 49 lines
  code = order_code(1024);
  id = submit(PASID_A, 0, code, LLR_CODEWORD, 1, 0, 0, 0, 1);
  void'(va_to_pa(PASID_A, jobs[id].harq_va + jobs[id].harq_len - 1, pa));
  memory.hold_read(pa & ~64'h3F, pa | 64'h3F, 3000);
  $display("[%0d] %s: job %0d image at %h (%0d lines), last line at pa %h held 3000 cycles", cycle,
           test, id, jobs[id].harq_va, order_line_count(jobs[id].harq_va, jobs[id].harq_len), pa);
  order_wait_checked(test, id, 40000);

  // Check the held burst, then the order at the ports
  if (memory.read_rules_applied != 1)
    fail($sformatf("%s: the held burst was met %0d times, expected once", test,
                   memory.read_rules_applied));
  order_expect_after_reads(test, id);
  if (!order_write_bursts.exists(id) || order_write_bursts[id] == 0)
    fail($sformatf("%s: job %0d wrote no HARQ burst", test, id));
  finish_test();
endtask

// Answer the last HARQ read burst late with SLVERR: no HARQ write, the image as it was
task automatic test_harq_read_error();
  string test;
  code_t code;
  int unsigned id;
  longint unsigned pa;
  byte unsigned image_bytes[$];
  int unsigned changed;
  test = "harq_read_error";
  bring_up();
  add_pasid(PASID_A, 8'h01);
  memory.latency_min = 2;
  memory.latency_max = 6;

  code = order_code(1024);
  id = submit(PASID_A, 0, code, LLR_CODEWORD, 1, 0, 0, 0, 1);
  for (int unsigned i = 0; i < jobs[id].harq_len; i++)
    image_bytes.push_back(va_read8(PASID_A, jobs[id].harq_va + i));
  void'(va_to_pa(PASID_A, jobs[id].harq_va + jobs[id].harq_len - 1, pa));
  memory.hold_read(pa & ~64'h3F, pa | 64'h3F, 3000, 2'b10);
  jobs[id].bus_error_stream = STREAM_HARQ_RD;
  jobs[id].expect_status = ST_BUS_ERROR;
  $display("[%0d] %s: job %0d gets SLVERR 3000 cycles late on the last HARQ read burst, at pa %h",
           cycle, test, id, pa);
  order_wait_checked(test, id, 40000);

  // Check that no HARQ write was issued and that the image kept its bytes
  if (memory.read_rules_applied != 1)
    fail($sformatf("%s: the failing burst was met %0d times, expected once", test,
                   memory.read_rules_applied));
  if (order_write_bursts.exists(id) && order_write_bursts[id] != 0)
    fail($sformatf("%s: job %0d issued %0d HARQ write bursts after its HARQ read failed", test, id,
                   order_write_bursts[id]));
  foreach (image_bytes[i]) if (va_read8(PASID_A, jobs[id].harq_va + i) !== image_bytes[i]) changed++;
  if (changed != 0)
    fail($sformatf("%s: %0d bytes of the HARQ image of job %0d changed", test, changed, id));
  void'(compare_buffer(id, "harq", jobs[id].harq_va, jobs[id].harq_len));

  // Run a plain job after the error, once the failed job's pipeline has drained its input read
  repeat (2000) @(posedge clk);
  void'(submit(PASID_A, 0, order_code(40), LLR_CODEWORD, 1, 0, 0, 0, 1));
  finish_test();
endtask

// Count HARQ write page requests of a job's image pages
function automatic int unsigned order_write_requests(int unsigned pasid, longint unsigned va,
                                                     int unsigned length);
  int unsigned count;
  foreach (xlate.pr_events[e]) begin
    if (xlate.pr_events[e].pasid == pasid && xlate.pr_events[e].write &&
        xlate.pr_events[e].vpn >= va >> 12 && xlate.pr_events[e].vpn <= (va + length - 1) >> 12)
      count++;
  end
  return count;
endfunction

// Let the HARQ read wait for its second page, which the host answers after a hold, while the
// first page is read-only, so that a HARQ write issued early would ask for it
task automatic order_page_wait_job(string test, bit [1:0] answer, int expect_status);
  code_t code;
  int unsigned id;
  int index;
  longint unsigned harq_va;
  longint unsigned first_page;
  code = order_code(1024, 1);
  harq_va = order_image(PASID_A, 1024, 2048);
  first_page = harq_va >> 12;
  pr_page(PASID_A, first_page, 1, 0);
  pr_page(PASID_A, first_page + 1, 0, 0, answer, GRANT_ALL, 0, 0, 0, 1);
  id = submit(PASID_A, PR_WQ, code, LLR_CODEWORD, 1, 0, harq_va, 0, 1);
  jobs[id].expect_status = expect_status;
  $display("[%0d] %s: job %0d image at %h, vpn %h read-only, vpn %h absent and answered %0d", cycle,
           test, id, harq_va, first_page, first_page + 1, answer);

  // Hold the read page's answer for 3,000 cycles and watch the HARQ write
  wait_pr_request(test, PASID_A, first_page + 1, 0, 20000, index);
  repeat (3000) @(posedge clk);
  if (order_write_requests(PASID_A, harq_va, jobs[id].harq_len) != 0)
    fail($sformatf("%s: job %0d sent a HARQ write page request while its HARQ read waits", test, id));
  if (order_write_bursts.exists(id) && order_write_bursts[id] != 0)
    fail($sformatf("%s: job %0d issued %0d HARQ write bursts while its HARQ read waits", test, id,
                   order_write_bursts[id]));
  xlate.release_page_answers();
  order_wait_checked(test, id, 40000);
  if (expect_status == ST_OK) order_expect_after_reads(test, id);
  else if (order_write_requests(PASID_A, harq_va, jobs[id].harq_len) != 0)
    fail($sformatf("%s: job %0d sent a HARQ write page request after its HARQ read fault", test, id));
endtask

task automatic test_harq_read_page_wait();
  string test;
  test = "harq_read_page_wait";
  pr_bring_up(test, 2);
  add_pasid(PASID_A, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  order_page_wait_job(test, PR_SUCCESS, ST_OK);
  order_page_wait_job(test, PR_INVALID, ST_FAULT);
  finish_test();
endtask

// Let job A's HARQ image wrap past address 0 and job B's image lie in its wrapped part
task automatic test_harq_image_wrap();
  string test;
  code_t code;
  int unsigned id_a;
  int unsigned id_b;
  longint unsigned image_a;
  longint unsigned pa;
  longint start;
  test = "harq_image_wrap";
  bring_up();
  add_pasid(PASID_A, 8'h03);

  // Map the top page and page 0, and clear A's image
  image_a = 64'hFFFF_FFFF_FFFF_FC18;
  map_4k(PASID_A, ORDER_VPN_MASK, alloc_ppn());
  map_4k(PASID_A, 0, alloc_ppn());
  for (int unsigned i = 0; i < 3 * 1024 + 12; i++) host_write8(PASID_A, image_a + i, 8'h00);

  // Hold the B responses of A's HARQ writes on both pages
  void'(va_to_pa(PASID_A, image_a, pa));
  memory.hold_b(pa & ~64'hFFF, pa | 64'hFFF, 2500, 2500);
  void'(va_to_pa(PASID_A, 0, pa));
  memory.hold_b(pa & ~64'hFFF, pa | 64'hFFF, 2500, 2500);

  // Submit A with harq_out, then B once A writes its image
  code = default_code(1024);
  code.harq_out = 1;
  code.half_iters = 4;
  id_a = submit(PASID_A, 0, code, LLR_CODEWORD, 1, 0, image_a);
  $display("[%0d] %s: job %0d image %h to %h", cycle, test, id_a, image_a,
           image_a + jobs[id_a].harq_len - 1);
  start = cycle;
  while (!order_first_write.exists(id_a) && cycle - start < 40000) @(posedge clk);
  if (!order_first_write.exists(id_a)) fail($sformatf("%s: job %0d never wrote its image", test, id_a));
  id_b = submit(PASID_A, 1, order_code(40), LLR_CODEWORD, 1, 0, 64'h200);
  $display("[%0d] %s: job %0d image %h to %h, submitted after the first HARQ write of job %0d",
           cycle, test, id_b, jobs[id_b].harq_va, jobs[id_b].harq_va + jobs[id_b].harq_len - 1,
           id_a);
  order_wait_checked(test, id_a, 40000);
  order_wait_checked(test, id_b, 40000);

  // Require B's first HARQ read after A's last HARQ write B response
  if (!order_first_read.exists(id_b) || !order_last_write_b.exists(id_a))
    fail($sformatf("%s: no HARQ read of job %0d or no HARQ write response of job %0d seen", test,
                   id_b, id_a));
  else begin
    $display("[%0d] %s: last HARQ write response of job %0d at %0d, first HARQ read of job %0d at %0d",
             cycle, test, id_a, order_last_write_b[id_a], id_b, order_first_read[id_b]);
    if (order_first_read[id_b] <= order_last_write_b[id_a])
      fail($sformatf("%s: job %0d read its image at cycle %0d, before the last HARQ write response of job %0d at cycle %0d",
                     test, id_b, order_first_read[id_b], id_a, order_last_write_b[id_a]));
  end
  finish_test();
endtask
