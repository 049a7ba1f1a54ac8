// Top-level tests

localparam int unsigned PASID_A = 20'h0_00A5;
localparam int unsigned PASID_B = 20'h1_2340;
localparam int unsigned PASID_C = 20'h0_0F0F;
localparam int unsigned PASID_D = 20'hA_BC01;
localparam int unsigned PASID_E = 20'h0_00E4;

task automatic test_smoke();
  code_t code;
  int unsigned id;
  bring_up();
  add_pasid(PASID_A, 8'h01);
  $display("[%0d] smoke: one K=6144 rate-1/3 decode with HARQ in and out", cycle);
  code = default_code(6144);
  code.harq_in = 1;
  code.harq_out = 1;
  code.irq = 1;
  code.vector = 11'd33;
  id = submit(PASID_A, 0, code, LLR_CODEWORD, 1, 0, 0, 0, 1);
  wait_job(id);
  // Expect the job on pipeline 0, the lower of two free pipelines
  apb.expect_read(REG_STAT_DEC_JOBS, 32'd1);
  finish_test();
endtask

// Run filler sizes back to back
task automatic test_k40_k6144_filler();
  code_t code;
  int sizes[6] = '{40, 6144, 1056, 40, 6144, 1056};
  int fillers[6] = '{13, 45, 27, 13, 45, 27};
  bring_up();
  add_pasid(PASID_A, 8'h03);
  foreach (sizes[i]) begin
    code = default_code(sizes[i], fillers[i]);
    code.out_llr = i >= 3;
    code.harq_out = 1;
    $display("[%0d] filler: K %0d F %0d %s output", cycle, code.k, code.f,
             code.out_llr ? "LLR" : "hard");
    void'(submit(PASID_A, i % 2, code, LLR_CODEWORD));
  end
  finish_test();
endtask

// Puncture systematic bits
task automatic test_e_below_k();
  code_t code;
  int sizes[3] = '{40, 1024, 6144};
  int lengths[3] = '{30, 600, 4000};
  bring_up();
  add_pasid(PASID_A, 8'h01);
  foreach (sizes[i]) begin
    code = default_code(sizes[i]);
    code.e = lengths[i];
    code.harq_out = 1;
    $display("[%0d] e_below_k: K %0d E %0d", cycle, code.k, code.e);
    void'(submit(PASID_A, 0, code, LLR_CODEWORD));
  end
  finish_test();
endtask

// Repeat past Ncb
task automatic test_e_beyond_ncb();
  code_t code;
  bring_up();
  add_pasid(PASID_A, 8'h01);

  code = default_code(40);
  code.e = 3 * non_null_below(40, 0, code.ncb) + 17;
  code.harq_out = 1;
  $display("[%0d] e_beyond_ncb: K 40 E %0d, full buffer", cycle, code.e);
  void'(submit(PASID_A, 0, code, LLR_STRONG));

  code = default_code(512, 9);
  code.ncb = 900;
  code.k0 = 850;
  code.e = 3000;
  code.harq_out = 1;
  $display("[%0d] e_beyond_ncb: K 512 F 9 Ncb 900 k0 850 E 3000", cycle);
  void'(submit(PASID_A, 0, code, LLR_RANDOM));

  code = default_code(6144);
  code.ncb = 12000;
  code.e = 30000;
  code.harq_out = 1;
  $display("[%0d] e_beyond_ncb: K 6144 Ncb 12000 E 30000", cycle);
  void'(submit(PASID_A, 0, code, LLR_STRONG));
  finish_test();
endtask

// Follow rate 1/3 with a high rate
task automatic test_high_rate_after_low_rate();
  code_t code;
  int unsigned first;
  bring_up();
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h01);
  code = default_code(6144);
  code.harq_out = 1;
  $display("[%0d] high_rate_after_low_rate: K 6144 rate 1/3 of pasid %h", cycle, PASID_A);
  first = submit(PASID_A, 0, code, LLR_RANDOM);
  wait_started(first);
  code = default_code(1024);
  code.e = 1138;
  code.harq_out = 1;
  $display("[%0d] high_rate_after_low_rate: K 1024 E 1138 of pasid %h right behind it", cycle,
           PASID_B);
  void'(submit(PASID_B, 0, code, LLR_CODEWORD));
  code = default_code(6144);
  code.e = 6500;
  code.k0 = k0_of(6144, code.ncb, 2);
  code.harq_out = 1;
  code.out_llr = 1;
  $display("[%0d] high_rate_after_low_rate: K 6144 E 6500 rv2 of pasid %h", cycle, PASID_B);
  void'(submit(PASID_B, 0, code, LLR_CODEWORD));
  finish_test();
endtask

// Repeat a job after two predecessors
task automatic test_same_job_predecessors();
  code_t code;
  code_t other;
  int unsigned first;
  int unsigned second;
  int unsigned predecessor;
  longint unsigned input_va;
  bring_up();
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h01);
  add_pasid(PASID_C, 8'h01);
  for (int overlap = 0; overlap < 2; overlap++) begin
    code = default_code(40);
    code.overlap = overlap;
    code.out_llr = 1;
    code.half_iters = 6;
    code.window = 16;
    input_va = alloc_buffer(PASID_B, code.e);
    fill_llr(PASID_B, input_va, code.e, LLR_CODEWORD);

    other = default_code(6144);
    other.overlap = overlap;
    $display("[%0d] same_job_predecessors: overlap %0d, K 40 after K 6144 of another pasid", cycle,
             overlap);
    predecessor = submit(PASID_A, 0, other, LLR_RANDOM);
    wait_started(predecessor);
    first = submit(PASID_B, 0, code, LLR_CODEWORD, 1, 0, 0, input_va);
    wait_job(first);

    other = default_code(2048);
    other.overlap = !overlap;
    other.window = 64;
    $display("[%0d] same_job_predecessors: overlap %0d, K 40 after K 2048 of a third pasid", cycle,
             overlap);
    predecessor = submit(PASID_C, 0, other, LLR_STRONG);
    wait_started(predecessor);
    second = submit(PASID_B, 0, code, LLR_CODEWORD, 1, 0, 0, input_va);
    wait_job(second);

    for (int i = 0; i < out_bytes_of(code); i++) begin
      if (va_read8(
              PASID_B, jobs[first].out_va + i
          ) != va_read8(
              PASID_B, jobs[second].out_va + i
          )) begin
        fail($sformatf(
             "same_job_predecessors: overlap %0d output byte %0d differs between predecessors",
             overlap,
             i
             ));
        break;
      end
    end
    if (jobs[first].record[0] != jobs[second].record[0] ||
          jobs[first].record[4] != jobs[second].record[4])
      fail($sformatf(
           "same_job_predecessors: overlap %0d record words differ: %h/%h and %h/%h",
           overlap,
           jobs[first].record[0],
           jobs[first].record[4],
           jobs[second].record[0],
           jobs[second].record[4]
           ));
  end
  finish_test();
endtask

// Mix PASIDs and work queues
task automatic test_multi_pasid();
  int unsigned pasids[5] = '{PASID_A, PASID_B, PASID_C, PASID_D, PASID_E};
  logic [7:0] masks[5] = '{8'h03, 8'h06, 8'h0C, 8'h09, 8'h0F};
  int unsigned count;
  code_t code;
  int unsigned wq;
  int unsigned ways[5] = '{0, 1, 2, 3, 1};
  bring_up();
  foreach (pasids[i]) add_pasid(pasids[i], masks[i], 3, ways[i]);
  for (int q = 0; q < 4; q++) setup_wq(q, q + 1, 6, 3000);
  portal.retry_delay_max = 200;
  if ($test$plusargs("FILL")) fill_quotas(pasids, masks);
  count = 30;
  void'($value$plusargs("JOBS=%d", count));
  $display("[%0d] multi_pasid: %0d jobs, quota 3, work-queue limit 6", cycle, count);
  for (int n = 0; n < count; n++) begin
    int p;
    p = $urandom_range(4, 0);
    do wq = $urandom_range(3, 0); while (!masks[p][wq]);
    code = default_code(k_size($urandom_range(70, 0)), $urandom_range(20, 0));
    code.half_iters = $urandom_range(8, 2);
    code.out_llr = $urandom_range(1, 0);
    code.irq = $urandom_range(1, 0);
    code.vector = $urandom_range(2047, 0);
    void'(submit(pasids[p], wq, code, LLR_CODEWORD));
  end
  finish_test();
endtask

// Refuse every validation code
task automatic test_desc_errors();
  code_t code;
  code_t good;
  int unsigned id;
  int result;
  logic [31:0] words[16];
  bring_up();
  add_pasid(PASID_A, 8'h02);
  add_pasid(PASID_B, 8'h02, 8, 0, 0, 8'hFF);
  good = default_code(40);

  for (int field = 1; field <= 13; field++) begin
    for (int variant = 0; variant < 2; variant++) begin
      code = default_code(40);
      case (field)
        1: code.opcode = variant ? 8'h03 : 8'h02;
        2: code.k = variant ? 41 : 6152;
        3: begin
          code.f = variant ? 40 : 48;
          code.k = variant ? 40 : 48;
        end
        4: code.e = 0;
        5: code.ncb = variant ? 0 : 3 * 32 * rows_of(40) + 1;
        6: begin
          code.ncb = 1;
          code.k0  = 0;
          code.e   = variant ? 100 : 1;
        end
        7: code.k0 = variant ? code.ncb : 32767;
        8: code.half_iters = variant ? 1 : 17;
        9: code.window = variant ? 33 : 14;
        10: begin
          code.reserved_word = variant ? 7 : 0;
          code.reserved_bits = variant ? 32'h0000_0020 : 32'h0000_4000;
        end
        11: begin
          code.stop = variant ? 3 : 2;
          code.tb = !variant;
          code.tb_first = !variant;
        end
        12: begin
          code.tb = variant;
          code.tb_first = !variant;
          code.tb_last = variant;
        end
        13: code.f1 = variant ? 40 : 3;
        default: ;
      endcase
      if (field == 13 && !variant) code.f2 = 41;
      if (field == 4 && variant) continue;

      // Check the intended field in the model
      build_words(code, 0, 0, 0, 0, 0, words);
      for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, words[i]);
      result = lgz_model_validate();
      if (field > 1 && result != (ST_DESC_ERROR << 8 | field)) begin
        fail($sformatf(
             "desc_errors: model validates field %0d variant %0d as %h", field, variant, result));
      end

      // The portal refuses opcodes outside the queue's engine, so they never reach
      // validation.
      if (field == 1) begin
        $display("[%0d] desc_errors: opcode %h on a decoder queue, non-deferrable", cycle,
                 code.opcode);
        id = submit(PASID_B, 1, code, LLR_RANDOM, 0);
        wait_job(id);
        if (jobs[id].state != JOB_DROPPED)
          fail($sformatf(
               "desc_errors: opcode %h was %s, expected dropped", code.opcode, jobs[id].state.name()
               ));
        continue;
      end
      $display("[%0d] desc_errors: field %0d variant %0d", cycle, field, variant);
      id = submit(PASID_A, 1, code, LLR_RANDOM);
      jobs[id].expect_status = ST_DESC_ERROR;
      void'(submit(PASID_A, 1, good, LLR_CODEWORD));
    end
  end
  finish_test();
endtask

// Deny pages and inject bus errors
task automatic test_fault();
  code_t code;
  int unsigned id;
  longint unsigned pa;
  bring_up();
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h01);

  code = default_code(6144);
  id   = submit(PASID_A, 0, code, LLR_CODEWORD);
  deny_4k(PASID_A, (jobs[id].in_va >> 12) + 2);
  lgz_model_deny_page(PASID_A, (jobs[id].in_va >> 12) + 2);
  jobs[id].expect_status = ST_FAULT;
  $display("[%0d] fault: K 6144 with input page %h denied", cycle, (jobs[id].in_va >> 12) + 2);
  void'(submit(PASID_B, 0, default_code(40), LLR_CODEWORD));

  code = default_code(1056, 11);
  code.harq_out = 1;
  id = submit(PASID_A, 0, code, LLR_CODEWORD);
  deny_4k(PASID_A, (jobs[id].harq_va + 3000) >> 12);
  lgz_model_deny_page(PASID_A, (jobs[id].harq_va + 3000) >> 12);
  jobs[id].expect_status = ST_FAULT;
  $display("[%0d] fault: K 1056 with a HARQ page denied", cycle);
  void'(submit(PASID_B, 0, default_code(40), LLR_CODEWORD));

  code = default_code(2048);
  id   = submit(PASID_A, 0, code, LLR_CODEWORD);
  for (
      longint unsigned va = jobs[id].out_va; va < jobs[id].out_va + jobs[id].out_alloc; va += 64
  ) begin
    void'(va_to_pa(PASID_A, va, pa));
    inject_error(pa, 2'b10);
  end
  jobs[id].bus_error_stream = STREAM_OUTPUT;
  jobs[id].expect_status = ST_BUS_ERROR;
  $display("[%0d] fault: K 2048 with SLVERR on the output", cycle);
  void'(submit(PASID_B, 0, default_code(40), LLR_CODEWORD));

  code = default_code(512);
  id   = submit(PASID_A, 0, code, LLR_CODEWORD);
  void'(va_to_pa(PASID_A, jobs[id].in_va, pa));
  inject_error(pa, 2'b11);
  jobs[id].bus_error_stream = STREAM_INPUT;
  jobs[id].expect_status = ST_BUS_ERROR;
  $display("[%0d] fault: K 512 with DECERR on the input", cycle);
  void'(submit(PASID_B, 0, default_code(40), LLR_CODEWORD));
  finish_test();
endtask

// Invalidate under a HARQ write
int unsigned watch_job;
longint unsigned watch_first;
longint unsigned watch_last;
int unsigned watch_hits;

always @(posedge clk) begin
  if (watch_job != 0 && m_awvalid && m_awready && m_awuser[19:0] == jobs[watch_job].pasid[19:0]
        && m_awaddr >= watch_first && m_awaddr <= watch_last) begin
    watch_hits++;
  end
end

task automatic test_invalidate();
  code_t code;
  int unsigned id;
  int unsigned pasids[4] = '{PASID_A, PASID_B, PASID_C, PASID_D};
  int unsigned rounds;
  longint unsigned pa;
  bring_up();
  foreach (pasids[i]) add_pasid(pasids[i], 8'h0F);
  memory.write_latency_min = 300;
  memory.write_latency_max = 600;
  rounds = 0;
  for (int round = 0; round < 3; round++) begin

    // Fill the cache with other PASIDs' pages
    for (int i = 1; i < 4; i++) begin
      code = default_code(6144);
      code.harq_in = 1;
      code.harq_out = 1;
      void'(submit(pasids[i], i, code, LLR_CODEWORD));
    end

    code = default_code(6144);
    code.harq_out = 1;
    id = submit(PASID_A, 0, code, LLR_CODEWORD);
    void'(va_to_pa(PASID_A, jobs[id].harq_va, pa));
    watch_first = pa & ~64'hFFF;
    void'(va_to_pa(PASID_A, jobs[id].harq_va + jobs[id].harq_len - 1, pa));
    watch_last = pa | 64'hFFF;
    watch_hits = 0;
    watch_job  = id;

    // Wait for the first HARQ write burst of the watched job
    while (watch_hits == 0 && jobs[id].state != JOB_DONE) @(posedge clk);
    if (watch_hits == 0) begin
      fail($sformatf("invalidate: job %0d finished without a HARQ write", id));
      continue;
    end
    $display("[%0d] invalidate: round %0d, HARQ write of job %0d issued", cycle, round, id);
    invalidate_open_image("invalidate", round, id, rounds);
    watch_job = 0;
    wait_all_done();
  end
  if (rounds == 0) fail("invalidate: no invalidation met an open HARQ write");
  finish_test();
endtask

// Reuse a TB context across PASIDs
task automatic test_tb_context();
  code_t code;
  bring_up();
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h01);

  $display("[%0d] tb_context: 2-CB TB of pasid %h on context 5", cycle, PASID_B);
  code = default_code(1056);
  code.tb = 1;
  code.tb_ctx = 5;
  code.tb_first = 1;
  code.tb_last = 0;
  void'(submit(PASID_B, 0, code, LLR_CODEWORD));
  code.tb_first = 0;
  code.tb_last = 1;
  code.stop = 2;
  void'(submit(PASID_B, 0, code, LLR_CODEWORD));
  wait_all_done();

  $display("[%0d] tb_context: 3-CB TB of pasid %h on context 5, back to back", cycle, PASID_A);
  code = default_code(6144);
  code.tb = 1;
  code.tb_ctx = 5;
  code.cb_crc24b = 1;
  code.stop = 1;
  code.tb_first = 1;
  code.tb_last = 0;
  void'(submit(PASID_A, 0, code, LLR_CODEWORD));
  code.tb_first = 0;
  void'(submit(PASID_A, 0, code, LLR_CODEWORD));
  code.tb_last = 1;
  code.stop = 2;
  void'(submit(PASID_A, 0, code, LLR_CODEWORD));

  $display("[%0d] tb_context: two single-CB TBs on context 6", cycle);
  code = default_code(40);
  code.tb = 1;
  code.tb_ctx = 6;
  code.tb_first = 1;
  code.tb_last = 1;
  code.stop = 2;
  void'(submit(PASID_A, 0, code, LLR_CODEWORD));
  void'(submit(PASID_A, 0, code, LLR_CODEWORD));
  finish_test();
endtask

// Combine a retransmission
task automatic test_harq_retx();
  code_t code;
  int unsigned first;
  int sizes[2] = '{40, 6144};
  bring_up();
  add_pasid(PASID_A, 8'h01);
  foreach (sizes[i]) begin
    code = default_code(sizes[i]);
    code.e = sizes[i] == 40 ? 60 : 9000;
    code.harq_out = 1;
    code.out_llr = 1;
    $display("[%0d] harq_retx: K %0d, rv0 then rv2 on one HARQ buffer", cycle, sizes[i]);
    first = submit(PASID_A, 0, code, LLR_CODEWORD);
    code.harq_in = 1;
    code.k0 = k0_of(sizes[i], code.ncb, 2);
    void'(submit(PASID_A, 0, code, LLR_CODEWORD, 1, 0, jobs[first].harq_va));
  end
  finish_test();
endtask

// Fault late, then run short jobs
task automatic test_fault_then_short();
  code_t code;
  int unsigned id;
  longint unsigned page;
  bring_up();
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h01);
  code = default_code(6144);
  id   = submit(PASID_A, 0, code, LLR_STRONG);
  page = (jobs[id].in_va + jobs[id].in_len - 100) >> 12;
  deny_4k(PASID_A, page);
  lgz_model_deny_page(PASID_A, page);
  jobs[id].expect_status = ST_FAULT;
  $display("[%0d] fault_then_short: K 6144, last input page %h denied", cycle, page);
  wait_started(id);
  code = default_code(40);
  code.e = 20;
  code.harq_out = 1;
  code.out_llr = 1;
  void'(submit(PASID_B, 0, code, LLR_CODEWORD));
  code = default_code(6144);
  code.e = 2000;
  code.harq_out = 1;
  void'(submit(PASID_B, 0, code, LLR_CODEWORD));
  finish_test();
endtask

// Submit a decode job as soon as the record of a job that failed on its input is checked, while
// the failed job's rate dematcher may still clear its buffer
task automatic test_error_next_job();
  code_t code;
  int unsigned id;
  longint unsigned pa;
  bring_up();
  add_pasid(PASID_A, 8'h01);
  code = default_code(512);
  id   = submit(PASID_A, 0, code, LLR_CODEWORD);
  void'(va_to_pa(PASID_A, jobs[id].in_va, pa));
  inject_error(pa, 2'b11);
  jobs[id].bus_error_stream = STREAM_INPUT;
  jobs[id].expect_status = ST_BUS_ERROR;
  $display("[%0d] error_next_job: K 512 with DECERR on the input", cycle);
  order_wait_checked("error_next_job", id, 40000);
  $display("[%0d] error_next_job: record checked, next job submitted", cycle);
  void'(submit(PASID_A, 0, default_code(1056), LLR_CODEWORD));
  finish_test();
endtask

// Rewrite a busy table row
task automatic test_pasid_row_rewrite();
  code_t code;
  int unsigned row;
  int unsigned other;
  int unsigned id;
  bit refused;
  logic [31:0] data;
  bring_up();
  add_pasid(PASID_A, 8'h01, 8);
  row   = pasid_set(PASID_A) * 4;
  other = PASID_A ^ 20'h0_0041;
  if (pasid_set(other) != pasid_set(PASID_A))
    fail("pasid_row_rewrite: test PASIDs in different sets");
  for (int i = 0; i < 4; i++) void'(submit(PASID_A, 0, default_code(6144), LLR_CODEWORD));
  while (count_accepted < 4) @(posedge clk);

  $display("[%0d] pasid_row_rewrite: rewrite row %0d to pasid %h with 4 jobs queued", cycle, row,
           other);
  table_write(row, other, 1, 1, 0, 8'h02, 8'h01, 8, refused);
  if (!refused) fail("pasid_row_rewrite: PASID change with jobs outstanding was not refused");
  table_write(row, PASID_A, 0, 1, 0, 8'h02, 8'h01, 8, refused);
  if (!refused) fail("pasid_row_rewrite: clearing valid with jobs outstanding was not refused");
  apb.write(REG_PTAB_ROW, row);
  apb.write(REG_PTAB_CMD, 32'd2);
  apb.expect_read(REG_PTAB_PASID, {1'b1, 11'd0, PASID_A[19:0]});
  apb.read(REG_PTAB_QUOTA, data);
  $display("[%0d] pasid_row_rewrite: row reads pasid %h, %0d outstanding", cycle, PASID_A,
           data[25:16]);
  if (data[25:16] == 0) fail("pasid_row_rewrite: outstanding count reads 0 with jobs queued");

  table_write(row, PASID_A, 1, 1, 0, 8'h02, 8'h01, 16, refused);
  if (refused) fail("pasid_row_rewrite: a quota change was refused");
  wait_all_done();

  $display("[%0d] pasid_row_rewrite: rewrite after the jobs retired", cycle);
  table_write(row, other, 1, 1, 0, 8'h02, 8'h01, 8, refused);
  if (refused) fail("pasid_row_rewrite: PASID change with no job outstanding was refused");
  id = submit(PASID_A, 0, default_code(40), LLR_CODEWORD, 0);
  wait_job(id);
  if (jobs[id].state != JOB_DROPPED) fail("pasid_row_rewrite: old PASID still accepted");
  void'(submit(other, 0, default_code(40), LLR_CODEWORD));
  finish_test();
endtask

// Reset under traffic
task automatic test_reset_mid_traffic();
  code_t code;
  logic [31:0] data;
  logic [7:0] tag;
  bit b_done;
  bit r_done;
  int unsigned waited;
  int unsigned write_id;
  int unsigned read_serial;
  int unsigned bready_percent;
  logic [1:0] rresp[$];
  logic [511:0] rdata[$];
  logic rlast[$];
  logic [7:0] rid[$];
  bring_up();
  add_pasid(PASID_A, 8'h03);
  add_pasid(PASID_B, 8'h03);
  for (int i = 0; i < 8; i++) begin
    code = default_code(i % 2 ? 1056 : 2048);
    code.harq_out = 1;
    void'(submit(i % 2 ? PASID_A : PASID_B, i % 2, code, LLR_CODEWORD));
  end
  while (count_records < 2) @(posedge clk);
  repeat ($urandom_range(400, 50)) @(posedge clk);

  $display("[%0d] reset_mid_traffic: reset with %0d jobs pending", cycle, pending_jobs());
  @(negedge clk);
  set_reset(0);
  abandon_jobs();
  repeat (6) @(posedge clk);

  // Present every access from the cycle reset rises
  bready_percent = portal.bready_percent;
  portal.bready_percent = 100;
  write_id = portal.arm_release_write(8'h77, 16'h0000, 8'd0, 3'd6, '1, {2'b10, PASID_A[19:0]}, '0);
  read_serial = portal.arm_release_read(16'h0040, 8'd0, 8'h12);
  @(negedge clk);
  set_reset(1);
  clear_counts();
  tag = xlate.invalidate(PASID_A, 1, 0, 0);
  @(posedge clk);
  if (!(s_awvalid && s_wvalid && s_arvalid))
    fail($sformatf(
         "reset_mid_traffic: first cycle after reset saw awvalid %0d wvalid %0d arvalid %0d",
         s_awvalid,
         s_wvalid,
         s_arvalid
         ));
  fork
    begin
      apb.read(REG_ID, data);
      if (data != 32'h4C47_5A01) fail($sformatf("reset_mid_traffic: first APB read gave %h", data));
      if (apb.last_waits != 1)
        fail($sformatf("reset_mid_traffic: first APB read took %0d wait states", apb.last_waits));
    end
    begin
      waited = 0;
      while (!(portal.results[write_id].status != portal.RESULT_PENDING
               && portal.read_done(read_serial)) && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      b_done = portal.results[write_id].status != portal.RESULT_PENDING;
      r_done = portal.read_done(read_serial);
      if (b_done && (portal.results[write_id].bresp != 2'b00 || portal.results[write_id].buser != 1'b0
                     || portal.results[write_id].bid != 8'h77))
        fail($sformatf(
             "reset_mid_traffic: first portal write got resp %0d user %0d id %h",
             portal.results[write_id].bresp,
             portal.results[write_id].buser,
             portal.results[write_id].bid
             ));
      if (r_done) begin
        portal.wait_read(read_serial, rresp, rdata, rlast, rid);
        if (rresp.size() != 1 || rresp[0] != 2'b10 || !rlast[0] || rid[0] != 8'h12)
          fail($sformatf(
               "reset_mid_traffic: first portal read got %0d beats, resp %0d last %0d id %h",
               rresp.size(),
               rresp[0],
               rlast[0],
               rid[0]
               ));
      end
      if (!(b_done && r_done))
        fail($sformatf(
             "reset_mid_traffic: portal access after reset incomplete: b %0d r %0d", b_done, r_done));
    end
    xlate.wait_invalidation(tag);
  join
  portal.bready_percent = bready_percent;
  $display("[%0d] reset_mid_traffic: first-cycle accesses answered", cycle);

  // Run jobs after reconfiguring
  for (int wq = 0; wq < 8; wq++) setup_wq(wq);
  add_pasid(PASID_A, 8'h03);
  add_pasid(PASID_B, 8'h03);
  for (int i = 0; i < 3; i++) begin
    code = default_code(i == 1 ? 40 : 1056);
    code.harq_out = 1;
    void'(submit(i % 2 ? PASID_A : PASID_B, i % 2, code, LLR_CODEWORD));
  end
  finish_test(2000, 0);
endtask

// Run random traffic
task automatic test_random();
  int unsigned pasids[4] = '{PASID_A, PASID_B, PASID_C, PASID_D};
  int unsigned count;
  int unsigned posted;
  code_t code;
  int unsigned p;
  int unsigned wq;
  int k;
  logic [7:0] tag;
  int llr_mode;
  bit deferrable;
  bit priv;
  bit big_pages;
  bring_up();
  foreach (pasids[i]) add_pasid(pasids[i], 8'h0F, $urandom_range(6, 2));
  for (int q = 0; q < 4; q++) setup_wq(q, $urandom_range(4, 1), $urandom_range(12, 0), 4000);
  memory.latency_max = $urandom_range(120, 10);
  memory.write_latency_max = $urandom_range(200, 10);
  memory.ready_percent = $urandom_range(100, 40);
  memory.data_percent = $urandom_range(100, 50);
  xlate.latency_max = $urandom_range(80, 2);
  xlate.ready_percent = $urandom_range(100, 40);
  irq.ready_percent = $urandom_range(100, 20);
  record_unaligned_percent = 50;
  count = 24;
  void'($value$plusargs("JOBS=%d", count));
  $display("[%0d] random: %0d jobs, memory latency up to %0d, ready %0d%%", cycle, count,
           memory.latency_max, memory.ready_percent);
  for (posted = 0; posted < count; posted++) begin
    p = $urandom_range(3, 0);
    wq = $urandom_range(3, 0);
    k = $urandom_range(9, 0) == 0 ? 6144 : k_size($urandom_range(130, 0));
    code =
        default_code(k, $urandom_range(9, 0) < 3 ? $urandom_range(63 < k - 1 ? 63 : k - 1, 1) : 0);
    code.ncb = $urandom_range(1, 0) ? code.ncb : $urandom_range(code.ncb, code.ncb / 2);
    code.e = $urandom_range(3 * non_null_below(k, code.f, code.ncb) / 2, k / 3);
    code.k0 = k0_of(k, code.ncb, $urandom_range(3, 0)) % code.ncb;
    code.half_iters = $urandom_range(16, 2);
    code.window = 2 * $urandom_range(32, 8);
    code.overlap = $urandom_range(1, 0);
    code.out_llr = $urandom_range(1, 0);
    code.harq_in = $urandom_range(1, 0);
    code.harq_out = $urandom_range(1, 0);
    code.stop = $urandom_range(1, 0);
    code.irq = $urandom_range(1, 0);
    code.vector = $urandom_range(2047, 0);
    llr_mode = $urandom_range(2, 0);
    deferrable = $urandom_range(9, 0) != 0;
    priv = $urandom_range(3, 0) == 0;
    big_pages = $urandom_range(5, 0) == 0;
    void'(submit(pasids[p], wq, code, llr_mode, deferrable, priv, 0, 0, code.harq_in, big_pages));

    // Pace the traffic and invalidate now and then
    repeat ($urandom_range(1500, 0)) @(posedge clk);
    if ($urandom_range(3, 0) == 0) begin
      p   = $urandom_range(3, 0);
      tag = xlate.invalidate(pasids[p], $urandom_range(1, 0), 0, 64'hF_FFFF_FFFF_FFFF);
    end
  end
  finish_test();
endtask

// Check engine cycles per lane class
task automatic test_cycle_function();
  code_t code;
  int unsigned id;
  int sizes[3] = '{40, 48, 6144};
  int sub;
  int latency;
  int border;
  int expected;
  bring_up();
  add_pasid(PASID_A, 8'h01);
  foreach (sizes[i]) begin
    for (int overlap = 0; overlap < 2; overlap++) begin
      code = default_code(sizes[i]);
      code.overlap = overlap;
      code.half_iters = 6 + i;
      code.window = 16 << i;
      id = submit(PASID_A, 0, code, LLR_RANDOM);
      wait_job(id);
      sub = sizes[i] / lanes_of(sizes[i]);
      latency = code.window / 2 + 8 + 12;
      border = (2 * (code.window / 4) < sub) ? 2 * (code.window / 4) : sub;
      expected = overlap ? code.half_iters * (sub / 2 + border / 2) + latency :
            border / 2 + code.half_iters * (sub / 2 + latency);
      $display("[%0d] cycle_function: K %0d P %0d W %0d overlap %0d: %0d cycles, formula %0d",
               cycle, sizes[i], lanes_of(sizes[i]), code.window, overlap, jobs[id].record[4],
               expected);
      if (jobs[id].record[4] != expected) begin
        fail($sformatf(
             "cycle_function: K %0d overlap %0d reports %0d cycles, expected %0d",
             sizes[i],
             overlap,
             jobs[id].record[4],
             expected
             ));
      end
    end
  end
  finish_test();
endtask

// Measure back-to-back throughput, 20 jobs for each decoder pipeline, against 900 Mb/s for each
task automatic test_throughput();
  code_t code;
  int unsigned ids[];
  longint first;
  longint last;
  real rate;
  real target;
  int overlap;
  overlap = 0;
  void'($value$plusargs("OVERLAP=%d", overlap));
  ids = new[20 * DEC_NUM];
  target = 900.0 * DEC_NUM;

  // Take a floor of the command line for runs whose latencies rule out the target
  void'($value$plusargs("RATE_FLOOR=%f", target));
  bring_up();
  add_pasid(PASID_A, 8'h01, 64);
  memory.ready_percent = 100;
  memory.data_percent = 100;
  memory.latency_min = 20;
  memory.latency_max = 40;
  memory.write_latency_min = 20;
  memory.write_latency_max = 40;
  xlate.ready_percent = 100;
  xlate.answer_percent = 100;
  portal.issue_percent = 100;
  portal.bready_percent = 100;

  // Answer translations in a fixed time where the memory latencies are fixed by address
  if ($test$plusargs("MEM_LATENCY_FIELD=")) begin
    xlate.latency_min = 5;
    xlate.latency_max = 5;
  end
  foreach (ids[i]) begin
    code = default_code(6144);
    code.harq_in = 1;
    code.harq_out = 1;
    code.half_iters = 11;
    code.window = 32;
    code.overlap = overlap;
    ids[i] = submit(PASID_A, 0, code, LLR_CODEWORD, 1, 0, 0, 0, 1);
  end
  foreach (ids[i]) wait_job(ids[i]);
  first = jobs[ids[0]].accept_cycle;
  last  = 0;
  foreach (ids[i]) begin
    if (jobs[ids[i]].accept_cycle < first) first = jobs[ids[i]].accept_cycle;
    if (jobs[ids[i]].record_cycle > last) last = jobs[ids[i]].record_cycle;
  end
  rate = real'(ids.size()) * 6144.0 * CLOCK_MHZ / real'(last - first);
  $display("throughput: overlap %0d, %0d pipelines, %0d jobs in %0d cycles, %0.1f Mb/s at %0d MHz",
           overlap, DEC_NUM, ids.size(), last - first, rate, CLOCK_MHZ);
  if (!overlap && rate < target)
    fail($sformatf("throughput: %0.1f Mb/s is below the %0.1f Mb/s target", rate, target));
  finish_test();
endtask

// Check portal, registers and interrupts
task automatic test_portal_apb_irq();
  logic [1:0] bresp;
  logic buser;
  logic [1:0] rresp[$];
  logic [511:0] rdata[$];
  logic rlast[$];
  logic [7:0] rid[$];
  logic [31:0] data;
  code_t code;
  int unsigned id;
  bring_up();
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h01);

  $display("[%0d] portal_apb_irq: portal reads", cycle);
  portal.read_raw(16'h0000, 8'd0, 8'h21, rresp, rdata, rlast, rid);
  if (rresp.size() != 1 || rresp[0] != 2'b10 || rdata[0] != '0 || !rlast[0] || rid[0] != 8'h21)
    fail("portal_apb_irq: single-beat read not answered with SLVERR and zero data");
  portal.read_raw(16'h1040, 8'd3, 8'h22, rresp, rdata, rlast, rid);
  if (rresp.size() != 4)
    fail($sformatf("portal_apb_irq: 4-beat read gave %0d beats", rresp.size()));
  foreach (rresp[i]) begin
    if (rresp[i] != 2'b10 || rdata[i] != '0 || rlast[i] != (i == 3) || rid[i] != 8'h22)
      fail($sformatf(
           "portal_apb_irq: read beat %0d resp %0d last %0d id %h", i, rresp[i], rlast[i], rid[i]));
  end

  $display("[%0d] portal_apb_irq: malformed writes", cycle);
  portal.write_raw(16'h0000, 8'd1, 3'd6, '1, {2'b10, PASID_A[19:0]}, '0, bresp, buser);
  if (bresp != 2'b10 || buser) fail("portal_apb_irq: burst write not refused with SLVERR");
  portal.write_raw(16'h0000, 8'd0, 3'd5, '1, {2'b10, PASID_A[19:0]}, '0, bresp, buser);
  if (bresp != 2'b10 || buser) fail("portal_apb_irq: 32-byte write not refused with SLVERR");
  portal.write_raw(16'h0020, 8'd0, 3'd6, '1, {2'b10, PASID_A[19:0]}, '0, bresp, buser);
  if (bresp != 2'b10 || buser) fail("portal_apb_irq: misaligned write not refused with SLVERR");
  portal.write_raw(16'h8000, 8'd0, 3'd6, '1, {2'b10, PASID_A[19:0]}, '0, bresp, buser);
  if (bresp != 2'b10 || buser) fail("portal_apb_irq: write above the portals not refused");
  portal.write_raw(16'h0000, 8'd0, 3'd6, {1'b0, {63{1'b1}}}, {2'b10, PASID_A[19:0]}, '0, bresp,
                   buser);
  if (bresp != 2'b10 || buser) fail("portal_apb_irq: partial-strobe write not refused");
  if (portal.answered_malformed - malformed_base != 5)
    fail($sformatf("portal_apb_irq: %0d writes malformed by the portal rules, expected 5",
                   portal.answered_malformed - malformed_base));
  apb.expect_read(REG_ERRLOG_COUNT, 5, 32'h8000_001F);
  apb.expect_read(REG_ERRLOG_HEAD, {17'd0, 3'd0, 4'd1, 8'd1}, 32'h7FFF);
  apb.expect_read(REG_ERRLOG_PASID, PASID_A, 32'h000F_FFFF);
  repeat (5) apb.write(REG_ERRLOG_POP, 0);
  apb.expect_read(REG_ERRLOG_COUNT, 0, 32'h8000_001F);

  $display("[%0d] portal_apb_irq: register errors", cycle);
  apb.read(12'h040, data, 1);
  apb.write(12'h044, 32'h1, 1);
  apb.write(REG_ID, 32'h1, 1);
  apb.write(REG_SALT_PERIOD, 32'h40, 1, 4'h3);
  apb.expect_read(REG_CAPS, 32'h0001_0008 | DEC_NUM << 8 | (4 * DEC_NUM + 2) << 20);

  $display("[%0d] portal_apb_irq: interrupts after records", cycle);
  for (int i = 0; i < 4; i++) begin
    code = default_code(40 + 8 * i);
    code.irq = 1;
    code.vector = 100 + i;
    void'(submit(i % 2 ? PASID_A : PASID_B, 0, code, LLR_CODEWORD));
  end
  code = default_code(41);
  code.irq = 1;
  code.vector = 7;
  id = submit(PASID_A, 0, code, LLR_CODEWORD);
  jobs[id].expect_status = ST_DESC_ERROR;
  finish_test();
endtask

// Abort a row, then drain a queue
task automatic wait_command();
  logic [31:0] data;
  int unsigned polls;
  do begin
    apb.read(REG_CMD_STATUS, data);
    polls++;
  end while (!data[1] && polls < 20000);
  if (!data[1]) fail("abort_drain: command never reported done");
endtask

task automatic test_abort_drain();
  code_t code;
  int unsigned ids[6];
  int unsigned id;
  int unsigned row;
  bring_up();
  add_pasid(PASID_A, 8'h03, 16);
  add_pasid(PASID_B, 8'h03, 16);
  row = pasid_set(PASID_A) * 4;

  foreach (ids[i]) begin
    code = default_code(6144);
    code.harq_out = 1;
    ids[i] = submit(PASID_A, 0, code, LLR_CODEWORD);
  end
  void'(submit(PASID_B, 1, default_code(1056), LLR_CODEWORD));
  wait_job(ids[0]);

  // Jobs right behind the first may have started, so they may end OK or ABORTED.
  // The last two are still queued.
  $display("[%0d] abort_drain: abort row %0d of pasid %h", cycle, row, PASID_A);
  for (int i = 1; i < 6; i++) begin
    jobs[ids[i]].allow_aborted = 1;
    if (i >= 4) jobs[ids[i]].expect_status = ST_ABORTED;
  end
  apb.write(REG_CMD, {16'd0, row[7:0], 5'd0, 1'b0, 2'd1});
  apb.write(REG_CMD, {16'd0, row[7:0], 5'd0, 1'b0, 2'd2}, 1);
  wait_command();
  wait_all_done();
  for (int i = 4; i < 6; i++) begin
    if (jobs[ids[i]].status != ST_ABORTED)
      fail($sformatf(
           "abort_drain: queued job %0d ended with status %0d", ids[i], jobs[ids[i]].status));
  end

  $display("[%0d] abort_drain: writes of the aborted row are refused until release", cycle);
  id = submit(PASID_A, 0, default_code(40), LLR_CODEWORD, 0);
  wait_job(id);
  if (jobs[id].state != JOB_DROPPED) fail("abort_drain: write accepted for an aborted row");
  apb.write(REG_CMD, {16'd0, row[7:0], 5'd0, 1'b0, 2'd3});
  wait_command();
  void'(submit(PASID_A, 0, default_code(40), LLR_CODEWORD));
  wait_all_done();

  $display("[%0d] abort_drain: drain work queue 1 with jobs queued", cycle);
  for (int i = 0; i < 3; i++) void'(submit(PASID_B, 1, default_code(2048), LLR_CODEWORD));
  while (count_accepted < 11) @(posedge clk);
  apb.write(REG_CMD, {16'd0, 8'd1, 5'd0, 1'b1, 2'd2});
  id = submit(PASID_A, 1, default_code(40), LLR_CODEWORD, 0);
  wait_command();
  wait_all_done();
  if (jobs[id].state != JOB_DROPPED) fail("abort_drain: write accepted on a draining queue");
  apb.write(REG_CMD, {16'd0, 8'd1, 5'd0, 1'b1, 2'd3});
  wait_command();
  void'(submit(PASID_A, 1, default_code(40), LLR_CODEWORD));
  wait_all_done();

  $display("[%0d] abort_drain: abort work queue 1 with jobs queued", cycle);
  foreach (ids[i]) begin
    code   = default_code(2048);
    ids[i] = submit(PASID_B, 1, code, LLR_CODEWORD);
  end
  wait_job(ids[0]);
  for (int i = 1; i < 6; i++) begin
    jobs[ids[i]].allow_aborted = 1;
    if (i >= 4) jobs[ids[i]].expect_status = ST_ABORTED;
  end
  apb.write(REG_CMD, {16'd0, 8'd1, 5'd0, 1'b1, 2'd1});
  wait_command();
  wait_all_done();
  for (int i = 4; i < 6; i++) begin
    if (jobs[ids[i]].status != ST_ABORTED)
      fail($sformatf(
           "abort_drain: queued job %0d ended with status %0d", ids[i], jobs[ids[i]].status));
  end
  apb.write(REG_CMD, {16'd0, 8'd1, 5'd0, 1'b1, 2'd3});
  wait_command();
  void'(submit(PASID_B, 1, default_code(40), LLR_CODEWORD));
  finish_test();
endtask

// Deny a record page
task automatic test_record_fault();
  code_t code;
  int unsigned id;
  logic [31:0] data;
  int unsigned polls;
  bring_up();
  add_pasid(PASID_A, 8'h01);
  apb.write(REG_ERR_VECTOR, 32'h8000_01F4);
  code = default_code(40);
  id = submit(PASID_A, 0, code, LLR_CODEWORD);
  jobs[id].no_record = 1;
  deny_4k(PASID_A, jobs[id].rec_va >> 12);
  irq.expect_irq(11'd500, 20'd0, 0);
  $display("[%0d] record_fault: job %0d with its record page denied", cycle, id);
  do begin
    repeat (50) @(posedge clk);
    apb.read(REG_ERRLOG_COUNT, data);
    polls++;
  end while (data[4:0] == 0 && polls < 400);
  if (data[4:0] != 1) fail($sformatf("record_fault: error log holds %0d entries", data[4:0]));
  apb.expect_read(REG_ERRLOG_HEAD, 32'd3, 32'hFF);
  apb.expect_read(REG_ERRLOG_PASID, PASID_A, 32'h000F_FFFF);
  forget_job(id);
  void'(submit(PASID_A, 0, default_code(1056), LLR_CODEWORD));
  wait_all_done();
  if (jobs[id].state != JOB_ACCEPTED) fail("record_fault: the faulting record was written");
  finish_test(2000, 0);
endtask

// Pass the CRC in an interleaved half
task automatic test_crc_pass_interleaved();
  code_t code;
  logic [31:0] words[16];
  longint unsigned input_va;
  longint unsigned scratch_va;
  int unsigned id;
  int done;
  int attempts;
  bring_up();
  add_pasid(PASID_A, 8'h01);
  scratch_va = alloc_buffer(PASID_A, 8192);
  for (int overlap = 0; overlap < 2; overlap++) begin
    for (int round = 0; round < 2; round++) begin
      code = default_code(round ? 6144 : 1056);
      code.stop = 1;
      code.cb_crc24b = 1;
      code.overlap = overlap;
      code.half_iters = 16;

      // Draw noisy inputs until the model stops in an interleaved half-iteration
      attempts = 0;
      do begin
        noisy_mean = 6 + attempts % 4;
        input_va   = alloc_buffer(PASID_A, code.e);
        fill_llr(PASID_A, input_va, code.e, LLR_NOISY);
        build_words(code, 0, input_va, scratch_va, scratch_va, scratch_va + 4096, words);
        for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, words[i]);
        void'(lgz_model_run(PASID_A, 0));
        done = lgz_model_half_iters();
        attempts++;
      end while ((done % 2 != 0 || done >= code.half_iters) && attempts < 100);
      if (attempts >= 100) begin
        fail($sformatf(
             "crc_pass_interleaved: no input stopping in an interleaved half-iteration for K %0d",
             code.k
             ));
        continue;
      end
      $display(
          "[%0d] crc_pass_interleaved: K %0d overlap %0d, model stops after %0d half-iterations (draw %0d)",
          cycle, code.k, overlap, done, attempts);
      id = submit(PASID_A, 0, code, LLR_NOISY, 1, 0, 0, input_va);
      wait_job(id);
      if (jobs[id].record[0][28:24] != done)
        fail($sformatf(
             "crc_pass_interleaved: job %0d did %0d half-iterations", id, jobs[id].record[0][28:24]
             ));
    end
  end
  finish_test();
endtask

// Require privilege on one row
task automatic test_privileged();
  int unsigned id;
  bring_up();
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_C, 8'h01, 8, 0, 1);
  record_unaligned_percent = 100;
  $display("[%0d] privileged: unprivileged write to a privileged row is refused", cycle);
  id = submit(PASID_C, 0, default_code(40), LLR_CODEWORD, 0, 0);
  wait_job(id);
  if (jobs[id].state != JOB_DROPPED) fail("privileged: unprivileged write accepted");
  $display("[%0d] privileged: privileged writes on both rows, records unaligned", cycle);
  void'(submit(PASID_C, 0, default_code(1056), LLR_CODEWORD, 1, 1));
  void'(submit(PASID_A, 0, default_code(40), LLR_CODEWORD, 1, 1));
  void'(submit(PASID_A, 0, default_code(48), LLR_CODEWORD, 1, 0));
  finish_test();
endtask

`include "tb_lgz_fec_enc_tests.svh"
`include "tb_lgz_fec_cover_tests.svh"
`include "tb_lgz_fec_plan_tests.svh"
`include "tb_lgz_fec_rdm_tests.svh"
`include "tb_lgz_fec_regs_tests.svh"
`include "tb_lgz_fec_order_tests.svh"
`include "tb_lgz_fec_share_tests.svh"
`include "tb_lgz_fec_weak_tests.svh"
`include "tb_lgz_fec_version_tests.svh"
`include "tb_lgz_fec_pipe_tests.svh"
`include "tb_lgz_fec_queued_tests.svh"
`include "tb_lgz_fec_mix_tests.svh"
`include "tb_lgz_fec_pr_tests.svh"
`include "tb_lgz_fec_prcase_tests.svh"
`include "tb_lgz_fec_review_tests.svh"
`include "tb_lgz_fec_pool_tests.svh"
`include "tb_lgz_fec_harq_order_tests.svh"
`include "tb_lgz_fec_hazard_tests.svh"
`include "tb_lgz_fec_flow_tests.svh"
`include "tb_lgz_fec_harq_store_tests.svh"
`include "tb_lgz_fec_pick_tests.svh"

// Select the test
initial begin
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
  $display("test %s", test_name);
  case (test_name)
    "smoke": test_smoke();
    "sb_late_record": test_sb_late_record();
    "enc_cost_share": test_enc_cost_share();
    "k40_k6144_filler": test_k40_k6144_filler();
    "e_below_k": test_e_below_k();
    "e_beyond_ncb": test_e_beyond_ncb();
    "high_rate_after_low_rate": test_high_rate_after_low_rate();
    "same_job_predecessors": test_same_job_predecessors();
    "multi_pasid": test_multi_pasid();
    "desc_errors": test_desc_errors();
    "fault": test_fault();
    "invalidate": test_invalidate();
    "tb_context": test_tb_context();
    "harq_retx": test_harq_retx();
    "fault_then_short": test_fault_then_short();
    "error_next_job": test_error_next_job();
    "pasid_row_rewrite": test_pasid_row_rewrite();
    "reset_mid_traffic": test_reset_mid_traffic();
    "random": test_random();
    "cycle_function": test_cycle_function();
    "throughput": test_throughput();
    "portal_apb_irq": test_portal_apb_irq();
    "abort_drain": test_abort_drain();
    "record_fault": test_record_fault();
    "crc_pass_interleaved": test_crc_pass_interleaved();
    "privileged": test_privileged();
    "encode_basic": test_enc_basic();
    "encode_desc_errors": test_enc_desc_errors();
    "encode_mixed": test_enc_mixed();
    "encode_loopback": test_enc_loopback();
    "encode_fault": test_enc_fault();
    "encode_bad_qpp": test_enc_bad_qpp();
    "encode_abort": test_enc_abort();
    "encode_reset": test_enc_reset();
    "encode_back_to_back": test_enc_back_to_back();
    "encode_throughput": test_enc_throughput();
    "apb_first_cycle": test_apb_first_cycle();
    "harq_write_at_b": test_harq_write_at_b();
    "salt_rotation": test_salt_rotation();
    "salt_hash_order": test_salt_hash_order();
    "retry_no_state": test_retry_no_state();
    "retry_store_full": test_retry_store_full();
    "invalidate_held_write": test_invalidate_held_write();
    "enc_dec_one_pasid": test_enc_dec_one_pasid();
    "enc_k40_k6144_filler": test_enc_k40_k6144_filler();
    "dec_bad_qpp": test_dec_bad_qpp();
    "rdm_harq_read_fault": test_rdm_harq_read_fault();
    "reg_reset_values": test_reg_reset_values();
    "record_page_cross": test_record_page_cross();
    "harq_read_after_b": test_harq_read_after_b();
    "abort_points": test_abort_points();
    "fair_share": test_fair_share();
    "wrr_share": test_wrr_share();
    "deficit_carry": test_deficit_carry();
    "multi_pasid_full": test_multi_pasid_full();
    "salt_hash_steps": test_salt_hash_steps();
    "id_version_reset": test_id_version_reset();
    "pipes_busy": test_pipes_busy();
    "short_past_long": test_short_past_long();
    "tb_split": test_tb_split();
    "tb_abort_wait": test_tb_abort_wait();
    "harq_pair": test_harq_pair();
    "pipes_reset": test_pipes_reset();
    "table_full": test_table_full();
    "throughput_dual": test_throughput_dual();
    "fair_dual": test_fair_dual();
    "tb_abort_queued": test_tb_abort_queued();
    "random_mix": test_random_mix();
    "pr_decode_absent": test_pr_decode_absent();
    "pr_encode_absent": test_pr_encode_absent();
    "pr_cow_harq": test_pr_cow_harq();
    "pr_older_answer": test_pr_older_answer();
    "pr_invalid_failure": test_pr_invalid_failure();
    "pr_no_block": test_pr_no_block();
    "pr_not_enabled": test_pr_not_enabled();
    "pr_alloc_one": test_pr_alloc_one();
    "pr_other_rate": test_pr_other_rate();
    "pr_pool_flow": test_pr_pool_flow();
    "pr_abort": test_pr_abort();
    "pr_invalidate": test_pr_invalidate();
    "pr_reset": test_pr_reset();
    "pr_stray": test_pr_stray();
    "pr_random": test_pr_random();
    "pr_case_give_back": test_pr_case_give_back();
    "pr_case_forced_slot": test_pr_case_forced_slot();
    "pr_case_older_after": test_pr_case_older_after();
    "pr_case_two_forced": test_pr_case_two_forced();
    "pr_case_install_over": test_pr_case_install_over();
    "pr_case_inval_hidden": test_pr_case_inval_hidden();
    "pr_held_flow": test_pr_held_flow();
    "pr_tail_flow": test_pr_tail_flow();
    "pr_pool_lower": test_pr_pool_lower();
    "harq_write_after_read": test_harq_write_after_read();
    "harq_read_error": test_harq_read_error();
    "harq_read_page_wait": test_harq_read_page_wait();
    "harq_image_wrap": test_harq_image_wrap();
    "harq_largest": test_harq_largest();
    "harq_chain_mix": test_harq_chain_mix();
    "harq_read_bus_error": test_harq_read_bus_error();
    "harq_held_image": test_harq_held_image();
    "abort_output_command": test_abort_output_command();
    "rebind_to_encoder": test_rebind_held(1);
    "rebind_to_decoder": test_rebind_held(0);
    "flow_table_share": test_flow_table_share();
    "bucket_hold": test_bucket_hold();
    "flow_share_salt": test_flow_share_salt();
    "flow_share_splice": test_flow_share_splice();
    "flow_share_period": test_flow_share_period();
    "flow_share_collide": test_flow_share_collide();
    "tag_repeat": test_tag_repeat();
    "apb_read_wdata": test_apb_read_wdata();
    "pipe_pick_idle", "pipe_pick_stream", "pipe_pick_two_long", "pipe_pick_page_wait",
        "pipe_pick_no_hold":
    run_pick_test(test_name);
    default: $fatal(1, "unknown test %s", test_name);
  endcase
end
