// Encoder tests

localparam int unsigned ENC_STEADY_LIMIT = 900;

// Bind a work queue to the encoder
task automatic setup_enc_wq(int unsigned wq, int unsigned weight = 1, int unsigned limit = 0,
                            int unsigned quantum = 200000);
  apb.write(REG_WQ_CFG + 16 * wq, {16'd0, weight[7:0], 8'd3});
  apb.write(REG_WQ_LIMIT + 16 * wq, limit[9:0]);
  apb.write(REG_WQ_QUANTUM + 16 * wq, quantum[23:0]);
endtask

function automatic int payload_bits_of(code_t code);
  return code.k - code.f - (code.crc_attach ? 24 : 0);
endfunction

function automatic int kpi_of(int k);
  return 32 * rows_of(k);
endfunction

// Build a valid encode job, rate 1/3 over the whole buffer unless changed
function automatic code_t enc_code(int k, int f = 0, bit crc_attach = 0, bit crc24b = 0);
  code_t code;
  code = default_code(k, f);
  code.opcode = OP_ENCODE;
  code.crc_attach = crc_attach;
  code.cb_crc24b = crc24b;
  code.k0 = 0;
  code.ncb = 3 * kpi_of(k);
  code.e = 3 * k + 12;
  code.half_iters = 0;
  code.window = 0;
  return code;
endfunction

// Find another QPP for K: f1 odd and prime to K, f2 a multiple of every prime of K
function automatic void other_qpp(int k, output int f1, output int f2);
  int radical;
  int rest;
  int a;
  int b;
  int remainder;
  radical = 1;
  rest = k;
  for (int p = 2; p * p <= rest; p++) begin
    if (rest % p == 0) begin
      radical *= p;
      while (rest % p == 0) rest /= p;
    end
  end
  if (rest > 1) radical *= rest;
  do begin
    f1 = 2 * $urandom_range(k / 2 - 1, 0) + 1;
    a = f1;
    b = k;
    while (b != 0) begin
      remainder = a % b;
      a = b;
      b = remainder;
    end
  end while (a != 1);
  f2 = (radical * $urandom_range(k / radical > 1 ? k / radical - 1 : 1, 1)) % k;
endfunction

// Draw an encode job of any shape
function automatic code_t random_enc_code(int unsigned max_e = 20000);
  code_t code;
  int k;
  int f;
  int usable;
  int shape;
  bit crc_attach;
  case ($urandom_range(9, 0))
    0: k = 40;
    1: k = 6144;
    default: k = k_size($urandom_range(187, 0));
  endcase
  crc_attach = $urandom_range(1, 0);
  f = $urandom_range(9, 0) < 4 ? 0 :
      $urandom_range((crc_attach ? k - 25 : k - 1) < 63 ? (crc_attach ? k - 25 : k - 1) : 63, 0);
  code = enc_code(k, f, crc_attach, $urandom_range(1, 0));
  if ($urandom_range(1, 0)) begin
    do code.ncb = $urandom_range(3 * kpi_of(k), 1); while (non_null_below(k, f, code.ncb) == 0);
  end
  usable = non_null_below(k, f, code.ncb);
  shape = $urandom_range(3, 0);
  case (shape)
    0: code.e = $urandom_range(k - 1, 1);
    1: code.e = $urandom_range(3 * usable, usable + 1);
    2: code.e = 3 * k + 12;
    default: code.e = $urandom_range(max_e, 1);
  endcase
  if (code.e > max_e) code.e = max_e;
  code.k0 = $urandom_range(code.ncb - 1, 0);
  if ($urandom_range(6, 0) == 0) other_qpp(k, code.f1, code.f2);
  code.half_iters = $urandom_range(31, 0);
  code.window = $urandom_range(127, 0);
  return code;
endfunction

