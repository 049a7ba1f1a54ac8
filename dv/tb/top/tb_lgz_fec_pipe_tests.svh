// Two decoder pipeline tests

// Statistics of decoder pipeline p at base + stride p
localparam logic [11:0] PIPE_STAT_JOBS = 12'h240;
localparam logic [11:0] PIPE_STAT_BUSY = 12'h244;
localparam int PIPE_STAT_STRIDE = 8;
localparam int PIPE_COUNT = 2;

// Job table size, and the entries the job unit keeps for each engine
localparam int JOB_TABLE_SIZE = 16;
localparam int ENGINE_RESERVE = 2;

// Model memory for encoding stimulus, in a PASID no job uses
localparam int unsigned PASID_SCRATCH = 20'hF_FE01;
localparam longint unsigned SCRATCH_IN = 64'h0000_5000_0000_0000;
localparam longint unsigned SCRATCH_OUT = 64'h0000_5000_0010_0000;
localparam longint unsigned SCRATCH_REC = 64'h0000_5000_0020_0000;

// CRC polynomials without their x^24 term
localparam logic [23:0] POLY_CRC24A = 24'h864CFB;
localparam logic [23:0] POLY_CRC24B = 24'h800063;

typedef struct {
  logic [31:0] jobs[PIPE_COUNT];
  logic [31:0] busy[PIPE_COUNT];
  longint at;
} pipe_stats_t;

// First input read request of each job, which follows the order of rate dematcher starts
longint pipe_first_read[int unsigned];

always @(posedge clk) begin
  int unsigned id;
  if (rst_n && m_arvalid && m_arready && input_owner.exists(m_araddr >> 12)) begin
    id = input_owner[m_araddr>>12];
    if (!pipe_first_read.exists(id)) pipe_first_read[id] = cycle;
  end
end

