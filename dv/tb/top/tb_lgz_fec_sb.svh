// Scoreboard, job set-up and configuration

// QPP coefficients f1, f2 of the 188 LTE sizes, in size order
// verilog_format: off
localparam int QPP_TABLE[188][2] = '{
      '{3, 10}, '{7, 12}, '{19, 42}, '{7, 16}, '{7, 18}, '{11, 20},
      '{5, 22}, '{11, 24}, '{7, 26}, '{41, 84}, '{103, 90}, '{15, 32},
      '{9, 34}, '{17, 108}, '{9, 38}, '{21, 120}, '{101, 84}, '{21, 44},
      '{57, 46}, '{23, 48}, '{13, 50}, '{27, 52}, '{11, 36}, '{27, 56},
      '{85, 58}, '{29, 60}, '{33, 62}, '{15, 32}, '{17, 198}, '{33, 68},
      '{103, 210}, '{19, 36}, '{19, 74}, '{37, 76}, '{19, 78}, '{21, 120},
      '{21, 82}, '{115, 84}, '{193, 86}, '{21, 44}, '{133, 90}, '{81, 46},
      '{45, 94}, '{23, 48}, '{243, 98}, '{151, 40}, '{155, 102}, '{25, 52},
      '{51, 106}, '{47, 72}, '{91, 110}, '{29, 168}, '{29, 114}, '{247, 58},
      '{29, 118}, '{89, 180}, '{91, 122}, '{157, 62}, '{55, 84}, '{31, 64},
      '{17, 66}, '{35, 68}, '{227, 420}, '{65, 96}, '{19, 74}, '{37, 76},
      '{41, 234}, '{39, 80}, '{185, 82}, '{43, 252}, '{21, 86}, '{155, 44},
      '{79, 120}, '{139, 92}, '{23, 94}, '{217, 48}, '{25, 98}, '{17, 80},
      '{127, 102}, '{25, 52}, '{239, 106}, '{17, 48}, '{137, 110}, '{215, 112},
      '{29, 114}, '{15, 58}, '{147, 118}, '{29, 60}, '{59, 122}, '{65, 124},
      '{55, 84}, '{31, 64}, '{17, 66}, '{171, 204}, '{67, 140}, '{35, 72},
      '{19, 74}, '{39, 76}, '{19, 78}, '{199, 240}, '{21, 82}, '{211, 252},
      '{21, 86}, '{43, 88}, '{149, 60}, '{45, 92}, '{49, 846}, '{71, 48},
      '{13, 28}, '{17, 80}, '{25, 102}, '{183, 104}, '{55, 954}, '{127, 96},
      '{27, 110}, '{29, 112}, '{29, 114}, '{57, 116}, '{45, 354}, '{31, 120},
      '{59, 610}, '{185, 124}, '{113, 420}, '{31, 64}, '{17, 66}, '{171, 136},
      '{209, 420}, '{253, 216}, '{367, 444}, '{265, 456}, '{181, 468}, '{39, 80},
      '{27, 164}, '{127, 504}, '{143, 172}, '{43, 88}, '{29, 300}, '{45, 92},
      '{157, 188}, '{47, 96}, '{13, 28}, '{111, 240}, '{443, 204}, '{51, 104},
      '{51, 212}, '{451, 192}, '{257, 220}, '{57, 336}, '{313, 228}, '{271, 232},
      '{179, 236}, '{331, 120}, '{363, 244}, '{375, 248}, '{127, 168}, '{31, 64},
      '{33, 130}, '{43, 264}, '{33, 134}, '{477, 408}, '{35, 138}, '{233, 280},
      '{357, 142}, '{337, 480}, '{37, 146}, '{71, 444}, '{71, 120}, '{37, 152},
      '{39, 462}, '{127, 234}, '{39, 158}, '{39, 80}, '{31, 96}, '{113, 902},
      '{41, 166}, '{251, 336}, '{43, 170}, '{21, 86}, '{43, 174}, '{45, 176},
      '{45, 178}, '{161, 120}, '{89, 182}, '{323, 184}, '{47, 186}, '{23, 94},
      '{47, 190}, '{263, 480}
};
// verilog_format: on

// Code block parameters
typedef struct {
  int opcode;
  int k;
  int f;
  int e;
  int k0;
  int ncb;
  int half_iters;
  int window;
  int f1;
  int f2;
  bit overlap;
  bit out_llr;
  bit harq_in;
  bit harq_out;
  bit irq;
  int stop;
  bit tb;
  bit tb_first;
  bit tb_last;
  bit cb_crc24b;
  int tb_ctx;
  int vector;
  int reserved_word;
  logic [31:0] reserved_bits;
  bit crc_attach;
  bit block_on_fault;
} code_t;

typedef enum int {
  JOB_POSTED,
  JOB_ACCEPTED,
  JOB_DONE,
  JOB_DROPPED,
  JOB_LOST
} job_state_t;

typedef struct {
  int unsigned pasid;
  int unsigned wq;
  bit priv;
  bit deferrable;
  code_t code;
  logic [31:0] words[16];
  longint unsigned in_va;
  longint unsigned harq_va;
  longint unsigned out_va;
  longint unsigned rec_va;
  longint unsigned rec_pa;
  int unsigned in_len;
  int unsigned harq_len;
  int unsigned out_alloc;
  job_state_t state;
  int bus_error_stream;
  int expect_status;
  bit allow_aborted;
  bit big_pages;
  bit no_record;
  longint post_cycle;
  longint accept_cycle;
  longint record_cycle;
  int unsigned input_reads;
  logic [31:0] record[8];
  int status;
  bit dispatched;
  bit dec_engine;
  int unsigned dispatch_seq;
  longint dispatch_cycle;
  bit checked;
  longint lost_cycle;
  byte unsigned rec_snapshot[32];
  bit pr_enable_seen;
  int unsigned pr_seen;
  int unsigned pr_write_seen;
  bit pr_shared;
} job_t;

// Decode jobs, context closes and command ends in dispatch order, not yet run in the model
typedef struct {
  bit close;
  bit unblock;
  int unsigned id;
  int unsigned pasid;
} model_step_t;

// Jobs that a test may hold in the job table before one stays queued, above its 16 entries
localparam int BLOCKERS_MAX = 18;

// Places of the job table that the decode jobs of one scheduler bucket may hold
localparam int BUCKET_HOLD_MAX = 8;

// Input LLR patterns
localparam int LLR_CODEWORD = 0;
localparam int LLR_RANDOM = 1;
localparam int LLR_STRONG = 2;
localparam int LLR_NOISY = 3;
int noisy_mean = 4;

job_t jobs[int unsigned];
int unsigned cover_hits[string];
int unsigned next_job_id = 1;
int unsigned rec_owner[longint unsigned];
int unsigned rec_parts_left[int unsigned];
int unsigned input_owner[longint unsigned];
int fill_pipe[int unsigned];
int unsigned page_owner[longint unsigned];
int unsigned vpage_owner[page_key_t];
longint unsigned pa_vpage[longint unsigned];
int unsigned record_unaligned_percent;
int unsigned order_q[string][$];
model_step_t model_steps[$];
int unsigned dispatch_order[$];
int unsigned dispatch_count;
int unsigned late_records;
int unsigned row_pasid[int unsigned];

// Find the job whose input starts at an address
function automatic int unsigned job_of_input(int unsigned pasid, longint unsigned addr);
  foreach (jobs[id]) if (jobs[id].pasid == pasid && jobs[id].in_va == addr) return id;
  return 0;
endfunction

