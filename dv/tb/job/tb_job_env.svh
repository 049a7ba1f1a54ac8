// Job testbench environment

typedef struct {
  int opcode;
  int overlap;
  int out_llr;
  int harq_in;
  int harq_out;
  int irq;
  int block_on_fault;
  int stop;
  int tb;
  int tb_first;
  int tb_last;
  int cb_crc24b;
  int crc_attach;
  int tb_ctx;
  int k;
  int f;
  int hi;
  int f1;
  int f2;
  int e;
  int w;
  int k0;
  int ncb;
  int vector;
  int unsigned tag;
  longint in_addr;
  longint harq_addr;
  longint out_addr;
  longint rec_addr;
  logic [255:0] rsvd;
} desc_t;

// Per-job bookkeeping, by tag
logic [DESC_W-1:0] job_desc[int unsigned];
int job_handle[int unsigned];
int job_pasid[int unsigned];
int job_priv[int unsigned];
int job_wq[int unsigned];
logic [REC_W-1:0] job_expect[int unsigned];
bit job_valid[int unsigned];
bit job_may_abort[int unsigned];
bit job_must_abort[int unsigned];
bit job_cancelled[int unsigned];
bit job_retired[int unsigned];
bit job_in_core[int unsigned];
bit job_enc[int unsigned];
bit buf_used[DEC_NUM][2];
int job_buf[int unsigned];
int job_pipe[int unsigned];
longint job_seq[int unsigned];
longint disp_seq = 0;

// Stand-in programs, by tag
int prog_rdm_status[int unsigned];
int prog_rdm_stream[int unsigned];
int prog_rdm_bytes[int unsigned];
longint prog_rdm_addr[int unsigned];
int prog_rdm_delay[int unsigned];
int prog_dec_status[int unsigned];
int prog_dec_flags[int unsigned];
int prog_dec_hi[int unsigned];
int prog_dec_cycles[int unsigned];
int prog_dec_bytes[int unsigned];
longint prog_dec_addr[int unsigned];
logic [23:0] prog_dec_crc[int unsigned];
logic [23:0] prog_dec_shift[int unsigned];
int prog_dec_delay[int unsigned];
int prog_out_delay[int unsigned];
int prog_rec_status[int unsigned];
int prog_enc_status[int unsigned];
int prog_enc_stream[int unsigned];
int prog_enc_cycles[int unsigned];
int prog_enc_bytes[int unsigned];
longint prog_enc_addr[int unsigned];
int prog_enc_delay[int unsigned];
int prog_rdm_pr[int unsigned];
int prog_dec_pr[int unsigned];
int prog_enc_pr[int unsigned];

// Queues in submission and dispatch order
int unsigned sub_q[$];
int unsigned sub_enc_q[$];
int unsigned disp_q[$];
int unsigned disp_enc_q[$];
int unsigned retire_q[$];
int tb_wq_queued[WQ_NUM];
int row_count[256];

// Expected interrupts and log entries
logic [VECTOR_W+PASID_W-1:0] irq_expect_q[$];
logic [LOG_CODE_W+LOG_REASON_W+WQ_W+PASID_W-1:0] log_model_q[$];
bit log_model_overflow;

// Knobs
int rdm_ready_pct = 100;
int dec_ready_pct = 100;
int enc_ready_pct = 100;
int enc_stages = 3;
int port_force = -1;
int rec_ready_pct = 100;
int irq_ready_pct = 100;
int disp_gap_max = 0;
bit dispatch_hold = 0;
bit tb_abort_cmd = 0;
bit rec_busy = 0;
bit disp_busy = 0;
bit disp_enc_busy = 0;
int epoch = 0;
longint last_disp_cycle = 0;
longint disp_spacing_min = 1000000;
bit ptab_refuse = 0;
bit log_push_on_rec_fail = 0;
logic [LOG_CODE_W+LOG_REASON_W+WQ_W+PASID_W-1:0] log_push_entry;

// Page request configuration and waits, as the register unit and the
// pipelines would drive them
initial begin
  cfg_wq_pr_enable = '0;
  cfg_pr_pool_dec = PR_POOL_RESET;
  cfg_pr_pool_enc = PR_POOL_RESET;
  enc_pr_wait = 1'b0;
  for (int p = 0; p < DEC_NUM; p++) begin
    pipe_rdm_pr_wait[p] = 1'b0;
    pipe_dec_pr_wait[p] = 1'b0;
  end
end

// Results
int checks = 0;
int pr_refusals = 0;
int errors = 0;
int records_seen = 0;
int tally_completed = 0;
int outcome_seen[string];
int tally_desc_error = 0;
int tally_fault = 0;
int tally_aborted = 0;
int records_enc = 0;
int records_crossed = 0;
int enc_held_max = 0;
int dec_held_max = 0;
longint tally_half_iters = 0;
int tb_buf_busy[DEC_NUM][2];
int unsigned tb_buf_owner[DEC_NUM][2];
bit pipe_rdm_hold[DEC_NUM];
bit pipe_dec_hold[DEC_NUM];
int rdm_starts[DEC_NUM];
int dec_starts[DEC_NUM];
int records_passed = 0;

// Fill order per pipeline, and context events in dispatch order
int unsigned fill_q[DEC_NUM][$];
bit fill_failed[int unsigned];
bit aborted_seen[int unsigned];
bit end_known[int unsigned];
bit fold_ok[int unsigned];
int unsigned ctx_list[16][$];
logic [23:0] ref_ctx[16];
longint last_start_cycle[int unsigned];
longint done_cycle[int unsigned];
longint abort_hit_cycle[int unsigned];
longint offered_cycle[int unsigned];
int record_index[int unsigned];
int ctx_folds = 0;
int ctx_settles = 0;
int ctx_reads = 0;
int unsigned next_tag = 1;
longint cycle = 0;
string test_name;

// Portal table stand-in
logic row_valid[256];
logic [PASID_W-1:0] row_pasid[256];
logic row_enable[256];
logic row_priv[256];
logic [7:0] row_opc[256];
logic [WQ_NUM-1:0] row_wqmask[256];
logic [9:0] row_quota[256];
int ptab_requests = 0;
logic last_ptab_write;
logic [HANDLE_W-1:0] last_ptab_row;

// Tally a check
task automatic expect_eq(string what, longint expected, longint seen);
  checks++;
  if (expected !== seen) begin
    errors++;
    $error("%s: expected 0x%0h, seen 0x%0h", what, expected, seen);
  end
endtask

task automatic expect_true(string what, bit condition);
  checks++;
  if (!condition) begin
    errors++;
    $error("%s", what);
  end
endtask

// Count cycles and stop a hung test
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles in test %s", cycle, test_name);
end

// Work-queue depths seen by the register unit
for (genvar q = 0; q < WQ_NUM; q++) begin : g_depth
  assign wq_depth[q*WQ_DEPTH_W+:WQ_DEPTH_W] = tb_wq_queued[q][WQ_DEPTH_W-1:0];
end

// Answer table requests in the next cycle
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    ptab_ack <= 1'b0;
    ptab_refused <= 1'b0;
    ptab_rvalid <= 1'b0;
    ptab_rpasid <= '0;
    ptab_renable <= 1'b0;
    ptab_rpriv <= 1'b0;
    ptab_ropc <= '0;
    ptab_rwqmask <= '0;
    ptab_rquota <= '0;
    ptab_rcount <= '0;
  end else begin
    ptab_ack <= ptab_req;
    if (ptab_req) begin
      ptab_requests++;
      last_ptab_write = ptab_write;
      last_ptab_row   = ptab_row;
      ptab_refused <= ptab_write && ptab_refuse;
      if (ptab_write && !ptab_refuse) begin
        row_valid[ptab_row] = ptab_wvalid;
        row_pasid[ptab_row] = ptab_wpasid;
        row_enable[ptab_row] = ptab_wenable;
        row_priv[ptab_row] = ptab_wpriv;
        row_opc[ptab_row] = ptab_wopc;
        row_wqmask[ptab_row] = ptab_wwqmask;
        row_quota[ptab_row] = ptab_wquota;
      end
      ptab_rvalid <= row_valid[ptab_row];
      ptab_rpasid <= row_pasid[ptab_row];
      ptab_renable <= row_enable[ptab_row];
      ptab_rpriv <= row_priv[ptab_row];
      ptab_ropc <= row_opc[ptab_row];
      ptab_rwqmask <= row_wqmask[ptab_row];
      ptab_rquota <= row_quota[ptab_row];
      ptab_rcount <= row_count[ptab_row][9:0];
    end
  end
end

// LTE block size of an index, from the size table's ranges
function automatic int lte_k(int index);
  if (index < 60) return 40 + 8 * index;
  if (index < 92) return 512 + 16 * (index - 59);
  if (index < 124) return 1024 + 32 * (index - 91);
  return 2048 + 64 * (index - 123);
endfunction

function automatic int k_pi(int k);
  return 32 * ((k + 4 + 31) / 32);
endfunction