// Map an encode job's buffers and post it. An offset places a buffer that
// many bytes into a fresh page run, so that a test can choose the page a fault
// falls on.
function automatic int unsigned submit_encode(int unsigned pasid, int unsigned wq, code_t code,
                                              bit deferrable = 1, bit priv = 0,
                                              int in_offset = -1, int out_offset = -1,
                                              bit big_pages = 0, bit send = 1);
  job_t job;
  int unsigned id;
  int payload_bits;
  int unsigned out_len;
  id = next_job_id++;
  job.pasid = pasid;
  job.wq = wq;
  job.priv = priv;
  job.deferrable = deferrable;
  job.code = code;
  job.state = JOB_POSTED;
  job.bus_error_stream = 0;
  job.expect_status = ST_OK;
  job.allow_aborted = 0;
  job.big_pages = big_pages;
  job.no_record = 0;
  job.input_reads = 0;
  job.post_cycle = cycle;

  // Fill the payload, with random bits past its end
  payload_bits = code.k <= 6144 ? payload_bits_of(code) : 6144;
  job.in_len = payload_bits > 0 ? (payload_bits + 7) / 8 : 1;
  if (in_offset >= 0) job.in_va = alloc_buffer(pasid, job.in_len + in_offset, 0, 1, 1, 0) + in_offset;
  else job.in_va = alloc_buffer(pasid, job.in_len, big_pages, 0, 1, 0);
  for (int unsigned i = 0; i < job.in_len; i++)
    host_write8(pasid, job.in_va + i, 8'($urandom_range(255, 0)));

  // An encode job reads no HARQ image, so point its address at an unmapped page
  job.harq_va = 64'h0000_7E00_0000_0000 + (64'(id) << 13) + 64'($urandom_range(4095, 0));
  job.harq_len = 0;

  // Fill output and guard band
  out_len = code.e > 0 ? (code.e + 7) / 8 : 1;
  job.out_alloc = out_len + 64;
  if (out_offset >= 0) job.out_va = alloc_buffer(pasid, job.out_alloc + out_offset, 0, 1) + out_offset;
  else job.out_va = alloc_buffer(pasid, job.out_alloc, big_pages);
  for (int unsigned i = 0; i < job.out_alloc; i++) host_write8(pasid, job.out_va + i, 8'hA5);

  // Place the record inside one page
  job.rec_va = alloc_buffer(pasid, 4096, 0, 1);
  if ($urandom_range(99, 0) < record_unaligned_percent) job.rec_va += $urandom_range(4064, 0);
  else job.rec_va += 32 * $urandom_range(127, 0);
  for (int unsigned i = 0; i < 32; i++) va_write8(pasid, job.rec_va + i, 8'h5A);
  void'(va_to_pa(pasid, job.rec_va, job.rec_pa));
  rec_owner[(job.rec_pa+31)>>6] = id;

  own_pages(id, pasid, job.in_va, job.in_len);
  own_pages(id, pasid, job.out_va, job.out_alloc);
  own_pages(id, pasid, job.rec_va, 32);
  for (
      longint unsigned page = job.in_va >> 12; page <= (job.in_va + job.in_len - 1) >> 12; page++
  ) begin
    longint unsigned pa;
    if (va_to_pa(pasid, page << 12, pa)) input_owner[pa>>12] = id;
  end

  build_words(code, 32'hEC0D_0000 | id, job.in_va, job.harq_va, job.out_va, job.rec_va, job.words);
  jobs[id] = job;
  if (send)
    portal.post(id, pasid, priv, deferrable, wq, pack_words(job.words), 64 * $urandom_range(63, 0));
  return id;
endfunction

// Count cover points of an encode record
function automatic void cover_encode(job_t job, int status);
  case (status)
    ST_OK: begin
      cover_hit("enc_ok");
      if (!job.code.crc_attach) cover_hit("enc_crc_none");
      else cover_hit(job.code.cb_crc24b ? "enc_crc24b" : "enc_crc24a");
      if (job.code.f != 0) cover_hit("enc_filler");
      if (job.code.k == 40) cover_hit("enc_k40");
      if (job.code.k == 6144) cover_hit("enc_k6144");
      if (job.code.e < job.code.k) cover_hit("enc_e_below_k");
      if (job.code.e > non_null_below(job.code.k, job.code.f, job.code.ncb))
        cover_hit("enc_e_repeats");
      if (job.code.ncb < 3 * kpi_of(job.code.k)) cover_hit("enc_ncb_limited");
      if (job.code.e % 8 != 0) cover_hit("enc_output_partial_byte");
      if (payload_bits_of(job.code) % 8 != 0) cover_hit("enc_payload_partial_byte");
      if (job.code.f1 != QPP_TABLE[k_index(job.code.k)][0] ||
          job.code.f2 != QPP_TABLE[k_index(job.code.k)][1])
        cover_hit("enc_qpp_not_table");
      if (job.code.irq) cover_hit("enc_irq");
    end
    ST_DESC_ERROR: cover_hit($sformatf("enc_desc_error_%0d", job.record[0][15:8]));
    ST_FAULT: cover_hit($sformatf("enc_fault_stream_%0d", job.record[0][15:8]));
    ST_BUS_ERROR: cover_hit($sformatf("enc_bus_error_stream_%0d", job.record[0][15:8]));
    default: cover_hit($sformatf("enc_status_%0d", status));
  endcase
endfunction

function automatic void require_cover(string name);
  if (!cover_hits.exists(name)) fail($sformatf("cover: %s was not hit", name));
endfunction

// Check an encode job's record against the interface rules as well
function automatic void check_enc_record_rules(int unsigned id);
  int unsigned bytes;
  int unsigned cycles;
  if (jobs[id].status != ST_OK) return;
  bytes  = (jobs[id].code.e + 7) / 8;
  cycles = lgz_model_enc_cycles(jobs[id].code.k, jobs[id].code.f, jobs[id].code.e, jobs[id].code.ncb);
  if (jobs[id].record[0] != 32'h8000_0000 || jobs[id].record[1] != bytes ||
      jobs[id].record[4] != cycles)
    fail($sformatf(
         "encode: job %0d record words 0, 1, 4 are %h %0d %0d, the specification gives %h %0d %0d",
         id,
         jobs[id].record[0],
         jobs[id].record[1],
         jobs[id].record[4],
         32'h8000_0000,
         bytes,
         cycles
         ));
endfunction

task automatic enc_bring_up(logic [7:0] wq_mask = 8'h0C);
  bring_up();
  for (int wq = 0; wq < 8; wq++) if (wq_mask[wq]) setup_enc_wq(wq);
endtask

// Run the corner cases of the encoder on two queues
task automatic test_enc_basic();
  code_t code;
  int unsigned ids[$];
  enc_bring_up();
  add_pasid(PASID_A, 8'h0C, 64, 0, 0, 8'h04);
  add_pasid(PASID_B, 8'h0C, 64, 1, 0, 8'h04);

  $display("[%0d] encode_basic: K 40 and K 6144 with filler, every CRC attach mode", cycle);
  code = enc_code(40);
  ids.push_back(submit_encode(PASID_A, 2, code));
  code = enc_code(40, 13, 1, 0);
  code.e = 100;
  ids.push_back(submit_encode(PASID_A, 3, code));
  code = enc_code(40, 15, 1, 1);
  code.half_iters = 1;
  code.window = 15;
  ids.push_back(submit_encode(PASID_B, 2, code));
  code = enc_code(6144, 45);
  code.e = 18444;
  ids.push_back(submit_encode(PASID_A, 2, code));
  code = enc_code(6144, 63, 1, 1);
  code.e = 18444;
  ids.push_back(submit_encode(PASID_B, 3, code));
  code = enc_code(6144, 0, 1, 0);
  ids.push_back(submit_encode(PASID_A, 3, code));

  $display("[%0d] encode_basic: E below K, systematic bits punctured", cycle);
  code = enc_code(40, 0, 1, 1);
  code.e = 30;
  code.k0 = 2 * rows_of(40);
  ids.push_back(submit_encode(PASID_A, 2, code));
  code = enc_code(6144, 27, 1, 0);
  code.e = 4001;
  code.k0 = k0_of(6144, code.ncb, 1);
  ids.push_back(submit_encode(PASID_B, 2, code));
  code = enc_code(1056, 27);
  code.e = 1;
  code.k0 = 500;
  ids.push_back(submit_encode(PASID_B, 3, code));

  $display("[%0d] encode_basic: E beyond Ncb, bits repeat", cycle);
  code = enc_code(40, 5);
  code.e = 3 * non_null_below(40, 5, code.ncb) + 17;
  code.k0 = 191;
  ids.push_back(submit_encode(PASID_A, 2, code));
  code = enc_code(512, 9, 1, 1);
  code.ncb = 900;
  code.k0 = 850;
  code.e = 3000;
  ids.push_back(submit_encode(PASID_A, 3, code));
  code = enc_code(6144, 0, 1, 0);
  code.ncb = 12000;
  code.k0 = k0_of(6144, 12000, 2) % 12000;
  code.e = 30000;
  ids.push_back(submit_encode(PASID_B, 2, code));
  code = enc_code(40);
  code.ncb = 2;
  code.e = 77;
  code.k0 = 1;
  ids.push_back(submit_encode(PASID_B, 3, code));
  code = enc_code(104, 3);
  code.e = 131071;
  code.k0 = 17;
  ids.push_back(submit_encode(PASID_A, 2, code));

  $display("[%0d] encode_basic: coefficients outside the table and an interrupt", cycle);
  code = enc_code(1024, 0, 1, 1);
  other_qpp(1024, code.f1, code.f2);
  code.irq = 1;
  code.vector = 77;
  ids.push_back(submit_encode(PASID_A, 3, code));
  code = enc_code(2112, 17);
  other_qpp(2112, code.f1, code.f2);
  code.e = 2500;
  ids.push_back(submit_encode(PASID_B, 2, code));

  foreach (ids[i]) wait_job(ids[i]);
  foreach (ids[i]) check_enc_record_rules(ids[i]);
  require_cover("enc_crc_none");
  require_cover("enc_crc24a");
  require_cover("enc_crc24b");
  require_cover("enc_k40");
  require_cover("enc_k6144");
  require_cover("enc_filler");
  require_cover("enc_e_below_k");
  require_cover("enc_e_repeats");
  require_cover("enc_ncb_limited");
  require_cover("enc_qpp_not_table");
  require_cover("enc_output_partial_byte");
  require_cover("enc_payload_partial_byte");
  finish_test();
endtask

// Refuse every encode-specific descriptor, then run a good job
task automatic enc_refuse(int unsigned pasid, int unsigned wq, code_t code, int field,
                          string what);
  logic [31:0] words[16];
  int result;
  int unsigned id;
  build_words(code, 0, 0, 0, 0, 0, words);
  for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, words[i]);
  result = lgz_model_validate();
  if (result != (field ? (ST_DESC_ERROR << 8 | field) : 0))
    fail($sformatf("encode_desc_errors: model validates %s as %h, the test intends field %0d", what,
                   result, field));
  $display("[%0d] encode_desc_errors: %s, field %0d", cycle, what, field);
  id = submit_encode(pasid, wq, code);
  jobs[id].expect_status = field ? ST_DESC_ERROR : ST_OK;
  void'(submit_encode(pasid, wq, enc_code(40, 3, 1, 1)));
endtask

task automatic test_enc_desc_errors();
  code_t code;
  code_t decode;
  int unsigned id;
  string names[10] = '{
      "overlap",
      "out_llr",
      "harq_in",
      "harq_out",
      "stop 1",
      "stop 3",
      "tb_first",
      "tb_last",
      "tb",
      "tb_ctx 9"
  };
  enc_bring_up();
  add_pasid(PASID_A, 8'h05, 64, 0, 0, 8'h06);
  add_pasid(PASID_B, 8'h05, 64, 1, 0, 8'h06);

  // Sizes, filler and the circular buffer
  code = enc_code(41);
  enc_refuse(PASID_A, 2, code, 2, "K 41");
  code = enc_code(40, 16, 1, 0);
  enc_refuse(PASID_A, 2, code, 3, "K 40 F 16 with CRC24A attach");
  code = enc_code(48, 24, 1, 1);
  enc_refuse(PASID_A, 2, code, 3, "K 48 F 24 with CRC24B attach");
  code = enc_code(40, 40);
  enc_refuse(PASID_A, 2, code, 3, "F = K");
  code = enc_code(40, 15, 1, 0);
  enc_refuse(PASID_A, 2, code, 0, "K 40 F 15 with CRC attach, one payload bit");
  code = enc_code(40);
  code.e = 0;
  enc_refuse(PASID_A, 2, code, 4, "E 0");
  code = enc_code(40);
  code.ncb = 3 * kpi_of(40) + 1;
  enc_refuse(PASID_A, 2, code, 5, "Ncb 3 K_Pi + 1");
  code = enc_code(40);
  code.ncb = 1;
  enc_refuse(PASID_A, 2, code, 6, "Ncb 1, every position NULL");
  code = enc_code(40);
  code.ncb = 100;
  code.k0 = 100;
  enc_refuse(PASID_A, 2, code, 7, "k0 = Ncb");

  // H and W are not read by an encode job
  code = enc_code(40);
  code.half_iters = 1;
  code.window = 15;
  enc_refuse(PASID_A, 2, code, 0, "H 1 W 15");
  code = enc_code(40);
  code.half_iters = 17;
  code.window = 66;
  enc_refuse(PASID_A, 2, code, 0, "H 17 W 66");

  // Every decode-only bit, and reserved bits
  foreach (names[n]) begin
    code = enc_code(40);
    case (n)
      0: code.overlap = 1;
      1: code.out_llr = 1;
      2: code.harq_in = 1;
      3: code.harq_out = 1;
      4: code.stop = 1;
      5: code.stop = 3;
      6: code.tb_first = 1;
      7: code.tb_last = 1;
      8: code.tb = 1;
      default: code.tb_ctx = 9;
    endcase
    enc_refuse(PASID_B, 2, code, 10, names[n]);
  end
  code = enc_code(40);
  code.reserved_word = 0;
  code.reserved_bits = 32'h0080_0000;
  enc_refuse(PASID_B, 2, code, 10, "reserved bit 23 of word 0");
  code = enc_code(40);
  code.reserved_word = 5;
  code.reserved_bits = 32'h0000_0800;
  enc_refuse(PASID_B, 2, code, 10, "reserved bit 11 of word 5");

  // QPP coefficients
  code = enc_code(40);
  code.f1 = 40;
  enc_refuse(PASID_B, 2, code, 13, "f1 = K");
  code = enc_code(40);
  code.f2 = 41;
  enc_refuse(PASID_B, 2, code, 13, "f2 > K");
  wait_all_done();

  // An encode job never opens or closes a TB context
  $display("[%0d] encode_desc_errors: encode jobs with TB bits leave context 5 alone", cycle);
  code = enc_code(40);
  code.tb = 1;
  code.tb_first = 1;
  code.tb_ctx = 5;
  id = submit_encode(PASID_A, 2, code);
  jobs[id].expect_status = ST_DESC_ERROR;
  wait_job(id);
  decode = default_code(40);
  decode.tb = 1;
  decode.tb_last = 1;
  decode.tb_ctx = 5;
  id = submit(PASID_A, 0, decode, LLR_CODEWORD);
  jobs[id].expect_status = ST_DESC_ERROR;
  wait_job(id);
  if (jobs[id].record[0][15:8] != 12)
    fail($sformatf("encode_desc_errors: last CB on context 5 gave field %0d, expected 12",
                   jobs[id].record[0][15:8]));
  decode.tb_last = 0;
  decode.tb_first = 1;
  id = submit(PASID_A, 0, decode, LLR_CODEWORD);
  wait_job(id);
  code.tb_first = 0;
  code.tb_last = 1;
  id = submit_encode(PASID_A, 2, code);
  jobs[id].expect_status = ST_DESC_ERROR;
  wait_job(id);
  decode.tb_first = 0;
  decode.tb_last = 1;
  id = submit(PASID_A, 0, decode, LLR_CODEWORD);
  wait_job(id);

  // A decode job ignores crc_attach, even where an encode job would fail check 3
  $display("[%0d] encode_desc_errors: decode job with crc_attach and F = 20 at K 40", cycle);
  decode = default_code(40, 20);
  decode.crc_attach = 1;
  id = submit(PASID_A, 0, decode, LLR_CODEWORD);
  wait_job(id);

  // Opcodes of the other engine are retried at the portal, and dropped when not deferrable
  $display("[%0d] encode_desc_errors: decode opcode on an encoder queue, encode on a decoder queue",
           cycle);
  id = submit(PASID_B, 2, default_code(40), LLR_CODEWORD, 0);
  wait_job(id);
  if (jobs[id].state != JOB_DROPPED)
    fail($sformatf("encode_desc_errors: decode write to encoder queue 2 was %s, expected dropped",
                   jobs[id].state.name()));
  id = submit_encode(PASID_B, 0, enc_code(40), 0);
  wait_job(id);
  if (jobs[id].state != JOB_DROPPED)
    fail($sformatf("encode_desc_errors: encode write to decoder queue 0 was %s, expected dropped",
                   jobs[id].state.name()));
  for (int field = 2; field <= 13; field++) begin
    if (field == 8 || field == 9 || field == 11 || field == 12) continue;
    require_cover($sformatf("enc_desc_error_%0d", field));
  end
  finish_test();
endtask

// Draw a decode job for mixed traffic
function automatic code_t random_dec_code();
  code_t code;
  int k;
  k = $urandom_range(7, 0) == 0 ? 6144 : k_size($urandom_range(120, 0));
  code = default_code(k, $urandom_range(3, 0) == 0 ? $urandom_range(63 < k - 1 ? 63 : k - 1, 1) : 0);
  if ($urandom_range(1, 0)) code.ncb = $urandom_range(code.ncb, code.ncb / 2);
  code.e = $urandom_range(3 * non_null_below(k, code.f, code.ncb) / 2, k / 3);
  code.k0 = k0_of(k, code.ncb, $urandom_range(3, 0)) % code.ncb;
  code.half_iters = $urandom_range(8, 2);
  code.window = 2 * $urandom_range(32, 8);
  code.overlap = $urandom_range(1, 0);
  code.out_llr = $urandom_range(1, 0);
  code.harq_out = $urandom_range(1, 0);
  code.stop = $urandom_range(1, 0);
  return code;
endfunction

// Mix encode and decode jobs of several PASIDs under memory backpressure
task automatic test_enc_mixed();
  int unsigned pasids[4] = '{PASID_A, PASID_B, PASID_C, PASID_D};
  int unsigned count;
  int unsigned encodes;
  code_t code;
  int unsigned p;
  int unsigned wq;
  bit priv;
  enc_bring_up();
  foreach (pasids[i]) add_pasid(pasids[i], 8'h0F, $urandom_range(6, 2), i % 4, 0, 8'h06);
  for (int q = 0; q < 2; q++) setup_wq(q, $urandom_range(4, 1), $urandom_range(12, 0), 4000);
  for (int q = 2; q < 4; q++) setup_enc_wq(q, $urandom_range(4, 1), $urandom_range(12, 0), 2000);
  memory.latency_max = $urandom_range(150, 20);
  memory.write_latency_max = $urandom_range(200, 20);
  memory.ready_percent = $urandom_range(70, 30);
  memory.data_percent = $urandom_range(80, 40);
  xlate.latency_max = $urandom_range(60, 2);
  xlate.ready_percent = $urandom_range(100, 50);
  irq.ready_percent = $urandom_range(100, 30);
  portal.retry_delay_max = 120;
  record_unaligned_percent = 30;
  count = 40;
  void'($value$plusargs("JOBS=%d", count));
  $display("[%0d] encode_mixed: %0d jobs, memory latency up to %0d, ready %0d%%, data %0d%%", cycle,
           count, memory.latency_max, memory.ready_percent, memory.data_percent);
  for (int n = 0; n < count; n++) begin
    p = $urandom_range(3, 0);
    priv = $urandom_range(4, 0) == 0;
    if ($urandom_range(2, 0) != 0) begin
      code = random_enc_code(12000);
      code.irq = $urandom_range(3, 0) == 0;
      code.vector = $urandom_range(2047, 0);
      wq = 2 + $urandom_range(1, 0);
      void'(submit_encode(pasids[p], wq, code, 1, priv, -1, -1, $urandom_range(5, 0) == 0));
      encodes++;
    end else begin
      code = random_dec_code();
      code.irq = $urandom_range(3, 0) == 0;
      code.vector = $urandom_range(2047, 0);
      wq = $urandom_range(1, 0);
      void'(submit(pasids[p], wq, code, $urandom_range(2, 0), 1, priv));
    end

    // Pace the traffic and invalidate a whole PASID now and then
    repeat ($urandom_range(400, 0)) @(posedge clk);
    if ($urandom_range(4, 0) == 0)
      void'(xlate.invalidate(pasids[$urandom_range(3, 0)], 1, 0, 64'hF_FFFF_FFFF_FFFF));
  end
  $display("[%0d] encode_mixed: %0d encode and %0d decode jobs posted", cycle, encodes,
           count - encodes);
  wait_all_done();
  require_cover("enc_ok");
  finish_test();
