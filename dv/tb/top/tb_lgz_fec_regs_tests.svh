// Register, record placement, retry and scoreboard self-tests

// Identification values of the interface specification
localparam logic [31:0] SPEC_ID = 32'h4C47_5A01;
localparam logic [31:0] SPEC_VERSION = {16'd1, 16'd2};

// Page request capacity: four streams per decoder pipeline and two of the encoder
localparam int PR_CAPACITY = 4 * DEC_NUM + 2;
localparam logic [31:0] SPEC_CAPS = 32'h0001_0008 | DEC_NUM << 8 | PR_CAPACITY << 20;

// Register map of the interface specification with its reset values
localparam int REG_RO = 0;
localparam int REG_RW = 1;
localparam int REG_WO = 2;
localparam int REG_STAT = 3;

typedef struct {
  logic [11:0] addr;
  string name;
  int kind;
  logic [31:0] reset;
  logic [31:0] known;
  logic [31:0] writable;
} reg_spec_t;

reg_spec_t reg_map[$];

function automatic void add_reg_spec(logic [11:0] addr, string name, int kind,
                                     logic [31:0] reset = 0, logic [31:0] known = '1,
                                     logic [31:0] writable = 0);
  reg_spec_t spec;
  spec.addr = addr;
  spec.name = name;
  spec.kind = kind;
  spec.reset = reset;
  spec.known = known;
  spec.writable = writable;
  reg_map.push_back(spec);
endfunction

// Add one register with the kind, reset value and writable bits that the model gives
// for this build
localparam int MODEL_REG_RO = 1;
localparam int MODEL_REG_RW = 2;
localparam int MODEL_REG_WO = 3;
localparam int MODEL_REG_STAT = 4;