// Read the statistics of both pipelines
task automatic read_pipe_stats(output pipe_stats_t stats);
  stats.at = cycle;
  for (int p = 0; p < PIPE_COUNT; p++) begin
    apb.read(12'(PIPE_STAT_JOBS + PIPE_STAT_STRIDE * p), stats.jobs[p]);
    apb.read(12'(PIPE_STAT_BUSY + PIPE_STAT_STRIDE * p), stats.busy[p]);
  end
endtask

function automatic int unsigned started_since(pipe_stats_t earlier, pipe_stats_t later, int p);
  return later.jobs[p] - earlier.jobs[p];
endfunction

function automatic int unsigned busy_since(pipe_stats_t earlier, pipe_stats_t later, int p);
  return later.busy[p] - earlier.busy[p];
endfunction

function automatic void show_pipe_stats(string test, pipe_stats_t earlier, pipe_stats_t later);
  for (int p = 0; p < PIPE_COUNT; p++) begin
    $display("[%0d] %s: pipeline %0d started %0d decodes, busy %0d of %0d cycles", cycle, test, p,
             started_since(earlier, later, p), busy_since(earlier, later, p), later.at - earlier.at);
  end
endfunction

// Tell which pipelines hold a job over a short window
task automatic sample_pipes(output bit busy[PIPE_COUNT]);
  pipe_stats_t earlier;
  pipe_stats_t later;
  read_pipe_stats(earlier);
  repeat (16) @(posedge clk);
  read_pipe_stats(later);
  for (int p = 0; p < PIPE_COUNT; p++) busy[p] = later.busy[p] != earlier.busy[p];
endtask

// Wait until both pipelines hold a job
task automatic wait_both_busy(string test, int unsigned limit = 20000);
  bit busy[PIPE_COUNT];
  longint start;
  start = cycle;
  do sample_pipes(busy); while (!(busy[0] && busy[1]) && cycle - start < limit);
  if (!(busy[0] && busy[1]))
    fail($sformatf("%s: the two pipelines never held a job at once within %0d cycles", test,
                   limit));
  else $display("[%0d] %s: both pipelines hold a job", cycle, test);
endtask

// Wait until a number of decodes have started since a reading of the statistics
task automatic wait_decodes(string test, pipe_stats_t base, int unsigned count,
                            output pipe_stats_t now, input int unsigned limit = 20000);
  longint start;
  start = cycle;
  do read_pipe_stats(now);
  while (started_since(base, now, 0) + started_since(base, now, 1) < count && cycle - start < limit);
  if (started_since(base, now, 0) + started_since(base, now, 1) < count)
    fail($sformatf("%s: %0d decodes started within %0d cycles, expected %0d", test,
                   started_since(base, now, 0) + started_since(base, now, 1), limit, count));
endtask

// Bring up a two-pipeline build
task automatic pipe_bring_up(string test);
  logic [31:0] caps;
  bring_up();
  apb.read(REG_CAPS, caps);
  $display("[%0d] %s: CAPS %h, %0d decoder pipelines", cycle, test, caps, caps[11:8]);
  if (caps[11:8] != PIPE_COUNT)
    fail($sformatf("%s: CAPS gives %0d decoder pipelines, the test needs %0d", test, caps[11:8],
                   PIPE_COUNT));
endtask

// CRC of TS 36.212 section 5.1.1 over a bit sequence, first parity bit in bit 23
function automatic logic [23:0] crc24(bit bits[$], logic [23:0] poly);
  logic [23:0] value;
  bit feedback;
  value = 0;
  foreach (bits[i]) begin
    feedback = bits[i] ^ value[23];
    value = {value[22:0], 1'b0};
    if (feedback) value ^= poly;
  end
  return value;
endfunction

function automatic void append_parity(ref bit bits[$], input logic [23:0] parity);
  for (int i = 23; i >= 0; i--) bits.push_back(parity[i]);
endfunction

function automatic void random_bits(int count, ref bit bits[$]);
  for (int i = 0; i < count; i++) bits.push_back($urandom_range(1, 0));
endfunction

// Encode a payload with the reference model into the E rate-matched bits of a code block
function automatic void model_encode(code_t code, bit payload[$], bit attach, ref bit coded[$]);
  code_t encode;
  logic [31:0] words[16];
  byte unsigned value;
  int status;
  encode = code;
  encode.opcode = OP_ENCODE;
  encode.overlap = 0;
  encode.out_llr = 0;
  encode.harq_in = 0;
  encode.harq_out = 0;
  encode.irq = 0;
  encode.stop = 0;
  encode.tb = 0;
  encode.tb_first = 0;
  encode.tb_last = 0;
  encode.tb_ctx = 0;
  encode.crc_attach = attach;

  // Pack the payload, bit j at bit j mod 8 of byte j/8
  for (int i = 0; i < (payload.size() + 7) / 8; i++) begin
    value = 0;
    for (int b = 0; b < 8; b++) if (8 * i + b < payload.size()) value[b] = payload[8*i+b];
    lgz_model_mem_write8(PASID_SCRATCH, SCRATCH_IN + i, value);
  end

  build_words(encode, 0, SCRATCH_IN, 0, SCRATCH_OUT, SCRATCH_REC, words);
  for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, words[i]);
  status = lgz_model_run(PASID_SCRATCH, 0);
  if (status != ST_OK)
    fail($sformatf("stimulus: the model refused to encode K %0d F %0d E %0d (status %0d, word 0 %h)",
                   code.k, code.f, code.e, status, lgz_model_rec_word(0)));
  coded.delete();
  for (int j = 0; j < code.e; j++) begin
    value = byte'(lgz_model_mem_read8(PASID_SCRATCH, SCRATCH_OUT + j / 8));
    coded.push_back(value[j%8]);
  end
endfunction

// Write coded bits as channel LLRs, negative for a 1
function automatic longint unsigned write_llrs(int unsigned pasid, bit coded[$], int llr_mode);
  longint unsigned va;
  byte value;
  va = alloc_buffer(pasid, coded.size() > 0 ? coded.size() : 1);
  foreach (coded[j]) begin
    value = llr_value(llr_mode);
    if (value == -128) value = -127;
    host_write8(pasid, va + j, byte'(coded[j] ? -value : value));
  end
  return va;
endfunction

// Payload bits of each CB input, by PASID and input address
bit tb_payload[string][$];

// Build the inputs of the CBs of a transport block from a random payload. Each CB with
// cb_crc24b carries its CRC24B, and the last CB of a block with tb set ends with the CRC24A of
// the block's payload positions, so that the block's CRC passes once every CB decodes right.
function automatic void tb_inputs(int unsigned pasid, code_t codes[$],
                                  ref longint unsigned inputs[$],
                                  input int llr_mode = LLR_CODEWORD);
  bit block[$];
  bit payload[$];
  bit coded[$];
  int length;
  bit last;
  inputs.delete();
  foreach (codes[c]) begin
    last = c == codes.size() - 1 && codes[c].tb;
    length = codes[c].k - codes[c].f - (codes[c].cb_crc24b ? 24 : 0) - (last ? 24 : 0);
    payload.delete();
    random_bits(length, payload);
    foreach (payload[i]) block.push_back(payload[i]);
    if (last) append_parity(payload, crc24(block, POLY_CRC24A));
    model_encode(codes[c], payload, codes[c].cb_crc24b, coded);
    inputs.push_back(write_llrs(pasid, coded, llr_mode));
    tb_payload[$sformatf("%h:%h", pasid, inputs[c])] = payload;
  end
endfunction

// Require a CB's output to carry the payload of its input
function automatic void expect_decoded(string test, int unsigned id);
  bit sent[$];
  bit seen;
  byte unsigned value;
  int unsigned wrong;
  string key;
  key = $sformatf("%h:%h", jobs[id].pasid, jobs[id].in_va);
  if (!tb_payload.exists(key)) begin
    fail($sformatf("%s: job %0d has no payload on record", test, id));
    return;
  end
  sent  = tb_payload[key];
  wrong = 0;
  foreach (sent[i]) begin
    if (jobs[id].code.out_llr) begin
      value = va_read8(jobs[id].pasid, jobs[id].out_va + i);
      seen  = value[7];
    end else begin
      value = va_read8(jobs[id].pasid, jobs[id].out_va + i / 8);
      seen  = value[i%8];
    end
    if (seen != sent[i]) wrong++;
  end
  if (wrong != 0)
    fail($sformatf(
         "%s: job %0d decoded %0d of its %0d payload bits wrongly", test, id, wrong, sent.size()));
endfunction

// Check the testbench CRCs against the model's CRC attach, which the stimulus relies on
function automatic void check_crc_stimulus(string test);
  code_t code;
  bit payload[$];
  bit with_parity[$];
  bit attached[$];
  bit appended[$];
  bit mismatch;
  for (int crc24b = 0; crc24b < 2; crc24b++) begin
    code = default_code(1056, 11);
    code.cb_crc24b = crc24b;
    payload.delete();
    random_bits(code.k - code.f - 24, payload);
    with_parity = payload;
    append_parity(with_parity, crc24(payload, crc24b ? POLY_CRC24B : POLY_CRC24A));
    model_encode(code, payload, 1, attached);
    code.cb_crc24b = 0;
    model_encode(code, with_parity, 0, appended);
    mismatch = attached.size() != appended.size();
    foreach (attached[i]) if (i < appended.size() && attached[i] != appended[i]) mismatch = 1;
    if (mismatch)
      fail($sformatf("%s: the testbench %s differs from the model's CRC attach", test,
                     crc24b ? "CRC24B" : "CRC24A"));
  end
endfunction

// Build the input of one CB from a random payload
function automatic longint unsigned coded_input(int unsigned pasid, code_t code,
                                                int llr_mode = LLR_CODEWORD);
  code_t codes[$];
  longint unsigned inputs[$];
  codes.push_back(code);
  tb_inputs(pasid, codes, inputs, llr_mode);
  return inputs[0];
endfunction

// Submit the CBs of a transport block with their inputs
function automatic void submit_tb(int unsigned pasid, int unsigned wq, code_t codes[$],
                                  ref int unsigned ids[$], input int llr_mode = LLR_CODEWORD);
  longint unsigned inputs[$];
  tb_inputs(pasid, codes, inputs, llr_mode);
  foreach (codes[c]) ids.push_back(submit(pasid, wq, codes[c], llr_mode, 1, 0, 0, inputs[c]));
endfunction

// Build one CB of a transport block on a context
function automatic code_t tb_code(int k, int f, int ctx, bit first, bit last);
  code_t code;
  code = default_code(k, f);
  code.tb = 1;
  code.tb_ctx = ctx;
  code.tb_first = first;
  code.tb_last = last;
  code.stop = last ? STOP_TB : STOP_NONE;
  return code;
endfunction

// Require the TB CRC pass flag on the last CB of a block
function automatic void expect_tb_pass(string test, int unsigned id);
  if (jobs[id].state != JOB_DONE) fail($sformatf("%s: job %0d has no record", test, id));
  else if (jobs[id].record[0][7:0] != ST_OK || !jobs[id].record[0][16+FLAG_TB_CRC_PASS])
    fail($sformatf(
         "%s: last CB job %0d ended with word 0 %h, without tb_crc_pass for a block whose CRC holds",
         test, id, jobs[id].record[0]));
  else cover_hit("pipe_tb_crc_pass");
endfunction

// Both pipelines busy with every decode option.
//
// Four flows run at once: a 3-CB TB with stop rule 2 and a CB CRC stop in its middle, CB CRC
// stops with overlap and LLR output on HARQ images, noisy jobs without a stop rule, and a mix
// of K=40 and K=6144 jobs. Every job's input is a codeword of a random payload, encoded by the
// reference model, so that the CRCs pass only when the decode and the block's folding are
// right. The summed busy cycles of the two pipelines must exceed the elapsed cycles, which
// only a run of both at once gives.
task automatic test_pipes_busy();
  code_t code;
  code_t codes[$];
  int unsigned ids[$];
  int unsigned tb_last[$];
  pipe_stats_t earlier;
  pipe_stats_t later;
  bit busy[PIPE_COUNT];
  int unsigned samples;
  int unsigned both;
  int unsigned decodes;
  pipe_bring_up("pipes_busy");
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h02);
  add_pasid(PASID_C, 8'h04);
  add_pasid(PASID_D, 8'h08);
  check_crc_stimulus("pipes_busy");
  read_pipe_stats(earlier);

  for (int round = 0; round < 2; round++) begin
    $display("[%0d] pipes_busy: round %0d, four flows with overlap %0d", cycle, round, round);

    // Post a 3-CB TB on context 2 + round
    codes.delete();
    codes.push_back(tb_code(6144, 0, 2 + round, 1, 0));
    codes.push_back(tb_code(2048, 0, 2 + round, 0, 0));
    codes.push_back(tb_code(1056, 11, 2 + round, 0, 1));
    codes[0].overlap = round;
    codes[1].cb_crc24b = 1;
    codes[1].stop = STOP_CB;
    codes[1].out_llr = 1;
    codes[2].overlap = !round;
    codes[2].harq_out = 1;
    codes[2].half_iters = 10;
    submit_tb(PASID_A, 0, codes, ids);
    tb_last.push_back(ids[ids.size()-1]);

    // Post CB CRC stops with overlap and LLR output on HARQ images
    code = default_code(6144);
    code.cb_crc24b = 1;
    code.stop = STOP_CB;
    code.overlap = 1;
    code.out_llr = 1;
    code.harq_in = 1;
    code.harq_out = 1;
    code.half_iters = 12;
    ids.push_back(submit(PASID_B, 1, code, LLR_CODEWORD, 1, 0, 0, coded_input(PASID_B, code),
                         round));
    code = default_code(3072, 37);
    code.cb_crc24b = 1;
    code.stop = STOP_CB;
    code.overlap = round;
    code.harq_out = 1;
    code.window = 48;
    ids.push_back(submit(PASID_B, 1, code, LLR_CODEWORD, 1, 0, 0, coded_input(PASID_B, code)));

    // Post noisy jobs without a stop rule
    noisy_mean = 6;
    code = default_code(4096);
    code.half_iters = 6;
    code.overlap = !round;
    code.out_llr = round;
    ids.push_back(submit(PASID_C, 2, code, LLR_NOISY, 1, 0, 0,
                         coded_input(PASID_C, code, LLR_NOISY)));
    code = default_code(1024);
    code.e = 1138;
    code.half_iters = 16;
    code.window = 64;
    code.harq_out = 1;
    ids.push_back(submit(PASID_C, 2, code, LLR_NOISY, 1, 0, 0,
                         coded_input(PASID_C, code, LLR_NOISY)));

    // Post K=40 and K=6144 back to back
    for (int i = 0; i < 3; i++) begin
      code = i == 1 ? default_code(6144) : default_code(40, 13);
      code.cb_crc24b = i != 1 || round == 1;
      code.stop = code.cb_crc24b ? STOP_CB : STOP_NONE;
      code.overlap = i % 2;
      code.out_llr = (i + round) % 2;
      code.window = i == 1 ? 32 : 16;
      ids.push_back(submit(PASID_D, 3, code, LLR_CODEWORD, 1, 0, 0, coded_input(PASID_D, code)));
    end
  end

  // Note how often both pipelines hold a job while the jobs run
  while (pending_jobs() != 0) begin
    sample_pipes(busy);
    samples++;
    if (busy[0] && busy[1]) both++;
    repeat (200) @(posedge clk);
  end
  wait_all_done();
  read_pipe_stats(later);

  show_pipe_stats("pipes_busy", earlier, later);
  $display("[%0d] pipes_busy: both pipelines held a job in %0d of %0d samples", cycle, both,
           samples);
  decodes = started_since(earlier, later, 0) + started_since(earlier, later, 1);
  for (int p = 0; p < PIPE_COUNT; p++) begin
    if (started_since(earlier, later, p) == 0)
      fail($sformatf("pipes_busy: pipeline %0d started no decode", p));
  end
  if (decodes != ids.size())
    fail($sformatf("pipes_busy: %0d decodes started by the statistics, %0d jobs ran", decodes,
                   ids.size()));
  if (busy_since(earlier, later, 0) + busy_since(earlier, later, 1) <= later.at - earlier.at)
    fail($sformatf(
         "pipes_busy: pipelines busy %0d and %0d cycles in %0d, so they never ran at once",
         busy_since(earlier, later, 0), busy_since(earlier, later, 1), later.at - earlier.at));
  if (both == 0) fail("pipes_busy: no sample saw both pipelines hold a job");
  foreach (tb_last[i]) expect_tb_pass("pipes_busy", tb_last[i]);
  finish_test();
endtask

// Short jobs of other flows pass a long job.
//
// A K=6144 job with W=64, 16 half-iterations and no stop rule decodes for about 3,900 cycles. A
// K=40 job of its own flow fills the other input buffer of its pipeline, so that by the
// assignment rule of the microarchitecture (the lower pipeline index when both can take a job)
// every later job goes to the other pipeline while the long job decodes. Then 20 K=40 jobs of
// four other flows are posted. With the decoder's share of the job table at 14 entries, they can
// all run only when each retires on its own, so every one of their records must land before the
// long job's record.
task automatic test_short_past_long();
  localparam int SHORT_JOBS = 20;
  int unsigned pasids[4] = '{PASID_B, PASID_C, PASID_D, PASID_E};
  int unsigned queues[4] = '{1, 2, 3, 1};
  code_t code;
  int unsigned long_id;
  int unsigned follower;
  int unsigned shorts[$];
  int unsigned landed;
  int long_pipe;
  pipe_stats_t earlier;
  pipe_stats_t started;
  pipe_stats_t later;
  longint first_record;
  longint last_record;
  pipe_bring_up("short_past_long");
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h03);
  add_pasid(PASID_C, 8'h04);
  add_pasid(PASID_D, 8'h08);
  add_pasid(PASID_E, 8'h06, 64, 1);
  memory.ready_percent = 100;
  memory.data_percent = 100;
  memory.latency_min = 4;
  memory.latency_max = 20;
  memory.write_latency_min = 4;
  memory.write_latency_max = 20;
  xlate.ready_percent = 100;
  xlate.answer_percent = 100;
  portal.issue_percent = 100;
  portal.bready_percent = 100;
  read_pipe_stats(earlier);

  code = default_code(6144);
  code.window = 64;
  code.half_iters = 16;
  code.stop = STOP_NONE;
  long_id = submit(PASID_A, 0, code, LLR_RANDOM);
  wait_decodes("short_past_long", earlier, 1, started);
  long_pipe = started_since(earlier, started, 0) != 0 ? 0 : 1;
  $display("[%0d] short_past_long: long job %0d decodes on pipeline %0d", cycle, long_id,
           long_pipe);
  if (long_pipe != 0)
    fail("short_past_long: the first job on an idle block went to pipeline 1, not the lower index");

  // Fill the long job's second input buffer with a job of its own flow
  code = default_code(40);
  code.window = 16;
  code.half_iters = 2;
  follower = submit(PASID_A, 0, code, LLR_CODEWORD);
  wait_started(follower);
  repeat (300) @(posedge clk);

  // Post the short jobs of other flows
  $display("[%0d] short_past_long: %0d K=40 jobs of %0d other flows", cycle, SHORT_JOBS, 4);
  for (int n = 0; n < SHORT_JOBS; n++) begin
    code = default_code(40, n % 3 == 0 ? 13 : 0);
    code.window = 16;
    code.half_iters = 2;
    code.out_llr = n % 2;
    shorts.push_back(submit(pasids[n%4], queues[n%4], code, LLR_CODEWORD));
  end
  wait_job(long_id);

  // Count the short records that landed while the long job ran
  landed = 0;
  first_record = 0;
  last_record = 0;
  foreach (shorts[i]) begin
    if (jobs[shorts[i]].state == JOB_DONE && jobs[shorts[i]].record_cycle < jobs[long_id].record_cycle)
    begin
      landed++;
      if (first_record == 0 || jobs[shorts[i]].record_cycle < first_record)
        first_record = jobs[shorts[i]].record_cycle;
      if (jobs[shorts[i]].record_cycle > last_record) last_record = jobs[shorts[i]].record_cycle;
    end else
      fail($sformatf("short_past_long: short job %0d of pasid %h had no record before the long job's",
                     shorts[i], jobs[shorts[i]].pasid));
  end
  $display(
      "[%0d] short_past_long: long job decode from about %0d, record at %0d; %0d of %0d short records before it, from %0d to %0d",
      cycle, started.at, jobs[long_id].record_cycle, landed, SHORT_JOBS, first_record,
      last_record);
  if (landed < SHORT_JOBS)
    fail($sformatf("short_past_long: %0d short records landed while the long job ran, expected %0d",
                   landed, SHORT_JOBS));
  else cover_hit("short_past_long");
  wait_all_done();
  read_pipe_stats(later);
  show_pipe_stats("short_past_long", earlier, later);
  if (started_since(earlier, later, 0) + started_since(earlier, later, 1) != SHORT_JOBS + 2)
    fail($sformatf("short_past_long: %0d decodes started, expected %0d",
                   started_since(earlier, later, 0) + started_since(earlier, later, 1),
                   SHORT_JOBS + 2));
  if (started_since(earlier, later, 1 - long_pipe) == 0)
    fail("short_past_long: no short job ran on the other pipeline");
  finish_test();
endtask

// A transport block spread over both pipelines.
//
// CB0 of a block on context 7 decodes for about 3,900 cycles on pipeline 0, while the last CB
// (stop rule 2) must not start, not even its input, before CB0's fold. While it waits, a 3-CB block of
// the same PASID reopens context 7 with a short first CB that ends its decode before the
// waiting CB. The inputs carry the block CRC, so the last CBs pass only when each reads the
// right value. A block of another PASID on context 8 runs at the same time.
//
// The block with the K=40 CB of two half-iterations gets strong codewords, because with the
// codeword pattern some LLRs are zero or of the wrong sign and that CB then decodes wrongly for
// some payloads, after which no block CRC can hold. Every CB's output is checked against its
// payload first.
task automatic test_tb_split();
  code_t codes[$];
  int unsigned first_block[$];
  int unsigned second_block[$];
  int unsigned other_block[$];
  int unsigned lines;
  pipe_stats_t earlier;
  pipe_stats_t now;
  pipe_stats_t later;
  pipe_bring_up("tb_split");
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h02);
  check_crc_stimulus("tb_split");
  read_pipe_stats(earlier);

  // Post a 2-CB block whose first CB decodes long
  codes.push_back(tb_code(6144, 0, 7, 1, 0));
  codes.push_back(tb_code(6144, 0, 7, 0, 1));
  codes[0].window = 64;
  codes[0].half_iters = 16;
  codes[1].half_iters = 8;
  codes[1].out_llr = 1;
  codes[1].harq_out = 1;
  $display("[%0d] tb_split: 2-CB block on context 7, first CB W=64 with 16 half-iterations",
           cycle);
  submit_tb(PASID_A, 0, codes, first_block);
  follow_job(first_block[0]);
  track_job(first_block[1]);

  // Wait for the first CB's decode; the last CB must not read its input while CB0 decodes
  wait_decodes("tb_split", earlier, 1, now);
  lines = line_count(jobs[first_block[1]].in_va, jobs[first_block[1]].in_len);
  repeat (1400) @(posedge clk);
  read_pipe_stats(now);
  $display("[%0d] tb_split: last CB %0d has read %0d of its %0d input lines, %0d decodes started",
           cycle, first_block[1], track_read_beats[track_slot(first_block[1], AREA_INPUT)], lines,
           started_since(earlier, now, 0) + started_since(earlier, now, 1));
  if (output_aw_first.exists(first_block[0]) || jobs[first_block[0]].state == JOB_DONE)
    fail("tb_split: the first CB ended within 1,400 cycles of its decode start, so nothing waited");
  else if (track_read_beats[track_slot(first_block[1], AREA_INPUT)] != 0)
    fail("tb_split: the last CB read its input before the first CB's fold");
  else if (started_since(earlier, now, 0) + started_since(earlier, now, 1) != 1)
    fail($sformatf(
         "tb_split: %0d decodes started while the first CB decodes; the last CB must wait for its fold",
         started_since(earlier, now, 0) + started_since(earlier, now, 1)));
  else cover_hit("tb_last_waits");

  // Reopen context 7 with the next block while the last CB waits
  codes.delete();
  codes.push_back(tb_code(40, 0, 7, 1, 0));
  codes.push_back(tb_code(1056, 11, 7, 0, 0));
  codes.push_back(tb_code(512, 0, 7, 0, 1));
  codes[0].half_iters = 2;
  codes[0].window = 16;
  codes[1].cb_crc24b = 1;
  codes[1].stop = STOP_CB;
  codes[2].overlap = 1;
  $display("[%0d] tb_split: 3-CB block reopens context 7 while the last CB waits", cycle);
  submit_tb(PASID_A, 0, codes, second_block, LLR_STRONG);

  // Run a block of another PASID alongside
  codes.delete();
  codes.push_back(tb_code(2048, 0, 8, 1, 0));
  codes.push_back(tb_code(4096, 0, 8, 0, 0));
  codes.push_back(tb_code(2048, 0, 8, 0, 1));
  codes[1].overlap = 1;
  codes[2].out_llr = 1;
  submit_tb(PASID_B, 1, codes, other_block);

  wait_all_done();
  if (!output_aw_first.exists(first_block[0]))
    fail($sformatf("tb_split: no output write seen for job %0d", first_block[0]));
  read_pipe_stats(later);
  show_pipe_stats("tb_split", earlier, later);
  for (int p = 0; p < PIPE_COUNT; p++) begin
    if (started_since(earlier, later, p) == 0)
      fail($sformatf("tb_split: pipeline %0d started no decode", p));
  end
  foreach (first_block[i]) expect_decoded("tb_split", first_block[i]);
  foreach (second_block[i]) expect_decoded("tb_split", second_block[i]);
  foreach (other_block[i]) expect_decoded("tb_split", other_block[i]);
  expect_tb_pass("tb_split", first_block[1]);
  expect_tb_pass("tb_split", second_block[2]);
  expect_tb_pass("tb_split", other_block[2]);
  finish_test();
endtask

// Stop an earlier CB of a block while its last CB waits on the other pipeline.
//
// CB0 has E = 131,071, so its front end keeps pipeline 0 busy for about 4,100 cycles, and the
// last CB waits in the job table, unstarted, for CB0. The command (a work-queue abort or a row abort)
// targets both CBs, so both must end ABORTED and the command must report done. A job of another
// flow that was assigned behind the waiting CB must then run. In the third phase CB0 faults on a
// late input page instead, and in the fourth the last CB sits on another work queue than CB0,
// so that a work-queue abort stops CB0 alone. CB0 is then settled without a fold, and the last
// CB must run, with the result that the model gives for a context that CB0 never folded.
localparam int END_WQ_ABORT = 0;
localparam int END_ROW_ABORT = 1;
localparam int END_FAULT = 2;
localparam int END_FIRST_ABORT = 3;

task automatic abort_wait_phase(string phase, int unsigned pasid, int unsigned wq, int ctx,
                                int kind, int unsigned last_wq);
  code_t codes[$];
  code_t code;
  longint unsigned inputs[$];
  int unsigned block[$];
  int unsigned other;
  int unsigned lines;
  int unsigned row;
  longint unsigned page;
  longint taken;
  longint done;
  bit last_runs;
  pipe_stats_t earlier;
  pipe_stats_t now;
  read_pipe_stats(earlier);
  row = pasid_set(pasid) * 4;
  last_runs = kind == END_FAULT || kind == END_FIRST_ABORT;

  codes.push_back(tb_code(6144, 0, ctx, 1, 0));
  codes.push_back(tb_code(1056, 11, ctx, 0, 1));
  codes[0].e = 131071;
  codes[1].out_llr = 1;
  $display("[%0d] tb_abort_wait: %s, 2-CB block of pasid %h on queues %0d and %0d, context %0d",
           cycle, phase, pasid, wq, last_wq, ctx);
  tb_inputs(pasid, codes, inputs);

  // Post the last CB once CB0 reads its input, so that it is validated after CB0 even from
  // another work queue
  block.push_back(submit(pasid, wq, codes[0], LLR_CODEWORD, 1, 0, 0, inputs[0]));
  track_job(block[0]);
  wait_started(block[0]);
  block.push_back(submit(pasid, last_wq, codes[1], LLR_CODEWORD, 1, 0, 0, inputs[1]));
  track_job(block[1]);
  if (kind == END_FAULT) begin
    page = (jobs[block[0]].in_va + 7 * jobs[block[0]].in_len / 10) >> 12;
    deny_4k(pasid, page);
    lgz_model_deny_page(pasid, page);
    jobs[block[0]].expect_status = ST_FAULT;
  end else begin
    foreach (block[i]) begin
      if (i == 1 && last_runs) continue;
      jobs[block[i]].allow_aborted = 1;
      jobs[block[i]].expect_status = ST_ABORTED;
    end
  end

  // Wait until the last CB is dispatched; it must not start while CB0 still reads its input
  while (!jobs[block[1]].dispatched && jobs[block[1]].state != JOB_DONE) @(posedge clk);
  code = default_code(1056);
  code.half_iters = 4;
  other = submit(PASID_B, 4, code, LLR_CODEWORD);
  repeat (400) @(posedge clk);
  read_pipe_stats(now);
  lines = line_count(jobs[block[0]].in_va, jobs[block[0]].in_len);
  $display("[%0d] tb_abort_wait: %s, CB0 requested %0d of %0d input lines, %0d decodes started",
           cycle, phase, track_read_beats[track_slot(block[0], AREA_INPUT)], lines,
           started_since(earlier, now, 0) + started_since(earlier, now, 1));
  if (track_read_beats[track_slot(block[0], AREA_INPUT)] >= lines)
    fail($sformatf("tb_abort_wait: %s, CB0 read all its input before the last CB waited", phase));
  if (started_since(earlier, now, 0) + started_since(earlier, now, 1) != 0)
    fail($sformatf("tb_abort_wait: %s, a decode started before CB0 ended", phase));
  if (track_read_beats[track_slot(block[1], AREA_INPUT)] != 0)
    fail($sformatf("tb_abort_wait: %s, the last CB read its input before CB0 ended", phase));

  // End CB0 by the phase's means
  if (kind != END_FAULT) begin
    run_abort(kind != END_ROW_ABORT, kind == END_ROW_ABORT ? row : wq, taken, done);
    $display("[%0d] tb_abort_wait: %s, command done %0d cycles after it was taken", cycle, phase,
             done - taken);
  end
  wait_job(block[0]);
  wait_job(block[1]);
  if (kind != END_FAULT && jobs[block[0]].status != ST_ABORTED)
    fail($sformatf("tb_abort_wait: %s, CB0 (job %0d) ended with status %0d, expected ABORTED",
                   phase, block[0], jobs[block[0]].status));
  if (!last_runs && jobs[block[1]].status != ST_ABORTED)
    fail($sformatf("tb_abort_wait: %s, last CB (job %0d) ended with status %0d, expected ABORTED",
                   phase, block[1], jobs[block[1]].status));
  if (last_runs && jobs[block[1]].status != ST_OK)
    fail($sformatf("tb_abort_wait: %s, last CB %0d ended with status %0d", phase, block[1],
                   jobs[block[1]].status));
  else if (last_runs && jobs[block[1]].record[0][16+FLAG_TB_CRC_PASS])
    fail($sformatf("tb_abort_wait: %s, last CB %0d passed a block check without CB0's fold",
                   phase, block[1]));
  cover_hit($sformatf("tb_abort_wait_%0d", kind));
  if (kind != END_FAULT) release_target(kind != END_ROW_ABORT, kind == END_ROW_ABORT ? row : wq);
  wait_job(other);
  wait_all_done();

  // Run a block of the same flow on the same context
  codes.delete();
  block.delete();
  codes.push_back(tb_code(2048, 0, ctx, 1, 0));
  codes.push_back(tb_code(1056, 11, ctx, 0, 1));
  $display("[%0d] tb_abort_wait: %s, next block of pasid %h on context %0d", cycle, phase, pasid,
           ctx);
  submit_tb(pasid, wq, codes, block);
  wait_all_done();
  expect_tb_pass("tb_abort_wait", block[1]);
endtask

task automatic test_tb_abort_wait();
  pipe_bring_up("tb_abort_wait");
  add_pasid(PASID_A, 8'h02);
  add_pasid(PASID_B, 8'h10);
  add_pasid(PASID_C, 8'h04);
  add_pasid(PASID_D, 8'h08);
  add_pasid(PASID_E, 8'h60, 64, 1);
  abort_wait_phase("work-queue abort", PASID_A, 1, 3, END_WQ_ABORT, 1);
  abort_wait_phase("row abort", PASID_C, 2, 4, END_ROW_ABORT, 2);
  abort_wait_phase("input fault", PASID_D, 3, 5, END_FAULT, 3);
  abort_wait_phase("abort of the first CB's queue", PASID_E, 5, 6, END_FIRST_ABORT, 6);

  // Run ordinary jobs of every flow
  $display("[%0d] tb_abort_wait: ordinary jobs after the aborts", cycle);
  for (int i = 0; i < 4; i++) begin
    void'(submit(PASID_A, 1, default_code(i % 2 ? 40 : 2048), LLR_CODEWORD));
    void'(submit(PASID_C, 2, default_code(1056, 11), LLR_CODEWORD));
    void'(submit(PASID_E, 5 + i % 2, default_code(512), LLR_CODEWORD));
  end
  finish_test();
endtask

// Retransmissions of one CB on both pipelines.
//
// Each case posts back to back the transmissions of one CB on one HARQ image: rv0 with HARQ out
// then rv2 with HARQ in and out, rv0 then rv1 with HARQ out alone, and rv0, rv2 and rv3
// chained. The last case interleaves the pairs of two PASIDs on their own images. The first
// transmission's first input translation is held for a while, during which the second one,
// which overlaps its image, must not start: it reads no input until the first has finished
// with the image. Outputs and the last image of each chain must equal the model's serial
// result.
task automatic test_harq_pair();
  int sizes[3] = '{40, 1056, 6144};
  int fillers[3] = '{0, 11, 0};
  int rvs[3] = '{0, 2, 3};
  int unsigned pasids[2] = '{PASID_A, PASID_B};
  longint unsigned image[2];
  code_t code;
  int unsigned id;
  int unsigned second;
  int unsigned waited;
  int count;
  int chains;
  pipe_stats_t earlier;
  pipe_stats_t later;
  pipe_bring_up("harq_pair");
  add_pasid(PASID_A, 8'h03);
  add_pasid(PASID_B, 8'h03);
  foreach (sizes[s]) begin
    for (int variant = 0; variant < 4; variant++) begin
      read_pipe_stats(earlier);
      count  = variant == 2 ? 3 : 2;
      chains = variant == 3 ? 2 : 1;
      $display("[%0d] harq_pair: K %0d, case %0d, %0d transmissions on %0d images", cycle,
               sizes[s], variant, count, chains);
      for (int n = 0; n < count; n++) begin
        for (int p = 0; p < chains; p++) begin
          code = default_code(sizes[s], fillers[s]);
          code.e = sizes[s] == 40 ? 70 : 2 * sizes[s] + 100;
          code.k0 = k0_of(sizes[s], code.ncb, variant == 1 && n == 1 ? 1 : rvs[n]);
          code.harq_in = n != 0 && variant != 1;
          code.harq_out = 1;
          code.out_llr = (n + p) % 2;
          code.half_iters = 4;
          code.overlap = variant == 2;
          id = submit(pasids[p], p, code, LLR_CODEWORD, 1, 0, n == 0 ? 0 : image[p]);
          if (n == 0) image[p] = jobs[id].harq_va;
          if (n == 0 && p == 0) xlate.hold_page(pasids[0], jobs[id].in_va >> 12);
          if (n == 1 && p == 0) second = id;
        end
      end

      // Hold the first transmission, then release it; the second must not start meanwhile
      waited = 0;
      while (jobs[second].input_reads == 0 && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (jobs[second].input_reads != 0)
        fail($sformatf("harq_pair: K %0d case %0d, job %0d read its input while job %0d was held",
                       sizes[s], variant, second, second - chains));
      xlate.release_pages();
      wait_all_done();
      read_pipe_stats(later);
      if (started_since(earlier, later, 0) + started_since(earlier, later, 1) != count * chains)
        fail($sformatf("harq_pair: K %0d case %0d started %0d decodes, expected %0d", sizes[s],
                       variant, started_since(earlier, later, 0) + started_since(earlier, later, 1),
                       count * chains));
    end
  end
  finish_test();
endtask

// Abort, then reset, with both pipelines holding jobs.
task automatic test_pipes_reset();
  code_t code;
  int unsigned a_ids[$];
  int unsigned row;
  int unsigned aborted;
  int unsigned write_id;
  int unsigned waited;
  longint taken;
  longint done;
  logic [31:0] data;
  logic [31:0] caps;
  int unsigned caps_waits;
  bit caps_done;
  int unsigned bready_percent;
  pipe_stats_t earlier;
  pipe_stats_t later;
  pipe_bring_up("pipes_reset");
  add_pasid(PASID_A, 8'h01, 16);
  add_pasid(PASID_B, 8'h02, 16);
  row = pasid_set(PASID_A) * 4;

  // Abort a row while both pipelines hold jobs
  for (int i = 0; i < 4; i++) begin
    code = default_code(6144);
    code.half_iters = 8;
    code.harq_out = 1;
    a_ids.push_back(submit(PASID_A, 0, code, LLR_CODEWORD));
    jobs[a_ids[i]].allow_aborted = 1;
    code.overlap = 1;
    void'(submit(PASID_B, 1, code, LLR_CODEWORD));
  end
  wait_both_busy("pipes_reset");
  $display("[%0d] pipes_reset: abort row %0d of pasid %h", cycle, row, PASID_A);
  run_abort(0, row, taken, done);
  wait_all_done();
  foreach (a_ids[i]) if (jobs[a_ids[i]].status == ST_ABORTED) aborted++;
  $display("[%0d] pipes_reset: %0d of %0d jobs of pasid %h aborted, command done after %0d cycles",
           cycle, aborted, a_ids.size(), PASID_A, done - taken);
  if (aborted == 0) fail("pipes_reset: the row abort stopped no job");
  release_target(0, row);
  void'(submit(PASID_A, 0, default_code(1056), LLR_CODEWORD));
  void'(submit(PASID_B, 1, default_code(1056), LLR_CODEWORD));
  wait_all_done();

  // Reset while both pipelines hold jobs
  for (int i = 0; i < 3; i++) begin
    code = default_code(6144);
    code.harq_out = 1;
    code.out_llr = 1;
    void'(submit(PASID_A, 0, code, LLR_CODEWORD));
    void'(submit(PASID_B, 1, code, LLR_CODEWORD));
  end
  wait_both_busy("pipes_reset");
  $display("[%0d] pipes_reset: reset with %0d jobs pending", cycle, pending_jobs());
  @(negedge clk);
  set_reset(0);
  abandon_jobs();
  repeat (6) @(posedge clk);

  // Present a portal write and an APB read from the cycle reset rises
  bready_percent = portal.bready_percent;
  portal.bready_percent = 100;
  write_id = portal.arm_release_write(8'h5C, 16'h1000, 8'd0, 3'd6, '1, {2'b10, PASID_B[19:0]},
                                      '0);
  caps_done = 0;
  @(negedge clk);
  fork
    begin
      apb.read(REG_CAPS, caps);
      caps_waits = apb.last_waits;
      caps_done  = 1;
    end
  join_none
  set_reset(1);
  clear_counts();
  @(posedge clk);
  if (!(s_awvalid && s_wvalid))
    fail($sformatf("pipes_reset: first cycle after reset saw awvalid %0d wvalid %0d", s_awvalid,
                   s_wvalid));
  waited = 0;
  while (!(caps_done && portal.results[write_id].status != portal.RESULT_PENDING) && waited < 200)
  begin
    @(posedge clk);
    waited++;
  end
  portal.bready_percent = bready_percent;
  if (!caps_done) fail("pipes_reset: APB read in the first cycle after reset never completed");
  else begin
    $display("[%0d] pipes_reset: first APB read gave CAPS %h after %0d wait states", cycle, caps,
             caps_waits);
    if (caps[3:0] != 8 || caps[11:8] != PIPE_COUNT || !caps[16])
      fail($sformatf("pipes_reset: CAPS read in the first cycle after reset gave %h", caps));
  end
  if (portal.results[write_id].status == portal.RESULT_PENDING)
    fail("pipes_reset: portal write in the first cycle after reset got no B response");
  else if (portal.results[write_id].bresp != 2'b00 || portal.results[write_id].buser != 1'b0 ||
           portal.results[write_id].bid != 8'h5C)
    fail($sformatf("pipes_reset: first portal write got resp %0d user %0d id %h, expected a retry",
                   portal.results[write_id].bresp, portal.results[write_id].buser,
                   portal.results[write_id].bid));

  // Statistics start from 0
  read_pipe_stats(earlier);
  for (int p = 0; p < PIPE_COUNT; p++) begin
    if (earlier.jobs[p] != 0 || earlier.busy[p] != 0)
      fail($sformatf("pipes_reset: pipeline %0d statistics read %0d jobs %0d busy after reset", p,
                     earlier.jobs[p], earlier.busy[p]));
  end

  // Run clean jobs on both pipelines
  for (int wq = 0; wq < 8; wq++) setup_wq(wq);
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h02);
  code = default_code(2048);
  code.harq_out = 1;
  void'(submit(PASID_A, 0, code, LLR_CODEWORD));
  void'(submit(PASID_B, 1, code, LLR_CODEWORD));
  wait_all_done();
  read_pipe_stats(later);
  show_pipe_stats("pipes_reset", earlier, later);
  if (started_since(earlier, later, 0) + started_since(earlier, later, 1) != 2)
    fail($sformatf("pipes_reset: %0d decodes started after reset, expected 2",
                   started_since(earlier, later, 0) + started_since(earlier, later, 1)));
  finish_test();
endtask

// Count accepted jobs of a list that have no record yet
function automatic int unsigned jobs_open(int unsigned ids[$]);
  int unsigned count;
  foreach (ids[i]) if (jobs[ids[i]].state == JOB_ACCEPTED) count++;
  return count;
endfunction

// Sample the jobs that have left the queues and have no record, by decode flow and engine. A job
// is counted only if it was accepted and is no longer in its queue's WQ_DEPTH, so the figure can
// exceed the job table by the descriptor that the scheduler may hold at each dispatch port. Each
// decode flow has a work queue of its own, so its figure is the share of its bucket.
task automatic sample_table(int unsigned first[$], int unsigned second[$], int unsigned encodes[$],
                            output int first_held, output int second_held, output int enc_held);
  count_left(first, 0, first_held);
  count_left(second, 1, second_held);
  count_left(encodes, 2, enc_held);
endtask

// Check the decode flows of a table sample against the share of a bucket
function automatic void check_bucket_share(string phase, int first_held, int second_held);
  if (first_held > BUCKET_HOLD_MAX || second_held > BUCKET_HOLD_MAX)
    fail($sformatf("table_full: %s, %0d and %0d decode jobs of the two flows out of their queues, a bucket holds at most %0d",
                   phase, first_held, second_held, BUCKET_HOLD_MAX));
endfunction

// Fill the job table of 16 with both engines.
//
// Eighteen long decodes (W=64, 16 half-iterations) queue first, nine on each of work queues 0 and
// 1, so that two scheduler buckets hold them, then ten encodes with E = 131,071 on work queue 2.
// While both engines are backlogged every entry is in use. The testbench follows the jobs between
// queue and record: no decode job may wait past the reserve (14 entries plus one at the dispatch
// port), no bucket may hold more than 8 decode jobs, the encoder must get its reserve, and
// together the engines must hold the whole table. The count is a lower bound of the table in use
// plus the two dispatch ports. With 14 entries and the port, one bucket must reach its 8.
task automatic test_table_full();
  int unsigned first[$];
  int unsigned second[$];
  int unsigned decodes[$];
  int unsigned encodes[$];
  code_t code;
  int first_held;
  int second_held;
  int dec_held;
  int enc_held;
  int dec_max;
  int bucket_max;
  int enc_at_full;
  int both_max;
  int unsigned samples;
  int unsigned id;
  longint phase_start;
  longint first_encode_record;
  pipe_bring_up("table_full");
  setup_enc_wq(2);
  add_pasid(PASID_A, 8'h07, 64, 0, 0, 8'h06);

  // Queue a decode backlog in two buckets
  $display("[%0d] table_full: 18 long decodes on queues 0 and 1", cycle);
  for (int i = 0; i < 18; i++) begin
    code = default_code(6144);
    code.window = 64;
    code.half_iters = 16;
    code.out_llr = (i / 2) % 2;
    id = submit(PASID_A, i % 2, code, LLR_RANDOM);
    decodes.push_back(id);
    if (i % 2 == 0) first.push_back(id);
    else second.push_back(id);
  end
  foreach (decodes[i]) wait_accepted(decodes[i]);
  dec_max = 0;
  bucket_max = 0;
  phase_start = cycle;
  while (cycle - phase_start < 3000) begin
    sample_table(first, second, encodes, first_held, second_held, enc_held);
    dec_held = first_held + second_held;
    if (dec_held > dec_max) dec_max = dec_held;
    if (first_held > bucket_max) bucket_max = first_held;
    if (second_held > bucket_max) bucket_max = second_held;
    check_bucket_share("decodes alone", first_held, second_held);
    if (dec_held > JOB_TABLE_SIZE - ENGINE_RESERVE + 1)
      fail($sformatf("table_full: %0d decode jobs out of their queue, more than the decoder's share",
                     dec_held));
    repeat (40) @(posedge clk);
  end
  $display("[%0d] table_full: at most %0d decode jobs between queue and record, %0d of one bucket",
           cycle, dec_max, bucket_max);
  if (dec_max < JOB_TABLE_SIZE - ENGINE_RESERVE)
    fail($sformatf("table_full: the decoder took only %0d jobs with a backlog, its share is %0d",
                   dec_max, JOB_TABLE_SIZE - ENGINE_RESERVE));
  if (bucket_max < BUCKET_HOLD_MAX)
    fail($sformatf("table_full: no bucket held more than %0d decode jobs with a backlog, its share is %0d",
                   bucket_max, BUCKET_HOLD_MAX));

  // Queue an encode backlog as well
  $display("[%0d] table_full: 10 encodes with E = 131071 on queue 2", cycle);
  for (int i = 0; i < 10; i++) begin
    code   = enc_code(6144, 0, i % 2, i % 4 == 1);
    code.e = 131071;
    encodes.push_back(submit_encode(PASID_A, 2, code));
  end
  foreach (encodes[i]) wait_accepted(encodes[i]);
  both_max = 0;
  enc_at_full = 0;
  phase_start = cycle;
  first_encode_record = 0;
  while (jobs_open(encodes) != 0 && jobs_open(decodes) > 4) begin
    sample_table(first, second, encodes, first_held, second_held, enc_held);
    dec_held = first_held + second_held;
    samples++;
    if (dec_held + enc_held > both_max) begin
      both_max = dec_held + enc_held;
      enc_at_full = enc_held;
    end
    check_bucket_share("encodes waiting", first_held, second_held);
    if (dec_held + enc_held > JOB_TABLE_SIZE + 2)
      fail($sformatf("table_full: %0d jobs out of their queues, more than the table and the two dispatch ports",
                     dec_held + enc_held));
    if (dec_held > JOB_TABLE_SIZE - ENGINE_RESERVE + 1)
      fail($sformatf("table_full: %0d decode jobs out of their queue with encodes waiting",
                     dec_held));
    if (first_encode_record == 0) begin
      foreach (encodes[i]) if (jobs[encodes[i]].state == JOB_DONE) first_encode_record = cycle;
    end
    repeat (40) @(posedge clk);
  end
  $display(
      "[%0d] table_full: %0d samples, at most %0d jobs out of their queues (%0d encodes), first encode record %0d cycles after the encodes were queued",
      cycle, samples, both_max, enc_at_full, first_encode_record - phase_start);
  if (both_max < JOB_TABLE_SIZE)
    fail($sformatf("table_full: at most %0d jobs held with both engines backlogged, the table has %0d",
                   both_max, JOB_TABLE_SIZE));
  else cover_hit("job_table_full");
  if (enc_at_full < ENGINE_RESERVE)
    fail($sformatf("table_full: the encoder held %0d jobs at the fullest sample, its reserve is %0d",
                   enc_at_full, ENGINE_RESERVE));
  if (first_encode_record == 0)
    fail("table_full: no encode record landed while the decoder backlog remained");

  // Let every job finish
  wait_all_done();
  finish_test();
endtask

// Measure throughput with both pipelines.
//
// 40 back-to-back K=6144 rate-1/3 jobs with HARQ in and out, 11 half-iterations, W=32 and no
// early stop, measured from the first accepted portal write to the 40th record's B response.
// The figure must reach 1,800 Mb/s with overlap off on an idle host; with overlap on or a
// distant host the figure is only reported.
task automatic test_throughput_dual();
  localparam int JOBS = 40;
  code_t code;
  int unsigned ids[JOBS];
  longint first;
  longint last;
  real rate;
  int overlap;
  bit distant;
  pipe_stats_t earlier;
  pipe_stats_t later;
  overlap = 0;
  void'($value$plusargs("OVERLAP=%d", overlap));
  pipe_bring_up("throughput_dual");
  distant = memory.plus_read || memory.plus_write;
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
  read_pipe_stats(earlier);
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
  read_pipe_stats(later);
  show_pipe_stats("throughput_dual", earlier, later);
  rate = real'(JOBS) * 6144.0 * CLOCK_MHZ / real'(last - first);
  $display("throughput_dual: overlap %0d, %0s host, %0d jobs in %0d cycles, %0.1f Mb/s at %0d MHz",
           overlap, distant ? "distant" : "idle", JOBS, last - first, rate, CLOCK_MHZ);
  for (int p = 0; p < PIPE_COUNT; p++) begin
    if (started_since(earlier, later, p) == 0)
      fail($sformatf("throughput_dual: pipeline %0d ran no job", p));
  end
  if (!overlap && !distant && rate < 1800.0)
    fail($sformatf("throughput_dual: %0.1f Mb/s is below the 1800 Mb/s target", rate));
  finish_test();
endtask

// Share of decoder time at the top level with two pipelines.
//
// Eight PASIDs in eight distinct buckets of work queue 0 (salt period 0) queue their jobs behind
// a decoder held by jobs of queues 1 and 2 whose input translations are withheld. One flow holds
// at most 8 places, so the holding jobs alternate between the two queues. Each PASID has jobs of
// its own shape, and seven of them offer about 6,000 cycles of decoder time while the eighth
// offers ten times that. After the release, the jobs are ranked by their first input read
// request, which follows the order in which the pipelines' rate dematchers take them. Up to the
// dispatch of the last job of the first PASID to run out, every PASID was backlogged, and its
// decoder time (the record's cycles, summed over both pipelines) must give Jain's index of at
// least 0.95. The rest of the heavy PASID's jobs is then aborted.
task automatic test_fair_dual();
  localparam int FLOWS = 8;
  localparam int HEAVY = 7;
  localparam int OFFERED = 6000;
  localparam int QUANTUM = 500;
  int shape_k[FLOWS] = '{40, 512, 1056, 2048, 256, 1024, 40, 512};
  int shape_h[FLOWS] = '{6, 4, 4, 2, 8, 3, 4, 6};
  int shape_w[FLOWS] = '{16, 32, 32, 32, 16, 64, 16, 32};
  int unsigned flows[FLOWS];
  int flow_bucket[FLOWS];
  int flow_cost[FLOWS];
  int unsigned flow_jobs[FLOWS][$];
  bit bucket_used[64];
  bit set_used[64];
  int unsigned blockers[$];
  int unsigned order[$];
  int unsigned candidate;
  int unsigned id;
  int unsigned row;
  int unsigned queued;
  logic [31:0] depth;
  logic [31:0] depth_second;
  logic [31:0] words[16];
  code_t code;
  longint window_end;
  longint last_read;
  longint served[FLOWS];
  int served_jobs[FLOWS];
  real sum;
  real squares;
  real jain;
  longint taken;
  longint done;
  longint start;
  pipe_stats_t earlier;
  pipe_stats_t later;
  pipe_bring_up("fair_dual");
  add_pasid(PASID_HOLD, 8'h06, 64, 0);
  set_used[pasid_set(PASID_HOLD)] = 1;
  setup_wq(0, 1, 0, QUANTUM);
  portal.issue_percent = 100;

  // Pick PASIDs in distinct table sets and distinct buckets of queue 0
  candidate = 20'h0_0211;
  for (int f = 0; f < FLOWS; f++) begin
    do begin
      candidate = (candidate + 20'h0_2D47) & 20'hF_FFFF;
      flow_bucket[f] = bucket_of(candidate, salt_after(0, 0));
    end while (set_used[pasid_set(candidate)] || bucket_used[flow_bucket[f]]);
    set_used[pasid_set(candidate)] = 1;
    bucket_used[flow_bucket[f]] = 1;
    flows[f] = candidate;
    add_pasid(candidate, 8'h01, f == HEAVY ? 1023 : 64, 0);

    // Price the flow's job shape with the model's cost function
    code = default_code(shape_k[f]);
    code.half_iters = shape_h[f];
    code.window = shape_w[f];
    build_words(code, 0, 0, 0, 0, 0, words);
    for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, words[i]);
    flow_cost[f] = lgz_model_cost();
    $display("[%0d] fair_dual: pasid %h bucket %0d, K %0d H %0d W %0d, cost %0d, %0d jobs", cycle,
             flows[f], flow_bucket[f], shape_k[f], shape_h[f], shape_w[f], flow_cost[f],
             (f == HEAVY ? 10 : 1) * (OFFERED + flow_cost[f] - 1) / flow_cost[f]);
  end

  // Hold the decoder with jobs whose input is never translated, until one stays queued
  depth = 0;
  depth_second = 0;
  start = cycle;
  code  = default_code(40);
  code.window = 16;
  code.half_iters = 2;
  while (depth[9:0] + depth_second[9:0] == 0 && blockers.size() < 24) begin
    id = submit(PASID_HOLD, 1 + blockers.size() % 2, code, LLR_CODEWORD);
    for (
        longint unsigned page = jobs[id].in_va >> 12;
        page <= (jobs[id].in_va + jobs[id].in_len - 1) >> 12;
        page++
    )
    xlate.hold_page(PASID_HOLD, page);
    blockers.push_back(id);
    if (blockers.size() < JOB_TABLE_SIZE) continue;
    wait_accepted(id);
    repeat (150) @(posedge clk);
    apb.read(REG_WQ_DEPTH + 16, depth);
    apb.read(REG_WQ_DEPTH + 32, depth_second);
  end
  if (depth[9:0] + depth_second[9:0] == 0)
    fail("fair_dual: the decoder still takes jobs with 24 blocked");
  $display("[%0d] fair_dual: decoder held by %0d jobs of queues 1 and 2, %0d still queued", cycle,
           blockers.size(), depth[9:0] + depth_second[9:0]);

  // Queue every flow's jobs
  for (int f = 0; f < FLOWS; f++) begin
    for (int n = 0; n < (f == HEAVY ? 10 : 1) * (OFFERED + flow_cost[f] - 1) / flow_cost[f]; n++)
    begin
      code = default_code(shape_k[f]);
      code.half_iters = shape_h[f];
      code.window = shape_w[f];
      id = submit(flows[f], 0, code, LLR_CODEWORD);
      flow_jobs[f].push_back(id);
    end
  end
  foreach (flow_jobs[f, n]) wait_accepted(flow_jobs[f][n]);
  apb.read(REG_WQ_DEPTH, depth);
  $display("[%0d] fair_dual: %0d jobs queued on queue 0, releasing the decoder", cycle, depth[9:0]);
  queued = 0;
  foreach (flow_jobs[f]) queued += flow_jobs[f].size();
  if (depth[9:0] != queued)
    fail($sformatf("fair_dual: %0d jobs queued on queue 0 before the release, expected %0d",
                   depth[9:0], queued));
  read_pipe_stats(earlier);
  xlate.release_pages();

  // Wait for every light flow, then stop the heavy one
  foreach (flow_jobs[f, n]) if (f != HEAVY) wait_job(flow_jobs[f][n]);
  read_pipe_stats(later);
  show_pipe_stats("fair_dual", earlier, later);
  foreach (flow_jobs[f, n]) begin
    if (f == HEAVY && jobs[flow_jobs[f][n]].state != JOB_DONE) jobs[flow_jobs[f][n]].allow_aborted = 1;
  end
  row = pasid_set(flows[HEAVY]) * 4;
  run_abort(0, row, taken, done);
  wait_all_done();
  release_target(0, row);

  // Find the dispatch of the last job of the first flow to run out
  window_end = 0;
  for (int f = 0; f < FLOWS; f++) begin
    if (f == HEAVY) continue;
    last_read = 0;
    for (int n = 0; n < flow_jobs[f].size(); n++) begin
      id = flow_jobs[f][n];
      if (!pipe_first_read.exists(id)) fail($sformatf("fair_dual: no input read seen for job %0d", id));
      else if (pipe_first_read[id] > last_read) last_read = pipe_first_read[id];
    end
    if (window_end == 0 || last_read < window_end) window_end = last_read;
  end

  // Sum each flow's decoder time up to that dispatch
  sum = 0;
  squares = 0;
  for (int f = 0; f < FLOWS; f++) begin
    served[f] = 0;
    served_jobs[f] = 0;
    for (int n = 0; n < flow_jobs[f].size(); n++) begin
      id = flow_jobs[f][n];
      if (!pipe_first_read.exists(id) || pipe_first_read[id] > window_end) continue;
      if (jobs[id].state != JOB_DONE || jobs[id].status != ST_OK) continue;
      served[f] += jobs[id].record[4];
      served_jobs[f]++;
    end
    sum += real'(served[f]);
    squares += real'(served[f]) * real'(served[f]);
    $display("fair_dual: pasid %h had %0d jobs, %0d decoder cycles, while every flow was backlogged",
             flows[f], served_jobs[f], served[f]);
  end
  jain = squares > 0 ? sum * sum / (FLOWS * squares) : 0.0;
  $display("fair_dual: window of %0d cycles after the release, Jain's index %0.4f, %0d simulated cycles in all",
           window_end - earlier.at, jain, cycle);
  if (jain < 0.95)
    fail($sformatf("fair_dual: Jain's index %0.4f is below 0.95", jain));
  else cover_hit("fair_dual");
  finish_test();
endtask