// Record word 0 bits that a test leaves free, by job
logic [31:0] record_word0_free[int unsigned];

// Count events for the statistics
int unsigned count_accepted;
int unsigned count_dropped;
int unsigned count_records;
int unsigned count_desc_error;
int unsigned count_fault;
int unsigned count_half_iters;
int unsigned count_ok;
int unsigned count_aborted;

// Decoder statistics: decodes surely started, decodes that may have started
// (ABORTED, or an error on the HARQ write), engine cycles of OK decodes, and
// the cycles from dispatch to record that bound the busy time
int unsigned count_dec_started;
int unsigned count_dec_unsure;
longint unsigned sum_ok_cycles;
longint unsigned sum_held_cycles;

// Page requests: pr_enable of each work queue as written, the agent's counts at the last
// clear, and whether the test checks the page request statistics at its end
bit wq_pr_enable[8];
int unsigned pr_sent_base;
int unsigned pr_failed_base;
bit check_pr_stats;

// Streams that wait for a page: from the page request to its response, the stream may issue
// nothing at or past its faulting page
typedef struct {
  int unsigned id;
  logic [3:0] tag;
  bit write;
  longint unsigned vpn;
  longint unsigned last;
} pr_wait_t;
pr_wait_t pr_waits[$];

// Portal responses before the last reset, by the interface rules
int unsigned refused_base;
int unsigned malformed_base;
int unsigned dropped_base;

function automatic string thread_name(int unsigned pasid, int unsigned wq);
  return $sformatf("%05h/%0d", pasid, wq);
endfunction

// LTE code block sizes
function automatic int k_size(int index);
  if (index < 60) return 40 + 8 * index;
  if (index < 92) return 512 + 16 * (index - 59);
  if (index < 124) return 1024 + 32 * (index - 91);
  return 2048 + 64 * (index - 123);
endfunction

function automatic int k_index(int k);
  for (int i = 0; i < 188; i++) if (k_size(i) == k) return i;
  return -1;
endfunction

function automatic int lanes_of(int k);
  if (k % 32 == 0) return 16;
  if (k % 16 == 0) return 8;
  return 4;
endfunction

function automatic int rows_of(int k);
  return (k + 4 + 31) / 32;
endfunction

// Check that f1, f2 give a permutation whose lanes never share a bank
function automatic bit qpp_ok(int k, int f1, int f2);
  bit seen[];
  int lanes;
  int sub;
  longint unsigned value;
  bit banks[16];
  seen  = new[k];
  lanes = lanes_of(k);
  sub   = k / lanes;
  for (int x = 0; x < k; x++) begin
    value = (longint'(f1) * x + longint'(f2) * x * x) % k;
    if (seen[value]) return 0;
    seen[value] = 1;
  end
  for (int r = 0; r < sub; r++) begin
    foreach (banks[i]) banks[i] = 0;
    for (int lane = 0; lane < lanes; lane++) begin
      value = (longint'(f1) * (lane * sub + r) + longint'(f2) * (lane * sub + r) * (lane * sub + r)) % k;
      if (banks[value/sub]) return 0;
      banks[value/sub] = 1;
    end
  end
  return 1;
endfunction

// Find NULL buffer positions
localparam int COLUMN_PERM[32] = '{
    0,
    16,
    8,
    24,
    4,
    20,
    12,
    28,
    2,
    18,
    10,
    26,
    6,
    22,
    14,
    30,
    1,
    17,
    9,
    25,
    5,
    21,
    13,
    29,
    3,
    19,
    11,
    27,
    7,
    23,
    15,
    31
};

function automatic bit cb_null(int k, int f, int i);
  int rows;
  int dummies;
  int kpi;
  int index;
  int stream;
  int y;
  rows = rows_of(k);
  kpi = 32 * rows;
  dummies = kpi - (k + 4);
  if (i < kpi) begin
    stream = 0;
    index  = i;
  end else begin
    stream = 1 + ((i - kpi) & 1);
    index  = (i - kpi) >> 1;
  end
  if (stream < 2) y = 32 * (index % rows) + COLUMN_PERM[index/rows];
  else y = (COLUMN_PERM[index/rows] + 32 * (index % rows) + 1) % kpi;
  if (y < dummies) return 1;
  return stream < 2 && y - dummies < f;
endfunction

function automatic int non_null_below(int k, int f, int ncb);
  int count;
  for (int i = 0; i < ncb; i++) if (!cb_null(k, f, i)) count++;
  return count;
endfunction

// Build a valid rate-1/3 job
function automatic code_t default_code(int k, int f = 0);
  code_t code;
  int index;
  index = k_index(k);
  code.opcode = OP_DECODE;
  code.k = k;
  code.f = f;
  code.ncb = 3 * 32 * rows_of(k);
  code.e = non_null_below(k, f, code.ncb);
  code.k0 = 2 * rows_of(k);
  code.half_iters = 8;
  code.window = 32;
  code.f1 = index >= 0 ? QPP_TABLE[index][0] : 3;
  code.f2 = index >= 0 ? QPP_TABLE[index][1] : 10;
  code.overlap = 0;
  code.out_llr = 0;
  code.harq_in = 0;
  code.harq_out = 0;
  code.irq = 0;
  code.stop = 0;
  code.tb = 0;
  code.tb_first = 0;
  code.tb_last = 0;
  code.cb_crc24b = 0;
  code.tb_ctx = 0;
  code.vector = 0;
  code.reserved_word = 0;
  code.reserved_bits = 0;
  code.crc_attach = 0;
  code.block_on_fault = 0;
  return code;
endfunction

// Compute k0 of a redundancy version
function automatic int k0_of(int k, int ncb, int rv);
  int rows;
  rows = rows_of(k);
  return rows * (2 * ((ncb + 8 * rows - 1) / (8 * rows)) * rv + 2);
endfunction

function automatic int out_bytes_of(code_t code);
  return code.out_llr ? code.k - code.f : (code.k - code.f + 7) / 8;
endfunction

// Pack descriptor words
function automatic void build_words(code_t code, logic [31:0] tag, longint unsigned in_va,
                                    longint unsigned harq_va, longint unsigned out_va,
                                    longint unsigned rec_va, output logic [31:0] words[16]);
  foreach (words[i]) words[i] = 0;
  words[0] = code.opcode[7:0] | code.overlap << 8 | code.out_llr << 9 | code.harq_in << 10 |
        code.harq_out << 11 | code.irq << 12 | code.block_on_fault << 13 | code.stop[1:0] << 16 |
        code.tb_first << 18 |
        code.tb_last << 19 | code.cb_crc24b << 20 | code.crc_attach << 21 | code.tb << 22 |
        code.tb_ctx[3:0] << 24;
  words[1] = code.k[12:0] | code.f[5:0] << 16 | code.half_iters[4:0] << 24;
  words[2] = code.f1[12:0] | code.f2[12:0] << 16;
  words[3] = code.e[16:0] | code.window[6:0] << 24;
  words[4] = code.k0[14:0] | code.ncb[14:0] << 16;
  words[5] = code.vector[10:0];
  words[6] = tag;
  words[8] = in_va[31:0];
  words[9] = in_va[63:32];
  words[10] = harq_va[31:0];
  words[11] = harq_va[63:32];
  words[12] = out_va[31:0];
  words[13] = out_va[63:32];
  words[14] = rec_va[31:0];
  words[15] = rec_va[63:32];
  words[code.reserved_word] |= code.reserved_bits;
endfunction