endtask

// Decode an encode job's output and get the payload back
task automatic test_enc_loopback();
  code_t code;
  code_t decode;
  int unsigned encode_id;
  int unsigned decode_id;
  longint unsigned input_va;
  int unsigned payload;
  int unsigned wrong;
  int unsigned bit_value;
  int unsigned seen;
  int sizes[4] = '{40, 6144, 1056, 512};
  int fillers[4] = '{13, 0, 27, 0};
  enc_bring_up();
  add_pasid(PASID_A, 8'h05, 64, 0, 0, 8'h06);
  foreach (sizes[n]) begin
    code = enc_code(sizes[n], fillers[n], n != 3, n % 2 == 0);
    case (n)
      1: code.e = 18444;
      2: begin
        code.ncb = 2500;
        code.e = 1500;
        code.k0 = k0_of(1056, 2500, 2) % 2500;
      end
      3: begin
        code.ncb = 900;
        code.e = 3000;
        code.k0 = 850;
      end
      default: ;
    endcase
    $display("[%0d] encode_loopback: K %0d F %0d E %0d k0 %0d Ncb %0d, CRC attach %0d CRC24B %0d",
             cycle, code.k, code.f, code.e, code.k0, code.ncb, code.crc_attach, code.cb_crc24b);
    encode_id = submit_encode(PASID_A, 2, code);
    wait_job(encode_id);

    // Turn the encoder's output bits into noise-free LLRs, negative for a 1
    input_va = alloc_buffer(PASID_A, code.e);
    for (int unsigned i = 0; i < code.e; i++) begin
      bit_value = (va_read8(PASID_A, jobs[encode_id].out_va + i / 8) >> (i % 8)) & 1;
      host_write8(PASID_A, input_va + i, bit_value ? 8'(-100) : 8'd100);
    end
    decode = default_code(code.k, code.f);
    decode.e = code.e;
    decode.k0 = code.k0;
    decode.ncb = code.ncb;
    decode.f1 = code.f1;
    decode.f2 = code.f2;
    decode.half_iters = 8;
    decode.cb_crc24b = code.crc_attach && code.cb_crc24b;
    decode.stop = decode.cb_crc24b;
    decode_id = submit(PASID_A, 0, decode, LLR_CODEWORD, 1, 0, 0, input_va);
    wait_job(decode_id);

    // Compare the hard bits with the payload that the encoder read
    payload = payload_bits_of(code);
    wrong = 0;
    for (int unsigned i = 0; i < payload; i++) begin
      bit_value = (va_read8(PASID_A, jobs[encode_id].in_va + i / 8) >> (i % 8)) & 1;
      seen = (va_read8(PASID_A, jobs[decode_id].out_va + i / 8) >> (i % 8)) & 1;
      if (seen != bit_value) wrong++;
    end
    $display("[%0d] encode_loopback: K %0d decoded in %0d half-iterations, %0d of %0d payload bits wrong",
             cycle, code.k, jobs[decode_id].record[0][28:24], wrong, payload);
    if (wrong != 0)
      fail($sformatf("encode_loopback: K %0d decode of the encoder's output has %0d payload bit errors",
                     code.k, wrong));
    if (decode.cb_crc24b && !jobs[decode_id].record[0][16+FLAG_CB_CRC_PASS])
      fail($sformatf("encode_loopback: K %0d CRC24B of the attached CRC did not pass", code.k));
  end
  finish_test();