// Build a valid decode descriptor
function automatic desc_t base_desc(int k);
  desc_t d;
  d.opcode = OP_DECODE;
  d.overlap = $urandom_range(0, 1);
  d.out_llr = $urandom_range(0, 1);
  d.harq_in = 0;
  d.harq_out = 0;
  d.irq = 0;
  d.block_on_fault = 0;
  d.stop = $urandom_range(0, 1);
  d.tb = 0;
  d.tb_first = 0;
  d.tb_last = 0;
  d.cb_crc24b = 0;
  d.crc_attach = 0;
  d.tb_ctx = $urandom_range(0, 15);
  d.k = k;
  d.f = 0;
  d.hi = 2;
  d.f1 = 3;
  d.f2 = 10;
  d.e = 3 * k + 12;
  d.w = 32;
  d.k0 = 0;
  d.ncb = 3 * k_pi(k);
  d.vector = $urandom_range(0, 2047);
  d.tag = 0;
  d.in_addr = {$urandom_range(1, 255), 12'h000};
  d.harq_addr = {$urandom_range(256, 511), 12'h000};
  d.out_addr = {$urandom_range(512, 767), 12'h040};
  d.rec_addr = {$urandom(), 5'd0};
  d.rsvd = '0;
  return d;
endfunction

// Build a valid encode descriptor; H and W hold values a decode job would fail
function automatic desc_t base_enc_desc(int k);
  desc_t d = base_desc(k);
  d.opcode = OP_ENCODE;
  d.overlap = 0;
  d.out_llr = 0;
  d.stop = 0;
  d.tb_ctx = 0;
  d.cb_crc24b = $urandom_range(0, 1);
  d.crc_attach = $urandom_range(0, 1);
  d.f = $urandom_range(0, (k - 25 > 63) ? 63 : k - 25);
  d.hi = $urandom_range(0, 31);
  d.w = $urandom_range(0, 127);
  d.e = $urandom_range(1, 4 * k);
  d.k0 = $urandom_range(0, d.ncb - 1);
  return d;
endfunction

function automatic logic [DESC_W-1:0] pack_desc(desc_t d);
  logic [DESC_W-1:0] v;
  v = '0;
  v[7:0] = d.opcode[7:0];
  v[8] = d.overlap[0];
  v[9] = d.out_llr[0];
  v[10] = d.harq_in[0];
  v[11] = d.harq_out[0];
  v[12] = d.irq[0];
  v[13] = d.block_on_fault[0];
  v[17:16] = d.stop[1:0];
  v[22] = d.tb[0];
  v[18] = d.tb_first[0];
  v[19] = d.tb_last[0];
  v[20] = d.cb_crc24b[0];
  v[21] = d.crc_attach[0];
  v[27:24] = d.tb_ctx[3:0];
  v[44:32] = d.k[12:0];
  v[53:48] = d.f[5:0];
  v[60:56] = d.hi[4:0];
  v[76:64] = d.f1[12:0];
  v[92:80] = d.f2[12:0];
  v[112:96] = d.e[16:0];
  v[126:120] = d.w[6:0];
  v[142:128] = d.k0[14:0];
  v[158:144] = d.ncb[14:0];
  v[170:160] = d.vector[10:0];
  v[223:192] = d.tag;
  v[319:256] = d.in_addr;
  v[383:320] = d.harq_addr;
  v[447:384] = d.out_addr;
  v[511:448] = d.rec_addr;
  v[255:0] = v[255:0] | (d.rsvd & DESC_RSVD_MASK);
  return v;
endfunction

// Expected records
function automatic logic [REC_W-1:0] rec_base(int unsigned tag, int pasid, int wq, int status);
  logic [REC_W-1:0] r;
  r = '0;
  r[7:0] = status[7:0];
  r[31] = 1'b1;
  r[191:160] = tag;
  r[211:192] = pasid[19:0];
  r[218:216] = wq[2:0];
  return r;
endfunction

function automatic logic [REC_W-1:0] rec_from_model();
  logic [REC_W-1:0] r;
  for (int i = 0; i < 8; i++) r[32*i+:32] = lgz_model_rec_word(i);
  return r;
endfunction

function automatic logic [REC_W-1:0] rec_expected_run(int unsigned tag);
  logic [REC_W-1:0] r;
  int pasid = job_pasid[tag];
  int wq = job_wq[tag];
  if (prog_rdm_status[tag] == DMA_FAULT) begin
    r = rec_base(tag, pasid, wq, ST_FAULT);
    r[15:8] = prog_rdm_stream[tag][7:0];
    r[21:20] = prog_rdm_pr[tag][1:0];
    r[63:32] = prog_rdm_bytes[tag];
    r[127:64] = prog_rdm_addr[tag];
  end else if (prog_rdm_status[tag] == DMA_BUS_ERROR) begin
    r = rec_base(tag, pasid, wq, ST_BUS_ERROR);
    r[15:8] = prog_rdm_stream[tag][7:0];
  end else if (prog_dec_status[tag] == DMA_FAULT) begin
    r = rec_base(tag, pasid, wq, ST_FAULT);
    r[15:8] = STREAM_OUTPUT;
    r[21:20] = prog_dec_pr[tag][1:0];
    r[63:32] = prog_dec_bytes[tag];
    r[127:64] = prog_dec_addr[tag];
  end else if (prog_dec_status[tag] == DMA_BUS_ERROR) begin
    r = rec_base(tag, pasid, wq, ST_BUS_ERROR);
    r[15:8] = STREAM_OUTPUT;
  end else begin
    r = rec_base(tag, pasid, wq, ST_OK);
    r[19:16] = prog_dec_flags[tag][3:0];
    r[28:24] = prog_dec_hi[tag][4:0];
    r[63:32] = prog_dec_bytes[tag];
    r[159:128] = prog_dec_cycles[tag];
  end
  return r;
endfunction

function automatic logic [REC_W-1:0] rec_expected_enc(int unsigned tag);
  logic [REC_W-1:0] r;
  int pasid = job_pasid[tag];
  int wq = job_wq[tag];
  if (prog_enc_status[tag] == DMA_FAULT) begin
    r = rec_base(tag, pasid, wq, ST_FAULT);
    r[15:8] = prog_enc_stream[tag][7:0];
    r[21:20] = prog_enc_pr[tag][1:0];
    r[63:32] = prog_enc_bytes[tag];
    r[127:64] = prog_enc_addr[tag];
  end else if (prog_enc_status[tag] == DMA_BUS_ERROR) begin
    r = rec_base(tag, pasid, wq, ST_BUS_ERROR);
    r[15:8] = prog_enc_stream[tag][7:0];
  end else begin
    r = rec_base(tag, pasid, wq, ST_OK);
    r[63:32] = prog_enc_bytes[tag];
    r[159:128] = prog_enc_cycles[tag];
  end
  return r;
endfunction

// Give a job a normal random program
task automatic program_job(int unsigned tag, int fault_pct);
  int pick = $urandom_range(0, 99);
  prog_rdm_status[tag] = DMA_OK;
  prog_dec_status[tag] = DMA_OK;
  prog_rdm_stream[tag] = $urandom_range(1, 3);
  prog_rdm_bytes[tag] = $urandom_range(0, 100000);
  prog_rdm_addr[tag] = {$urandom(), $urandom()};
  prog_dec_flags[tag] = $urandom_range(0, 15);
  prog_dec_hi[tag] = $urandom_range(1, 16);
  prog_dec_cycles[tag] = $urandom();
  prog_dec_bytes[tag] = $urandom_range(1, 6144);
  prog_dec_addr[tag] = {$urandom(), $urandom()};
  prog_dec_crc[tag] = 24'($urandom());
  prog_dec_shift[tag] = 24'($urandom());
  prog_rdm_delay[tag] = $urandom_range(0, 40);
  prog_dec_delay[tag] = $urandom_range(0, 60);
  prog_out_delay[tag] = $urandom_range(0, 30);
  prog_rec_status[tag] = DMA_OK;
  prog_enc_status[tag] = DMA_OK;
  prog_enc_stream[tag] = $urandom_range(0, 1) ? STREAM_INPUT : STREAM_OUTPUT;
  prog_enc_cycles[tag] = $urandom_range(6, 1200);
  prog_enc_bytes[tag] = $urandom_range(1, 16384);
  prog_enc_addr[tag] = {$urandom(), $urandom()};
  prog_enc_delay[tag] = $urandom_range(0, 60);
  prog_rdm_pr[tag] = $urandom_range(0, 3);
  prog_dec_pr[tag] = $urandom_range(0, 3);
  prog_enc_pr[tag] = $urandom_range(0, 3);
  if (pick < fault_pct) prog_enc_status[tag] = DMA_FAULT;
  else if (pick < fault_pct + fault_pct / 2) prog_enc_status[tag] = DMA_BUS_ERROR;
  if (pick < fault_pct) prog_rdm_status[tag] = DMA_FAULT;
  else if (pick < fault_pct + fault_pct / 2) prog_rdm_status[tag] = DMA_BUS_ERROR;
  else if (pick < 2 * fault_pct) prog_dec_status[tag] = DMA_FAULT;
  else if (pick < 2 * fault_pct + fault_pct / 2) prog_dec_status[tag] = DMA_BUS_ERROR;
endtask

// Submit through the portal stand-in; returns 0 when blocked
function automatic bit target_hit(int handle, int wq, bit is_wq, int index);
  return is_wq ? (wq == (index & 7)) : (handle == index);
endfunction

task automatic submit(desc_t d, int handle, int pasid, int priv, int wq, output int unsigned tag,
                      output bit accepted);
  if (d.tag == 0) begin
    d.tag = next_tag;
    next_tag++;
  end
  tag = d.tag;
  accepted = !(blk_valid && target_hit(handle, wq, blk_is_wq, blk_index));
  if (!accepted) return;
  job_desc[tag] = pack_desc(d);
  job_handle[tag] = handle;
  job_pasid[tag] = pasid;
  job_priv[tag] = priv;
  job_wq[tag] = wq;
  job_may_abort[tag] = 0;
  job_must_abort[tag] = 0;
  job_cancelled[tag] = 0;
  job_retired[tag] = 0;
  job_enc[tag] = (port_force >= 0) ? port_force[0] : (d.opcode == OP_ENCODE);
  if (!prog_rdm_status.exists(tag)) program_job(tag, 0);
  if (job_enc[tag]) sub_enc_q.push_back(tag);
  else sub_q.push_back(tag);
  tb_wq_queued[wq]++;
  row_count[handle]++;
endtask

// Word 0 bits that the interface specification names decode-only: overlap,
// out_llr, harq_in, harq_out, stop, tb_first, tb_last, tb and tb_ctx
localparam logic [31:0] SPEC_DEC_ONLY = (32'h1 << 8) | (32'h1 << 9) | (32'h1 << 10) |
    (32'h1 << 11) | (32'h3 << 16) | (32'h1 << 18) | (32'h1 << 19) | (32'h1 << 22) | (32'hF << 24);

// Check code of an encode job. The model checks codes 2 to 7 and 13 on the
// same fields set up as a decode job; the encode rules of the specification
// (crc_attach room, decode-only bits, no H or W check) are added here.
function automatic int enc_check_code(logic [DESC_W-1:0] v, int pasid);
  logic [DESC_W-1:0] m = v;
  int code;
  int k = v[44:32];
  int f = v[53:48];
  m[7:0] = OP_DECODE;
  m[31:0] = m[31:0] & ~SPEC_DEC_ONLY;
  m[DESC_BLOCK_ON_FAULT] = 1'b0;
  m[60:56] = 5'd2;
  m[126:120] = 7'd32;
  for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, m[32*i+:32]);
  code = lgz_model_validate_for(pasid) & 'hFF;
  if (code == 1 || code == 2) return code;
  if (code == 3 || (v[DESC_CRC_ATTACH] && f + 24 >= k)) return 3;
  if (code >= 4 && code <= 7) return code;
  if (code == 10 || (v[31:0] & SPEC_DEC_ONLY) != 0) return 10;
  return code;
endfunction

// Work out the record a dispatched job must get
task automatic expect_at_dispatch(int unsigned tag);
  int status;
  int code;
  logic [DESC_W-1:0] v = job_desc[tag];

  // Check 14 comes last: block_on_fault on a work queue without pr_enable
  // when the job is dispatched. The other checks see the descriptor without
  // the bit, and a job that fails only check 14 leaves its context alone.
  bit block = v[DESC_BLOCK_ON_FAULT];
  bit pr_refused = block && !cfg_wq_pr_enable[job_wq[tag]];
  v[DESC_BLOCK_ON_FAULT] = 1'b0;
  if (blk_valid && tb_abort_cmd && target_hit(
          job_handle[tag], job_wq[tag], blk_is_wq, blk_index
      )) begin
    job_must_abort[tag] = 1;
    job_valid[tag] = 0;
    job_expect[tag] = rec_base(tag, job_pasid[tag], job_wq[tag], ST_ABORTED);

    // Let the model check a decode job that a work-queue abort ends, so that
    // a passing CB opens or closes its context. A row abort closes its
    // PASID's contexts, which the model does not see, so it is left out.
    if (blk_is_wq && !job_enc[tag] && v[7:0] == OP_DECODE) begin
      for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, v[32*i+:32]);
      void'(lgz_model_run_end(job_pasid[tag], job_wq[tag], ST_ABORTED, 0));
    end
    return;
  end

  // A job whose opcode is not its engine's fails check 1 and touches no context
  if (v[7:0] != (job_enc[tag] ? OP_ENCODE : OP_DECODE)) code = 1;
  else if (job_enc[tag]) begin
    int model_code;
    code = enc_check_code(v, job_pasid[tag]);
    for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, v[32*i+:32]);
    model_code = lgz_model_validate_for(job_pasid[tag]) & 'hFF;
    expect_eq($sformatf("model check code of encode tag %0d", tag), code, model_code);
    if (code == 0 && pr_refused) begin
      code = 14;
      pr_refusals++;
    end
  end else code = -1;
  if (code >= 0) begin
    job_valid[tag]  = (code == 0);
    job_expect[tag] = rec_expected_enc(tag);
    if (code != 0) begin
      job_expect[tag] = rec_base(tag, job_pasid[tag], job_wq[tag], ST_DESC_ERROR);
      job_expect[tag][15:8] = code[7:0];
    end
    return;
  end
  for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, v[32*i+:32]);
  if (pr_refused && (lgz_model_validate_for(job_pasid[tag]) & 'hFF) == 0) begin
    job_valid[tag] = 0;
    job_expect[tag] = rec_base(tag, job_pasid[tag], job_wq[tag], ST_DESC_ERROR);
    job_expect[tag][15:8] = FIELD_PR;
    pr_refusals++;
    return;
  end
  status = lgz_model_run(job_pasid[tag], job_wq[tag]);
  if (status == ST_DESC_ERROR) begin
    job_valid[tag]  = 0;
    job_expect[tag] = rec_from_model();
  end else begin
    job_valid[tag]  = 1;
    job_expect[tag] = rec_expected_run(tag);
  end
endtask

// Pick the oldest submission whose work queue may dispatch: the scheduler
// keeps page request work queues out while the engine's pool is full, so
// every work queue keeps its own order
function automatic int disp_choice(ref int unsigned queue[$], input logic pool_full);
  foreach (queue[n]) begin
    if (!(pool_full && cfg_wq_pr_enable[job_wq[queue[n]]])) return n;
  end
  return -1;
endfunction

// Cycles of each port's last choice, for the pool rule
longint dec_chosen_cycle = 0;
longint enc_chosen_cycle = 0;

// Scheduler flows given back at retirement
// Each freed decoder entry must give back the work queue and row of a decode
// job taken and not yet given back. Encode jobs are not counted, so an encoder
// entry gives nothing back.
int flow_held[int];
int flow_returns = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    flow_held.delete();
  end else begin
    if (hold_ret_valid) begin
      automatic int key = hold_ret_wq * 256 + hold_ret_handle;
      checks++;
      flow_returns++;
      if (!flow_held.exists(key) || flow_held[key] == 0) begin
        $error("entry freed with WQ %0d row %0d, which holds no decode job", hold_ret_wq,
               hold_ret_handle);
        errors++;
      end else begin
        flow_held[key]--;
      end
    end
    if (dec_disp_valid && dec_disp_ready) begin
      automatic int key = dec_disp_wq * 256 + dec_disp_handle;
      flow_held[key] = flow_held.exists(key) ? flow_held[key] + 1 : 1;
    end
  end
end

// Scheduler stand-in
initial begin
  dec_disp_valid = 1'b0;
  dec_disp_desc = '0;
  dec_disp_handle = '0;
  dec_disp_pasid = '0;
  dec_disp_priv = 1'b0;
  dec_disp_wq = '0;
  forever begin
    @(posedge clk);
    if (rst_n && !dispatch_hold && sub_q.size() > 0 && disp_choice(sub_q, dec_pr_full) >= 0) begin
      automatic int unsigned tag = sub_q[disp_choice(sub_q, dec_pr_full)];
      automatic int my_epoch = epoch;
      sub_q.delete(disp_choice(sub_q, dec_pr_full));
      dec_chosen_cycle = cycle;
      disp_busy = 1;
      repeat ($urandom_range(0, disp_gap_max)) @(posedge clk);
      dec_disp_valid <= 1'b1;
      dec_disp_desc <= job_desc[tag];
      dec_disp_handle <= job_handle[tag][HANDLE_W-1:0];
      dec_disp_pasid <= job_pasid[tag][PASID_W-1:0];
      dec_disp_priv <= job_priv[tag][0];
      dec_disp_wq <= job_wq[tag][WQ_W-1:0];
      do @(posedge clk); while (!dec_disp_ready && epoch == my_epoch);
      dec_disp_valid <= 1'b0;
      if (epoch != my_epoch) begin
        disp_busy = 0;
        continue;
      end
      tb_wq_queued[job_wq[tag]]--;
      if (last_disp_cycle > 0 && cycle - last_disp_cycle < disp_spacing_min)
        disp_spacing_min = cycle - last_disp_cycle;
      last_disp_cycle = cycle;
      expect_at_dispatch(tag);
      job_seq[tag] = ++disp_seq;
      if (job_valid[tag] && job_desc[tag][DESC_TB])
        ctx_list[job_desc[tag][DESC_TB_CTX_LSB+:4]].push_back(tag);
      if (job_valid[tag]) begin
        dec_hist_q.push_back(tag);
        if (dec_hist_q.size() > 4 * JOB_NUM) void'(dec_hist_q.pop_front());
      end
      disp_q.push_back(tag);
      disp_busy = 0;
    end
  end
end

// Scheduler stand-in, encoder port
initial begin
  enc_disp_valid = 1'b0;
  enc_disp_desc = '0;
  enc_disp_handle = '0;
  enc_disp_pasid = '0;
  enc_disp_priv = 1'b0;
  enc_disp_wq = '0;
  forever begin
    @(posedge clk);
    if (rst_n && !dispatch_hold && sub_enc_q.size() > 0 &&
        disp_choice(sub_enc_q, enc_pr_full) >= 0) begin
      automatic int unsigned tag = sub_enc_q[disp_choice(sub_enc_q, enc_pr_full)];
      automatic int my_epoch = epoch;
      sub_enc_q.delete(disp_choice(sub_enc_q, enc_pr_full));
      enc_chosen_cycle = cycle;
      disp_enc_busy = 1;
      repeat ($urandom_range(0, disp_gap_max)) @(posedge clk);
      enc_disp_valid <= 1'b1;
      enc_disp_desc <= job_desc[tag];
      enc_disp_handle <= job_handle[tag][HANDLE_W-1:0];
      enc_disp_pasid <= job_pasid[tag][PASID_W-1:0];
      enc_disp_priv <= job_priv[tag][0];
      enc_disp_wq <= job_wq[tag][WQ_W-1:0];
      do @(posedge clk); while (!enc_disp_ready && epoch == my_epoch);
      enc_disp_valid <= 1'b0;
      if (epoch != my_epoch) begin
        disp_enc_busy = 0;
        continue;
      end
      tb_wq_queued[job_wq[tag]]--;
      expect_at_dispatch(tag);
      job_seq[tag] = ++disp_seq;
      disp_enc_q.push_back(tag);
      disp_enc_busy = 0;
    end
  end
end

// Entries held by each engine, from the dispatch and record transfers
always @(posedge clk) begin
  if (rst_n) begin
    if (disp_q.size() > dec_held_max) dec_held_max = disp_q.size();
    if (disp_enc_q.size() > enc_held_max) enc_held_max = disp_enc_q.size();
  end
end

// An engine job of an abort target must see its cancel within a few cycles
int rdm_cancels = 0;
int unsigned rdm_cur_tag[DEC_NUM];
int unsigned dec_cur_tag[DEC_NUM];
int dec_cancels = 0;
int abort_seen_cycles[int unsigned];

task automatic check_cancel_due(int unsigned tag, string engine);
  if (tb_abort_cmd && blk_valid && target_hit(
          job_handle[tag], job_wq[tag], blk_is_wq, blk_index
      )) begin
    abort_seen_cycles[tag]++;
    if (abort_seen_cycles[tag] == 4) begin
      errors++;
      $error("tag %0d still running on the %s 4 cycles into an abort of its target", tag, engine);
    end
  end
endtask

// A pipeline stand-in is busy while it holds a job
function automatic bit any_rdm_busy();
  for (int p = 0; p < DEC_NUM; p++) if (rdm_cur_tag[p] != 0) return 1;
  return 0;
endfunction

function automatic bit any_dec_busy();
  for (int p = 0; p < DEC_NUM; p++) if (dec_cur_tag[p] != 0) return 1;
  return 0;
endfunction

function automatic int buffers_busy();
  int count = 0;
  for (int p = 0; p < DEC_NUM; p++) count += tb_buf_busy[p][0] + tb_buf_busy[p][1];
  return count;
endfunction

// Wait reference of the interface specification: a decode job starts only
// when every earlier CB of its context has ended (for a last CB) and every
// earlier job of its PASID on an overlapping HARQ image has finished with
// the image; the oldest job that can start goes first
localparam int PASS_SLACK = 6;
longint image_done_cycle[int unsigned];
longint end_cycle[int unsigned];
longint first_offer_cycle[int unsigned];
longint ctx_event_cycle[int unsigned];

// Note the cycle in which the unit handles each context event
always @(posedge clk) begin
  if (rst_n && u_job.u_ctx.event_valid) begin
    for (int e = 0; e < JOB_NUM; e++) begin
      if (u_job.u_ctx.event_sel[e]) ctx_event_cycle[u_job.entry_tag[e]] = cycle;
    end
  end
end
int unsigned dec_hist_q[$];
int passes_seen = 0;
int waits_seen = 0;

function automatic bit is_last_cb(int unsigned tag);
  logic [DESC_W-1:0] v = job_desc[tag];
  return v[DESC_TB] && v[DESC_TB_LAST] && !v[DESC_TB_FIRST];
endfunction

function automatic bit uses_harq(int unsigned tag);
  return job_desc[tag][DESC_HARQ_IN] || job_desc[tag][DESC_HARQ_OUT];
endfunction

function automatic bit images_overlap(int unsigned a, int unsigned b);
  longint unsigned a_first = job_desc[a][DESC_HARQ_ADDR_LSB+:64];
  longint unsigned b_first = job_desc[b][DESC_HARQ_ADDR_LSB+:64];
  longint unsigned a_last = a_first + 3 * job_desc[a][DESC_K_LSB+:13] + 11;
  longint unsigned b_last = b_first + 3 * job_desc[b][DESC_K_LSB+:13] + 11;
  return a_first <= b_last && b_first <= a_last;
endfunction

// Whether a job still waits for an earlier one, and when its last wait ended
task automatic wait_state(int unsigned tag, input bit for_pass, output bit blocked,
                          output longint resolved);
  blocked  = 0;
  resolved = -1;
  foreach (dec_hist_q[n]) begin
    automatic int unsigned older = dec_hist_q[n];
    automatic bit ctx_dep;
    automatic bit harq_dep;
    automatic bit done;
    automatic longint when;
    if (older == tag || job_seq[older] >= job_seq[tag] || !job_valid[older]) continue;
    ctx_dep = is_last_cb(tag) && job_desc[older][DESC_TB] &&
        job_desc[older][DESC_TB_CTX_LSB+:4] == job_desc[tag][DESC_TB_CTX_LSB+:4];
    harq_dep = uses_harq(tag) && uses_harq(older) && job_pasid[older] == job_pasid[tag] &&
        images_overlap(tag, older);
    if (!ctx_dep && !harq_dep) continue;
    done = 1;
    when = -1;
    // The unit handles the events of all contexts one at a time, so a job
    // that another one passes may still wait for the event of an ended CB
    if (ctx_dep) begin
      if (!end_known.exists(older)) done = 0;
      else if (for_pass && !ctx_event_cycle.exists(older)) done = 0;
      else if (for_pass) when = ctx_event_cycle[older];
      else when = end_cycle.exists(older) ? end_cycle[older] : -1;
    end
    if (harq_dep) begin
      if (image_done_cycle.exists(older)) begin
        if (image_done_cycle[older] > when) when = image_done_cycle[older];
      end else if (end_known.exists(older)) begin
        if (end_cycle.exists(older) && end_cycle[older] > when) when = end_cycle[older];
      end else if (!job_retired[older]) begin
        done = 0;
      end
    end
    if (!done) blocked = 1;
    else if (when > resolved) resolved = when;
  end
endtask

// Rate dematcher start order: one handshake a cycle, the oldest job that can start
longint last_rdm_cycle = -1;
int unsigned tag_of_job[JOB_NUM];

task automatic note_rdm_start(int p, int unsigned tag, int job);
  bit blocked;
  longint resolved;
  longint offer;
  expect_true($sformatf("two rate dematcher starts in cycle %0d", cycle), last_rdm_cycle != cycle);
  last_rdm_cycle = cycle;
  if (job_seq.exists(tag)) begin
    wait_state(tag, 0, blocked, resolved);
    expect_true($sformatf("rate dematcher start of tag %0d while it waits for an earlier job", tag),
                !blocked);
    if (resolved >= 0 && job_seq.exists(tag)) waits_seen++;

    // An earlier job that waits for a fill may be passed only while it waits
    offer = first_offer_cycle.exists(tag) ? first_offer_cycle[tag] : cycle;
    foreach (disp_q[n]) begin
      automatic int unsigned older = disp_q[n];
      if (!job_seq.exists(older) || job_seq[older] >= job_seq[tag] || !job_valid[older] ||
          job_pipe.exists(older) || end_known.exists(older) || aborted_seen.exists(older) ||
          job_retired[older])
        continue;
      wait_state(older, 1, blocked, resolved);
      expect_true($sformatf(
          "rate dematcher start of tag %0d (offered in cycle %0d) passes tag %0d, whose last wait ended in cycle %0d",
          tag, offer, older, resolved), blocked || resolved >= offer - PASS_SLACK);
      passes_seen++;
    end
  end
  tag_of_job[job] = tag;
  job_pipe[tag] = p;
  fill_q[p].push_back(tag);
  rdm_starts[p]++;
endtask

// Rate dematcher stand-ins, one per pipeline
for (genvar gp = 0; gp < DEC_NUM; gp++) begin : g_rdm_stand_in
  initial begin
    pipe_rdm_start_ready[gp] = 1'b0;
    pipe_rdm_done_valid[gp] = 1'b0;
    pipe_rdm_done_job[gp] = '0;
    pipe_rdm_done_status[gp] = '0;
    pipe_rdm_done_stream[gp] = '0;
    pipe_rdm_done_bytes[gp] = '0;
    pipe_rdm_done_addr[gp] = '0;
    pipe_rdm_done_pr[gp] = '0;
    forever begin
      @(posedge clk);
      pipe_rdm_done_valid[gp]  <= 1'b0;
      pipe_rdm_start_ready[gp] <= ($urandom_range(0, 99) < rdm_ready_pct) && !pipe_rdm_hold[gp];
      if (rst_n && rdm_start_valid[gp] && rdm_start_ready[gp]) begin
        automatic int unsigned tag = rdm_start_desc[gp*DESC_W+192+:32];
        automatic int job = rdm_start_job[gp*JOB_W+:JOB_W];
        automatic int buffer = rdm_start_buf[gp];
        automatic bit cancelled = 0;
        automatic int my_epoch = epoch;
        pipe_rdm_start_ready[gp] <= 1'b0;
        expect_true($sformatf("rate dematcher start of unknown tag %0d", tag), job_desc.exists(tag));
        if (job_desc.exists(tag)) begin
          expect_eq($sformatf("rdm_start_desc of tag %0d", tag),
                    job_desc[tag] != rdm_start_desc[gp*DESC_W+:DESC_W], 0);
          expect_eq($sformatf("rdm_start_pasid of tag %0d", tag), job_pasid[tag],
                    rdm_start_pasid[gp*PASID_W+:PASID_W]);
          expect_eq($sformatf("rdm_start_priv of tag %0d", tag), job_priv[tag], rdm_start_priv[gp]);
          expect_true($sformatf("tag %0d aborted at dispatch reached the rate dematcher", tag),
                      !job_must_abort[tag]);
          expect_true($sformatf("tag %0d failed validation but reached the rate dematcher", tag),
                      job_valid[tag]);
          expect_true($sformatf("encode tag %0d reached the rate dematcher", tag), !job_enc[tag]);
          note_rdm_start(gp, tag, job);
        end
        // A filled buffer whose job was aborted before the core took it is free again
        if (tb_buf_busy[gp][buffer] && !job_in_core.exists(tb_buf_owner[gp][buffer]) &&
            (job_retired[tb_buf_owner[gp][buffer]] || aborted_seen.exists(tb_buf_owner[gp][buffer])))
          tb_buf_busy[gp][buffer] = 0;
        expect_eq($sformatf("input buffer %0d of pipeline %0d busy at rdm_start of tag %0d", buffer,
                            gp, tag), tb_buf_busy[gp][buffer], 0);
        tb_buf_busy[gp][buffer] = 1;
        buf_used[gp][buffer] = 1;
        tb_buf_owner[gp][buffer] = tag;
        rdm_cur_tag[gp] = tag;
        job_buf[tag] = buffer;
        for (int c = 0; c < prog_rdm_delay[tag]; c++) begin
          @(posedge clk);
          if (rdm_cancel[gp] && rdm_cancel_job[gp*JOB_W+:JOB_W] == job) begin
            cancelled = 1;
            rdm_cancels++;
            break;
          end
          check_cancel_due(tag, "rate dematcher");
          if (epoch != my_epoch) break;
        end
        if (epoch != my_epoch) continue;
        rdm_cur_tag[gp] = 0;
        pipe_rdm_done_valid[gp] <= 1'b1;
        pipe_rdm_done_job[gp]   <= job[JOB_W-1:0];
        if (cancelled) begin
          job_cancelled[tag] = 1;
          pipe_rdm_done_status[gp] <= DMA_CANCELLED;
          pipe_rdm_done_pr[gp] <= PR_OUT_NONE;
        end else begin
          pipe_rdm_done_status[gp] <= prog_rdm_status[tag][1:0];
          pipe_rdm_done_pr[gp] <= (prog_rdm_status[tag] == DMA_FAULT) ? prog_rdm_pr[tag][1:0] :
                                                                          PR_OUT_NONE;
        end
        image_done_cycle[tag] = cycle;
        pipe_rdm_done_stream[gp] <= prog_rdm_stream[tag][7:0];
        pipe_rdm_done_bytes[gp]  <= prog_rdm_bytes[tag];
        pipe_rdm_done_addr[gp]   <= prog_rdm_addr[tag];
        if (cancelled || prog_rdm_status[tag] != DMA_OK) begin
          tb_buf_busy[gp][buffer] = 0;
          fill_failed[tag] = 1;
        end
      end
    end
  end
end

// Decoder core stand-ins: the core reads a buffer, then the output streamer finishes
int unsigned out_q[DEC_NUM][$];
int out_job_q[DEC_NUM][$];

// Check that a pipeline starts its decodes in the order of its fills
task automatic note_dec_start(int p, int unsigned tag);
  while (fill_q[p].size() > 0 && fill_q[p][0] != tag) begin
    automatic int unsigned skipped = fill_q[p].pop_front();
    expect_true($sformatf("pipeline %0d decodes tag %0d before tag %0d, filled earlier", p, tag,
                          skipped), fill_failed.exists(skipped) || aborted_seen.exists(skipped));
  end
  expect_true($sformatf("decode start of tag %0d, not filled on pipeline %0d", tag, p),
              fill_q[p].size() > 0);
  if (fill_q[p].size() > 0) void'(fill_q[p].pop_front());
  dec_starts[p]++;
endtask

for (genvar gp = 0; gp < DEC_NUM; gp++) begin : g_dec_stand_in
  initial begin
    pipe_dec_start_ready[gp] = 1'b0;
    pipe_dec_buf_free[gp] = 1'b0;
    pipe_dec_buf_free_idx[gp] = 1'b0;
    forever begin
      @(posedge clk);
      pipe_dec_buf_free[gp] <= 1'b0;
      pipe_dec_start_ready[gp] <= ($urandom_range(0, 99) < dec_ready_pct) &&
          (out_q[gp].size() < 2) && !pipe_dec_hold[gp];
      if (rst_n && dec_start_valid[gp] && dec_start_ready[gp]) begin
        automatic int unsigned tag = dec_start_desc[gp*DESC_W+192+:32];
        automatic int job = dec_start_job[gp*JOB_W+:JOB_W];
        automatic int buffer = dec_start_buf[gp];
        automatic int my_epoch = epoch;
        pipe_dec_start_ready[gp] <= 1'b0;
        expect_true($sformatf("decoder start of unknown tag %0d", tag), job_desc.exists(tag));
        if (job_desc.exists(tag)) begin
          expect_eq($sformatf("dec_start_desc of tag %0d", tag),
                    job_desc[tag] != dec_start_desc[gp*DESC_W+:DESC_W], 0);
          expect_eq($sformatf("dec_start_pasid of tag %0d", tag), job_pasid[tag],
                    dec_start_pasid[gp*PASID_W+:PASID_W]);
          expect_eq($sformatf("dec_start_priv of tag %0d", tag), job_priv[tag], dec_start_priv[gp]);
          expect_eq($sformatf("dec_start_buf of tag %0d", tag), job_buf[tag], buffer);
          expect_eq($sformatf("pipeline of tag %0d at its decode start", tag), job_pipe[tag], gp);
          expect_true($sformatf("tag %0d reached the core after a failed fill", tag),
                      prog_rdm_status[tag] == DMA_OK && !job_cancelled[tag]);
          expect_eq($sformatf("buffer owner at dec_start of tag %0d", tag),
                    tb_buf_owner[gp][buffer], tag);
          note_dec_start(gp, tag);
          ctx_check_start(tag, dec_start_ctx[gp*CRC_W+:CRC_W]);
        end
        dec_cur_tag[gp] = tag;
        job_in_core[tag] = 1;
        for (int c = 0; c < prog_dec_delay[tag]; c++) begin
          @(posedge clk);
          if (dec_cancel[gp] && dec_cancel_job[gp*JOB_W+:JOB_W] == job) begin
            job_cancelled[tag] = 1;
            dec_cancels++;
            break;
          end
          check_cancel_due(tag, "core");
          if (epoch != my_epoch) break;
        end
        if (epoch != my_epoch) continue;
        dec_cur_tag[gp] = 0;
        pipe_dec_buf_free[gp] <= 1'b1;
        pipe_dec_buf_free_idx[gp] <= buffer[0];
        tb_buf_busy[gp][buffer] = 0;
        out_q[gp].push_back(tag);
        out_job_q[gp].push_back(job);
      end
    end
  end

  initial begin
    pipe_dec_done_valid[gp] = 1'b0;
    pipe_dec_done_job[gp] = '0;
    pipe_dec_done_status[gp] = '0;
    pipe_dec_done_flags[gp] = '0;
    pipe_dec_done_half_iters[gp] = '0;
    pipe_dec_done_cycles[gp] = '0;
    pipe_dec_done_bytes[gp] = '0;
    pipe_dec_done_addr[gp] = '0;
    pipe_dec_done_crc[gp] = '0;
    pipe_dec_done_shift[gp] = '0;
    pipe_dec_done_pr[gp] = '0;
    forever begin
      @(posedge clk);
      pipe_dec_done_valid[gp] <= 1'b0;
      if (rst_n && out_q[gp].size() > 0) begin
        automatic int unsigned tag = out_q[gp][0];
        automatic int job = out_job_q[gp][0];
        automatic int my_epoch = epoch;
        for (int c = 0; c < prog_out_delay[tag] && !job_cancelled[tag]; c++) begin
          @(posedge clk);
          if (dec_cancel[gp] && dec_cancel_job[gp*JOB_W+:JOB_W] == job) begin
            job_cancelled[tag] = 1;
            dec_cancels++;
          end
          if (epoch != my_epoch) break;
        end
        if (epoch != my_epoch) continue;
        pipe_dec_done_valid[gp] <= 1'b1;
        pipe_dec_done_job[gp] <= job[JOB_W-1:0];
        pipe_dec_done_status[gp] <= job_cancelled[tag] ? DMA_CANCELLED : prog_dec_status[tag][1:0];
        pipe_dec_done_pr[gp] <= (!job_cancelled[tag] && prog_dec_status[tag] == DMA_FAULT) ?
            prog_dec_pr[tag][1:0] : PR_OUT_NONE;
        pipe_dec_done_flags[gp] <= prog_dec_flags[tag][3:0];
        pipe_dec_done_half_iters[gp] <= prog_dec_hi[tag][4:0];
        pipe_dec_done_cycles[gp] <= prog_dec_cycles[tag];
        pipe_dec_done_bytes[gp] <= prog_dec_bytes[tag];
        pipe_dec_done_addr[gp] <= prog_dec_addr[tag];
        pipe_dec_done_crc[gp] <= prog_dec_crc[tag];
        pipe_dec_done_shift[gp] <= prog_dec_shift[tag];
        void'(out_q[gp].pop_front());
        void'(out_job_q[gp].pop_front());
      end
    end
  end
end

// Decoder statistics: a pulse per decode start, busy from start to done
int stat_starts[DEC_NUM];
int dec_takes[DEC_NUM];
longint stat_busy_cycles[DEC_NUM];
longint ref_busy_cycles[DEC_NUM];
int core_jobs[DEC_NUM];

always @(posedge clk) begin
  if (rst_n) begin
    for (int p = 0; p < DEC_NUM; p++) begin
      stat_starts[p] += stat_dec_start[p];
      dec_takes[p] += dec_start_valid[p] && dec_start_ready[p];
      stat_busy_cycles[p] += stat_dec_busy[p];
      if (core_jobs[p] > 0) ref_busy_cycles[p]++;
      core_jobs[p] += (dec_start_valid[p] && dec_start_ready[p]) - dec_done_valid[p];
    end
  end
end

// Context reference: every valid CB with tb set has an end event on its
// context, handled in dispatch order; a last CB reads the running value at
// its decode start, after every earlier event of its context
function automatic logic [CRC_W-1:0] ref_gf_mul(logic [CRC_W-1:0] a, logic [CRC_W-1:0] b);
  logic [CRC_W-1:0] acc = '0;
  for (int i = CRC_W - 1; i >= 0; i--) begin
    acc = {acc[CRC_W-2:0], 1'b0} ^ (acc[CRC_W-1] ? 24'h864CFB : 24'h0);
    if (b[i]) acc ^= a;
  end
  return acc;
endfunction

task automatic ctx_advance(int c);
  while (ctx_list[c].size() > 0 && end_known.exists(ctx_list[c][0])) begin
    automatic int unsigned tag = ctx_list[c].pop_front();
    if (fold_ok.exists(tag)) begin
      if (job_desc[tag][DESC_TB_FIRST]) ref_ctx[c] = prog_dec_crc[tag];
      else ref_ctx[c] = ref_gf_mul(ref_ctx[c], prog_dec_shift[tag]) ^ prog_dec_crc[tag];
      ctx_folds++;
    end else begin
      ctx_settles++;
    end
  end
endtask

task automatic ctx_check_start(int unsigned tag, logic [CRC_W-1:0] seen);
  logic [DESC_W-1:0] v = job_desc[tag];
  int c = v[DESC_TB_CTX_LSB+:4];
  bit last = v[DESC_TB] && v[DESC_TB_LAST] && !v[DESC_TB_FIRST];
  if (!last) begin
    expect_eq($sformatf("dec_start_ctx of tag %0d, not a last CB", tag), 0, seen);
    return;
  end
  ctx_advance(c);
  checks++;
  if (ctx_list[c].size() == 0 || ctx_list[c][0] != tag) begin
    errors++;
    $error("last CB tag %0d started its decode while tag %0d of context %0d had not ended", tag,
           ctx_list[c].size() > 0 ? ctx_list[c][0] : 0, c);
    return;
  end
  expect_eq($sformatf("dec_start_ctx of last CB tag %0d on context %0d", tag, c), ref_ctx[c], seen);
  ctx_reads++;
  last_start_cycle[tag] = cycle;
endtask

// Ends as the job unit sees them, and abort hits on jobs in flight
always @(posedge clk) begin
  if (rst_n) begin
    if (tb_abort_cmd && blk_valid) begin
      foreach (disp_q[n]) begin
        automatic int unsigned tag = disp_q[n];
        if (job_valid[tag] && !job_retired[tag] &&
            target_hit(job_handle[tag], job_wq[tag], blk_is_wq, blk_index)) begin
          aborted_seen[tag] = 1;
          // A job that no engine holds ends at once; one on an engine ends with its cancel
          if (!end_known.exists(tag) && !abort_hit_cycle.exists(tag) &&
              !(job_pipe.exists(tag) && (rdm_cur_tag[job_pipe[tag]] == tag ||
                                         dec_cur_tag[job_pipe[tag]] == tag ||
                                         job_in_core.exists(tag))))
            abort_hit_cycle[tag] = cycle;
        end
      end
    end

    // A job already offered on a start port stays, is taken and is then
    // cancelled. The offer shows two cycles after the unit commits to it, so
    // a job hit by an abort counts as ended only if no port offers it by then.
    for (int p = 0; p < DEC_NUM; p++) begin
      if (rdm_start_valid[p]) begin
        offered_cycle[rdm_start_desc[p*DESC_W+192+:32]] = cycle;
        if (!first_offer_cycle.exists(rdm_start_desc[p*DESC_W+192+:32]))
          first_offer_cycle[rdm_start_desc[p*DESC_W+192+:32]] = cycle;
      end
      if (dec_start_valid[p]) offered_cycle[dec_start_desc[p*DESC_W+192+:32]] = cycle;
    end
    begin
      automatic int unsigned expired[$];
      foreach (abort_hit_cycle[tag]) if (cycle - abort_hit_cycle[tag] >= 2) expired.push_back(tag);
      foreach (expired[n]) begin
        automatic int unsigned tag = expired[n];
        if (!(offered_cycle.exists(tag) && offered_cycle[tag] >= abort_hit_cycle[tag] - 1)) begin
          end_known[tag] = 1;
          end_cycle[tag] = cycle;
        end
        abort_hit_cycle.delete(tag);
      end
    end
    for (int p = 0; p < DEC_NUM; p++) begin
      if (rdm_done_valid[p]) begin
        automatic int unsigned tag = tag_of_job[rdm_done_job[p*JOB_W+:JOB_W]];
        if (rdm_done_status[p*DMA_STATUS_W+:DMA_STATUS_W] != DMA_OK || aborted_seen.exists(tag)) begin
          end_known[tag] = 1;
          end_cycle[tag] = cycle;
        end
      end
      if (dec_done_valid[p]) begin
        automatic int unsigned tag = tag_of_job[dec_done_job[p*JOB_W+:JOB_W]];
        end_known[tag] = 1;
        end_cycle[tag] = cycle;
        done_cycle[tag] = cycle;
        if (dec_done_status[p*DMA_STATUS_W+:DMA_STATUS_W] == DMA_OK && !aborted_seen.exists(tag))
          fold_ok[tag] = 1;
      end
    end
  end
end

// Encoder stand-in: up to enc_stages jobs, reported in the order taken
typedef struct {
  int unsigned tag;
  int job;
  longint due;
  bit cancelled;
  int waited;
} enc_job_t;
enc_job_t enc_q[$];
int enc_starts_seen = 0;
int enc_cancels = 0;

always @(posedge clk) begin
  enc_done_valid <= 1'b0;
  enc_start_ready <= rst_n && ($urandom_range(
      0, 99
  ) < enc_ready_pct) && (enc_q.size() + (enc_start_valid && enc_start_ready) < enc_stages);
  if (!rst_n) begin
    enc_q.delete();
  end else begin
    if (enc_start_valid && enc_start_ready) begin
      automatic int unsigned tag = enc_start_desc[223:192];
      automatic enc_job_t j;
      enc_starts_seen++;
      expect_true($sformatf("encoder start of unknown tag %0d", tag), job_desc.exists(tag));
      if (job_desc.exists(tag)) begin
        expect_eq($sformatf("enc_start_desc of tag %0d", tag), job_desc[tag] != enc_start_desc, 0);
        expect_eq($sformatf("enc_start_pasid of tag %0d", tag), job_pasid[tag], enc_start_pasid);
        expect_eq($sformatf("enc_start_priv of tag %0d", tag), job_priv[tag], enc_start_priv);
        expect_true($sformatf("tag %0d reached the encoder from the decoder port", tag),
                    job_enc[tag]);
        expect_true($sformatf("tag %0d aborted at dispatch reached the encoder", tag),
                    !job_must_abort[tag]);
        expect_true($sformatf("tag %0d failed validation but reached the encoder", tag),
                    job_valid[tag]);
      end
      foreach (enc_q[n]) begin
        expect_true($sformatf("encoder job %0d started twice", enc_start_job),
                    enc_q[n].job != enc_start_job);
      end
      j.tag = tag;
      j.job = enc_start_job;
      j.due = cycle + (prog_enc_delay.exists(tag) ? prog_enc_delay[tag] : 0);
      j.cancelled = 0;
      j.waited = 0;
      enc_q.push_back(j);
    end

    // Stop a cancelled job at its next burst boundary
    foreach (enc_q[n]) begin
      if (enc_cancel && enc_cancel_job == enc_q[n].job && !enc_q[n].cancelled) begin
        for (int m = 0; m < n; m++) begin
          expect_true($sformatf(
                      "encoder cancel of tag %0d before the older target tag %0d",
                      enc_q[n].tag,
                      enc_q[m].tag
                      ), enc_q[m].cancelled || !target_hit(
                      job_handle[enc_q[m].tag], job_wq[enc_q[m].tag], blk_is_wq, blk_index));
        end
        enc_q[n].cancelled = 1;
        enc_cancels++;
        if (enc_q[n].due > cycle + 3) enc_q[n].due = cycle + $urandom_range(0, 3);
      end
      if (tb_abort_cmd && blk_valid && !enc_q[n].cancelled && target_hit(
              job_handle[enc_q[n].tag], job_wq[enc_q[n].tag], blk_is_wq, blk_index
          )) begin
        enc_q[n].waited++;
        if (enc_q[n].waited == 16) begin
          errors++;
          $error("tag %0d still running on the encoder 16 cycles into an abort of its target",
                 enc_q[n].tag);
        end
      end
    end

    // Report the oldest job once it is due
    if (enc_q.size() > 0 && cycle >= enc_q[0].due) begin
      automatic enc_job_t j = enc_q.pop_front();
      enc_done_valid <= 1'b1;
      enc_done_job   <= j.job[JOB_W-1:0];
      if (j.cancelled) begin
        job_cancelled[j.tag] = 1;
        enc_done_status <= DMA_CANCELLED;
        enc_done_pr <= PR_OUT_NONE;
        enc_done_stream <= 8'd0;
        enc_done_cycles <= 32'd0;
        enc_done_bytes  <= 32'd0;
        enc_done_addr   <= '0;
      end else begin
        enc_done_status <= prog_enc_status[j.tag][1:0];
        enc_done_pr <= (prog_enc_status[j.tag] == DMA_FAULT) ? prog_enc_pr[j.tag][1:0] : PR_OUT_NONE;
        enc_done_stream <= prog_enc_stream[j.tag][7:0];
        enc_done_cycles <= prog_enc_cycles[j.tag];
        enc_done_bytes  <= prog_enc_bytes[j.tag];
        enc_done_addr   <= prog_enc_addr[j.tag];
      end
    end
  end
end

// Record stream stand-in and scoreboard
initial begin
  rec_cmd_ready = 1'b0;
  rec_wr_ready = 1'b0;
  rec_done_valid = 1'b0;
  rec_done_status = '0;
  plog_valid = 1'b0;
  forever begin
    @(posedge clk);
    rec_done_valid <= 1'b0;
    rec_cmd_ready  <= ($urandom_range(0, 99) < rec_ready_pct);
    if (rst_n && rec_cmd_valid && rec_cmd_ready) begin
      automatic logic [PASID_W-1:0] pasid = rec_cmd_pasid;
      automatic logic priv = rec_cmd_priv;
      automatic logic [ADDR_W-1:0] addr = rec_cmd_addr;
      automatic logic [LEN_W-1:0] len = rec_cmd_len;
      logic [BEAT_W-1:0] beat;
      int unsigned tag;
      int status;
      automatic int my_epoch = epoch;
      rec_cmd_ready <= 1'b0;
      rec_busy = 1;
      do begin
        @(posedge clk);
        rec_wr_ready <= ($urandom_range(0, 99) < rec_ready_pct);
      end while (!(rec_wr_valid && rec_wr_ready) && epoch == my_epoch);
      if (epoch != my_epoch) begin
        rec_wr_ready <= 1'b0;
        rec_busy = 0;
        continue;
      end
      beat = rec_wr_data;
      rec_wr_ready <= 1'b0;
      records_seen++;
      tag = beat[191:160];
      if (!record_outstanding(tag)) begin
        errors++;
        $error("record of tag %0d with no such job outstanding: %h", tag, beat[255:0]);
        rec_busy = 0;
        continue;
      end
      check_flow_order(tag);
      check_record(tag, pasid, priv, addr, len, beat);
      status = prog_rec_status[tag];
      repeat ($urandom_range(0, 12)) @(posedge clk);
      if (epoch != my_epoch) begin
        rec_busy = 0;
        continue;
      end
      rec_done_valid  <= 1'b1;
      rec_done_status <= status[1:0];
      retire_q.push_back(tag);
      pool_ret_q.push_back(tag);
      if (job_desc[tag][DESC_IRQ])
        irq_expect_q.push_back(
            {job_desc[tag][DESC_VECTOR_LSB+:VECTOR_W], job_pasid[tag][PASID_W-1:0]});
      if (status != DMA_OK) begin
        log_model_push({
                       (status == DMA_FAULT) ? LOG_REC_FAULT : LOG_REC_BUS_ERROR,
                       4'd0,
                       job_wq[tag][WQ_W-1:0],
                       job_pasid[tag][PASID_W-1:0]
                       }, log_push_on_rec_fail);
        if (cfg_err_enable) irq_expect_q.push_back({cfg_err_vector, {PASID_W{1'b0}}});
        if (log_push_on_rec_fail) begin
          @(posedge clk);
          rec_done_valid <= 1'b0;
          plog_valid <= 1'b1;
          {plog_code, plog_reason, plog_wq, plog_pasid} <= log_push_entry;
          @(posedge clk);
          plog_valid <= 1'b0;
        end
      end
      rec_busy = 0;
    end
  end
end

// Find and remove a recorded job. Records of one row and WQ follow dispatch
// order, whichever engine ran each job.
function automatic bit record_outstanding(int unsigned tag);
  foreach (disp_q[n]) if (disp_q[n] == tag) return 1;
  foreach (disp_enc_q[n]) if (disp_enc_q[n] == tag) return 1;
  return 0;
endfunction

task automatic check_flow_order(int unsigned tag);
  bit passed_other_engine = 0;
  bit passed_other_flow = 0;
  int found = -1;
  foreach (disp_q[n]) begin
    automatic int unsigned older = disp_q[n];
    if (older == tag) found = n;
    else if (job_seq[older] < job_seq[tag]) begin
      if (job_handle[older] == job_handle[tag] && job_wq[older] == job_wq[tag]) begin
        errors++;
        $error("record of tag %0d before tag %0d, dispatched earlier on the same row %0d and WQ %0d",
               tag, older, job_handle[tag], job_wq[tag]);
      end else begin
        passed_other_flow = 1;
        if (job_enc[tag]) passed_other_engine = 1;
      end
    end
  end
  foreach (disp_enc_q[n]) begin
    automatic int unsigned older = disp_enc_q[n];
    if (older == tag) found = n;
    else if (job_seq[older] < job_seq[tag]) begin
      if (job_handle[older] == job_handle[tag] && job_wq[older] == job_wq[tag]) begin
        errors++;
        $error("record of tag %0d before tag %0d, dispatched earlier on the same row %0d and WQ %0d",
               tag, older, job_handle[tag], job_wq[tag]);
      end else begin
        passed_other_flow = 1;
        if (!job_enc[tag]) passed_other_engine = 1;
      end
    end
  end
  checks++;
  if (job_enc[tag]) begin
    records_enc++;
    disp_enc_q.delete(found);
  end else begin
    disp_q.delete(found);
  end
  if (passed_other_engine) records_crossed++;
  if (passed_other_flow) records_passed++;
endtask

// Error log model, portal entry first when both push in one cycle
task automatic log_model_push(logic [LOG_CODE_W+LOG_REASON_W+WQ_W+PASID_W-1:0] job_entry,
                              bit with_portal);
  if (with_portal) begin
    if (log_model_q.size() < ERRLOG_DEPTH) log_model_q.push_back(log_push_entry);
    else log_model_overflow = 1;
  end
  if (log_model_q.size() < ERRLOG_DEPTH) log_model_q.push_back(job_entry);
  else log_model_overflow = 1;
endtask

logic [REC_W-1:0] record_seen[int unsigned];

task automatic check_record(int unsigned tag, logic [PASID_W-1:0] pasid, logic priv,
                            logic [ADDR_W-1:0] addr, logic [LEN_W-1:0] len,
                            logic [BEAT_W-1:0] beat);
  logic [REC_W-1:0] seen = beat[REC_W-1:0];
  logic [REC_W-1:0] aborted = rec_base(tag, job_pasid[tag], job_wq[tag], ST_ABORTED);
  logic [REC_W-1:0] expected = job_expect[tag];
  bit match;
  expect_eq($sformatf("record pasid of tag %0d", tag), job_pasid[tag], pasid);
  expect_eq($sformatf("record priv of tag %0d", tag), job_priv[tag], priv);
  expect_eq($sformatf("record address of tag %0d", tag), job_desc[tag][DESC_REC_ADDR_LSB+:ADDR_W],
            addr);
  expect_eq($sformatf("record length of tag %0d", tag), 32, len);
  expect_eq($sformatf("record beat upper bytes of tag %0d", tag), beat[BEAT_W-1:REC_W] != 0, 0);
  if (job_cancelled[tag]) begin
    expect_true($sformatf("tag %0d cancelled outside an abort target", tag), job_may_abort[tag]);
    expected = aborted;
  end
  match = (seen === expected) || (job_may_abort[tag] && seen === aborted);
  checks++;
  if (!match) begin
    errors++;
    $error(
        "record of tag %0d (pasid %0h wq %0d, descriptor words 0-4 %h):\n  expected %h\n  seen     %h",
        tag, job_pasid[tag], job_wq[tag], job_desc[tag][159:0], expected, seen);
  end
  job_retired[tag] = 1;
  record_index[tag] = records_seen;
  record_seen[tag] = seen;
  tally_completed++;
  if (seen[7:0] == ST_DESC_ERROR) outcome_seen[$sformatf("desc%0d", seen[15:8])]++;
  else outcome_seen[$sformatf("status%0d", seen[7:0])]++;
  case (seen[7:0])
    ST_DESC_ERROR: tally_desc_error++;
    ST_FAULT, ST_BUS_ERROR: tally_fault++;
    ST_ABORTED: tally_aborted++;
    default: ;
  endcase
  tally_half_iters += seen[28:24];
endtask

// Retirement pulses in record order
always @(posedge clk) begin
  if (rst_n && ret_valid) begin
    if (retire_q.size() == 0) begin
      errors++;
      $error("ret_valid for handle %0d with no record done", ret_handle);
    end else begin
      automatic int unsigned tag = retire_q.pop_front();
      expect_eq($sformatf("ret_handle of tag %0d", tag), job_handle[tag], ret_handle);
      row_count[ret_handle]--;
    end
  end
end

// Pool reference: live entries of page request work queues per engine, from
// the cycle after the dispatch handshake until the entry frees, which is the
// retirement cycle or the last interrupt handshake of the job
int unsigned pool_ret_q[$];
bit pool_counted[int unsigned];
int pool_ref[2];
int pool_ref_max[2];
int pool_full_cycles[2];
int unsigned pool_irq_tag = 0;
int pool_irqs_left = 0;
int pool_excused_takes[2];
longint pool_moved_cycle[2] = '{0, 0};
longint pr_moved_cycle[8];
logic [3:0] pool_seen[2];
logic [7:0] pr_enable_seen;

// Note the cycles at which the pools and pr_enable change
always @(posedge clk) begin
  if (cfg_pr_pool_dec !== pool_seen[0]) pool_moved_cycle[0] = cycle;
  if (cfg_pr_pool_enc !== pool_seen[1]) pool_moved_cycle[1] = cycle;
  for (int q = 0; q < 8; q++) if (cfg_wq_pr_enable[q] !== pr_enable_seen[q]) pr_moved_cycle[q] = cycle;
  pool_seen = '{cfg_pr_pool_dec, cfg_pr_pool_enc};
  pr_enable_seen = cfg_wq_pr_enable;
end

// Check a take against the pool: below the pool, or chosen before the pool or
// the work queue's pr_enable last changed. The change is seen at the same edge
// as a choice made under the new setting, so a change in the choice's cycle
// counts as later.
task automatic pool_take_check(int engine, int wq, longint chosen, int pool);
  bit excused;
  if (pool_ref[engine] < pool) return;
  excused = (pool_moved_cycle[engine] >= chosen) || (pr_moved_cycle[wq] >= chosen);
  if (excused) pool_excused_takes[engine]++;
  expect_true($sformatf("%s page request job of wq %0d taken with %0d pool entries of %0d, chosen at %0d, pool changed at %0d, pr_enable at %0d",
                        engine ? "encoder" : "decoder", wq, pool_ref[engine], pool, chosen,
                        pool_moved_cycle[engine], pr_moved_cycle[wq]), excused);
endtask

task automatic pool_free(int unsigned tag);
  if (pool_counted.exists(tag) && pool_counted[tag]) pool_ref[job_enc[tag]]--;
  pool_counted.delete(tag);
endtask

always @(posedge clk) begin
  if (!rst_n) begin
    pool_ref = '{0, 0};
    pool_counted.delete();
    pool_ret_q.delete();
    pool_irqs_left = 0;
  end else begin
    expect_eq("dec_pr_full against the pool reference", pool_ref[0] >= cfg_pr_pool_dec,
              dec_pr_full);
    expect_eq("enc_pr_full against the pool reference", pool_ref[1] >= cfg_pr_pool_enc,
              enc_pr_full);
    pool_full_cycles[0] += dec_pr_full;
    pool_full_cycles[1] += enc_pr_full;
    if (dec_disp_valid && dec_disp_ready && cfg_wq_pr_enable[dec_disp_wq])
      pool_take_check(0, dec_disp_wq, dec_chosen_cycle, cfg_pr_pool_dec);
    if (enc_disp_valid && enc_disp_ready && cfg_wq_pr_enable[enc_disp_wq])
      pool_take_check(1, enc_disp_wq, enc_chosen_cycle, cfg_pr_pool_enc);
    if (dec_disp_valid && dec_disp_ready) begin
      pool_counted[dec_disp_desc[DESC_TAG_LSB+:32]] = cfg_wq_pr_enable[dec_disp_wq];
      pool_ref[0] += cfg_wq_pr_enable[dec_disp_wq];
    end
    if (enc_disp_valid && enc_disp_ready) begin
      pool_counted[enc_disp_desc[DESC_TAG_LSB+:32]] = cfg_wq_pr_enable[enc_disp_wq];
      pool_ref[1] += cfg_wq_pr_enable[enc_disp_wq];
    end
    if (irq_valid && irq_ready && pool_irqs_left > 0) begin
      pool_irqs_left--;
      if (pool_irqs_left == 0) pool_free(pool_irq_tag);
    end
    if (ret_valid && pool_ret_q.size() > 0) begin
      automatic int unsigned tag = pool_ret_q.pop_front();
      automatic int irqs = job_desc[tag][DESC_IRQ] + (prog_rec_status[tag] != DMA_OK && cfg_err_enable);
      if (irqs == 0) pool_free(tag);
      else begin
        pool_irq_tag = tag;
        pool_irqs_left = irqs;
      end
    end
    for (int e = 0; e < 2; e++) if (pool_ref[e] > pool_ref_max[e]) pool_ref_max[e] = pool_ref[e];
  end
end

// Interrupt sink
initial begin
  irq_ready = 1'b0;
  forever begin
    @(posedge clk);
    irq_ready <= ($urandom_range(0, 99) < irq_ready_pct);
    if (rst_n && irq_valid && irq_ready) begin
      if (irq_expect_q.size() == 0) begin
        errors++;
        $error("unexpected interrupt vector %0d pasid %0h", irq_vector, irq_pasid);
      end else begin
        automatic logic [VECTOR_W+PASID_W-1:0] expected = irq_expect_q.pop_front();
        expect_eq("interrupt vector and pasid", expected, {irq_vector, irq_pasid});
      end
    end
  end
end

// APB transfers
task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                          output logic [31:0] rdata, output logic err);
  @(posedge clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= write;
  paddr <= addr;
  pwdata <= data;
  pstrb <= write ? strb : 4'h0;
  @(posedge clk);
  penable <= 1'b1;
  @(posedge clk);
  expect_eq("pready in the first access cycle", 0, pready);
  @(posedge clk);
  expect_eq("pready in the second access cycle", 1, pready);
  rdata = prdata;
  err   = pslverr;
  psel <= 1'b0;
  penable <= 1'b0;
endtask

task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                         bit want_err = 0);
  logic [31:0] rdata;
  logic err;
  apb_access(1, addr, data, strb, rdata, err);
  expect_eq($sformatf("pslverr of write 0x%08h strobes %b to 0x%03h", data, strb, addr), want_err,
            err);
endtask

task automatic apb_read(logic [11:0] addr, output logic [31:0] data, input bit want_err = 0);
  logic err;
  apb_access(0, addr, 0, 0, data, err);
  expect_eq($sformatf("pslverr of read of 0x%03h", addr), want_err, err);
endtask

task automatic apb_expect(logic [11:0] addr, logic [31:0] expected,
                          logic [31:0] mask = 32'hFFFF_FFFF);
  logic [31:0] data;
  apb_read(addr, data);
  expect_eq($sformatf("read of 0x%03h (mask %h)", addr, mask), expected & mask, data & mask);
endtask

// Every valid and ready output stays low in reset
task automatic check_reset_outputs();
  expect_eq("outputs in reset", 0, {
            dec_disp_ready,
            enc_disp_ready,
            ret_valid,
            blk_valid,
            cmd_busy,
            cmd_done,
            ev_record,
            jlog_valid,
            rdm_start_valid,
            rdm_cancel,
            dec_start_valid,
            dec_cancel,
            enc_start_valid,
            enc_cancel,
            stat_dec_start,
            stat_dec_busy,
            rec_cmd_valid,
            rec_wr_valid,
            irq_valid,
            pready,
            cmd_valid,
            ptab_req
            });
endtask

// VERSION offset and value of the interface specification's register table
localparam logic [11:0] SPEC_VERSION_OFFSET = 12'h00C;
localparam logic [31:0] SPEC_VERSION = 32'h0001_0002;

// Reset and idle
task automatic reset_all(bit read_on_release = 0, bit release_reads_version = 0);
  rst_n = 1'b0;
  epoch++;
  sub_q.delete();
  sub_enc_q.delete();
  disp_q.delete();
  disp_enc_q.delete();
  enc_q.delete();
  retire_q.delete();
  irq_expect_q.delete();
  for (int p = 0; p < DEC_NUM; p++) begin
    out_q[p].delete();
    out_job_q[p].delete();
    fill_q[p].delete();
    rdm_cur_tag[p] = 0;
    dec_cur_tag[p] = 0;
    tb_buf_busy[p][0] = 0;
    tb_buf_busy[p][1] = 0;
    core_jobs[p] = 0;
    stat_starts[p] = 0;
    dec_takes[p] = 0;
    stat_busy_cycles[p] = 0;
    ref_busy_cycles[p] = 0;
  end
  for (int c = 0; c < 16; c++) begin
    ctx_list[c].delete();
    ref_ctx[c] = '0;
  end
  log_model_q.delete();
  log_model_overflow = 0;
  tb_abort_cmd = 0;
  tally_completed = 0;
  tally_desc_error = 0;
  tally_fault = 0;
  tally_aborted = 0;
  tally_half_iters = 0;
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = '0;
  pwdata = '0;
  pstrb = '0;
  ev_accept = 1'b0;
  ev_retry = 1'b0;
  ev_malformed = 1'b0;
  ev_drop = 1'b0;
  plog_valid = 1'b0;
  plog_code = '0;
  plog_reason = '0;
  plog_wq = '0;
  plog_pasid = '0;
  init_done = 1'b0;
  for (int q = 0; q < WQ_NUM; q++) tb_wq_queued[q] = 0;
  for (int r = 0; r < 256; r++) begin
    row_count[r] = 0;
    row_valid[r] = 0;
    row_pasid[r] = 0;
    row_enable[r] = 0;
    row_priv[r] = 0;
    row_opc[r] = 0;
    row_wqmask[r] = 0;
    row_quota[r] = 0;
  end
  lgz_model_reset();
  repeat (5) begin
    @(posedge clk);
    check_reset_outputs();
  end

  // Release reset like a synchronizer flop, optionally with an APB setup
  // phase in the last reset cycle and the access in the first cycle after it
  if (read_on_release) begin
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= release_reads_version ? SPEC_VERSION_OFFSET : REG_ID;
    @(posedge clk);
    rst_n   <= 1'b1;
    penable <= 1'b1;
    @(posedge clk);
    expect_eq("pready in the first access cycle after reset", 0, pready);
    @(posedge clk);
    expect_eq("pready in the second access cycle after reset", 1, pready);
    expect_eq("pslverr in the first access after reset", 0, pslverr);
    if (release_reads_version)
      expect_eq("VERSION in the first access after reset", SPEC_VERSION, prdata);
    else expect_eq("ID in the first access after reset", ID_VALUE, prdata);
    psel <= 1'b0;
    penable <= 1'b0;
  end else begin
    rst_n <= 1'b1;
  end
  repeat (2) @(posedge clk);
endtask

// Wait until every submitted job has its record and retirement
task automatic wait_quiet(int limit = 200000);
  int waited = 0;
  while ((sub_q.size() > 0 || disp_q.size() > 0 || sub_enc_q.size() > 0 || disp_enc_q.size() > 0 ||
            retire_q.size() > 0 || irq_expect_q.size() > 0 || disp_busy || disp_enc_busy || rec_busy) &&
           waited < limit) begin
    @(posedge clk);
    waited++;
  end
  expect_true($sformatf(
              "traffic drained within %0d cycles (submitted %0d dispatched-open %0d)",
              limit,
              sub_q.size() + sub_enc_q.size(),
              disp_q.size() + disp_enc_q.size()
              ), waited < limit);
  repeat (4) @(posedge clk);
endtask

task automatic finish_test();
  string summary = "";
  wait_quiet();
  for (int p = 0; p < DEC_NUM; p++) begin
    expect_eq($sformatf("decode start pulses of pipeline %0d", p), dec_takes[p], stat_starts[p]);
    expect_eq($sformatf("busy cycles of pipeline %0d", p), ref_busy_cycles[p], stat_busy_cycles[p]);
    $display("[%0d] %s: pipeline %0d started %0d decodes and was busy %0d cycles", cycle, test_name,
             p, stat_starts[p], stat_busy_cycles[p]);
  end
  foreach (outcome_seen[key]) summary = {summary, $sformatf(" %s:%0d", key, outcome_seen[key])};
  $display("[%0d] %s: record outcomes%s", cycle, test_name, summary);
  $display("[%0d] %s: closest dispatches %0d cycles apart", cycle, test_name, disp_spacing_min);
  $display("[%0d] %s: %0d encode records, %0d records passed an older job of the other engine",
           cycle, test_name, records_enc, records_crossed);
  $display("[%0d] %s: at most %0d decode and %0d encode jobs outstanding", cycle, test_name,
           dec_held_max, enc_held_max);
  $display("[%0d] %s: %0d flows given back at retirement", cycle, test_name, flow_returns);
  foreach (flow_held[key]) begin
    expect_eq($sformatf("decode jobs still held by WQ %0d row %0d", key / 256, key % 256), 0,
              flow_held[key]);
  end
  $display("[%0d] %s: %0d records, %0d checks, %0d errors", cycle, test_name, records_seen, checks,
           errors);
  if (errors == 0 && checks > 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
  else
    $error("TEST FAILED with %0d errors in %0d checks, %0d checker failures", errors, checks,
           lgz_check_pkg::failures);
  $finish;
endtask