function automatic void add_model_reg(logic [11:0] addr, string name);
  int kind;
  int reset;
  int writable;
  kind = lgz_model_reg(DEC_NUM, addr, reset, writable);
  case (kind)
    MODEL_REG_RO: add_reg_spec(addr, name, REG_RO, reset);
    MODEL_REG_RW: add_reg_spec(addr, name, REG_RW, reset, '1, writable);
    MODEL_REG_WO: add_reg_spec(addr, name, REG_WO);
    MODEL_REG_STAT: add_reg_spec(addr, name, REG_STAT);
    default: fail($sformatf("reg_reset_values: the model maps no %s at %h", name, addr));
  endcase
endfunction

// Fill the table. STATUS is given as it reads once the sweep is done. A write-only register
// reads 0, and so does the head of an empty error log.
function automatic void build_reg_map();
  string stats[11] = '{
      "STAT_ACCEPTED",
      "STAT_RETRIED",
      "STAT_MALFORMED",
      "STAT_DROPPED",
      "STAT_COMPLETED",
      "STAT_DESC_ERROR",
      "STAT_FAULT",
      "STAT_ABORTED",
      "STAT_HALF_ITERS",
      "STAT_PR_SENT",
      "STAT_PR_FAILED"
  };
  string names[15] = '{
      "ID",
      "CAPS",
      "STATUS",
      "VERSION",
      "CMD",
      "CMD_STATUS",
      "SALT_PERIOD",
      "ERR_VECTOR",
      "PTAB_ROW",
      "PTAB_PASID",
      "PTAB_CTRL",
      "PTAB_QUOTA",
      "PTAB_CMD",
      "PR_ALLOC",
      "PR_POOL"
  };
  string errlog[4] = '{"ERRLOG_COUNT", "ERRLOG_HEAD", "ERRLOG_PASID", "ERRLOG_POP"};
  reg_map.delete();
  foreach (names[i]) add_model_reg(12'(4 * i), names[i]);
  for (int q = 0; q < 8; q++) begin
    add_model_reg(12'h100 + 16 * q, $sformatf("WQ_CFG(%0d)", q));
    add_model_reg(12'h104 + 16 * q, $sformatf("WQ_LIMIT(%0d)", q));
    add_model_reg(12'h108 + 16 * q, $sformatf("WQ_QUANTUM(%0d)", q));
    add_model_reg(12'h10C + 16 * q, $sformatf("WQ_DEPTH(%0d)", q));
  end
  foreach (stats[i]) add_model_reg(12'h200 + 4 * i, stats[i]);
  for (int p = 0; p < DEC_NUM; p++) begin
    add_model_reg(REG_STAT_DEC_JOBS + REG_STAT_DEC_STRIDE * p, $sformatf("STAT_DEC_JOBS(%0d)", p));
    add_model_reg(REG_STAT_DEC_BUSY + REG_STAT_DEC_STRIDE * p, $sformatf("STAT_DEC_BUSY(%0d)", p));
  end
  foreach (errlog[i]) add_model_reg(12'h300 + 4 * i, errlog[i]);

  // Take the constants of this build from the model, and hold them to the specification
  if (reg_map[1].reset !== SPEC_CAPS)
    fail($sformatf("reg_reset_values: the model gives CAPS %h", reg_map[1].reset));
  if (reg_map[3].reset !== SPEC_VERSION)
    fail($sformatf("reg_reset_values: the model gives VERSION %h", reg_map[3].reset));
endfunction

// Addresses outside the map, some of them aliases of mapped registers in dropped address
// bits, with the statistics of a pipeline that the build does not have
localparam logic [11:0] UNMAPPED[14] = '{
    12'h03C,
    12'h80C,
    12'h0FC,
    12'h180,
    12'h1F0,
    12'h22C,
    12'h23C,
    12'h250,
    12'h310,
    12'h418,
    12'h81C,
    12'hFFC,
    12'h248,
    12'h24C
};

function automatic int unsigned unmapped_count();
  return DEC_NUM > 1 ? 12 : 14;
endfunction

// Read every register and compare it with its reset value
task automatic check_reset_values(string when);
  logic [31:0] data;
  int unsigned polls;
  int unsigned mismatches;

  // Wait for the sweep, with every read showing no command busy and no unused bit set
  polls = 0;
  do begin
    apb.read(REG_STATUS, data);
    if (data[31:1] != 0) begin
      fail($sformatf("reg_reset_values: %s, STATUS reads %h during the sweep", when, data));
      break;
    end
    polls++;
  end while (!data[0] && polls < 2000);

  foreach (reg_map[i]) begin
    apb.read(reg_map[i].addr, data);
    if ((data & reg_map[i].known) !== (reg_map[i].reset & reg_map[i].known)) begin
      mismatches++;
      fail($sformatf("reg_reset_values: %s, %s (%h) reads %h, the specification gives %h under %h",
                     when, reg_map[i].name, reg_map[i].addr, data, reg_map[i].reset,
                     reg_map[i].known));
    end
  end
  $display("[%0d] reg_reset_values: %s, %0d registers read, %0d differ from their reset values",
           cycle, when, reg_map.size(), mismatches);
endtask

// Read every row of the permission table through the staging registers
task automatic check_table_cleared(string when);
  logic [31:0] pasid;
  logic [31:0] control;
  logic [31:0] quota;
  int unsigned dirty;
  for (int row = 0; row < 256; row++) begin
    apb.write(REG_PTAB_ROW, row);
    apb.write(REG_PTAB_CMD, 32'd2);
    apb.read(REG_PTAB_PASID, pasid);
    apb.read(REG_PTAB_CTRL, control);
    apb.read(REG_PTAB_QUOTA, quota);
    if (pasid !== 0 || control !== 0 || quota !== 0) begin
      dirty++;
      if (dirty <= 4)
        fail($sformatf("reg_reset_values: %s, table row %0d reads pasid %h control %h quota %h",
                       when, row, pasid, control, quota));
    end
  end
  if (dirty > 4) fail($sformatf("reg_reset_values: %s, %0d table rows not cleared", when, dirty));
  $display("[%0d] reg_reset_values: %s, 256 table rows read, %0d not cleared", cycle, when, dirty);
  apb.write(REG_PTAB_ROW, 0);
endtask

// Check read-only registers and fields, reserved bits, strobes and address decoding
task automatic check_register_fields();
  logic [31:0] previous;
  logic [31:0] data;

  // Refuse writes to read-only registers and keep their values
  foreach (reg_map[i]) begin
    if (reg_map[i].kind != REG_RO) continue;
    apb.read(reg_map[i].addr, previous);
    apb.write(reg_map[i].addr, 32'hFFFF_FFFF, 1);
    apb.write(reg_map[i].addr, 32'h0000_0000, 1);
    apb.read(reg_map[i].addr, data);
    if (data !== previous)
      fail($sformatf("reg_reset_values: write to read-only %s changed it from %h to %h",
                     reg_map[i].name, previous, data));
  end

  // Keep only the specified fields of read-write registers, and clear statistics on any write
  foreach (reg_map[i]) begin
    if (reg_map[i].name == "PR_ALLOC" || reg_map[i].name == "PR_POOL") begin
      check_refusing_register(reg_map[i].addr, reg_map[i].name, reg_map[i].reset,
                              reg_map[i].writable);
    end else if (reg_map[i].kind == REG_RW && reg_map[i].name != "PTAB_CMD") begin
      apb.write(reg_map[i].addr, 32'hFFFF_FFFF);
      apb.expect_read(reg_map[i].addr, reg_map[i].writable);
      apb.write(reg_map[i].addr, 32'h0000_0000);
      apb.expect_read(reg_map[i].addr, 32'h0000_0000);
    end else if (reg_map[i].kind == REG_STAT) begin
      apb.write(reg_map[i].addr, 32'hFFFF_FFFF);
      apb.expect_read(reg_map[i].addr, 32'h0000_0000);
    end else if (reg_map[i].kind == REG_WO) begin
      apb.expect_read(reg_map[i].addr, 32'h0000_0000);
    end
  end

  // Keep the refused flag of PTAB_CMD read-only, with a write that starts no command
  apb.write(REG_PTAB_CMD, 32'h0000_0100);
  apb.expect_read(REG_PTAB_CMD, 32'h0000_0000);

  // Refuse partial strobes
  for (int strobe = 0; strobe < 15; strobe++) begin
    apb.write(REG_SALT_PERIOD, 32'h0000_1234, 1, 4'(strobe));
    apb.write(REG_PTAB_QUOTA, 32'h0000_0155, 1, 4'(strobe));
  end
  apb.expect_read(REG_SALT_PERIOD, 32'h0000_0000);
  apb.expect_read(REG_PTAB_QUOTA, 32'h0000_0000);

  // Ignore address bits 1 and 0
  apb.expect_read(REG_ID | 12'h003, 32'h4C47_5A01);
  apb.expect_read(REG_VERSION | 12'h001, SPEC_VERSION);
  apb.expect_read(REG_CAPS | 12'h002, SPEC_CAPS);
  apb.write(REG_SALT_PERIOD | 12'h002, 32'h0000_0055);
  apb.expect_read(REG_SALT_PERIOD, 32'h0000_0055);
  apb.write(REG_SALT_PERIOD | 12'h001, 32'h0000_0000);

  // Refuse unmapped addresses, which must change no register
  for (int i = 0; i < unmapped_count(); i++) begin
    int reset;
    int writable;
    if (lgz_model_reg(DEC_NUM, UNMAPPED[i], reset, writable) != 0)
      fail($sformatf("reg_reset_values: the model maps %h", UNMAPPED[i]));
    apb.read(UNMAPPED[i], data, 1);
    apb.write(UNMAPPED[i], 32'hFFFF_FFFF, 1);
  end
  $display("[%0d] reg_reset_values: read-only, reserved, strobe and address checks done", cycle);
endtask

// Write values to a register that refuses some of them: a refused write gets PSLVERR and
// changes nothing, a taken one keeps the named fields. The model tells which are refused.
task automatic check_refusing_register(logic [11:0] addr, string name, logic [31:0] reset,
                                       logic [31:0] writable);
  logic [31:0] values[$];
  logic [31:0] current;
  bit refused;
  values = '{32'h0000_0000, 32'hFFFF_FFFF, 32'h0000_0F0F, 32'h0000_0E0E, 32'h0000_0001,
             32'h0000_0101, 32'hFFFF_F0F0, 32'h0000_0E0F, 32'h0000_0F0E, 32'h0000_0700,
             32'h0000_0007, 32'h0000_0606, 32'h0000_0A0A, 32'h0000_0B0B, 32'hABCD_0203,
             32'h0000_0909};
  current = reset;
  foreach (values[i]) begin
    refused = lgz_model_reg_refused(DEC_NUM, addr, values[i]);
    apb.write(addr, values[i], refused);
    if (!refused) current = values[i] & writable;
    apb.expect_read(addr, current);
  end

  // Refuse partial strobes whatever the value
  for (int strobe = 0; strobe < 15; strobe++) apb.write(addr, 32'h0000_0202, 1, 4'(strobe));
  apb.expect_read(addr, current);
  apb.write(addr, reset);
  apb.expect_read(addr, reset);
  $display("[%0d] reg_reset_values: %s refused and took %0d values as the model gives", cycle,
           name, values.size());
endtask

// Reset the block with the reference model and the environment, dropping jobs in flight
task automatic reset_block(bit first);
  @(negedge clk);
  if (first) begin
    reset_all();
  end
  set_reset(0);
  abandon_jobs();
  repeat (8) @(posedge clk);
  @(negedge clk);
  set_reset(1);
  clear_counts();
  repeat (3) @(posedge clk);
endtask

// Check every register after reset, then again after traffic has changed them
task automatic test_reg_reset_values();
  logic [31:0] data;
  logic [1:0] bresp;
  logic buser;
  code_t code;
  int unsigned id;
  int unsigned row;
  int unsigned polls;
  bit refused;
  build_reg_map();

  $display("[%0d] reg_reset_values: power-up reset", cycle);
  reset_block(1);
  check_reset_values("after power-up");
  check_table_cleared("after power-up");
  check_register_fields();
  check_reset_values("after the field checks");

  // Set the registers, queue jobs and fill the error log
  $display("[%0d] reg_reset_values: traffic before the second reset", cycle);
  for (int wq = 0; wq < 8; wq++) setup_wq(wq, wq + 1, 500 + wq, 200000 + wq);
  apb.write(REG_SALT_PERIOD, 32'd5);
  apb.write(REG_ERR_VECTOR, 32'h8000_01F4);
  apb.write(REG_PR_ALLOC, 32'd2);
  apb.write(REG_PR_POOL, 32'h0000_0305);
  apb.write(REG_WQ_CFG + 16 * 6, 32'h0000_0705);
  apb.expect_read(REG_WQ_CFG + 16 * 6, 32'h0000_0705);
  add_pasid(PASID_A, 8'h01, 64);
  row = pasid_set(PASID_A) * 4;
  table_write(pasid_set(PASID_B) * 4 + 2, PASID_B, 1, 1, 1, 8'h02, 8'h81, 17, refused);
  if (refused) fail("reg_reset_values: table row for pasid B refused");
  id = submit(PASID_A, 0, default_code(40), LLR_CODEWORD);
  wait_job(id);
  portal.write_raw(16'h0020, 8'd0, 3'd6, '1, {2'b10, PASID_A[19:0]}, '0, bresp, buser);
  portal.write_raw(16'h0000, 8'd0, 3'd6, '1, {2'b10, PASID_E[19:0]}, '0, bresp, buser);
  apb.write(REG_CMD, 32'h0000_0000);
  polls = 0;
  do begin
    apb.read(REG_CMD_STATUS, data);
    polls++;
  end while (!data[1] && polls < 200);
  code = default_code(6144);
  code.half_iters = 16;
  code.window = 64;
  for (int i = 0; i < 10; i++) void'(submit(PASID_A, 0, code, LLR_CODEWORD));
  polls = 0;
  do begin
    repeat (20) @(posedge clk);
    apb.read(REG_WQ_DEPTH, data);
    polls++;
  end while (data[9:0] == 0 && polls < 200);

  // Make sure the reset has something to clear
  if (data[9:0] == 0) fail("reg_reset_values: no job waits in queue 0 before the reset");
  apb.read(REG_CMD_STATUS, data);
  if (!data[1]) fail("reg_reset_values: CMD_STATUS shows no command done before the reset");
  apb.read(REG_ERRLOG_COUNT, data);
  if (data[4:0] == 0) fail("reg_reset_values: error log empty before the reset");
  apb.read(REG_STAT_ACCEPTED, data);
  if (data == 0) fail("reg_reset_values: no accepted write counted before the reset");
  apb.write(REG_PTAB_ROW, row);
  apb.write(REG_PTAB_CMD, 32'd2);
  apb.read(REG_PTAB_QUOTA, data);
  if (data[25:16] == 0) fail("reg_reset_values: pasid A shows no job outstanding before the reset");
  apb.write(REG_PTAB_ROW, pasid_set(PASID_B) * 4 + 2);
  apb.write(REG_PTAB_CMD, 32'd2);

  $display("[%0d] reg_reset_values: reset with %0d jobs pending", cycle, pending_jobs());
  reset_block(0);
  check_reset_values("after a reset under traffic");
  check_table_cleared("after a reset under traffic");

  // Run a job after configuring the block again
  for (int wq = 0; wq < 8; wq++) setup_wq(wq);
  add_pasid(PASID_A, 8'h01, 64);
  void'(submit(PASID_A, 0, default_code(1056, 11), LLR_CODEWORD));
  wait_all_done();
  check_errlog_pop_to_empty();
  finish_test();
endtask

// Place a job's record so that its first bytes end one page and the rest start the next
task automatic place_record_across(int unsigned id, int unsigned head_bytes);
  longint unsigned base;
  longint unsigned first_pa;
  longint unsigned last_pa;
  int unsigned pasid;
  pasid = jobs[id].pasid;
  rec_owner.delete((jobs[id].rec_pa + 31) >> 6);

  // Map two virtual pages, which the allocator puts on physical pages that are not adjacent
  base = alloc_buffer(pasid, 8192, 0, 1);
  jobs[id].rec_va = base + 4096 - head_bytes;
  for (int i = -64; i < 96; i++) va_write8(pasid, jobs[id].rec_va + longint'(i), 8'h5A);
  void'(va_to_pa(pasid, jobs[id].rec_va, first_pa));
  void'(va_to_pa(pasid, jobs[id].rec_va + 31, last_pa));
  if ((first_pa >> 12) + 1 == last_pa >> 12)
    fail($sformatf("record_page_cross: job %0d record pages %h and %h are adjacent", id,
                   first_pa >> 12, last_pa >> 12));
  jobs[id].rec_pa = first_pa;
  rec_owner[first_pa>>6] = id;
  rec_owner[last_pa>>6] = id;
  rec_parts_left[id] = 2;
  own_pages(id, pasid, jobs[id].rec_va, 32);
  jobs[id].words[14] = jobs[id].rec_va[31:0];
  jobs[id].words[15] = jobs[id].rec_va[63:32];
endtask

// Check where the record's bytes landed and that the bytes around it are untouched
task automatic check_record_across(int unsigned id, int unsigned head_bytes);
  longint unsigned first_pa;
  longint unsigned second_pa;
  int unsigned pasid;
  byte unsigned value;
  pasid = jobs[id].pasid;
  void'(va_to_pa(pasid, jobs[id].rec_va, first_pa));
  void'(va_to_pa(pasid, jobs[id].rec_va + head_bytes, second_pa));
  for (int i = 0; i < 32; i++) begin
    value = i < head_bytes ? phys_read8(first_pa + i) : phys_read8(second_pa + i - head_bytes);
    if (value !== jobs[id].record[i/4][8*(i%4)+:8]) begin
      fail($sformatf("record_page_cross: job %0d record byte %0d at physical %h is %h, expected %h",
                     id, i, i < head_bytes ? first_pa + i : second_pa + i - head_bytes, value,
                     jobs[id].record[i/4][8*(i%4)+:8]));
      break;
    end
  end
  for (int i = -64; i < 96; i++) begin
    if (i >= 0 && i < 32) continue;
    value = va_read8(pasid, jobs[id].rec_va + longint'(i));
    if (value !== 8'h5A) begin
      fail($sformatf("record_page_cross: job %0d byte %0d around its record is %h", id, i, value));
      break;
    end
  end
  if (jobs[id].state == JOB_DONE && jobs[id].record[0][31] !== 1'b1)
    fail($sformatf("record_page_cross: job %0d record has no done bit", id));
endtask

// Write records that cross a 4 KB page onto two physical pages that are not adjacent
task automatic test_record_page_cross();
  int unsigned head_bytes[10] = '{1, 4, 8, 16, 24, 31, 2, 13, 27, 30};
  int unsigned ids[10];
  int unsigned pasid;
  code_t code;
  bring_up();
  add_pasid(PASID_A, 8'h03);
  add_pasid(PASID_B, 8'h03);
  foreach (head_bytes[i]) begin
    pasid = i % 2 ? PASID_B : PASID_A;
    code = default_code(i % 3 == 0 ? 1056 : 40);
    code.irq = i % 4 == 1;
    code.vector = 200 + i;
    code.out_llr = i % 2;

    // Refuse one job in validation, so that a DESC_ERROR record crosses too
    if (i == 5) code.k = 41;
    ids[i] = submit(pasid, i % 2, code, LLR_CODEWORD, 1, i == 3, 0, 0, 0, 0, 0);
    if (i == 5) jobs[ids[i]].expect_status = ST_DESC_ERROR;
    place_record_across(ids[i], head_bytes[i]);
    $display("[%0d] record_page_cross: job %0d of pasid %h, record at %h with %0d bytes in the first page",
             cycle, ids[i], pasid, jobs[ids[i]].rec_va, head_bytes[i]);
    portal.post(ids[i], pasid, i == 3, 1, i % 2, pack_words(jobs[ids[i]].words),
                64 * $urandom_range(63, 0));
  end
  foreach (ids[i]) wait_job(ids[i]);
  foreach (ids[i]) check_record_across(ids[i], head_bytes[i]);
  finish_test();
endtask

// Post four jobs of each PASID back to back, so that the fourth meets a quota of three
task automatic fill_quotas(int unsigned pasids[5], logic [7:0] masks[5]);
  int unsigned ids[5][4];
  int unsigned wq;
  int unsigned issue_percent;
  longint first_record;
  code_t code;
  issue_percent = portal.issue_percent;
  portal.issue_percent = 100;
  $display("[%0d] multi_pasid: four jobs of each pasid back to back, quota 3", cycle);
  foreach (pasids[p]) begin
    wq = 0;
    while (!masks[p][wq]) wq++;
    for (int n = 0; n < 4; n++) begin
      code = default_code(n < 3 ? 1024 : 40);
      code.half_iters = 4;
      ids[p][n] = submit(pasids[p], wq, code, LLR_CODEWORD);
    end
  end
  wait_all_done();
  portal.issue_percent = issue_percent;

  // Require that each fourth write waited for a record of its own PASID and was retried
  foreach (pasids[p]) begin
    first_record = jobs[ids[p][0]].record_cycle;
    for (int n = 1; n < 3; n++)
      if (jobs[ids[p][n]].record_cycle < first_record) first_record = jobs[ids[p][n]].record_cycle;
    if (jobs[ids[p][3]].state == JOB_DONE && jobs[ids[p][3]].accept_cycle < first_record)
      fail($sformatf(
           "multi_pasid: fourth job %0d of pasid %h accepted at %0d, before the first record at %0d",
           ids[p][3], pasids[p], jobs[ids[p][3]].accept_cycle, first_record));
    if (portal.results[ids[p][3]].tries < 2)
      fail($sformatf("multi_pasid: fourth write of pasid %h was never retried", pasids[p]));
    $display("[%0d] multi_pasid: fourth write of pasid %h sent %0d times, accepted at %0d, first record at %0d",
             cycle, pasids[p], portal.results[ids[p][3]].tries, jobs[ids[p][3]].accept_cycle,
             first_record);
  end
endtask

// Plant a record of a job that a reset abandoned, as a block whose reset left the record
// write pending would write it, and require that the scoreboard fails on it both when its
// B response comes and when the record bytes are compared at the end
task automatic test_sb_late_record();
  code_t code;
  int unsigned id;
  int unsigned caught_before;
  int unsigned late_before;
  longint unsigned line;
  bring_up();
  add_pasid(PASID_A, 8'h01);
  code = default_code(6144);
  code.half_iters = 16;
  id = submit(PASID_A, 0, code, LLR_CODEWORD);
  wait_started(id);
  repeat (200) @(posedge clk);
  $display("[%0d] sb_late_record: reset with job %0d in flight", cycle, id);
  @(negedge clk);
  set_reset(0);
  abandon_jobs();
  repeat (8) @(posedge clk);
  @(negedge clk);
  set_reset(1);
  clear_counts();
  repeat (3) @(posedge clk);
  if (jobs[id].state != JOB_LOST) fail($sformatf("sb_late_record: job %0d not abandoned", id));

  // Write an OK record of the abandoned job and hand in its B response
  late_before = late_records;
  caught_before = planted_caught;
  planted_expected = 1;
  for (int i = 0; i < 32; i++) begin
    byte unsigned value;
    value = i < 4 ? 8'(32'h8000_0000 >> (8 * i)) : (i >= 20 && i < 24 ? jobs[id].words[6][8*(i-20)+:8] : 8'h00);
    va_write8(PASID_A, jobs[id].rec_va + i, value);
  end
  line = (jobs[id].rec_pa + 31) >> 6;
  write_events.push_back('{pasid: PASID_A, addr: line << 6, beats: 1, resp: 2'b00,
                         time_done: $time});
  repeat (2) @(posedge clk);
  planted_expected = 0;
  if (planted_caught != caught_before + 1 || late_records != late_before + 1)
    fail("sb_late_record: the scoreboard took the planted record of an abandoned job");
  else $display("[%0d] sb_late_record: the B response of the planted record failed the check", cycle);

  // The record bytes changed after the reset, so the end-of-test comparison fails too
  caught_before = planted_caught;
  planted_expected = 1;
  check_abandoned_records();
  planted_expected = 0;
  if (planted_caught != caught_before + 1)
    fail("sb_late_record: the changed record bytes of an abandoned job passed");
  else $display("[%0d] sb_late_record: the changed record bytes failed the check", cycle);
  for (int i = 0; i < 32; i++) va_write8(PASID_A, jobs[id].rec_va + i, jobs[id].rec_snapshot[i]);
  late_records = late_before;

  // Run a job after the reset to its end
  for (int wq = 0; wq < 8; wq++) setup_wq(wq);
  add_pasid(PASID_A, 8'h01);
  void'(submit(PASID_A, 0, default_code(1056), LLR_CODEWORD));
  finish_test();
endtask
