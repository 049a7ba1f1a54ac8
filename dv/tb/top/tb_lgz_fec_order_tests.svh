// HARQ order and abort tests

// Buffers of a job
localparam int AREA_INPUT = 0;
localparam int AREA_HARQ = 1;
localparam int AREA_OUTPUT = 2;
localparam int AREA_RECORD = 3;
localparam int AREA_NUM = 4;

// Port activity on the pages of tracked jobs, by job and buffer
int unsigned track_page_job[longint unsigned];
int unsigned track_page_area[longint unsigned];
int unsigned track_read_beats[int unsigned];
int unsigned track_write_beats[int unsigned];
longint track_last_access[int unsigned];
int unsigned track_record_aw[$];

function automatic int unsigned track_slot(int unsigned id, int area);
  return AREA_NUM * id + area;
endfunction

function automatic string area_name(int area);
  case (area)
    AREA_INPUT: return "input";
    AREA_HARQ: return "HARQ";
    AREA_OUTPUT: return "output";
    default: return "record";
  endcase
endfunction

function automatic void track_area(int unsigned id, int area, longint unsigned va,
                                   longint unsigned length);
  longint unsigned pa;
  for (longint unsigned page = va >> 12; page <= (va + length - 1) >> 12; page++) begin
    if (va_to_pa(jobs[id].pasid, page << 12, pa)) begin
      track_page_job[pa>>12]  = id;
      track_page_area[pa>>12] = area;
    end
  end
endfunction

function automatic void track_job(int unsigned id);
  track_area(id, AREA_INPUT, jobs[id].in_va, jobs[id].in_len);
  track_area(id, AREA_HARQ, jobs[id].harq_va, jobs[id].harq_len);
  track_area(id, AREA_OUTPUT, jobs[id].out_va, jobs[id].out_alloc);
  track_area(id, AREA_RECORD, jobs[id].rec_va, 32);
  for (int area = 0; area < AREA_NUM; area++) begin
    track_read_beats[track_slot(id, area)]  = 0;
    track_write_beats[track_slot(id, area)] = 0;
  end
  track_last_access[id] = 0;
endfunction

// Count requests to tracked pages
always @(posedge clk) begin
  longint unsigned page;
  int unsigned id;
  int unsigned slot;

  // Check the record writes of the last edge, now that its B responses are taken
  while (track_record_aw.size() != 0) begin
    id = track_record_aw.pop_front();
    foreach (outstanding[serial]) begin
      page = outstanding[serial].addr >> 12;
      if (outstanding[serial].is_write && track_page_job.exists(page) &&
          track_page_job[page] == id && track_page_area[page] != AREA_RECORD) begin
        fail($sformatf("order: record of job %0d issued while its %s write at %h waits for B", id,
                       area_name(track_page_area[page]), outstanding[serial].addr));
      end
    end
  end

  if (rst_n && m_arvalid && m_arready && track_page_job.exists(m_araddr >> 12)) begin
    page = m_araddr >> 12;
    id   = track_page_job[page];
    slot = track_slot(id, track_page_area[page]);
    track_read_beats[slot] += m_arlen + 1;
    track_last_access[id] = cycle;
  end
  if (rst_n && m_awvalid && m_awready && track_page_job.exists(m_awaddr >> 12)) begin
    page = m_awaddr >> 12;
    id   = track_page_job[page];
    slot = track_slot(id, track_page_area[page]);
    track_write_beats[slot] += m_awlen + 1;
    track_last_access[id] = cycle;
    if (track_page_area[page] == AREA_RECORD) track_record_aw.push_back(id);
  end
end

// Physical lines of a buffer
function automatic void buffer_lines(int unsigned pasid, longint unsigned va,
                                     longint unsigned length, ref longint unsigned lines[$]);
  longint unsigned pa;
  lines.delete();
  for (longint unsigned line = va >> 6; line <= (va + length - 1) >> 6; line++) begin
    if (va_to_pa(pasid, line << 6, pa)) lines.push_back(pa >> 6);
  end
endfunction

