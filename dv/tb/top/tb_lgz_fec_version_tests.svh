// Identification register tests

// Read one identification register and compare it with the specification
task automatic expect_identity(string when, logic [11:0] addr, output int unsigned waits);
  logic [31:0] data;
  logic [31:0] expected;
  string name;
  expected = addr == REG_VERSION ? SPEC_VERSION : SPEC_ID;
  name = addr == REG_VERSION ? "VERSION" : "ID";
  apb.read(addr, data);
  waits = apb.last_waits;
  $display("[%0d] id_version_reset: %s, %s reads %h after %0d wait states", cycle, when, name,
           data, waits);
  if (data !== expected)
    fail($sformatf(
         "id_version_reset: %s, %s reads %h, the specification gives %h", when, name, data, expected
         ));
endtask

// Reset the block, abandoning the jobs in flight, and read ID and VERSION back to back with the
// first setup phase in the cycle in which reset rises
task automatic reset_and_identify(string when, bit version_first);
  int unsigned first_waits;
  int unsigned second_waits;
  logic [11:0] first_addr;
  logic [11:0] second_addr;
  bit done;
  first_addr = version_first ? REG_VERSION : REG_ID;
  second_addr = version_first ? REG_ID : REG_VERSION;
  done = 0;

  @(negedge clk);
  set_reset(0);
  abandon_jobs();
  repeat (8) @(posedge clk);
  @(negedge clk);

  // Post the first read in the step that raises reset
  fork
    begin
      expect_identity(when, first_addr, first_waits);
      expect_identity(when, second_addr, second_waits);
      done = 1;
    end
  join_none
  set_reset(1);
  clear_counts();
  wait (done);

  // Check the wait states: the first access waits out the synchronizer, the second does not
  if (first_waits == 0)
    fail($sformatf("id_version_reset: %s, first access answered without a wait state", when));
  if (second_waits != 1)
    fail($sformatf("id_version_reset: %s, second access took %0d wait states", when, second_waits));
endtask

// Submit long jobs and wait until one of them moves data without a record
task automatic start_traffic(string when);
  code_t code;
  int unsigned ids[4];
  int unsigned in_flight;
  add_pasid(PASID_A, 8'h03);
  add_pasid(PASID_B, 8'h03);
  foreach (ids[i]) begin
    code = default_code(i % 2 ? 1056 : 6144);
    code.harq_out = 1;
    code.half_iters = 16;
    ids[i] = submit(i % 2 ? PASID_A : PASID_B, i % 2, code, LLR_CODEWORD);
  end
  wait_started(ids[0]);
  repeat ($urandom_range(600, 100)) @(posedge clk);

  // Require a job in flight, past its first read and without a record
  in_flight = 0;
  foreach (ids[i])
    if (jobs[ids[i]].state == JOB_ACCEPTED && jobs[ids[i]].input_reads != 0) in_flight++;
  $display("[%0d] id_version_reset: %s, reset with %0d jobs pending, %0d of them moving data",
           cycle, when, pending_jobs(), in_flight);
  if (in_flight == 0) fail($sformatf("id_version_reset: %s, no job in flight at the reset", when));
endtask

// Read every register of the map while the block is idle
task automatic read_registers(ref logic [31:0] values[$]);
  logic [31:0] data;
  values.delete();
  foreach (reg_map[i]) begin
    apb.read(reg_map[i].addr, data);
    values.push_back(data);
  end
endtask

// Read ID and VERSION as the first accesses after each reset, and refuse writes to VERSION
task automatic test_id_version_reset();
  logic [31:0] previous[$];
  logic [31:0] current[$];
  int unsigned waits;
  build_reg_map();

  $display("[%0d] id_version_reset: power-up reset, ID first", cycle);
  reset_all();
  reset_and_identify("after power-up", 0);
  $display("[%0d] id_version_reset: idle reset, VERSION first", cycle);
  reset_and_identify("after an idle reset", 1);

  // Refuse writes to VERSION and check that no register changed
  $display("[%0d] id_version_reset: writes to VERSION", cycle);
  bring_up(0);
  apb.write(REG_SALT_PERIOD, 32'h0000_0033);
  apb.write(REG_ERR_VECTOR, 32'h8000_0456);
  apb.write(REG_PTAB_ROW, 32'h0000_0021);
  read_registers(previous);
  apb.write(REG_VERSION, 32'hFFFF_FFFF, 1);
  apb.write(REG_VERSION, 32'h0000_0000, 1);
  apb.write(REG_VERSION, 32'h0002_0001, 1, 4'h3);
  apb.write(REG_VERSION | 12'h003, 32'h0001_0001, 1);
  read_registers(current);
  foreach (reg_map[i]) begin
    if (current[i] !== previous[i])
      fail($sformatf(
           "id_version_reset: writes to VERSION changed %s (%h) from %h to %h",
           reg_map[i].name,
           reg_map[i].addr,
           previous[i],
           current[i]
           ));
  end
  apb.expect_read(REG_VERSION | 12'h002, SPEC_VERSION);
  reset_with_apb_write(0, REG_VERSION, 32'h0000_0000, 4'hF, 1, waits);
  expect_identity("after a write in the first cycle", REG_VERSION, waits);

  // Reset twice with jobs in flight
  bring_up(0);
  start_traffic("first reset under traffic");
  reset_and_identify("after a reset under traffic", 1);
  bring_up(0);
  start_traffic("second reset under traffic");
  reset_and_identify("after a second reset under traffic", 0);

  // Run jobs after configuring the block again
  bring_up(0);
  add_pasid(PASID_A, 8'h03);
  void'(submit(PASID_A, 0, default_code(1056, 11), LLR_CODEWORD));
  void'(submit(PASID_A, 1, default_code(40), LLR_CODEWORD));
  finish_test();
endtask