endtask

// Deny pages and inject bus errors on both encoder streams
task automatic test_enc_fault();
  code_t code;
  int unsigned id;
  int unsigned input_faults[$];
  longint unsigned pa;
  longint unsigned page;
  enc_bring_up();
  add_pasid(PASID_A, 8'h0C, 64, 0, 0, 8'h04);
  add_pasid(PASID_B, 8'h0C, 64, 1, 0, 8'h04);

  // Input stream of 768 bytes, second page denied
  code = enc_code(6144);
  id = submit_encode(PASID_A, 2, code, 1, 0, 4096 - 200);
  page = (jobs[id].in_va >> 12) + 1;
  deny_4k(PASID_A, page);
  lgz_model_deny_page(PASID_A, page);
  jobs[id].expect_status = ST_FAULT;
  input_faults.push_back(id);
  $display("[%0d] encode_fault: K 6144 with input page %h denied after 200 bytes", cycle, page);
  void'(submit_encode(PASID_B, 2, enc_code(40, 7, 1, 1)));

  // Input stream denied from its first byte
  code = enc_code(1056, 11, 1, 0);
  id = submit_encode(PASID_A, 3, code);
  page = jobs[id].in_va >> 12;
  deny_4k(PASID_A, page);
  lgz_model_deny_page(PASID_A, page);
  jobs[id].expect_status = ST_FAULT;
  $display("[%0d] encode_fault: K 1056 with its first input page denied", cycle);
  void'(submit_encode(PASID_B, 3, enc_code(40)));
  input_faults.push_back(id);

  // Output stream of 2306 bytes, second page denied
  code = enc_code(6144, 0, 1, 1);
  code.e = 18444;
  id = submit_encode(PASID_A, 2, code, 1, 0, -1, 4096 - 1000);
  page = (jobs[id].out_va >> 12) + 1;
  deny_4k(PASID_A, page);
  lgz_model_deny_page(PASID_A, page);
  jobs[id].expect_status = ST_FAULT;
  $display("[%0d] encode_fault: K 6144 E 18444 with output page %h denied after 1000 bytes", cycle,
           page);
  void'(submit_encode(PASID_B, 2, enc_code(6144, 30)));

  // Bus errors
  code = enc_code(512, 0, 1, 1);
  id = submit_encode(PASID_A, 2, code);
  void'(va_to_pa(PASID_A, jobs[id].in_va, pa));
  inject_error(pa, 2'b11);
  jobs[id].bus_error_stream = STREAM_INPUT;
  jobs[id].expect_status = ST_BUS_ERROR;
  input_faults.push_back(id);
  $display("[%0d] encode_fault: K 512 with DECERR on the input", cycle);
  void'(submit_encode(PASID_B, 2, enc_code(40)));

  code = enc_code(2048, 20);
  code.e = 9000;
  id = submit_encode(PASID_A, 3, code);
  for (
      longint unsigned va = jobs[id].out_va; va < jobs[id].out_va + jobs[id].out_alloc; va += 64
  ) begin
    void'(va_to_pa(PASID_A, va, pa));
    inject_error(pa, 2'b10);
  end
  jobs[id].bus_error_stream = STREAM_OUTPUT;
  jobs[id].expect_status = ST_BUS_ERROR;
  $display("[%0d] encode_fault: K 2048 with SLVERR on the output", cycle);
  void'(submit_encode(PASID_B, 3, enc_code(1056, 3)));
  wait_all_done();

  // A job that failed on its input must not have started its output stream
  foreach (input_faults[i]) begin
    for (int unsigned b = 0; b < jobs[input_faults[i]].out_alloc; b++) begin
      if (va_read8(PASID_A, jobs[input_faults[i]].out_va + b) != 8'hA5) begin
        fail($sformatf("encode_fault: job %0d failed on its input but wrote output byte %0d",
                       input_faults[i], b));
        break;
      end
    end
  end
  require_cover("enc_fault_stream_1");
  require_cover("enc_fault_stream_4");
  require_cover("enc_bus_error_stream_1");
  require_cover("enc_bus_error_stream_4");
  finish_test();
endtask

// Encode with coefficients that are no permutation, which must not hang
task automatic test_enc_bad_qpp();
  code_t code;
  int unsigned ids[$];
  int sizes[4] = '{40, 6144, 1056, 2048};
  int f1s[4] = '{2, 0, 3, 1};
  int f2s[4] = '{4, 0, 1, 2047};
  enc_bring_up();
  add_pasid(PASID_A, 8'h0C, 64, 0, 0, 8'h04);
  add_pasid(PASID_B, 8'h0C, 64, 1, 0, 8'h04);
  foreach (sizes[n]) begin
    code = enc_code(sizes[n], n, n % 2, 1);
    code.f1 = f1s[n];
    code.f2 = f2s[n];
    $display("[%0d] encode_bad_qpp: K %0d f1 %0d f2 %0d, then a good job", cycle, code.k, code.f1,
             code.f2);
    ids.push_back(submit_encode(PASID_A, 2 + n % 2, code));

    // The output is undefined, so the scoreboard compares only the guard band
    jobs[ids[$]].out_va += (code.e + 7) / 8;
    jobs[ids[$]].out_alloc = 64;
    void'(submit_encode(PASID_B, 2 + n % 2, enc_code(sizes[n], 5, 1, n % 2)));
  end
  foreach (ids[i]) wait_job(ids[i]);
  foreach (ids[i]) check_enc_record_rules(ids[i]);
  finish_test();
endtask

// Abort a PASID while its encode jobs run
task automatic test_enc_abort();
  code_t code;
  int unsigned ids[8];
  int unsigned decode_id;
  int unsigned id;
  int unsigned row;
  int unsigned aborted;
  enc_bring_up();
  add_pasid(PASID_A, 8'h0D, 16, 0, 0, 8'h06);
  add_pasid(PASID_B, 8'h0D, 16, 1, 0, 8'h06);
  row = pasid_set(PASID_A) * 4;

  // Slow writes keep the output stream in flight across several bursts
  memory.write_latency_min = 100;
  memory.write_latency_max = 300;
  memory.latency_min = 50;
  memory.latency_max = 150;
  decode_id = submit(PASID_B, 0, default_code(6144), LLR_CODEWORD);
  foreach (ids[i]) begin
    code = enc_code(6144, 0, i % 2, 1);
    code.e = 18444;
    ids[i] = submit_encode(PASID_A, 2, code);
  end
  void'(submit_encode(PASID_B, 3, enc_code(2048, 5, 1, 0)));
  wait_started(ids[1]);

  // Jobs that may have started end OK or ABORTED; the two last are still queued
  $display("[%0d] encode_abort: abort row %0d of pasid %h while job %0d reads its input", cycle, row,
           PASID_A, ids[1]);
  foreach (ids[i]) begin
    jobs[ids[i]].allow_aborted = 1;
    if (i >= 6) jobs[ids[i]].expect_status = ST_ABORTED;
  end
  apb.write(REG_CMD, {16'd0, row[7:0], 5'd0, 1'b0, 2'd1});
  wait_command();
  wait_all_done();
  foreach (ids[i]) begin
    $display("[%0d] encode_abort: job %0d read its input %0d times and ended with status %0d", cycle,
             ids[i], jobs[ids[i]].input_reads, jobs[ids[i]].status);
    if (jobs[ids[i]].status == ST_ABORTED) aborted++;
    if (jobs[ids[i]].status == ST_ABORTED && jobs[ids[i]].input_reads != 0)
      cover_hit("enc_aborted_after_start");
    if (i >= 6 && jobs[ids[i]].status != ST_ABORTED)
      fail($sformatf("encode_abort: queued job %0d ended with status %0d", ids[i],
                     jobs[ids[i]].status));
  end
  if (jobs[decode_id].status != ST_OK)
    fail($sformatf("encode_abort: decode job %0d of the other pasid ended with status %0d",
                   decode_id, jobs[decode_id].status));

  // The row refuses writes until release, then runs again
  $display("[%0d] encode_abort: %0d of 8 aborted; release the row and encode again", cycle,
           aborted);
  id = submit_encode(PASID_A, 2, enc_code(40), 0);
  wait_job(id);
  if (jobs[id].state != JOB_DROPPED) fail("encode_abort: write accepted for an aborted row");
  apb.write(REG_CMD, {16'd0, row[7:0], 5'd0, 1'b0, 2'd3});
  wait_command();
  id = submit_encode(PASID_A, 2, enc_code(6144, 9, 1, 1));
  void'(submit_encode(PASID_A, 3, enc_code(40)));
  void'(submit(PASID_A, 0, default_code(1056), LLR_CODEWORD));
  wait_all_done();

  // Abort the encoder queue itself
  $display("[%0d] encode_abort: abort work queue 2 with encode jobs in flight", cycle);
  foreach (ids[i]) begin
    code = enc_code(6144, 0, 1, 0);
    code.e = 18444;
    ids[i] = submit_encode(PASID_B, 2, code);
  end
  wait_started(ids[1]);
  foreach (ids[i]) begin
    jobs[ids[i]].allow_aborted = 1;
    if (i >= 6) jobs[ids[i]].expect_status = ST_ABORTED;
  end
  apb.write(REG_CMD, {16'd0, 8'd2, 5'd0, 1'b1, 2'd1});
  wait_command();
  wait_all_done();
  for (int i = 6; i < 8; i++) begin
    if (jobs[ids[i]].status != ST_ABORTED)
      fail($sformatf("encode_abort: queued job %0d of queue 2 ended with status %0d", ids[i],
                     jobs[ids[i]].status));
  end
  apb.write(REG_CMD, {16'd0, 8'd2, 5'd0, 1'b1, 2'd3});
  wait_command();
  void'(submit_encode(PASID_B, 2, enc_code(40, 1)));
  finish_test();
endtask

// Run short and long encode jobs back to back on one queue
task automatic test_enc_back_to_back();
  code_t code;
  int unsigned count;
  int sizes[5] = '{40, 48, 104, 1056, 6144};
  int backpressure;
  enc_bring_up(8'h04);
  add_pasid(PASID_A, 8'h04, 64, 0, 0, 8'h04);
  backpressure = 0;
  void'($value$plusargs("BACKPRESSURE=%d", backpressure));
  if (backpressure) begin
    memory.ready_percent = 40;
    memory.data_percent = 50;
    memory.write_latency_max = 150;
  end else begin
    memory.ready_percent = 100;
    memory.data_percent = 100;
    memory.latency_max = 30;
    memory.write_latency_max = 30;
    xlate.ready_percent = 100;
    portal.issue_percent = 100;
  end
  count = 48;
  void'($value$plusargs("JOBS=%d", count));
  $display("[%0d] encode_back_to_back: %0d jobs on one queue, backpressure %0d", cycle, count,
           backpressure);
  for (int n = 0; n < count; n++) begin
    code = enc_code(sizes[$urandom_range(4, 0)], $urandom_range(3, 0) == 0 ? 7 : 0,
                    $urandom_range(1, 0), $urandom_range(1, 0));
    case ($urandom_range(5, 0))
      0: code.e = 1;
      1: code.e = $urandom_range(64, 2);
      2: code.e = 64 * $urandom_range(40, 1);
      3: code.e = $urandom_range(131071, 60000);
      default: code.e = $urandom_range(3 * code.k + 12, code.k / 2);
    endcase
    code.k0 = $urandom_range(code.ncb - 1, 0);
    void'(submit_encode(PASID_A, 2, code));
  end
  finish_test();
endtask

// Reset with encode jobs in flight, then encode again
task automatic test_enc_reset();
  code_t code;
  enc_bring_up();
  add_pasid(PASID_A, 8'h0D, 64, 0, 0, 8'h06);
  add_pasid(PASID_B, 8'h0D, 64, 1, 0, 8'h06);
  for (int i = 0; i < 10; i++) begin
    code = random_enc_code(20000);
    void'(submit_encode(i % 2 ? PASID_A : PASID_B, 2 + i % 2, code));
  end
  void'(submit(PASID_A, 0, default_code(2048), LLR_CODEWORD));
  while (count_records < 3) @(posedge clk);
  repeat ($urandom_range(300, 20)) @(posedge clk);

  $display("[%0d] encode_reset: reset with %0d jobs pending", cycle, pending_jobs());
  @(negedge clk);
  set_reset(0);
  abandon_jobs();
  repeat (6) @(posedge clk);
  @(negedge clk);
  set_reset(1);
  clear_counts();
  repeat (3) @(posedge clk);

  // Configure again and run encode and decode jobs
  for (int wq = 0; wq < 8; wq++) setup_wq(wq);
  setup_enc_wq(2);
  setup_enc_wq(3);
  add_pasid(PASID_A, 8'h0D, 64, 0, 0, 8'h06);
  add_pasid(PASID_B, 8'h0D, 64, 1, 0, 8'h06);
  $display("[%0d] encode_reset: encode again after reset", cycle);
  for (int i = 0; i < 6; i++) begin
    code = random_enc_code(20000);
    void'(submit_encode(i % 2 ? PASID_A : PASID_B, 2 + i % 2, code));
  end
  void'(submit(PASID_B, 0, default_code(1056), LLR_CODEWORD));
  finish_test(2000, 0);
endtask

// Measure back-to-back encode jobs
task automatic test_enc_throughput();
  code_t code;
  int unsigned ids[20];
  longint first_accept;
  longint first_record;
  longint last_record;
  real steady;
  real end_to_end;
  enc_bring_up(8'h04);
  add_pasid(PASID_A, 8'h04, 32, 0, 0, 8'h04);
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
  foreach (ids[i]) begin
    code = enc_code(6144);
    code.e = 18444;
    code.ncb = 18528;
    ids[i] = submit_encode(PASID_A, 2, code);
  end
  foreach (ids[i]) wait_job(ids[i]);
  first_accept = jobs[ids[0]].accept_cycle;
  first_record = jobs[ids[0]].record_cycle;
  last_record  = 0;
  foreach (ids[i]) begin
    if (jobs[ids[i]].accept_cycle < first_accept) first_accept = jobs[ids[i]].accept_cycle;
    if (jobs[ids[i]].record_cycle < first_record) first_record = jobs[ids[i]].record_cycle;
    if (jobs[ids[i]].record_cycle > last_record) last_record = jobs[ids[i]].record_cycle;
  end
  steady = real'(last_record - first_record) / 19.0;
  end_to_end = real'(last_record - first_accept);
  $display("encode_throughput: steady state %0.1f cycles per job (records 1 to 20: %0d cycles / 19)",
           steady, last_record - first_record);
  $display("encode_throughput: end to end %0d cycles for 20 jobs, %0.1f per job, %0.1f Mb/s at %0d MHz",
           last_record - first_accept, end_to_end / 20.0, 20.0 * 6144.0 * CLOCK_MHZ / end_to_end,
           CLOCK_MHZ);
  if (steady > real'(ENC_STEADY_LIMIT))
    fail($sformatf("encode_throughput: %0.1f cycles per job is above the %0d allowed", steady,
                   ENC_STEADY_LIMIT));
  finish_test();
endtask