// Cycle of the n-th read request or B response of a line, or -1
function automatic longint read_time(longint unsigned line, int unsigned n);
  if (!memory.line_read_times.exists(line) || memory.line_read_times[line].size() <= n) return -1;
  return memory.line_read_times[line][n];
endfunction

function automatic longint b_time(longint unsigned line, int unsigned n);
  if (!memory.line_b_times.exists(line) || memory.line_b_times[line].size() <= n) return -1;
  return memory.line_b_times[line][n];
endfunction

function automatic int unsigned read_total(longint unsigned line);
  return memory.line_read_times.exists(line) ? memory.line_read_times[line].size() : 0;
endfunction

function automatic int unsigned b_total(longint unsigned line);
  return memory.line_b_times.exists(line) ? memory.line_b_times[line].size() : 0;
endfunction

// Give the B responses of every page of a HARQ image their own latency
function automatic void hold_image_b(int unsigned id, int unsigned latency_min,
                                     int unsigned latency_max);
  longint unsigned pa;
  longint unsigned va;
  va = jobs[id].harq_va;
  for (longint unsigned page = va >> 12; page <= (va + jobs[id].harq_len - 1) >> 12; page++) begin
    if (va_to_pa(jobs[id].pasid, page << 12, pa))
      memory.hold_b(pa & ~64'hFFF, pa | 64'hFFF, latency_min, latency_max);
  end
endfunction