function automatic logic [511:0] pack_words(logic [31:0] words[16]);
  logic [511:0] descriptor;
  foreach (words[i]) descriptor[32*i+:32] = words[i];
  return descriptor;
endfunction

// Write host and model memory
function automatic void host_write8(int unsigned pasid, longint unsigned va, byte unsigned value);
  va_write8(pasid, va, value);
  lgz_model_mem_write8(pasid, va, value);
endfunction

function automatic byte llr_value(int mode);
  int value;
  case (mode)
    LLR_CODEWORD: value = 8 + $urandom_range(16, 0) - 8 + $urandom_range(16, 0) - 8;
    LLR_STRONG: value = 20 + $urandom_range(16, 0) - 8;
    LLR_NOISY: value = noisy_mean + $urandom_range(16, 0) - 8 + $urandom_range(16, 0) - 8;
    default: value = $urandom_range(255, 0) - 128;
  endcase
  if (value > 127) value = 127;
  if (value < -128) value = -128;
  return byte'(value);
endfunction

function automatic void fill_llr(int unsigned pasid, longint unsigned va, int unsigned count,
                                 int mode);
  for (int unsigned i = 0; i < count; i++) host_write8(pasid, va + i, llr_value(mode));
endfunction

function automatic void own_pages(int unsigned id, int unsigned pasid, longint unsigned va,
                                  longint unsigned length);
  longint unsigned pa;
  for (longint unsigned page = va >> 12; page <= (va + length - 1) >> 12; page++) begin
    if (va_to_pa(pasid, page << 12, pa)) begin
      page_owner[pa>>12] = id;
      pa_vpage[pa>>12] = page;
    end
    vpage_owner[key(pasid, page)] = id;
  end
endfunction