// Post retransmissions behind HARQ writes whose B responses are held back
task automatic test_harq_read_after_b();
  code_t code;
  int unsigned id;
  int unsigned ids[$];
  int unsigned order[$];
  longint unsigned lines[$];
  longint unsigned input_lines[$];
  longint unsigned images[$];
  int unsigned reads_done[longint unsigned];
  int unsigned writes_done[longint unsigned];
  longint last_b;
  longint last_b_job;
  longint last_b_of[longint unsigned];
  longint last_b_job_of[longint unsigned];
  longint first_read;
  longint first_input;
  int unsigned index;
  int unsigned held;
  int unsigned held_same;
  int unsigned readers;
  longint unsigned previous_image;

  // Retransmissions on one image back to back, then a second image of the flow and one of
  // another PASID
  int sizes[7] = '{6144, 6144, 6144, 1056, 40, 1056, 40};
  int rvs[7] = '{0, 2, 3, 0, 0, 2, 2};
  int images_of[7] = '{0, 0, 0, 1, 2, 1, 2};
  bit harq_in[7] = '{0, 1, 1, 1, 1, 1, 1};
  longint unsigned image_va[3];

  bring_up();
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h02);
  memory.write_at_b = 1;
  memory.order_check = 1;
  memory.log_lines = 1;
  memory.latency_min = 4;
  memory.latency_max = 30;
  foreach (sizes[i]) begin

    // Keep the other PASID out of the first chain, whose jobs must meet back to back
    if (i == 3) begin
      wait_started(ids[2]);
      $display("[%0d] harq_read_after_b: second image and another PASID", cycle);
    end
    if (i == 0)
      $display("[%0d] harq_read_after_b: K 6144 rv 0, 2, 3 on one image, HARQ B after 500 to 1000 cycles",
               cycle);
    code = default_code(sizes[i], sizes[i] == 1056 ? 11 : 0);
    code.e = sizes[i] == 40 ? 70 : 2 * sizes[i] + 100;
    code.k0 = k0_of(sizes[i], code.ncb, rvs[i]);
    code.harq_in = harq_in[i];
    code.harq_out = 1;
    code.out_llr = i % 2;
    code.half_iters = 4;
    id = submit(images_of[i] == 2 ? PASID_B : PASID_A, images_of[i] == 2 ? 1 : 0, code,
                LLR_CODEWORD, 1, 0, image_va[images_of[i]], 0, harq_in[i]);
    if (image_va[images_of[i]] == 0) begin
      image_va[images_of[i]] = jobs[id].harq_va;
      hold_image_b(id, 500, 1000);
    end
    ids.push_back(id);
  end
  wait_all_done();

  // Put the jobs in dispatch order
  rank_by_dispatch("harq_read_after_b", ids, order);

  // Each job writes every line of its image once and reads it once with HARQ in, so the n-th
  // read of a line belongs to the n-th reader of the image, and likewise for B responses. A
  // read waits only for the writes of earlier jobs of its PASID to an overlapping image, and
  // the three images here are disjoint, each of one PASID.
  foreach (order[n]) begin
    id = order[n];
    last_b = last_b_of.exists(jobs[id].harq_va) ? last_b_of[jobs[id].harq_va] : 0;
    last_b_job = last_b_of.exists(jobs[id].harq_va) ? last_b_job_of[jobs[id].harq_va] : 0;
    buffer_lines(jobs[id].pasid, jobs[id].harq_va, jobs[id].harq_len, lines);
    buffer_lines(jobs[id].pasid, jobs[id].in_va, jobs[id].in_len, input_lines);
    if (!reads_done.exists(jobs[id].harq_va)) begin
      reads_done[jobs[id].harq_va]  = 0;
      writes_done[jobs[id].harq_va] = 0;
      images.push_back(jobs[id].harq_va);
    end

    if (jobs[id].code.harq_in) begin
      index = reads_done[jobs[id].harq_va];
      first_read = -1;
      foreach (lines[l]) begin
        if (read_time(lines[l], index) < 0) begin
          fail($sformatf("harq_read_after_b: job %0d never read line %h of its HARQ image", id,
                         lines[l] << 6));
        end else if (first_read < 0 || read_time(lines[l], index) < first_read) begin
          first_read = read_time(lines[l], index);
        end
      end
      first_input = -1;
      foreach (input_lines[l]) begin
        if (read_time(input_lines[l], 0) >= 0 &&
            (first_input < 0 || read_time(input_lines[l], 0) < first_input))
          first_input = read_time(input_lines[l], 0);
      end
      $display("harq_read_after_b: job %0d (K %0d) input from %0d, HARQ read from %0d, last B of earlier HARQ writes to its image %0d (job %0d)",
               id, jobs[id].code.k, first_input, first_read, last_b, last_b_job);
      if (first_read >= 0 && first_read <= last_b) begin
        fail($sformatf(
             "harq_read_after_b: job %0d read its HARQ image at %0d, before the B response at %0d of job %0d",
             id,
             first_read,
             last_b,
             last_b_job
             ));
      end
      if (first_input >= 0 && first_input < last_b) begin
        held++;
        if (n > 0 && previous_image == jobs[id].harq_va) held_same++;
      end
      readers++;
      reads_done[jobs[id].harq_va]++;
    end

    if (jobs[id].code.harq_out) begin
      index = writes_done[jobs[id].harq_va];
      foreach (lines[l]) begin
        if (b_time(lines[l], index) < 0) begin
          fail($sformatf("harq_read_after_b: job %0d never wrote line %h of its HARQ image", id,
                         lines[l] << 6));
        end else if (b_time(lines[l], index) > last_b) begin
          last_b = b_time(lines[l], index);
          last_b_job = id;
        end
      end
      last_b_of[jobs[id].harq_va] = last_b;
      last_b_job_of[jobs[id].harq_va] = last_b_job;
      writes_done[jobs[id].harq_va]++;
    end
    previous_image = jobs[id].harq_va;
  end

  // No line may be read or written more often than the jobs account for
  foreach (images[i]) begin
    foreach (order[n]) begin
      if (jobs[order[n]].harq_va == images[i]) begin
        buffer_lines(jobs[order[n]].pasid, images[i], jobs[order[n]].harq_len, lines);
        break;
      end
    end
    foreach (lines[l]) begin
      if (read_total(lines[l]) != reads_done[images[i]] ||
          b_total(lines[l]) != writes_done[images[i]]) begin
        fail($sformatf(
             "harq_read_after_b: HARQ line %h was read %0d and written %0d times, expected %0d and %0d",
             lines[l] << 6,
             read_total(lines[l]),
             b_total(lines[l]),
             reads_done[images[i]],
             writes_done[images[i]]
             ));
      end
    end
  end

  // A job on an image starts only once the earlier jobs' HARQ writes to it have their B
  // responses, so no reader may have read its input before them
  $display("[%0d] harq_read_after_b: %0d of %0d HARQ readers started their input before the last earlier B, %0d right behind a job on the same image",
           cycle, held, readers, held_same);
  if (held != 0)
    fail($sformatf("harq_read_after_b: %0d retransmissions started before their predecessor's HARQ writes had their B responses",
                   held));
  finish_test();
endtask

// Abort a row or a work queue and note when the command was taken and when it was done
task automatic run_abort(bit is_wq, int unsigned index, output longint taken,
                         output longint done);
  apb.write(REG_CMD, {16'd0, index[7:0], 5'd0, is_wq, 2'd1});
  taken = cycle;
  wait_command();
  done = cycle;
endtask

task automatic release_target(bit is_wq, int unsigned index);
  apb.write(REG_CMD, {16'd0, index[7:0], 5'd0, is_wq, 2'd3});
  wait_command();
endtask

// Check what must hold for a job stopped by an abort
task automatic check_aborted(string point, int unsigned id, longint taken, longint done,
                             int unsigned bound, logic [AREA_NUM-1:0] unwritten,
                             int cut_area = -1);
  longint unsigned page;
  longint unsigned va;
  longint unsigned length;
  int unsigned lines;
  repeat (2) @(posedge clk);
  if (jobs[id].state != JOB_DONE) begin
    fail($sformatf("abort_points: %s: the abort was done before the record of job %0d", point,
                   id));
    wait_job(id);
  end
  $display("[%0d] abort_points: %s: job %0d ended with status %0d, record %0d cycles after the command",
           cycle, point, id, jobs[id].status, jobs[id].record_cycle - taken);
  if (jobs[id].status != ST_ABORTED)
    fail($sformatf("abort_points: %s: job %0d ended with status %0d, expected ABORTED", point, id,
                   jobs[id].status));
  if (bound != 0 && jobs[id].record_cycle - taken > bound) begin
    fail($sformatf(
         "abort_points: %s: the record of job %0d came %0d cycles after the abort, limit %0d",
         point,
         id,
         jobs[id].record_cycle - taken,
         bound
         ));
  end

  // Check that the steps after the stopped one wrote nothing
  for (int area = 0; area < AREA_NUM; area++) begin
    if (unwritten[area] && track_write_beats[track_slot(id, area)] != 0) begin
      fail($sformatf("abort_points: %s: job %0d wrote %0d beats of its %s, a step it must not reach",
                     point, id, track_write_beats[track_slot(id, area)], area_name(area)));
    end
  end

  // Check that the stream in flight stopped short of its end. A write stream produces a beat in
  // two cycles at the most, so most of its beats do not exist yet when the abort arrives.
  if (cut_area == AREA_HARQ || cut_area == AREA_OUTPUT) begin
    va = cut_area == AREA_HARQ ? jobs[id].harq_va : jobs[id].out_va;
    length = cut_area == AREA_HARQ ? jobs[id].harq_len : out_bytes_of(jobs[id].code);
    lines = int'(((va + length - 1) >> 6) - (va >> 6) + 1);
    $display("[%0d] abort_points: %s: job %0d wrote %0d of %0d %s lines", cycle, point, id,
             track_write_beats[track_slot(id, cut_area)], lines, area_name(cut_area));
    if (track_write_beats[track_slot(id, cut_area)] >= lines)
      fail($sformatf("abort_points: %s: job %0d wrote all %0d lines of its %s after the abort",
                     point, id, lines, area_name(cut_area)));
  end
  if (cut_area == AREA_INPUT) begin
    lines = int'(((jobs[id].in_va + jobs[id].in_len - 1) >> 6) - (jobs[id].in_va >> 6) + 1);
    $display("[%0d] abort_points: %s: job %0d requested %0d of %0d input lines", cycle, point, id,
             track_read_beats[track_slot(id, AREA_INPUT)], lines);
    if (track_read_beats[track_slot(id, AREA_INPUT)] >= lines)
      fail($sformatf("abort_points: %s: job %0d requested all %0d lines of its input", point, id,
                     lines));
  end

  // Check that nothing of the job is outstanding once the command is done
  foreach (outstanding[serial]) begin
    page = outstanding[serial].addr >> 12;
    if (track_page_job.exists(page) && track_page_job[page] == id) begin
      fail($sformatf("abort_points: %s: %s at %h of job %0d still outstanding after the abort",
                     point, outstanding[serial].is_write ? "write" : "read",
                     outstanding[serial].addr, id));
    end
  end

  // Check the guard band behind the output
  for (int unsigned i = out_bytes_of(jobs[id].code); i < jobs[id].out_alloc; i++) begin
    if (va_read8(jobs[id].pasid, jobs[id].out_va + i) != 8'hA5) begin
      fail($sformatf("abort_points: %s: job %0d wrote byte %0d past its output", point, id, i));
      break;
    end
  end
  cover_hit($sformatf("aborted_at_%s", point));
endtask

// Count the writes of a job's buffer that wait for their B responses
function automatic int unsigned writes_open(int unsigned id, int area);
  int unsigned count;
  longint unsigned page;
  foreach (outstanding[serial]) begin
    page = outstanding[serial].addr >> 12;
    if (outstanding[serial].is_write && track_page_job.exists(page) &&
        track_page_job[page] == id && track_page_area[page] == area)
      count++;
  end
  return count;
endfunction

// Check that an aborted job saw no traffic after its abort was done
function automatic void check_quiet(string point, int unsigned id, longint done);
  if (track_last_access[id] > done)
    fail($sformatf("abort_points: %s: job %0d had a request at %0d, after the abort was done at %0d",
                   point, id, track_last_access[id], done));
endfunction

function automatic int unsigned submit_target(code_t code, int unsigned wq, bit harq_random);
  int unsigned id;
  id = submit(PASID_A, wq, code, LLR_CODEWORD, 1, 0, 0, 0, harq_random);
  track_job(id);
  jobs[id].allow_aborted = 1;
  jobs[id].expect_status = ST_ABORTED;
  return id;
endfunction

function automatic int unsigned line_count(longint unsigned va, longint unsigned length);
  return int'(((va + length - 1) >> 6) - (va >> 6) + 1);
endfunction

// Abort a job whose engine has ended and whose data writes are all answered, while its record
// waits for a slow translation. Such a job is not stopped and must retire with its own status. The
// model has no abort timing, so it gives that status from a normal run of the job, and an ABORTED
// record fails against the model's record.
task automatic abort_record_pending(string point, bit is_wq, int unsigned index,
                                    int unsigned pasid, int unsigned wq, code_t code,
                                    output int unsigned target, output longint done);
  longint taken;
  int unsigned output_lines;
  int unsigned harq_lines;
  bit record_issued;
  if (code.opcode == OP_ENCODE) begin
    target = submit_encode(pasid, wq, code);
    output_lines = line_count(jobs[target].out_va, (code.e + 7) / 8);
  end else begin
    target = submit(pasid, wq, code, LLR_CODEWORD);
    output_lines = line_count(jobs[target].out_va, out_bytes_of(code));
  end
  track_job(target);
  jobs[target].allow_aborted = 0;
  jobs[target].expect_status = ST_OK;
  harq_lines = code.harq_out ? line_count(jobs[target].harq_va, jobs[target].harq_len) : 0;

  // Slow the record's translation once the output starts
  while (track_write_beats[track_slot(target, AREA_OUTPUT)] == 0 &&
         jobs[target].state != JOB_DONE)
    @(posedge clk);
  xlate.latency_min = 600;
  xlate.latency_max = 600;
  while ((track_write_beats[track_slot(target, AREA_OUTPUT)] < output_lines ||
          track_write_beats[track_slot(target, AREA_HARQ)] < harq_lines ||
          writes_open(target, AREA_OUTPUT) != 0 || writes_open(target, AREA_HARQ) != 0) &&
         jobs[target].state != JOB_DONE)
    @(posedge clk);
  record_issued = track_write_beats[track_slot(target, AREA_RECORD)] != 0;
  $display("[%0d] abort_points: %s: abort %s %0d with every data write of job %0d answered, record %s",
           cycle, point, is_wq ? "work queue" : "row", index, target,
           record_issued ? "already issued" : "not yet issued");
  if (!record_issued) cover_hit("aborted_with_record_pending");
  run_abort(is_wq, index, taken, done);
  if (jobs[target].state == JOB_DONE && jobs[target].record_cycle < taken)
    fail($sformatf("abort_points: %s: the record of job %0d landed before the abort was taken",
                   point, target));
  repeat (2) @(posedge clk);
  if (jobs[target].state != JOB_DONE) begin
    fail($sformatf("abort_points: %s: the abort was done before the record of job %0d", point,
                   target));
    wait_job(target);
  end

  // Check the record's status against the model's run of the job
  $display("[%0d] abort_points: %s: job %0d ended with status %0d, the model gives %0d", cycle,
           point, target, jobs[target].record[0][7:0], jobs[target].status);
  if (jobs[target].record[0][7:0] != jobs[target].status)
    fail($sformatf(
         "abort_points: %s: job %0d ended with status %0d after the abort, its own status is %0d",
         point, target, jobs[target].record[0][7:0], jobs[target].status));
  xlate.latency_min = 2;
  xlate.latency_max = 30;
  release_target(is_wq, index);
endtask

// Abort jobs at chosen points of their run
task automatic test_abort_points();
  code_t code;
  int unsigned target;
  int unsigned row;
  longint taken;
  longint done;
  int unsigned lines;
  int unsigned quiet_ids[$];
  longint quiet_done[$];
  string quiet_point[$];
  bit reached;
  bring_up();
  add_pasid(PASID_A, 8'h01, 16);
  add_pasid(PASID_B, 8'h02, 16);
  row = pasid_set(PASID_A) * 4;

  // Abort while the input and the HARQ image are read
  code = default_code(6144);
  code.half_iters = 16;
  code.harq_in = 1;
  code.harq_out = 1;
  code.irq = 1;
  code.vector = 11'd77;
  target = submit_target(code, 0, 1);
  wait_started(target);
  void'(submit(PASID_B, 1, default_code(1056, 11), LLR_CODEWORD));
  lines = line_count(jobs[target].in_va, jobs[target].in_len);
  while (track_read_beats[track_slot(target, AREA_INPUT)] < lines * 6 / 10 &&
         jobs[target].state != JOB_DONE)
    @(posedge clk);
  $display("[%0d] abort_points: input: abort row %0d after %0d of %0d input lines were requested",
           cycle, row, track_read_beats[track_slot(target, AREA_INPUT)], lines);
  run_abort(0, row, taken, done);
  check_aborted("input", target, taken, done, 2000, 4'b0110, AREA_INPUT);
  quiet_ids.push_back(target);
  quiet_done.push_back(done);
  quiet_point.push_back("input");
  release_target(0, row);

  // A punctured job shows any LLR of the stopped job left in the deinterleave buffer
  code = default_code(6144);
  code.e = 4000;
  code.harq_out = 1;
  code.half_iters = 4;
  void'(submit(PASID_A, 0, code, LLR_CODEWORD));
  wait_all_done();

  // Abort in the middle of the decode, which starts after the last HARQ write response
  code = default_code(6144);
  code.half_iters = 16;
  code.harq_out = 1;
  target = submit_target(code, 0, 0);
  wait_started(target);
  void'(submit(PASID_B, 1, default_code(1056, 11), LLR_CODEWORD));
  wait_decode_middle(target, reached);
  if (!reached) fail("abort_points: decode: the job wrote output before the middle of its decode");
  $display("[%0d] abort_points: decode: abort row %0d in the middle of the decode", cycle, row);
  run_abort(0, row, taken, done);
  check_aborted("decode", target, taken, done, 1200, 4'b0100);
  quiet_ids.push_back(target);
  quiet_done.push_back(done);
  quiet_point.push_back("decode");
  release_target(0, row);
  code = default_code(2048);
  code.overlap = 1;
  code.half_iters = 6;
  code.out_llr = 1;
  void'(submit(PASID_A, 0, code, LLR_CODEWORD));
  wait_all_done();

  // Abort the work queue at the first HARQ write burst
  code = default_code(6144);
  code.half_iters = 16;
  code.harq_out = 1;
  target = submit_target(code, 0, 0);
  wait_started(target);
  void'(submit(PASID_B, 1, default_code(1056, 11), LLR_CODEWORD));
  while (track_write_beats[track_slot(target, AREA_HARQ)] == 0 && jobs[target].state != JOB_DONE)
    @(posedge clk);
  $display("[%0d] abort_points: HARQ write: abort work queue 0 at the first HARQ write burst",
           cycle);
  run_abort(1, 0, taken, done);
  check_aborted("harq_write", target, taken, done, 2000, 4'b0100, AREA_HARQ);
  quiet_ids.push_back(target);
  quiet_done.push_back(done);
  quiet_point.push_back("harq_write");
  release_target(1, 0);
  code = default_code(6144);
  code.harq_in = 1;
  code.harq_out = 1;
  code.half_iters = 4;
  void'(submit(PASID_A, 0, code, LLR_CODEWORD, 1, 0, 0, 0, 1));
  wait_all_done();

  // Abort at the first output burst, with slow memory handshakes holding the stream open
  code = default_code(6144);
  code.half_iters = 4;
  code.out_llr = 1;
  target = submit_target(code, 0, 0);
  lines = line_count(jobs[target].in_va, jobs[target].in_len);
  wait_started(target);
  void'(submit(PASID_B, 1, default_code(1056, 11), LLR_CODEWORD));
  while (track_read_beats[track_slot(target, AREA_INPUT)] < lines && jobs[target].state != JOB_DONE)
    @(posedge clk);
  memory.ready_percent = 10;
  while (track_write_beats[track_slot(target, AREA_OUTPUT)] == 0 &&
         jobs[target].state != JOB_DONE)
    @(posedge clk);
  $display("[%0d] abort_points: output: abort row %0d at the first output burst", cycle, row);
  run_abort(0, row, taken, done);
  check_aborted("output", target, taken, done, 0, 4'b0000, AREA_OUTPUT);
  memory.ready_percent = 80;
  quiet_ids.push_back(target);
  quiet_done.push_back(done);
  quiet_point.push_back("output");
  release_target(0, row);
  code = default_code(1056, 11);
  code.out_llr = 1;
  code.harq_out = 1;
  void'(submit(PASID_A, 0, code, LLR_CODEWORD));
  wait_all_done();

  // Abort a row, then a work queue, after the last data write response of a job whose record
  // waits for a slow translation
  code = default_code(1056, 11);
  code.half_iters = 4;
  code.out_llr = 1;
  abort_record_pending("record", 0, row, PASID_A, 0, code, target, done);
  quiet_ids.push_back(target);
  quiet_done.push_back(done);
  quiet_point.push_back("record");
  void'(submit(PASID_A, 0, default_code(40), LLR_CODEWORD));
  wait_all_done();

  code = default_code(2048, 5);
  code.half_iters = 4;
  code.harq_out = 1;
  abort_record_pending("record_wq", 1, 0, PASID_A, 0, code, target, done);
  quiet_ids.push_back(target);
  quiet_done.push_back(done);
  quiet_point.push_back("record_wq");
  void'(submit(PASID_A, 0, default_code(40), LLR_CODEWORD));
  wait_all_done();

  // The same for an encode job, aborted by its row
  setup_enc_wq(2);
  add_pasid(PASID_C, 8'h04, 16, 0, 0, 8'h04);
  abort_record_pending("record_encode", 0, pasid_set(PASID_C) * 4, PASID_C, 2,
                       enc_code(1056, 11, 1, 1), target, done);
  quiet_ids.push_back(target);
  quiet_done.push_back(done);
  quiet_point.push_back("record_encode");
  void'(submit_encode(PASID_C, 2, enc_code(40)));
  wait_all_done();

  foreach (quiet_ids[i]) check_quiet(quiet_point[i], quiet_ids[i], quiet_done[i]);
  finish_test();
endtask