// Map buffers and post the job
function automatic int unsigned submit(
    int unsigned pasid, int unsigned wq, code_t code, int llr_mode = LLR_CODEWORD,
    bit deferrable = 1, bit priv = 0, longint unsigned harq_va = 0, longint unsigned in_va = 0,
    bit harq_random = 0, bit big_pages = 0, bit send = 1);
  job_t job;
  int unsigned id;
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

  if (code.k > 0 && code.k <= 6144 && k_index(code.k) >= 0 && !qpp_ok(code.k, code.f1, code.f2))
    $display(
        "note: job %0d uses f1 %0d f2 %0d, not a contention-free QPP for K %0d",
        id,
        code.f1,
        code.f2,
        code.k
    );

  // Fill the input LLRs
  job.in_len = code.e > 0 ? code.e : 1;
  if (in_va != 0) job.in_va = in_va;
  else begin
    job.in_va = alloc_buffer(pasid, job.in_len, big_pages, 0, 1, 0);
    fill_llr(pasid, job.in_va, job.in_len, llr_mode);
  end

  // Fill the HARQ image
  job.harq_len = 3 * (code.k > 0 && code.k <= 6144 ? code.k : 40) + 12;
  if (harq_va != 0) job.harq_va = harq_va;
  else begin
    job.harq_va = alloc_buffer(pasid, job.harq_len, big_pages);
    for (int unsigned i = 0; i < job.harq_len; i++) begin
      host_write8(pasid, job.harq_va + i, harq_random ? llr_value(LLR_RANDOM) : 8'h00);
    end
  end

  // Fill output and guard band
  out_len = code.k > code.f && code.k <= 6144 ? out_bytes_of(code) : 8;
  job.out_alloc = out_len + 64;
  job.out_va = alloc_buffer(pasid, job.out_alloc, big_pages);
  for (int unsigned i = 0; i < job.out_alloc; i++) host_write8(pasid, job.out_va + i, 8'hA5);

  // Place the record inside one page, 32-byte aligned unless asked otherwise
  job.rec_va = alloc_buffer(pasid, 4096, 0, 1);
  if ($urandom_range(99, 0) < record_unaligned_percent) job.rec_va += $urandom_range(4064, 0);
  else job.rec_va += 32 * $urandom_range(127, 0);
  for (int unsigned i = 0; i < 32; i++) va_write8(pasid, job.rec_va + i, 8'h5A);
  void'(va_to_pa(pasid, job.rec_va, job.rec_pa));
  rec_owner[(job.rec_pa+31)>>6] = id;

  // Note the owner of every page, for the PASID and privilege checks
  own_pages(id, pasid, job.in_va, job.in_len);
  own_pages(id, pasid, job.harq_va, job.harq_len);
  own_pages(id, pasid, job.out_va, job.out_alloc);
  own_pages(id, pasid, job.rec_va, 32);
  for (
      longint unsigned page = job.in_va >> 12; page <= (job.in_va + job.in_len - 1) >> 12; page++
  ) begin
    longint unsigned pa;
    if (va_to_pa(pasid, page << 12, pa)) input_owner[pa>>12] = id;
  end

  build_words(code, 32'hC0DE_0000 | id, job.in_va, job.harq_va, job.out_va, job.rec_va, job.words);
  jobs[id] = job;
  order_note_job(id);
  if (send)
    portal.post(id, pasid, priv, deferrable, wq, pack_words(job.words), 64 * $urandom_range(63, 0));
  return id;
endfunction

// Compare record words
function automatic void compare_record(int unsigned id, logic [31:0] expected[8],
                                       logic [31:0] mask[8]);
  for (int i = 0; i < 8; i++) begin
    if ((jobs[id].record[i] & mask[i]) !== (expected[i] & mask[i])) begin
      fail($sformatf(
           "record: job %0d (pasid %h wq %0d K %0d E %0d) word %0d is %h, expected %h (mask %h)",
           id,
           jobs[id].pasid,
           jobs[id].wq,
           jobs[id].code.k,
           jobs[id].code.e,
           i,
           jobs[id].record[i],
           expected[i],
           mask[i]
           ));
    end
  end
endfunction

// Compare a buffer with the reference model's memory
function automatic int unsigned compare_buffer(int unsigned id, string name, longint unsigned va,
                                               int unsigned length);
  int unsigned  mismatches;
  byte unsigned seen;
  byte unsigned expected;
  for (int unsigned i = 0; i < length; i++) begin
    seen = va_read8(jobs[id].pasid, va + i);
    expected = byte'(lgz_model_mem_read8(jobs[id].pasid, va + i));
    if (seen !== expected) begin
      mismatches++;
      if (mismatches <= 8) begin
        fail($sformatf(
             "%s: job %0d (K %0d F %0d E %0d) byte %0d is %h, expected %h",
             name,
             id,
             jobs[id].code.k,
             jobs[id].code.f,
             jobs[id].code.e,
             i,
             seen,
             expected
             ));
      end
    end
  end
  if (mismatches > 8)
    fail($sformatf("%s: job %0d has %0d mismatching bytes", name, id, mismatches));
  return mismatches;
endfunction

// Tell whether two HARQ images overlap, modulo 2^64
function automatic bit harq_overlap(int unsigned id, int unsigned other);
  return jobs[other].harq_va - jobs[id].harq_va < 64'(jobs[id].harq_len) ||
      jobs[id].harq_va - jobs[other].harq_va < 64'(jobs[other].harq_len);
endfunction

// Find a later job on an image that overlaps this one
function automatic int unsigned harq_shared_with(int unsigned id);
  foreach (jobs[other]) begin
    if (other != id && harq_overlap(id, other) &&
          jobs[other].pasid == jobs[id].pasid &&
          (jobs[other].state == JOB_ACCEPTED || jobs[other].state == JOB_POSTED ||
           (jobs[other].state == JOB_DONE && !jobs[other].checked)))
      return other;
  end
  return 0;
endfunction

function automatic void cover_hit(string name);
  if (!cover_hits.exists(name)) cover_hits[name] = 0;
  cover_hits[name]++;
endfunction

// Count cover points of a record
function automatic void cover_record(job_t job, int status);
  int done;
  done = job.record[0][28:24];
  if (job.code.opcode == OP_ENCODE) begin
    cover_encode(job, status);
    return;
  end
  case (status)
    ST_OK: begin
      cover_hit($sformatf("lanes_%0d", lanes_of(job.code.k)));
      cover_hit(job.code.out_llr ? "output_llr" : "output_hard");
      if (job.code.f % 8 != 0) cover_hit("filler_not_byte_aligned");
      if (job.code.e < job.code.k) cover_hit("e_below_k");
      if (job.code.e > non_null_below(job.code.k, job.code.f, job.code.ncb)) cover_hit("e_repeats");
      if (job.code.ncb < 3 * 32 * rows_of(job.code.k)) cover_hit("ncb_limited");
      if (job.code.harq_in) cover_hit("harq_in");
      if (job.code.harq_out) cover_hit("harq_out");
      cover_hit(job.code.overlap ? "overlap_on" : "overlap_off");
      if (job.code.stop != 0 && done < job.code.half_iters) begin
        cover_hit($sformatf("stop_%0d_early", job.code.stop));
        if (done % 2 == 0) cover_hit($sformatf("stop_%0d_interleaved_half", job.code.stop));
        if (done % 2 == 0 && job.code.overlap) cover_hit("crc_pass_interleaved_overlap");
      end
      if (job.record[0][16+FLAG_STOP_FAIL]) cover_hit("stop_fail");
      if (job.record[0][16+FLAG_TB_CRC_PASS]) cover_hit("tb_crc_pass");
      if (job.code.tb && (!job.code.tb_first || !job.code.tb_last)) cover_hit("tb_multi_cb");
      if (job.code.irq) cover_hit("irq");
      if (job.big_pages) cover_hit("pages_2m");
      if (job.priv) cover_hit("privileged");
      if (job.rec_va % 32 != 0) cover_hit("record_unaligned");
    end
    ST_DESC_ERROR: cover_hit($sformatf("desc_error_%0d", job.record[0][15:8]));
    ST_FAULT: cover_hit($sformatf("fault_stream_%0d", job.record[0][15:8]));
    ST_BUS_ERROR: cover_hit($sformatf("bus_error_stream_%0d", job.record[0][15:8]));
    default: cover_hit($sformatf("status_%0d", status));
  endcase
endfunction

// Take a landed record: state, order per flow and interrupt. A decode job is
// checked against the model once every decode job dispatched before it is
// checked, an encode job at once.
function automatic void record_landed(int unsigned id, write_event_t event_info);
  string thread;
  job_t  job;
  job = jobs[id];
  thread = thread_name(job.pasid, job.wq);

  case (job.state)
    JOB_DONE: begin
      fail($sformatf("record: second record for job %0d", id));
      return;
    end
    JOB_DROPPED: begin
      fail($sformatf("record: record for dropped write of job %0d", id));
      return;
    end
    JOB_POSTED: begin
      fail($sformatf("record: record for job %0d whose portal write was not accepted", id));
      return;
    end
    JOB_LOST: begin
      late_records++;
      fail($sformatf(
           "record: job %0d, abandoned by the reset at cycle %0d, wrote a record at cycle %0d",
           id,
           job.lost_cycle,
           cycle
           ));
      return;
    end
    default: ;
  endcase

  if (event_info.resp != 2'b00) begin
    $display("[%0d] record of job %0d got response %0d", cycle, id, event_info.resp);
  end

  // Submission order per PASID and work queue, and no order between flows
  if (order_q[thread].size() == 0 || order_q[thread][0] != id) begin
    fail($sformatf(
         "order: record of job %0d on %s came before job %0d",
         id,
         thread,
         order_q[thread].size() ? order_q[thread][0] : 0
         ));
    for (int i = 0; i < order_q[thread].size(); i++) begin
      if (order_q[thread][i] == id) begin
        order_q[thread].delete(i);
        break;
      end
    end
  end else void'(order_q[thread].pop_front());

  for (int i = 0; i < 8; i++) begin
    for (int b = 0; b < 4; b++) job.record[i][8*b+:8] = va_read8(job.pasid, job.rec_va + 4 * i + b);
  end
  job.record_cycle = cycle;
  job.state = JOB_DONE;
  job.status = job.record[0][7:0];
  jobs[id] = job;

  if (job.no_record) fail($sformatf("record: job %0d wrote a record to a denied page", id));
  if (job.code.irq) irq.expect_irq(job.code.vector[10:0], job.pasid[19:0], event_info.time_done);
  if (job.dispatched && job.dec_engine) begin
    model_drain();
    return;
  end

  // Every job passes the dispatch interface, a queued job aborted by a command too
  if (FOLLOW_DISPATCH && !job.dispatched && job.status != ST_ABORTED)
    fail($sformatf("record: job %0d has a record but was never dispatched", id));
  check_record(id);
endfunction

// Run the model on the jobs whose turn has come, in dispatch order
function automatic void model_drain();
  model_step_t step;
  while (model_steps.size() != 0) begin
    step = model_steps[0];
    if (step.unblock) lgz_model_release_rows();
    else if (step.close) lgz_model_close_contexts(step.pasid);
    else if (jobs[step.id].state == JOB_DONE) check_record(step.id);
    else if (jobs[step.id].no_record && jobs[step.id].state == JOB_ACCEPTED)
      model_run_only(step.id);
    else if (jobs[step.id].state != JOB_LOST) break;
    void'(model_steps.pop_front());
  end
endfunction

// Keep the model's state for a job whose record page is denied
function automatic void model_run_only(int unsigned id);
  for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, jobs[id].words[i]);
  void'(lgz_model_run(jobs[id].pasid, jobs[id].wq));
  jobs[id].checked = 1;
endfunction

// Note an abort of a PASID's row, which closes its TB contexts for every later dispatch
function automatic void note_row_abort(int unsigned pasid);
  model_steps.push_back('{close: 1, unblock: 0, id: 0, pasid: pasid});
  if (model_steps.size() == 1) model_drain();
endfunction

// Note a command, which ends the block of the previous one
function automatic void note_command();
  model_steps.push_back('{close: 0, unblock: 1, id: 0, pasid: 0});
  if (model_steps.size() == 1) model_drain();
endfunction

// Take every command and row abort that a test writes to CMD, and follow pr_enable and
// PR_ALLOC as they are written
always @(posedge clk) begin
  logic [7:0] row;
  bit written;
  row = pwdata[15:8];
  written = rst_n && psel && penable && pready && pwrite && !pslverr;
  if (written && paddr[11:2] == REG_CMD[11:2]) begin
    note_command();
    if (pwdata[1:0] == 2'd1 && !pwdata[2] && row_pasid.exists(row)) note_row_abort(row_pasid[row]);
  end
  if (written && paddr[11:7] == 5'b00010 && paddr[3:2] == 2'd0)
    wq_pr_enable[paddr[6:4]] = pwdata[2];
  if (written && paddr[11:2] == REG_PR_ALLOC[11:2]) xlate.pr_alloc = pwdata[3:0];
  if (!rst_n) foreach (wq_pr_enable[q]) wq_pr_enable[q] = 0;
end

// Find the job whose stream of this tag covers a page request's page
function automatic void note_page_request(logic [3:0] tag, logic [19:0] pasid, logic priv,
                                          logic [51:0] vpn, logic write);
  longint unsigned first;
  longint unsigned length;
  int unsigned found;
  int stream;
  bit encoder;
  encoder = tag == 4'd4 || tag == 4'd5;
  stream = encoder ? (tag == 4'd4 ? 0 : 3) : int'(tag[1:0]);
  found = 0;
  foreach (jobs[id]) begin
    if (found != 0) break;
    if (jobs[id].state != JOB_ACCEPTED || jobs[id].pasid[19:0] != pasid) continue;
    if ((jobs[id].code.opcode == OP_ENCODE) != encoder) continue;
    case (stream)
      0: begin
        first  = jobs[id].in_va;
        length = jobs[id].in_len;
      end
      1, 2: begin
        first  = jobs[id].harq_va;
        length = jobs[id].harq_len;
        if (stream == 1 ? !jobs[id].code.harq_in : !jobs[id].code.harq_out) length = 0;
      end
      default: begin
        first  = jobs[id].out_va;
        length = encoder ? (jobs[id].code.e + 7) / 8 : out_bytes_of(jobs[id].code);
      end
    endcase
    if (length == 0 || vpn < first >> 12 || vpn > (first + length - 1) >> 12) continue;

    // Pass over a job whose stream of this kind already waits, as when two jobs share a page
    if (stream_waits(id, tag)) continue;
    found = id;
  end
  if (found == 0) begin
    fail($sformatf("page request: tag %0d for vpn %h of pasid %h matches no stream of a job", tag,
                   vpn, pasid));
    return;
  end
  jobs[found].pr_seen++;
  if (write) jobs[found].pr_write_seen++;
  pr_waits.push_back('{id: found, tag: tag, write: write, vpn: vpn, last: (first + length - 1) >> 12});
  $display("[%0d] page request tag %0d of job %0d, vpn %h %s", cycle, tag, found, vpn,
           write ? "write" : "read");
  if (!jobs[found].code.block_on_fault)
    fail($sformatf("page request: tag %0d for job %0d, which has no block_on_fault", tag, found));
  if (priv !== jobs[found].priv)
    fail($sformatf("page request: tag %0d carries priv %b, job %0d has %b", tag, priv, found,
                   jobs[found].priv));
endfunction

// Find the undispatched job that a descriptor belongs to, or 0
function automatic int unsigned job_of_descriptor(logic [511:0] desc, logic [19:0] pasid);
  foreach (jobs[id]) begin
    if (!jobs[id].dispatched && jobs[id].pasid[19:0] == pasid && pack_words(jobs[id].words) == desc)
      return id;
  end
  return 0;
endfunction

// Note a dispatch seen on the scheduler to job unit interface
function automatic void note_dispatch(logic [511:0] desc, logic [19:0] pasid, bit decoder);
  logic [31:0] tag;
  int unsigned id;
  tag = desc[6*32+:32];
  id  = tag[15:0];

  // Leave raw portal writes, which the scoreboard does not follow. A job's tag holds its
  // number in bits 15:0, and a job that a test gave another tag is found by its descriptor.
  if (!jobs.exists(id) || jobs[id].words[6] != tag || jobs[id].pasid[19:0] != pasid)
    id = job_of_descriptor(desc, pasid);
  if (id == 0) return;
  if (jobs[id].dispatched) begin
    fail($sformatf("dispatch: job %0d dispatched a second time", id));
    return;
  end
  jobs[id].dispatched = 1;
  jobs[id].dec_engine = decoder;
  jobs[id].dispatch_seq = dispatch_count++;
  jobs[id].dispatch_cycle = cycle;
  jobs[id].pr_enable_seen = wq_pr_enable[jobs[id].wq];
  dispatch_order.push_back(id);
  if (decoder) begin
    model_steps.push_back('{close: 0, unblock: 0, id: id, pasid: 0});
  end
endfunction

// Sort jobs in dispatch order
function automatic void rank_by_dispatch(string test, int unsigned ids[$],
                                         ref int unsigned order[$]);
  order.delete();
  foreach (ids[i]) begin
    if (!jobs[ids[i]].dispatched) fail($sformatf("%s: job %0d was never dispatched", test, ids[i]));
    else order.push_back(ids[i]);
  end
  order.sort() with (jobs[item].dispatch_seq);
endfunction

// Compare a record and the job's data with the model
function automatic void check_record(int unsigned id);
  logic [31:0] expected[8];
  logic [31:0] mask[8];
  int status;
  int unsigned later;
  int end_status;
  int end_stream;
  job_t job;
  job = jobs[id];

  // Impose the ends that the test caused: an abort, or an error response on a stream
  end_status = ST_OK;
  end_stream = 0;
  if (job.record[0][7:0] == ST_ABORTED && job.allow_aborted) end_status = ST_ABORTED;
  else if (job.bus_error_stream != 0) begin
    end_status = ST_BUS_ERROR;
    end_stream = job.bus_error_stream;
  end
  for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, job.words[i]);
  lgz_model_set_pr_enable(job.wq, FOLLOW_DISPATCH ? job.pr_enable_seen : wq_pr_enable[job.wq]);

  // Refuse a job that the other engine took after its work queue was bound to it
  lgz_model_set_engine(FOLLOW_DISPATCH && job.dispatched ? !job.dec_engine : -1);
  status = lgz_model_run_end(job.pasid, job.wq, end_status, end_stream);
  lgz_model_set_engine(-1);
  for (int i = 0; i < 8; i++) begin
    expected[i] = lgz_model_rec_word(i);
    mask[i] = '1;
  end
  check_page_requests(id, status, expected[0]);
  if (record_word0_free.exists(id)) mask[0] &= ~record_word0_free[id];
  jobs[id].status  = status;
  jobs[id].checked = 1;
  if (status != ST_ABORTED && job.expect_status >= 0 && status != job.expect_status) begin
    fail($sformatf(
         "record: job %0d ends with status %0d in the model (field %0d), the test intends %0d",
         id,
         status,
         expected[0][15:8],
         job.expect_status
         ));
  end
  compare_record(id, expected, mask);
  count_records++;
  count_dec_stats(job, status);

  if (status == ST_ABORTED) begin
    cover_hit("aborted");
    count_aborted++;
    $display("[%0d] record job %0d pasid %h wq %0d K %0d: aborted", cycle, id, job.pasid, job.wq,
             job.code.k);
    return;
  end
  cover_record(job, status);
  case (status)
    ST_OK: count_ok++;
    ST_DESC_ERROR: count_desc_error++;
    default: count_fault++;
  endcase
  count_half_iters += job.record[0][28:24];

  // Compare data of finished or refused jobs
  if (status == ST_OK || status == ST_DESC_ERROR) begin
    if (compare_buffer(id, "output", job.out_va, job.out_alloc) != 0) begin
      if (compare_buffer(id, "input image", job.in_va, job.in_len) != 0)
        $display("note: the input of job %0d differs between host memory and the model", id);
    end
    later = harq_shared_with(id);
    if (later == 0) void'(compare_buffer(id, "harq", job.harq_va, job.harq_len));
  end
  if (status == ST_DESC_ERROR && job.input_reads != 0) begin
    fail($sformatf(
         "record: job %0d refused with field %0d but its input was read %0d times",
         id,
         expected[0][15:8],
         job.input_reads
         ));
  end

  $display(
      "[%0d] record job %0d pasid %h wq %0d K %0d: status %0d field %0d half-iters %0d cycles %0d",
      cycle, id, job.pasid, job.wq, job.code.k, job.record[0][7:0], job.record[0][15:8],
      job.record[0][28:24], job.record[4]);
endfunction

// Compare the page requests seen for a job with the model's. Streams that end while another
// of the job still runs leave the count open on that side: a decode job's HARQ read may ask
// for pages after its input has failed, and once its HARQ read has failed, its input may stop
// asking. Its HARQ write, which starts only after both reads have ended well, never asks.
function automatic void check_page_requests(int unsigned id, int status, logic [31:0] word0);
  int unsigned model_count;
  int unsigned model_input;
  int unsigned model_harq_read;
  bit at_least;
  job_t job;
  job = jobs[id];
  model_count = lgz_model_pr_requests();
  if (status == ST_ABORTED || status == ST_BUS_ERROR) return;

  // Jobs that fault on one page at once each send a request, where the model's serial run
  // sends one, so a test that shares a page leaves the count open
  if (job.pr_shared) return;
  at_least = 0;
  if (status == ST_FAULT && job.code.opcode == OP_DECODE) begin
    if (word0[15:8] == STREAM_INPUT && job.code.harq_in) at_least = 1;
    else if (word0[15:8] == STREAM_HARQ_RD) begin
      model_input = lgz_model_pr_stream_requests(STREAM_INPUT);
      model_harq_read = lgz_model_pr_stream_requests(STREAM_HARQ_RD);
      if (lgz_model_pr_stream_requests(STREAM_HARQ_WR) != 0)
        fail($sformatf("model: job %0d has a HARQ write page request after its HARQ read fault",
                       id));
      if (job.pr_write_seen != 0 || job.pr_seen < model_harq_read ||
          job.pr_seen > model_input + model_harq_read)
        fail($sformatf(
             "page request: job %0d sent %0d page requests (%0d for writes) and ended with a HARQ read fault, the model asks for %0d to %0d and none for writes",
             id,
             job.pr_seen,
             job.pr_write_seen,
             model_harq_read,
             model_input + model_harq_read
             ));
      if (model_count != 0) cover_hit("page_request");
      return;
    end
  end
  if (at_least ? job.pr_seen < model_count : job.pr_seen != model_count)
    fail($sformatf("page request: job %0d sent %0d page requests, the model asks for %s%0d", id,
                   job.pr_seen, at_least ? "at least " : "", model_count));
  if (model_count != 0) cover_hit("page_request");
endfunction

// Count what a checked decode job tells of the decoder statistics
function automatic void count_dec_stats(job_t job, int status);
  longint held_from;

  // A netlist shows no dispatch, so there a decode is known by its opcode and held from its accept
  if (FOLLOW_DISPATCH) begin
    if (!job.dec_engine || !job.dispatched) return;
    held_from = job.dispatch_cycle;
  end else begin
    if (job.code.opcode != OP_DECODE) return;
    held_from = job.accept_cycle;
  end
  sum_held_cycles += job.record_cycle - held_from + 1;
  case (status)
    ST_OK: begin
      count_dec_started++;
      sum_ok_cycles += job.record[4];
    end
    ST_FAULT, ST_BUS_ERROR: begin
      if (job.record[0][15:8] == STREAM_OUTPUT) count_dec_started++;
      else if (job.record[0][15:8] == STREAM_HARQ_WR) count_dec_unsure++;
    end
    ST_ABORTED: count_dec_unsure++;
    default: ;
  endcase
endfunction

// Collect portal outcomes
function automatic void collect_portal_outcomes();
  int unsigned id;
  while (portal.accepted_ids.size() != 0) begin
    id = portal.accepted_ids.pop_front();
    if (jobs.exists(id)) begin
      jobs[id].state = JOB_ACCEPTED;
      jobs[id].accept_cycle = cycle;
      order_q[thread_name(jobs[id].pasid, jobs[id].wq)].push_back(id);
      count_accepted++;
    end
  end
  while (portal.dropped_ids.size() != 0) begin
    id = portal.dropped_ids.pop_front();
    if (jobs.exists(id)) jobs[id].state = JOB_DROPPED;
    count_dropped++;
  end
  while (portal.lost_ids.size() != 0) begin
    id = portal.lost_ids.pop_front();
    if (jobs.exists(id)) jobs[id].state = JOB_LOST;
  end
endfunction

// Abandon every job without a record, with the portal's writes, as reset clears the job table.
// Take the answers and records of the last edge first: the scoreboard may have run before the
// portal and the memory at that edge, and an accept left for the next edge would bring a
// cleared job back. A record of an abandoned job after this point fails.
function automatic void abandon_jobs();
  collect_portal_outcomes();
  take_write_events();
  portal.flush();
  foreach (jobs[id]) begin
    if (jobs[id].state == JOB_POSTED || jobs[id].state == JOB_ACCEPTED) begin
      jobs[id].state = JOB_LOST;
      jobs[id].lost_cycle = cycle;
      for (int i = 0; i < 32; i++) begin
        jobs[id].rec_snapshot[i] = va_read8(jobs[id].pasid, jobs[id].rec_va + i);
      end
    end
  end

  // Check the landed jobs that waited behind an abandoned one, then start the model afresh
  model_drain();
  if (model_steps.size() != 0)
    fail($sformatf("model: %0d steps left after the reset", model_steps.size()));
  model_steps.delete();
  row_pasid.delete();
  foreach (order_q[name]) order_q[name].delete();
  irq.drop_expected();
  lgz_model_reset();
endfunction

// Find record writes by the line that holds their last byte
function automatic void take_write_events();
  write_event_t event_info;
  longint unsigned line;
  int unsigned id;
  while (write_events.size() != 0) begin
    event_info = write_events.pop_front();
    for (int beat = 0; beat < event_info.beats; beat++) begin
      line = (event_info.addr >> 6) + beat;
      if (!rec_owner.exists(line)) continue;

      // A record split over two pages lands with the B response of its second part
      id = rec_owner[line];
      if (rec_parts_left.exists(id) && rec_parts_left[id] > 1) rec_parts_left[id]--;
      else record_landed(id, event_info);
    end
  end
endfunction

// Require that no abandoned job changed its record bytes after the reset, whether or not
// its write got a B response
function automatic void check_abandoned_records();
  byte unsigned value;
  foreach (jobs[id]) begin
    if (jobs[id].state != JOB_LOST || jobs[id].lost_cycle == 0) continue;
    for (int i = 0; i < 32; i++) begin
      value = va_read8(jobs[id].pasid, jobs[id].rec_va + i);
      if (value !== jobs[id].rec_snapshot[i]) begin
        late_records++;
        fail($sformatf(
             "record: job %0d, abandoned at cycle %0d, changed its record byte %0d to %h",
             id,
             jobs[id].lost_cycle,
             i,
             value
             ));
        break;
      end
    end
  end
endfunction

// Scoreboard
always @(posedge clk) begin
  int unsigned id;

  collect_portal_outcomes();

  // Count input reads per job
  if (rst_n && m_arvalid && m_arready && input_owner.exists(m_araddr >> 12)) begin
    jobs[input_owner[m_araddr>>12]].input_reads++;
  end

  // Check PASID and privilege of each access against its job
  if (rst_n && m_arvalid && m_arready && page_owner.exists(m_araddr >> 12)) begin
    check_user("read", page_owner[m_araddr>>12], m_araddr, m_aruser);
  end
  if (rst_n && m_awvalid && m_awready && page_owner.exists(m_awaddr >> 12)) begin
    check_user("write", page_owner[m_awaddr>>12], m_awaddr, m_awuser);
  end
  if (rst_n && xreq_valid && xreq_ready && vpage_owner.exists(key(xreq_pasid, xreq_vpn))) begin
    id = vpage_owner[key(xreq_pasid, xreq_vpn)];
    if (xreq_priv !== jobs[id].priv) begin
      fail($sformatf(
           "translation: request for vpn %h of job %0d has priv %b, the job %b",
           xreq_vpn,
           id,
           xreq_priv,
           jobs[id].priv
           ));
    end
  end

  if (rst_n && preq_valid && preq_ready)
    note_page_request(preq_tag, preq_pasid, preq_priv, preq_vpn, preq_write);
  if (rst_n && m_arvalid && m_arready) check_pr_wait(0, m_araddr, m_aruser[19:0]);
  if (rst_n && m_awvalid && m_awready) check_pr_wait(1, m_awaddr, m_awuser[19:0]);
  if (rst_n && prsp_valid && prsp_ready) begin
    for (int i = pr_waits.size() - 1; i >= 0; i--) if (pr_waits[i].tag == prsp_tag) pr_waits.delete(i);
  end
  if (!rst_n) pr_waits.delete();

  // Follow dispatches, then take landed records
  if (rst_n && dec_dispatch === 1'b1) note_dispatch(dec_dispatch_desc, dec_dispatch_pasid, 1);
  if (rst_n && enc_dispatch === 1'b1) note_dispatch(enc_dispatch_desc, enc_dispatch_pasid, 0);
  take_write_events();
end

// Tell whether a job's stream of a tag's kind has a page request outstanding
function automatic bit stream_waits(int unsigned id, logic [3:0] tag);
  foreach (pr_waits[i]) if (pr_waits[i].id == id && pr_waits[i].tag[2:0] == tag[2:0]) return 1;
  return 0;
endfunction

// Fail an access of a waiting stream at or past its faulting page
function automatic void check_pr_wait(bit write, logic [63:0] addr, logic [19:0] pasid);
  longint unsigned vpn;
  if (pr_waits.size() == 0 || !pa_vpage.exists(addr >> 12)) return;
  vpn = pa_vpage[addr>>12];
  foreach (pr_waits[i]) begin
    if (pr_waits[i].write != write || jobs[pr_waits[i].id].pasid[19:0] != pasid) continue;
    if (vpn >= pr_waits[i].vpn && vpn <= pr_waits[i].last)
      fail($sformatf(
           "page request: %s at %h (vpn %h) while the stream of tag %0d of job %0d waits for vpn %h",
           write ? "write" : "read",
           addr,
           vpn,
           pr_waits[i].tag,
           pr_waits[i].id,
           pr_waits[i].vpn
           ));
  end
endfunction

function automatic void check_user(string kind, int unsigned id, logic [63:0] addr,
                                   logic [20:0] user);
  if (jobs[id].state != JOB_ACCEPTED) return;
  if (user[19:0] !== jobs[id].pasid[19:0] || user[20] !== jobs[id].priv) begin
    fail($sformatf(
         "memory: %s at %h carries pasid %h priv %b, its job %0d has pasid %h priv %b",
         kind,
         addr,
         user[19:0],
         user[20],
         id,
         jobs[id].pasid,
         jobs[id].priv
         ));
  end
endfunction

// Count jobs without a record
function automatic int unsigned pending_jobs();
  int unsigned count;
  foreach (jobs[id]) begin
    if ((jobs[id].state == JOB_POSTED || jobs[id].state == JOB_ACCEPTED) && !jobs[id].no_record)
      count++;
  end
  return count;
endfunction

function automatic void report_pending();
  foreach (jobs[id]) begin
    if (jobs[id].state == JOB_POSTED || jobs[id].state == JOB_ACCEPTED) begin
      $display("pending: job %0d pasid %h wq %0d K %0d state %s posted at %0d accepted at %0d", id,
               jobs[id].pasid, jobs[id].wq, jobs[id].code.k, jobs[id].state.name(),
               jobs[id].post_cycle, jobs[id].accept_cycle);
    end
  end
endfunction

// Take a job that will never have a record out of its order queue
function automatic void forget_job(int unsigned id);
  string thread;
  thread = thread_name(jobs[id].pasid, jobs[id].wq);
  for (int i = 0; i < order_q[thread].size(); i++) begin
    if (order_q[thread][i] == id) begin
      order_q[thread].delete(i);
      break;
    end
  end
endfunction

// Wait for a job's record. Its model check may come later, once every decode job
// dispatched before it has its record too.
task automatic wait_job(int unsigned id);
  while (jobs[id].state == JOB_POSTED || jobs[id].state == JOB_ACCEPTED) @(posedge clk);
endtask

task automatic wait_checked(int unsigned id);
  while (!jobs[id].checked && jobs[id].state != JOB_LOST && jobs[id].state != JOB_DROPPED)
    @(posedge clk);
endtask

// Wait until a job reads its input, so that later jobs of other PASIDs are dispatched after it
task automatic wait_started(int unsigned id);
  while (jobs[id].input_reads == 0 && (jobs[id].state == JOB_POSTED || jobs[id].state == JOB_ACCEPTED))
    @(posedge clk);
endtask

task automatic wait_accepted(int unsigned id);
  while (jobs[id].state == JOB_POSTED) @(posedge clk);
endtask

// Count the jobs of a list that have left their work queue and have no record yet. WQ_DEPTH is
// read first, so a record that lands during the count can only lower the figure.
task automatic count_left(int unsigned ids[$], int unsigned wq, output int left);
  logic [31:0] depth;
  int open;
  apb.read(REG_WQ_DEPTH + 16 * wq, depth);
  repeat (2) @(posedge clk);
  open = 0;
  foreach (ids[i]) if (jobs[ids[i]].state == JOB_ACCEPTED) open++;
  left = open - int'(depth[9:0]);
endtask

task automatic wait_all_done();
  longint last_report;
  last_report = cycle;
  while (pending_jobs() != 0 || portal.backlog() != 0) begin
    @(posedge clk);
    if (cycle - last_report >= 20000) begin
      $display("[%0d] waiting for %0d jobs", cycle, pending_jobs());
      last_report = cycle;
    end
  end
endtask

// Configure table rows and queues
function automatic int unsigned pasid_set(int unsigned pasid);
  logic [19:0] value;
  value = pasid[19:0];
  return value[5:0] ^ value[11:6] ^ value[17:12] ^ {4'b0, value[19:18]};
endfunction

task automatic table_write(int unsigned row, int unsigned pasid, bit valid, bit enable,
                           bit priv_required, logic [7:0] opcodes, logic [7:0] wq_mask,
                           int unsigned quota, output bit refused);
  logic [31:0] data;
  apb.write(REG_PTAB_ROW, row);
  apb.write(REG_PTAB_PASID, {valid, 11'd0, pasid[19:0]});
  apb.write(REG_PTAB_CTRL, {8'd0, wq_mask, opcodes, 6'd0, priv_required, enable});
  apb.write(REG_PTAB_QUOTA, quota[9:0]);
  apb.write(REG_PTAB_CMD, 32'd1);
  apb.read(REG_PTAB_CMD, data);
  refused = data[8];
  if (!refused && valid) row_pasid[row] = pasid;
endtask

task automatic add_pasid(int unsigned pasid, logic [7:0] wq_mask, int unsigned quota = 64,
                         int unsigned way = 0, bit priv_required = 0, logic [7:0] opcodes = 8'h02);
  bit refused;
  table_write(pasid_set(pasid) * 4 + way, pasid, 1, 1, priv_required, opcodes, wq_mask, quota,
              refused);
  if (refused) fail($sformatf("config: table row for pasid %h refused", pasid));
endtask

task automatic setup_wq(int unsigned wq, int unsigned weight = 1, int unsigned limit = 0,
                        int unsigned quantum = 200000);
  apb.write(REG_WQ_CFG + 16 * wq, {16'd0, weight[7:0], 8'd1});
  apb.write(REG_WQ_LIMIT + 16 * wq, limit[9:0]);
  apb.write(REG_WQ_QUANTUM + 16 * wq, quantum[23:0]);
endtask

function automatic void clear_counts();
  count_accepted = 0;
  count_dropped = 0;
  count_records = 0;
  count_desc_error = 0;
  count_fault = 0;
  count_half_iters = 0;
  count_ok = 0;
  count_aborted = 0;
  count_dec_started = 0;
  count_dec_unsure = 0;
  sum_ok_cycles = 0;
  sum_held_cycles = 0;
  refused_base = portal.answered_refused;
  malformed_base = portal.answered_malformed;
  dropped_base = portal.answered_dropped;
  pr_sent_base = xlate.pr_sent;
  pr_failed_base = xlate.pr_failed;
endfunction

// Reset the block and its environment, then enable every work queue
task automatic bring_up(bit first = 1);
  logic [31:0] data;
  int unsigned waited;
  if (first) begin
    reset_all();
    lgz_model_reset();
  end
  set_reset(0);
  repeat (8) @(posedge clk);
  @(negedge clk);
  set_reset(1);
  clear_counts();
  repeat (3) @(posedge clk);
  apb.expect_read(REG_ID, 32'h4C47_5A01);
  do begin
    apb.read(REG_STATUS, data);
    waited++;
  end while (!data[0] && waited < 2000);
  if (!data[0]) fail("config: STATUS.initialized never set");
  $display("[%0d] block initialized", cycle);
  for (int wq = 0; wq < 8; wq++) setup_wq(wq);
endtask

// Check the decoder statistics against the checked decode jobs, summed over the
// pipelines. The interface leaves open which of two free pipelines takes a job,
// and a pipeline that sweeps after a failed job is not free, so no count of
// one pipeline is expected.
task automatic check_dec_stats();
  logic [31:0] started[DEC_NUM];
  logic [31:0] busy[DEC_NUM];
  longint unsigned started_sum;
  longint unsigned busy_sum;
  for (int p = 0; p < DEC_NUM; p++) begin
    apb.read(REG_STAT_DEC_JOBS + REG_STAT_DEC_STRIDE * p, started[p]);
    apb.read(REG_STAT_DEC_BUSY + REG_STAT_DEC_STRIDE * p, busy[p]);
    started_sum += started[p];
    busy_sum += busy[p];
    $display("[%0d] statistics: pipeline %0d started %0d decodes, busy %0d cycles", cycle, p,
             started[p], busy[p]);
  end
  if (started_sum < count_dec_started || started_sum > count_dec_started + count_dec_unsure)
    fail($sformatf(
         "statistics: %0d decodes started over the pipelines, expected %0d to %0d",
         started_sum,
         count_dec_started,
         count_dec_started + count_dec_unsure
         ));
  if (busy_sum < sum_ok_cycles || busy_sum > sum_held_cycles)
    fail($sformatf(
         "statistics: %0d busy cycles over the pipelines, expected %0d (engine cycles) to %0d (held)",
         busy_sum,
         sum_ok_cycles,
         sum_held_cycles
         ));
endtask

// Drain and report
task automatic finish_test(int unsigned quiet_cycles = 2000, bit check_stats = 1);
  logic [31:0] data;
  wait_all_done();
  repeat (quiet_cycles) @(posedge clk);
  irq.check_idle();
  if (!xlate.idle()) $display("note: translation agent still has work at the end");
  for (int wq = 0; wq < 8; wq++) apb.expect_read(REG_WQ_DEPTH + 16 * wq, 0, 32'h3FF);
  if (check_stats) begin
    apb.expect_read(REG_STAT_ACCEPTED, count_accepted);
    apb.expect_read(REG_STAT_COMPLETED, count_records);
    apb.expect_read(REG_STAT_DESC_ERROR, count_desc_error);
    apb.expect_read(REG_STAT_FAULT, count_fault);
    apb.expect_read(REG_STAT_DROPPED, count_dropped);
    apb.expect_read(REG_STAT_ABORTED, count_aborted);

    // Count every well-formed write refused, and every malformed one, raw writes included
    if (portal.answered_dropped - dropped_base != count_dropped)
      fail($sformatf(
           "portal: %0d writes dropped at the port, %0d by the scoreboard",
           portal.answered_dropped - dropped_base,
           count_dropped
           ));
    apb.expect_read(REG_STAT_RETRIED, portal.answered_refused - refused_base);
    apb.expect_read(REG_STAT_MALFORMED, portal.answered_malformed - malformed_base);
    apb.expect_read(REG_STAT_HALF_ITERS, count_half_iters);
    check_dec_stats();

    // Count page requests and failed responses at the ports
    if (check_pr_stats || xlate.pr_sent != pr_sent_base) begin
      apb.expect_read(REG_STAT_PR_SENT, xlate.pr_sent - pr_sent_base);
      apb.expect_read(REG_STAT_PR_FAILED, xlate.pr_failed - pr_failed_base);
    end
  end
  if (xlate.pr_outstanding() != 0)
    fail($sformatf("page request: %0d still outstanding at the end", xlate.pr_outstanding()));
  if (model_steps.size() != 0) begin
    fail($sformatf(
         "model: %0d dispatched decode jobs never checked, the first job %0d",
         model_steps.size(),
         model_steps[0].id
         ));
  end
  check_abandoned_records();
  $display(
      "summary: %0d accepted, %0d records (%0d ok, %0d refused, %0d faulted), %0d dropped, %0d retries",
      count_accepted, count_records, count_ok, count_desc_error, count_fault, count_dropped,
      portal.retries);
  $display("memory: %0d reads, %0d writes, at most %0d reads and %0d writes outstanding",
           memory.reads_done, memory.writes_done, memory.max_reads, memory.max_writes);
  $display("translation: %0d requests, %0d denials, %0d invalidations", xlate.requests_seen,
           xlate.denials_sent, xlate.invalidations_done);
  if (xlate.pr_sent != 0 || xlate.pr_answered != 0)
    $display("page requests: %0d sent since the last reset, %0d answered, %0d failed, %0d dropped, %0d strays, at most %0d outstanding",
             xlate.pr_sent, xlate.pr_answered, xlate.pr_failed, xlate.pr_dropped,
             xlate.pr_strays_sent, xlate.pr_max_outstanding);
  if (portal.retries != 0) cover_hit("portal_retry");
  if (count_dropped != 0) cover_hit("portal_drop");
  if (memory.max_reads > 1) cover_hit("reads_overlapped");
  if (xlate.denials_sent != 0) cover_hit("translation_denied");
  if (xlate.invalidations_done != 0) cover_hit("invalidation");
  foreach (cover_hits[name]) $display("cover: %s %0d", name, cover_hits[name]);
  if (tb_errors + check_errors + apb.errors + irq.errors == 0 && lgz_check_pkg::failures == 0)
    $display("TEST PASSED");
  else
    $display("TEST FAILED: %0d errors, %0d checker failures",
             tb_errors + check_errors + apb.errors + irq.errors, lgz_check_pkg::failures);
  $finish;
endtask

