// Job testbench tests

localparam int ROWS_USED = 4;
int pasid_of_row[ROWS_USED + 1] = '{0, 'h1_2345, 'h0_00A7, 'hF_FF01, 'h4_0000};

// Submit and report refusals
task automatic send(desc_t d, int row, int wq, output int unsigned tag);
  bit accepted;
  submit(d, row, pasid_of_row[row], row & 1, wq, tag, accepted);
  expect_true($sformatf("submission of row %0d wq %0d was not blocked", row, wq), accepted);
endtask

function automatic desc_t small_desc();
  return base_desc(lte_k($urandom_range(0, 40)));
endfunction

// Registers: reset values, access types and refusals
typedef struct {
  logic [11:0] addr;
  logic [31:0] reset;
  logic [31:0] rw_mask;
  bit read_only;
} reg_t;

task automatic test_regs();
  reg_t regs[$];
  logic [31:0] data;
  logic [11:0] unmapped[] = '{
      12'h03C,
      12'h0FC,
      12'h180,
      12'h1FC,
      12'h22C,
      12'h2FC,
      12'h310,
      12'h400,
      12'hFFC
  };

  // List every register
  regs.push_back('{REG_ID, ID_VALUE, 0, 1});
  regs.push_back('{REG_CAPS, 32'h0001_0008 | (DEC_NUM << 8) | ((4 * DEC_NUM + 2) << 20), 0, 1});
  regs.push_back('{REG_STATUS, 32'h0, 0, 1});
  regs.push_back('{SPEC_VERSION_OFFSET, SPEC_VERSION, 0, 1});
  regs.push_back('{REG_CMD_STATUS, 32'h0, 0, 1});
  regs.push_back('{REG_SALT_PERIOD, 32'h0, 32'h0000_FFFF, 0});
  regs.push_back('{REG_ERR_VECTOR, 32'h0, 32'h8000_07FF, 0});
  regs.push_back('{REG_PTAB_ROW, 32'h0, 32'h0000_00FF, 0});
  regs.push_back('{REG_PTAB_PASID, 32'h0, 32'h800F_FFFF, 0});
  regs.push_back('{REG_PTAB_CTRL, 32'h0, 32'h00FF_FF03, 0});
  regs.push_back('{REG_PTAB_QUOTA, 32'h0, 32'h0000_03FF, 0});
  for (int q = 0; q < WQ_NUM; q++) begin
    regs.push_back('{REG_WQ_BASE + 16 * q + REG_WQ_CFG, 32'h0, 32'h0000_FF07, 0});
    regs.push_back('{REG_WQ_BASE + 16 * q + REG_WQ_LIMIT, 32'h0, 32'h0000_03FF, 0});
    regs.push_back('{REG_WQ_BASE + 16 * q + REG_WQ_QUANTUM, 32'h0, 32'h00FF_FFFF, 0});
    regs.push_back('{REG_WQ_BASE + 16 * q + REG_WQ_DEPTH, 32'h0, 0, 1});
  end
  regs.push_back('{REG_ERRLOG_COUNT, 32'h0, 0, 1});
  regs.push_back('{REG_ERRLOG_HEAD, 32'h0, 0, 1});
  regs.push_back('{REG_ERRLOG_PASID, 32'h0, 0, 1});

  // Check reset values
  $display("[%0d] regs: reset values of %0d registers", cycle, regs.size());
  foreach (regs[i]) apb_expect(regs[i].addr, regs[i].reset);
  for (int a = REG_STAT_ACCEPTED; a <= REG_STAT_PR_FAILED; a += 4) apb_expect(a[11:0], 0);
  apb_expect(REG_PR_ALLOC, 32'h1);
  apb_expect(REG_PR_POOL, 32'h0000_0707);
  for (int p = 0; p < 2; p++) begin
    logic [11:0] jobs_addr = REG_STAT_DEC_JOBS + p * REG_STAT_DEC_STRIDE;
    logic [11:0] busy_addr = REG_STAT_DEC_BUSY + p * REG_STAT_DEC_STRIDE;
    if (p < DEC_NUM) begin
      apb_expect(jobs_addr, 0);
      apb_expect(busy_addr, 0);
    end else begin
      apb_read(jobs_addr, data, 1);
      apb_read(busy_addr, data, 1);
      apb_write(jobs_addr, 32'h1, 4'hF, 1);
    end
  end
  apb_expect(REG_CMD, 0);
  apb_expect(REG_ERRLOG_POP, 0);
  apb_expect(REG_PTAB_CMD, 0);

  // Follow init_done
  init_done = 1'b1;
  apb_expect(REG_STATUS, 32'h1);

  // Write patterns to read-write registers
  $display("[%0d] regs: read-write patterns", cycle);
  foreach (regs[i]) begin
    if (regs[i].read_only) continue;
    apb_write(regs[i].addr, 32'hFFFF_FFFF);
    apb_expect(regs[i].addr, regs[i].rw_mask);
    apb_write(regs[i].addr, 32'hA5A5_5A5A);
    apb_expect(regs[i].addr, 32'hA5A5_5A5A & regs[i].rw_mask);
  end

  // Keep the page request limits within their ranges and ignore unnamed bits
  $display("[%0d] regs: page request limits", cycle);
  for (int v = 0; v < 16; v++) begin
    bit alloc_bad = (v == 0) || (v > 4 * DEC_NUM + 2);
    logic [31:0] previous;
    apb_read(REG_PR_ALLOC, previous);
    apb_write(REG_PR_ALLOC, 32'hFFFF_FFF0 | v, 4'hF, alloc_bad);
    apb_expect(REG_PR_ALLOC, alloc_bad ? previous : v);
    if (!alloc_bad) expect_eq("cfg_pr_alloc", v, u_csr.cfg_pr_alloc);
  end
  for (int v = 0; v < 16; v++) begin
    int dec_field = v;
    int enc_field = 15 - v;
    bit pool_bad = (dec_field == 0) || (dec_field > 14) || (enc_field == 0) || (enc_field > 14);
    logic [31:0] previous;
    apb_read(REG_PR_POOL, previous);
    apb_write(REG_PR_POOL, 32'hFFFF_F0F0 | (enc_field << 8) | dec_field, 4'hF, pool_bad);
    apb_expect(REG_PR_POOL, pool_bad ? previous : ((enc_field << 8) | dec_field));
    if (!pool_bad) begin
      expect_eq("cfg_pr_pool_dec", dec_field, u_csr.cfg_pr_pool_dec);
      expect_eq("cfg_pr_pool_enc", enc_field, u_csr.cfg_pr_pool_enc);
    end
  end
  apb_write(REG_PR_POOL, 32'h0000_0E01);
  apb_write(REG_PR_POOL, 32'h0000_0F01, 4'hF, 1);
  apb_write(REG_PR_POOL, 32'h0000_0E00, 4'hF, 1);
  apb_write(REG_PR_ALLOC, 32'h0000_0003, 4'h7, 1);
  apb_expect(REG_PR_POOL, 32'h0000_0E01);

  // Check the configuration outputs
  for (int q = 0; q < WQ_NUM; q++) begin
    apb_write(REG_WQ_BASE + 16 * q + REG_WQ_CFG,
              32'h0000_0001 | ((q & 1) << 1) | (((q >> 1) & 1) << 2) | (q << 8));
    apb_write(REG_WQ_BASE + 16 * q + REG_WQ_LIMIT, 100 + q);
    apb_write(REG_WQ_BASE + 16 * q + REG_WQ_QUANTUM, 32'h12_3400 + q);
  end
  apb_write(REG_SALT_PERIOD, 64);
  apb_write(REG_ERR_VECTOR, 32'h8000_0123);
  repeat (2) @(posedge clk);
  for (int q = 0; q < WQ_NUM; q++) begin
    expect_eq($sformatf("cfg_wq_enable[%0d]", q), 1, cfg_wq_enable[q]);
    expect_eq($sformatf("cfg_wq_engine[%0d]", q), q & 1, cfg_wq_engine[q]);
    expect_eq($sformatf("cfg_wq_pr_enable[%0d]", q), (q >> 1) & 1, u_csr.cfg_wq_pr_enable[q]);
    expect_eq($sformatf("cfg_wq_weight[%0d]", q), q, cfg_wq_weight[q*8+:8]);
    expect_eq($sformatf("cfg_wq_limit[%0d]", q), 100 + q, cfg_wq_limit[q*10+:10]);
    expect_eq($sformatf("cfg_wq_quantum[%0d]", q), 32'h12_3400 + q, cfg_wq_quantum[q*24+:24]);
  end
  expect_eq("cfg_salt_period", 64, cfg_salt_period);
  expect_eq("cfg_err_vector", 'h123, cfg_err_vector);
  expect_eq("cfg_err_enable", 1, cfg_err_enable);

  // Refuse writes to read-only registers
  $display("[%0d] regs: read-only and unmapped refusals", cycle);
  foreach (regs[i]) begin
    if (!regs[i].read_only) continue;
    apb_read(regs[i].addr, data);
    apb_write(regs[i].addr, ~data, 4'hF, 1);
    apb_expect(regs[i].addr, data);
  end
  foreach (unmapped[i]) begin
    apb_read(unmapped[i], data, 1);
    apb_write(unmapped[i], 32'h1, 4'hF, 1);
  end

  // Refuse partial strobes
  apb_write(REG_SALT_PERIOD, 32'h0000_1111);
  for (int strb = 0; strb < 15; strb++) apb_write(REG_SALT_PERIOD, 32'h0000_2222, strb[3:0], 1);
  apb_expect(REG_SALT_PERIOD, 32'h0000_1111);
  apb_write(REG_CMD, 32'h0000_0102, 4'h7, 1);
  expect_eq("blk_valid after a refused command", 0, blk_valid);

  // Show the queue depths
  for (int q = 0; q < WQ_NUM; q++) tb_wq_queued[q] = 3 * q + 1;
  @(posedge clk);
  for (int q = 0; q < WQ_NUM; q++) apb_expect(REG_WQ_BASE + 16 * q + REG_WQ_DEPTH, 3 * q + 1);
  for (int q = 0; q < WQ_NUM; q++) tb_wq_queued[q] = 0;

  // Write, refuse and read a table row
  $display("[%0d] regs: permission table access", cycle);
  apb_write(REG_PTAB_ROW, 8'h25);
  apb_write(REG_PTAB_PASID, 32'h8001_2345);
  apb_write(REG_PTAB_CTRL, 32'h00A5_0303);
  apb_write(REG_PTAB_QUOTA, 32'h0155);
  apb_write(REG_PTAB_CMD, 1);
  repeat (2) @(posedge clk);
  expect_eq("table write request", 1, last_ptab_write);
  expect_eq("table write row", 8'h25, last_ptab_row);
  expect_eq("row valid", 1, row_valid[8'h25]);
  expect_eq("row pasid", 'h12345, row_pasid[8'h25]);
  expect_eq("row enable", 1, row_enable[8'h25]);
  expect_eq("row priv", 1, row_priv[8'h25]);
  expect_eq("row opcode mask", 8'h03, row_opc[8'h25]);
  expect_eq("row wq mask", 8'hA5, row_wqmask[8'h25]);
  expect_eq("row quota", 'h155, row_quota[8'h25]);
  apb_expect(REG_PTAB_CMD, 32'h0);
  ptab_refuse = 1;
  apb_write(REG_PTAB_PASID, 32'h8005_4321);
  apb_write(REG_PTAB_CMD, 1);
  apb_expect(REG_PTAB_CMD, 32'h100);
  repeat (2) @(posedge clk);
  expect_eq("row pasid after a refused write", 'h12345, row_pasid[8'h25]);
  ptab_refuse = 0;
  row_count[8'h25] = 7;
  apb_write(REG_PTAB_PASID, 32'h0);
  apb_write(REG_PTAB_CTRL, 32'h0);
  apb_write(REG_PTAB_QUOTA, 32'h0);
  apb_write(REG_PTAB_CMD, 2);
  repeat (2) @(posedge clk);
  expect_eq("table read request", 0, last_ptab_write);
  apb_expect(REG_PTAB_PASID, 32'h8001_2345);
  apb_expect(REG_PTAB_CTRL, 32'h00A5_0303);
  apb_expect(REG_PTAB_QUOTA, 32'h0007_0155);
  apb_expect(REG_PTAB_CMD, 32'h100);
  apb_expect(REG_PTAB_ROW, 32'h25);
  row_count[8'h25] = 0;
  apb_write(REG_PTAB_QUOTA, 32'h03FF_0000);
  apb_expect(REG_PTAB_QUOTA, 32'h0007_0000);

  // Pop an empty log
  apb_write(REG_ERRLOG_POP, 0);
  apb_expect(REG_ERRLOG_COUNT, 0);

  // Run a command with operation 0
  run_command(CMD_OP_NONE, 0, 5);
  expect_eq("blk_valid after operation 0", 0, blk_valid);
endtask

// Statistics from portal events and records
task automatic test_stats();
  int unsigned tag;
  int accepted = 0;
  int retried = 0;
  int malformed = 0;
  int dropped = 0;
  rdm_ready_pct = 70;
  dec_ready_pct = 70;
  fork
    begin
      for (int n = 0; n < 120; n++) begin
        desc_t d = small_desc();
        if ($urandom_range(0, 3) == 0) d.w = 17;
        d.tag = next_tag++;
        program_job(d.tag, 15);
        send(d, $urandom_range(1, ROWS_USED), $urandom_range(0, 7), tag);
        repeat ($urandom_range(0, 10)) @(posedge clk);
      end
    end
    begin
      for (int c = 0; c < 1500; c++) begin
        @(posedge clk);
        ev_accept <= $urandom_range(0, 1);
        ev_retry <= $urandom_range(0, 2) == 0;
        ev_malformed <= $urandom_range(0, 4) == 0;
        ev_drop <= $urandom_range(0, 6) == 0;
        @(negedge clk);
        accepted += ev_accept;
        retried += ev_retry;
        malformed += ev_malformed;
        dropped += ev_drop;
      end
      @(posedge clk);
      ev_accept <= 0;
      ev_retry <= 0;
      ev_malformed <= 0;
      ev_drop <= 0;
    end
  join
  wait_quiet();
  $display("[%0d] stats: %0d accepted, %0d retried, %0d malformed, %0d dropped events; %0d records",
           cycle, accepted, retried, malformed, dropped, tally_completed);
  apb_expect(REG_STAT_ACCEPTED, accepted);
  apb_expect(REG_STAT_RETRIED, retried);
  apb_expect(REG_STAT_MALFORMED, malformed);
  apb_expect(REG_STAT_DROPPED, dropped);
  apb_expect(REG_STAT_COMPLETED, tally_completed);
  apb_expect(REG_STAT_DESC_ERROR, tally_desc_error);
  apb_expect(REG_STAT_FAULT, tally_fault);
  apb_expect(REG_STAT_ABORTED, tally_aborted);
  apb_expect(REG_STAT_HALF_ITERS, tally_half_iters);
  expect_true("stats traffic had descriptor errors and faults",
              tally_desc_error > 0 && tally_fault > 0);
  for (int p = 0; p < DEC_NUM; p++) begin
    $display("[%0d] stats: pipeline %0d took %0d decode starts and held jobs for %0d cycles",
             cycle, p, dec_takes[p], ref_busy_cycles[p]);
    apb_expect(REG_STAT_DEC_JOBS + p * REG_STAT_DEC_STRIDE, dec_takes[p]);
    apb_expect(REG_STAT_DEC_BUSY + p * REG_STAT_DEC_STRIDE, ref_busy_cycles[p]);
    expect_true($sformatf("pipeline %0d decoded jobs", p), dec_takes[p] > 10);
  end

  // Clear by writing any value
  for (int a = REG_STAT_ACCEPTED; a <= REG_STAT_HALF_ITERS; a += 4) begin
    apb_write(a[11:0], $urandom());
    apb_expect(a[11:0], 0);
  end
  for (int p = 0; p < DEC_NUM; p++) begin
    apb_write(REG_STAT_DEC_JOBS + p * REG_STAT_DEC_STRIDE, $urandom());
    apb_expect(REG_STAT_DEC_JOBS + p * REG_STAT_DEC_STRIDE, 0);
    apb_write(REG_STAT_DEC_BUSY + p * REG_STAT_DEC_STRIDE, $urandom());
    apb_expect(REG_STAT_DEC_BUSY + p * REG_STAT_DEC_STRIDE, 0);
  end
endtask

// Descriptor validation against the model
task automatic test_validate();
  int unsigned tag;
  desc_t d;
  int row;

  $display("[%0d] validate: one descriptor per check", cycle);
  for (int code = 1; code <= 13; code++) begin
    for (int variant = 0; variant < 4; variant++) begin
      d = small_desc();
      case (code)
        1:  d.opcode = (variant == 0) ? 0 : $urandom_range(3, 255);
        2:  d.k = (variant == 0) ? 41 : (variant == 1) ? 6208 : (variant == 2) ? 32 : 520;
        3: begin
          d.k   = 40;
          d.ncb = 3 * k_pi(40);
          d.f   = 40 + variant;
        end
        4:  d.e = 0;
        5:  d.ncb = (variant < 2) ? 0 : 3 * k_pi(d.k) + variant - 1;
        6: begin
          d.k   = 40;
          d.f   = 30 + variant;
          d.ncb = 1 + variant;
          d.k0  = 0;
        end
        7:  d.k0 = d.ncb + variant;
        8:  d.hi = (variant == 0) ? 0 : (variant == 1) ? 1 : (variant == 2) ? 17 : 31;
        9:  d.w = (variant == 0) ? 15 : (variant == 1) ? 14 : (variant == 2) ? 66 : 33;
        10: d.rsvd[32*$urandom_range(0, 7)+:32] = $urandom() | 32'h8000_0000;
        11: begin
          d.stop = (variant < 2) ? 3 : 2;
          d.tb = variant & 1;
          d.tb_first = d.tb;
          d.tb_last = (variant < 2) && d.tb;
        end
        12: begin
          d.tb = (variant < 2);
          d.tb_first = !d.tb && (variant == 2);
          d.tb_last = (variant != 2);
        end
        default: begin
          d.f1 = (variant & 1) ? d.k : 3;
          d.f2 = (variant & 1) ? 10 : d.k + variant;
        end
      endcase
      d.tag = next_tag++;
      program_job(d.tag, 0);
      send(d, 1 + variant, variant, tag);
    end
  end
  wait_quiet();

  $display("[%0d] validate: empty circular buffers", cycle);
  for (int n = 0; n < 300; n++) begin
    d = base_desc(lte_k($urandom_range(0, 12)));
    d.f = $urandom_range(0, (d.k - 1 > 63) ? 63 : d.k - 1);
    d.ncb = $urandom_range(1, 130);
    d.k0 = $urandom_range(0, d.ncb - 1);
    d.tag = next_tag++;
    program_job(d.tag, 0);
    send(d, 1 + n % ROWS_USED, n % 8, tag);
  end
  wait_quiet();

  $display("[%0d] validate: random field mutations", cycle);
  for (int n = 0; n < 400; n++) begin
    d = small_desc();
    repeat ($urandom_range(
        1, 3
    )) begin
      case ($urandom_range(
          0, 12
      ))
        0: d.opcode = $urandom_range(0, 3);
        1: d.k = $urandom_range(0, 8191);
        2: d.f = $urandom_range(0, 63);
        3: d.e = $urandom_range(0, 2);
        4: d.ncb = $urandom_range(0, 32767);
        5: d.k0 = $urandom_range(0, 32767);
        6: d.hi = $urandom_range(0, 31);
        7: d.w = $urandom_range(0, 127);
        8: d.rsvd[$urandom_range(0, 255)] = 1'b1;
        9: d.stop = $urandom_range(0, 3);
        10: {d.tb, d.tb_first, d.tb_last} = 3'($urandom_range(0, 7));
        11: d.f1 = $urandom_range(0, 8191);
        default: d.f2 = $urandom_range(0, 8191);
      endcase
    end
    d.tag = next_tag++;
    program_job(d.tag, 0);
    row = 1 + $urandom_range(0, ROWS_USED - 1);
    send(d, row, $urandom_range(0, 7), tag);
  end
endtask

// Every block size from 0 to past the largest
task automatic test_kscan();
  int unsigned tag;
  desc_t d;
  int sizes[$];
  for (int k = 0; k <= 6300; k += 4) sizes.push_back(k);
  sizes.push_back(8191);
  sizes.push_back(6145);
  sizes.push_back(6143);
  $display("[%0d] kscan: %0d block sizes", cycle, sizes.size());
  foreach (sizes[i]) begin
    d = base_desc(40);
    d.k = sizes[i];
    d.ncb = (d.k >= 40) ? 3 * k_pi(d.k) : 100;
    d.e = 64;
    d.f1 = 1;
    d.f2 = 2;
    d.tag = next_tag++;
    program_job(d.tag, 0);
    prog_rdm_delay[d.tag] = 0;
    prog_dec_delay[d.tag] = 0;
    prog_out_delay[d.tag] = 0;
    send(d, 1 + i % ROWS_USED, i % 8, tag);
    if (sub_q.size() > 16) wait (sub_q.size() < 8);
  end
endtask

// Mixed traffic with random delays, faults and interrupts
task automatic test_order();
  int unsigned tag;
  desc_t d;
  rdm_ready_pct = 60;
  dec_ready_pct = 50;
  rec_ready_pct = 60;
  irq_ready_pct = 40;
  disp_gap_max  = 6;
  apb_write(REG_ERR_VECTOR, 32'h8000_0042);
  for (int n = 0; n < 300; n++) begin
    d = small_desc();
    d.irq = ($urandom_range(0, 2) == 0);
    if ($urandom_range(0, 4) == 0) d.hi = 0;
    d.tag = next_tag++;
    program_job(d.tag, 12);
    prog_rdm_delay[d.tag] = $urandom_range(0, 80);
    prog_dec_delay[d.tag] = $urandom_range(0, 120);
    prog_out_delay[d.tag] = $urandom_range(0, 60);
    send(d, 1 + $urandom_range(0, ROWS_USED - 1), $urandom_range(0, 7), tag);
    if ($urandom_range(0, 9) == 0) repeat ($urandom_range(1, 300)) @(posedge clk);
  end
endtask

// TB context rules in dispatch order
int unsigned last_ctx_tag;

task automatic ctx_job(int row, int ctx, bit first, bit last, int stop = 0, bit bad_qpp = 0,
                       bit no_tb = 0);
  int unsigned tag;
  desc_t d = base_desc(lte_k($urandom_range(0, 10)));
  d.tb_ctx = ctx;
  d.tb = !no_tb;
  d.tb_first = first;
  d.tb_last = last;
  d.stop = stop;
  if (bad_qpp) d.f1 = d.k;
  d.tag = next_tag++;
  program_job(d.tag, 0);
  prog_rdm_delay[d.tag] = $urandom_range(0, 200);
  send(d, row, row, tag);
  last_ctx_tag = tag;
endtask

task automatic test_ctx();
  int unsigned single_first;
  int unsigned single_second;
  $display("[%0d] ctx: directed sequence", cycle);
  ctx_job(1, 3, 1, 0);
  ctx_job(2, 3, 0, 0);
  ctx_job(1, 3, 0, 0);
  ctx_job(1, 3, 1, 0);
  ctx_job(1, 3, 0, 1, 2);
  ctx_job(1, 3, 0, 0);
  ctx_job(2, 3, 1, 0, 2);
  ctx_job(2, 3, 1, 1, 2, 1);
  ctx_job(3, 3, 1, 0);
  ctx_job(3, 3, 0, 1);

  // Back-to-back single-CB blocks on one context, both valid
  ctx_job(4, 5, 1, 1, 2);
  single_first = last_ctx_tag;
  ctx_job(4, 5, 1, 1, 2);
  single_second = last_ctx_tag;
  ctx_job(2, 5, 1, 1);
  ctx_job(1, 5, 0, 1);

  // Code blocks outside any transport block
  ctx_job(1, 5, 0, 0, 0, 0, 1);
  ctx_job(1, 5, 1, 0, 0, 0, 1);
  ctx_job(1, 5, 0, 1, 2, 0, 1);
  ctx_job(2, 5, 1, 0);
  ctx_job(1, 5, 0, 0, 1, 0, 1);
  ctx_job(2, 5, 0, 1, 2);
  wait_quiet();

  expect_true("first single-CB block valid", job_valid[single_first]);
  expect_true("second single-CB block valid", job_valid[single_second]);

  // Close the owner's contexts on a row abort
  $display("[%0d] ctx: row abort closes its contexts", cycle);
  ctx_job(1, 7, 1, 0);
  ctx_job(2, 8, 1, 0);
  wait_quiet();
  run_command(CMD_OP_ABORT, 0, 1);
  run_command(CMD_OP_RELEASE, 0, 0);
  begin
    desc_t d = base_desc(40);
    d.tb_ctx = 7;
    d.tb = 1;
    d.tb_first = 0;
    d.tb_last = 1;
    for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, pack_desc(d) >> (32 * i));
    void'(lgz_model_run(pasid_of_row[1], 0));
  end
  ctx_job(3, 7, 1, 1);
  ctx_job(3, 8, 1, 1);
  ctx_job(2, 8, 0, 1);
  wait_quiet();

  $display("[%0d] ctx: random sequence", cycle);
  for (int n = 0; n < 250; n++) begin
    ctx_job(1 + $urandom_range(0, 2), $urandom_range(0, 3), $urandom_range(0, 1), $urandom_range(
            0, 1), $urandom_range(0, 2), $urandom_range(0, 9) == 0, $urandom_range(0, 7) == 0);
  end
endtask

// Run a command and wait for it to finish
task automatic run_command_start(int op, bit is_wq, int index);
  tb_abort_cmd = (op == CMD_OP_ABORT);
  apb_write(REG_CMD, op | (is_wq << 2) | (index << 8));
endtask

task automatic run_command(int op, bit is_wq, int index);
  run_command_start(op, is_wq, index);
  run_command_wait(op, is_wq, index);
endtask

task automatic run_command_wait(int op, bit is_wq, int index, int limit = 100000);
  logic [31:0] data;
  int waited = 0;
  do begin
    apb_read(REG_CMD_STATUS, data);
    waited++;
  end while (data[0] && waited < limit);
  expect_eq($sformatf("command %0d on %s %0d done", op, is_wq ? "wq" : "row", index), 2'b10,
            data[1:0]);
  if (op == CMD_OP_RELEASE) tb_abort_cmd = 0;
endtask

// Outstanding jobs of a target, in the queue or not yet retired
function automatic int outstanding(bit is_wq, int index);
  int count = 0;
  foreach (job_desc[tag]) begin
    if (target_hit(job_handle[tag], job_wq[tag], is_wq, index) && !job_retired[tag]) count++;
  end
  return count;
endfunction

// A job of the target on a rate dematcher or a core
function automatic bit target_on_rdm(bit is_wq, int index);
  for (int p = 0; p < DEC_NUM; p++) begin
    if (rdm_cur_tag[p] != 0 && target_hit(
            job_handle[rdm_cur_tag[p]], job_wq[rdm_cur_tag[p]], is_wq, index
        ))
      return 1;
  end
  return 0;
endfunction

function automatic bit target_on_dec(bit is_wq, int index);
  for (int p = 0; p < DEC_NUM; p++) begin
    if (dec_cur_tag[p] != 0 && target_hit(
            job_handle[dec_cur_tag[p]], job_wq[dec_cur_tag[p]], is_wq, index
        ))
      return 1;
  end
  return 0;
endfunction

// Abort or drain in the middle of traffic
task automatic test_block(int op, bit is_wq);
  int unsigned tag;
  int index = is_wq ? 1 : 2;
  int refused = 0;
  int after_done;
  bit accepted;
  logic [31:0] data;
  desc_t d;
  rdm_ready_pct = 70;
  dec_ready_pct = 60;
  rec_ready_pct = 70;

  // Start traffic, catch target jobs on the engines, then let a queue build
  $display("[%0d] %s: traffic before the command", cycle, test_name);
  for (int n = 0; n < 40; n++) begin
    d = small_desc();
    if ($urandom_range(0, 5) == 0) d.w = 3;
    d.tag = next_tag++;
    program_job(d.tag, 5);
    prog_rdm_delay[d.tag] = $urandom_range(10, 120);
    prog_dec_delay[d.tag] = $urandom_range(10, 160);
    prog_out_delay[d.tag] = $urandom_range(0, 60);
    if (n >= 12 && n < 20) begin
      prog_rdm_delay[d.tag] = $urandom_range(150, 300);
      prog_dec_delay[d.tag] = $urandom_range(200, 400);
      send(d, is_wq ? 1 + n % ROWS_USED : index, is_wq ? index : n % 4, tag);
    end else begin
      send(d, 1 + n % ROWS_USED, n % 4, tag);
    end
    if (n == 19) begin
      for (int c = 0; c < 6000; c++) begin
        @(posedge clk);
        if (op != CMD_OP_ABORT && c == 300) break;
        if (target_on_rdm(is_wq, index) && target_on_dec(is_wq, index)) break;
      end
      dispatch_hold = 1;
    end
  end

  // Start the command while jobs are queued and in flight
  $display("[%0d] %s: command with %0d target jobs outstanding", cycle, test_name, outstanding(
           is_wq, index));
  expect_true("target has queued jobs at the command", outstanding(is_wq, index) > 2);
  if (op == CMD_OP_ABORT) begin
    foreach (job_desc[t]) begin
      if (target_hit(job_handle[t], job_wq[t], is_wq, index) && !job_retired[t])
        job_may_abort[t] = 1;
    end
  end
  tb_abort_cmd = (op == CMD_OP_ABORT);
  apb_write(REG_CMD, op | (is_wq << 2) | (index << 8));
  repeat (3) @(posedge clk);
  expect_eq("blk_valid after the command", 1, blk_valid);
  expect_eq("blk_is_wq after the command", is_wq, blk_is_wq);
  expect_eq("blk_index after the command", index, blk_index);
  apb_expect(REG_CMD_STATUS, 32'h1);
  apb_expect(REG_STATUS, 32'h2, 32'h2);
  apb_write(REG_CMD, CMD_OP_RELEASE, 4'hF, 1);

  // Keep submitting, the target's writes are refused
  for (int n = 0; n < 16; n++) begin
    d = small_desc();
    d.tag = next_tag++;
    program_job(d.tag, 0);
    submit(d, 1 + n % ROWS_USED, pasid_of_row[1+n%ROWS_USED], 0, n % 4, tag, accepted);
    if (!accepted) refused++;
  end
  expect_true("the blocked target refused submissions", refused > 0);

  // Hold the queue, the command stays busy while target jobs are queued
  repeat (600) @(posedge clk);
  apb_read(REG_CMD_STATUS, data);
  $display("[%0d] %s: queue held with %0d target jobs outstanding", cycle, test_name, outstanding(
           is_wq, index));
  if (outstanding(is_wq, index) > 0)
    expect_eq("CMD_STATUS while target jobs are queued", 2'b01, data[1:0]);

  // Use the table port while the command polls it
  row_valid[8'h31] = 1;
  row_pasid[8'h31] = 20'h5A5A5;
  row_quota[8'h31] = 10'h123;
  row_count[8'h31] = 9;
  apb_write(REG_PTAB_ROW, 8'h31);
  apb_write(REG_PTAB_CMD, 2);
  apb_expect(REG_PTAB_PASID, 32'h8005_A5A5);
  apb_expect(REG_PTAB_QUOTA, 32'h0009_0123);
  row_count[8'h31] = 0;
  dispatch_hold = 0;

  // Wait for done
  for (int polls = 0; polls < 20000; polls++) begin
    apb_read(REG_CMD_STATUS, data);
    if (data[1]) break;
  end
  after_done = outstanding(is_wq, index);
  $display("[%0d] %s: done with %0d target jobs outstanding", cycle, test_name, after_done);
  expect_eq("target jobs outstanding at done", 0, after_done);
  expect_eq("CMD_STATUS at done", 2'b10, data[1:0]);
  expect_eq("blk_valid stays until the next command", 1, blk_valid);

  // Release and run the target again
  run_command(CMD_OP_RELEASE, 0, 0);
  expect_eq("blk_valid after release", 0, blk_valid);
  for (int n = 0; n < 8; n++) begin
    d = small_desc();
    d.tag = next_tag++;
    program_job(d.tag, 0);
    send(d, is_wq ? 1 + n % ROWS_USED : index, is_wq ? index : n % 4, tag);
  end
  wait_quiet();

  // Command again while filled buffers wait for a stalled core
  $display("[%0d] %s: command while jobs wait for the core", cycle, test_name);
  dec_ready_pct = 0;
  for (int n = 0; n < 6; n++) begin
    d = small_desc();
    d.tag = next_tag++;
    program_job(d.tag, 0);
    prog_rdm_delay[d.tag] = $urandom_range(0, 10);
    send(d, is_wq ? 1 + n % ROWS_USED : index, is_wq ? index : n % 4, tag);
    if (op == CMD_OP_ABORT) job_may_abort[tag] = 1;
  end
  repeat (200) @(posedge clk);
  expect_eq("input buffers filled while the cores stall", 2 * DEC_NUM, buffers_busy());
  run_command_start(op, is_wq, index);
  repeat (50) @(posedge clk);
  dec_ready_pct = 60;
  run_command_wait(op, is_wq, index);
  run_command(CMD_OP_RELEASE, 0, 0);
  foreach (buf_used[p, b]) buf_used[p][b] = 0;
  dec_ready_pct = 20;
  for (int n = 0; n < 8; n++) begin
    d = small_desc();
    d.tag = next_tag++;
    program_job(d.tag, 0);
    prog_dec_delay[d.tag] = $urandom_range(40, 80);
    send(d, is_wq ? 1 + n % ROWS_USED : index, is_wq ? index : n % 4, tag);
  end
  wait_quiet();
  expect_true("both input buffers of pipeline 0 in use after the command",
              buf_used[0][0] && buf_used[0][1]);
  apb_expect(REG_STAT_ABORTED, tally_aborted);
  $display("[%0d] %s: %0d rate dematcher and %0d core cancels", cycle, test_name, rdm_cancels,
           dec_cancels);
  if (op == CMD_OP_ABORT) begin
    expect_true("the abort produced ABORTED records", tally_aborted > 0);
    expect_true("the abort cancelled jobs on both engines", rdm_cancels > 0 && dec_cancels > 0);
  end else expect_eq("ABORTED records after a drain", 0, tally_aborted);
endtask

// Record writes that fail
task automatic pop_log_and_check();
  logic [31:0] count;
  logic [31:0] head;
  logic [31:0] pasid;
  apb_read(REG_ERRLOG_COUNT, count);
  expect_eq("ERRLOG_COUNT entries", log_model_q.size(), count[4:0]);
  expect_eq("ERRLOG_COUNT overflow", log_model_overflow, count[31]);
  while (log_model_q.size() > 0) begin
    logic [LOG_CODE_W+LOG_REASON_W+WQ_W+PASID_W-1:0] entry = log_model_q.pop_front();
    apb_read(REG_ERRLOG_HEAD, head);
    apb_read(REG_ERRLOG_PASID, pasid);
    expect_eq("ERRLOG_HEAD", {
              17'd0,
              entry[PASID_W+:WQ_W],
              entry[PASID_W+WQ_W+:LOG_REASON_W],
              entry[PASID_W+WQ_W+LOG_REASON_W+:LOG_CODE_W]
              }, head);
    expect_eq("ERRLOG_PASID", entry[PASID_W-1:0], pasid);
    apb_write(REG_ERRLOG_POP, 0);
    if (log_model_q.size() == 0) log_model_overflow = 0;
    apb_expect(REG_ERRLOG_COUNT, {log_model_overflow, 26'd0, 5'(log_model_q.size())});
  end
endtask

task automatic test_recfault();
  int unsigned tag;
  desc_t d;
  for (int phase = 0; phase < 2; phase++) begin
    $display("[%0d] recfault: error interrupt %s", cycle, phase ? "enabled" : "disabled");
    apb_write(REG_ERR_VECTOR, phase ? 32'h8000_0555 : 32'h0000_0555);
    for (int n = 0; n < 24; n++) begin
      d = small_desc();
      d.irq = $urandom_range(0, 1);
      d.tag = next_tag++;
      program_job(d.tag, 10);
      if (n % 3 == 0) prog_rec_status[d.tag] = (n % 2) ? DMA_BUS_ERROR : DMA_FAULT;
      send(d, 1 + n % ROWS_USED, n % 8, tag);
    end
    wait_quiet();
    pop_log_and_check();
  end
endtask

// Error log overflow with two pushes in one cycle
task automatic portal_log(int n);
  for (int i = 0; i < n; i++) begin
    logic [LOG_CODE_W+LOG_REASON_W+WQ_W+PASID_W-1:0] entry = {
      8'd1, 4'($urandom_range(2, 5)), 3'($urandom_range(0, 7)), 20'($urandom())
    };
    @(posedge clk);
    plog_valid <= 1'b1;
    {plog_code, plog_reason, plog_wq, plog_pasid} <= entry;
    @(posedge clk);
    plog_valid <= 1'b0;
    if (log_model_q.size() < ERRLOG_DEPTH) log_model_q.push_back(entry);
    else log_model_overflow = 1;
  end
endtask

task automatic fault_record_with_portal_log();
  int unsigned tag;
  desc_t d = small_desc();
  log_push_entry = {8'd2, 4'd9, 3'd5, 20'($urandom())};
  log_push_on_rec_fail = 1;
  d.tag = next_tag++;
  program_job(d.tag, 0);
  prog_rec_status[d.tag] = DMA_FAULT;
  send(d, 3, 5, tag);
  wait_quiet();
  log_push_on_rec_fail = 0;
endtask

task automatic test_errlog();
  $display("[%0d] errlog: two pushes into an empty log", cycle);
  fault_record_with_portal_log();
  apb_expect(REG_ERRLOG_COUNT, 2);
  apb_expect(REG_ERRLOG_HEAD, {17'd0, 3'd5, 4'd9, 8'd2});
  $display("[%0d] errlog: fill to the last slot, then two pushes", cycle);
  portal_log(13);
  apb_expect(REG_ERRLOG_COUNT, 15);
  fault_record_with_portal_log();
  apb_expect(REG_ERRLOG_COUNT, 32'h8000_0010);
  portal_log(3);
  $display("[%0d] errlog: pop and compare", cycle);
  pop_log_and_check();
  apb_expect(REG_ERRLOG_COUNT, 0);

  // Pop while pushing at the full mark
  portal_log(16);
  fork
    apb_write(REG_ERRLOG_POP, 0);
    begin
      repeat (2) @(posedge clk);
      plog_valid <= 1'b1;
      {plog_code, plog_reason, plog_wq, plog_pasid} <= {8'd1, 4'd3, 3'd1, 20'h0ABCD};
      @(posedge clk);
      plog_valid <= 1'b0;
    end
  join
  void'(log_model_q.pop_front());
  log_model_q.push_back({8'd1, 4'd3, 3'd1, 20'h0ABCD});
  pop_log_and_check();
endtask

// Reset in the middle of traffic
task automatic traffic(int jobs);
  int unsigned tag;
  desc_t d;
  for (int n = 0; n < jobs; n++) begin
    d = small_desc();
    d.irq = $urandom_range(0, 1);
    if ($urandom_range(0, 4) == 0) d.k = 44;
    d.tag = next_tag++;
    program_job(d.tag, 10);
    prog_rdm_delay[d.tag] = $urandom_range(20, 100);
    prog_dec_delay[d.tag] = $urandom_range(20, 100);
    send(d, 1 + $urandom_range(0, ROWS_USED - 1), $urandom_range(0, 7), tag);
  end
endtask

task automatic test_reset();
  logic [31:0] data;
  for (int round = 0; round < 3; round++) begin
    $display("[%0d] reset: traffic, round %0d", cycle, round);
    apb_write(REG_SALT_PERIOD, 32'h1234);
    apb_write(REG_ERR_VECTOR, 32'h8000_0077);
    traffic(30);
    tb_abort_cmd = 0;
    apb_write(REG_CMD, CMD_OP_DRAIN | (3 << 8));

    // Catch the unit busy, each round at another place
    case (round)
      0: while (!any_rdm_busy()) @(posedge clk);
      1: while (!(any_dec_busy() && sub_q.size() > 0)) @(posedge clk);
      default: wait (rec_busy);
    endcase
    repeat ($urandom_range(0, 3)) @(posedge clk);
    $display("[%0d] reset: asserted with %0d queued and %0d dispatched jobs open", cycle,
             sub_q.size(), disp_q.size());
    reset_all(1, round == 1);

    // Access in the first cycle after reset
    apb_expect(REG_ID, ID_VALUE);
    apb_expect(SPEC_VERSION_OFFSET, SPEC_VERSION);
    apb_expect(REG_SALT_PERIOD, 0);
    apb_expect(REG_ERR_VECTOR, 0);
    apb_expect(REG_CMD_STATUS, 0);
    apb_expect(REG_STAT_COMPLETED, 0);
    apb_expect(REG_ERRLOG_COUNT, 0);
    expect_eq("blk_valid after reset", 0, blk_valid);
    init_done = 1'b1;

    // Run clean traffic
    traffic(20);
    wait_quiet();
    apb_expect(REG_STAT_COMPLETED, tally_completed);
  end
endtask

// Encoder path
function automatic desc_t small_enc_desc();
  return base_enc_desc(lte_k($urandom_range(0, 40)));
endfunction

// Set one decode-only field of a descriptor
function automatic desc_t set_dec_only(desc_t d, int which);
  case (which)
    0: d.overlap = 1;
    1: d.out_llr = 1;
    2: d.harq_in = 1;
    3: d.harq_out = 1;
    4: d.stop = $urandom_range(1, 3);
    5: d.tb_first = 1;
    6: d.tb_last = 1;
    7: d.tb = 1;
    default: d.tb_ctx = $urandom_range(1, 15);
  endcase
  return d;
endfunction

task automatic send_job(desc_t d, int fault_pct, int wq_low = 0, int wq_high = 7);
  int unsigned tag;
  d.tag = next_tag++;
  program_job(d.tag, fault_pct);
  send(d, 1 + $urandom_range(0, ROWS_USED - 1), $urandom_range(wq_low, wq_high), tag);
endtask

// Encode descriptors against the model and the encode rules
task automatic test_enc_validate();
  int unsigned tag;
  desc_t d;
  int row;

  $display("[%0d] enc_validate: one descriptor per check", cycle);
  for (int code = 1; code <= 13; code++) begin
    for (int variant = 0; variant < 4; variant++) begin
      d = small_enc_desc();
      port_force = -1;
      case (code)
        1: begin
          if (variant == 1) d = small_desc();
          d.opcode = (variant == 0) ? OP_DECODE : (variant == 1) ? OP_ENCODE :
                     (variant == 2) ? 0 : $urandom_range(3, 255);
          port_force = (variant != 1);
        end
        2:  d.k = (variant == 0) ? 41 : (variant == 1) ? 6208 : (variant == 2) ? 32 : 520;
        3: begin
          d.k = (variant == 3) ? 80 : 40;
          d.ncb = 3 * k_pi(d.k);
          d.k0 = 0;
          d.crc_attach = (variant != 2);
          d.f = (variant == 0) ? 16 : (variant == 1) ? 20 : (variant == 2) ? 40 : 56;
        end
        4:  d.e = 0;
        5:  d.ncb = (variant < 2) ? 0 : 3 * k_pi(d.k) + variant - 1;
        6: begin
          d.k = 40;
          d.crc_attach = 0;
          d.f = 30 + variant;
          d.ncb = 1 + variant;
          d.k0 = 0;
        end
        7:  d.k0 = d.ncb + variant;
        8:  d.hi = (variant == 0) ? 0 : (variant == 1) ? 1 : (variant == 2) ? 17 : 31;
        9:  d.w = (variant == 0) ? 15 : (variant == 1) ? 0 : (variant == 2) ? 66 : 127;
        10: begin
          if (variant == 0) d.rsvd[32*$urandom_range(0, 7)+:32] = $urandom() | 32'h8000_0000;
          else d = set_dec_only(d, $urandom_range(0, 8));
        end
        11: d.stop = (variant < 2) ? 3 : 2;
        12: begin
          d.tb = (variant < 2);
          d.tb_first = (variant != 1);
          d.tb_last = (variant != 0);
        end
        default: begin
          d.f1 = (variant & 1) ? d.k : 3;
          d.f2 = (variant & 1) ? 10 : d.k + variant;
        end
      endcase
      d.tag = next_tag++;
      program_job(d.tag, 0);
      send(d, 1 + variant, variant, tag);
    end
  end
  port_force = -1;
  wait_quiet();

  // Every decode-only field alone, and the crc_attach boundary
  $display("[%0d] enc_validate: decode-only fields and the CRC room", cycle);
  for (int which = 0; which < 9; which++) begin
    d = set_dec_only(small_enc_desc(), which);
    send_job(d, 0);
  end
  for (int f = 10; f < 20; f++) begin
    d = base_enc_desc(40);
    d.k0 = 0;
    d.crc_attach = 1;
    d.f = f;
    send_job(d, 0);
  end
  wait_quiet();

  $display("[%0d] enc_validate: empty circular buffers", cycle);
  for (int n = 0; n < 200; n++) begin
    d = base_enc_desc(lte_k($urandom_range(0, 12)));
    d.crc_attach = $urandom_range(0, 3) == 0;
    d.f = $urandom_range(0, (d.k - 1 > 63) ? 63 : d.k - 1);
    d.ncb = $urandom_range(1, 130);
    d.k0 = $urandom_range(0, d.ncb - 1);
    send_job(d, 0);
  end
  wait_quiet();

  $display("[%0d] enc_validate: random field mutations on both engines", cycle);
  for (int n = 0; n < 500; n++) begin
    bit encode = $urandom_range(0, 1);
    d = encode ? small_enc_desc() : small_desc();
    repeat ($urandom_range(
        1, 3
    )) begin
      case ($urandom_range(
          0, 13
      ))
        0: d.opcode = $urandom_range(0, 3);
        1: d.k = $urandom_range(0, 8191);
        2: d.f = $urandom_range(0, 63);
        3: d.e = $urandom_range(0, 2);
        4: d.ncb = $urandom_range(0, 32767);
        5: d.k0 = $urandom_range(0, 32767);
        6: d.hi = $urandom_range(0, 31);
        7: d.w = $urandom_range(0, 127);
        8: d.rsvd[$urandom_range(0, 255)] = 1'b1;
        9: d = set_dec_only(d, $urandom_range(0, 8));
        10: {d.crc_attach, d.cb_crc24b} = 2'($urandom_range(0, 3));
        11: d.f1 = $urandom_range(0, 8191);
        12: d.f2 = $urandom_range(0, 8191);
        default: port_force = $urandom_range(0, 1);
      endcase
    end
    d.tag = next_tag++;
    program_job(d.tag, 0);
    row = 1 + $urandom_range(0, ROWS_USED - 1);
    send(d, row, $urandom_range(0, 7), tag);
    port_force = -1;
  end
endtask

// Decode and encode jobs mixed, with random delays, faults and interrupts
task automatic test_enc_mixed();
  int unsigned tag;
  desc_t d;
  rdm_ready_pct = 60;
  dec_ready_pct = 50;
  enc_ready_pct = 50;
  rec_ready_pct = 60;
  irq_ready_pct = 40;
  disp_gap_max  = 6;
  apb_write(REG_ERR_VECTOR, 32'h8000_0042);
  for (int n = 0; n < 400; n++) begin
    bit encode = $urandom_range(0, 1);
    d = encode ? small_enc_desc() : small_desc();
    d.irq = ($urandom_range(0, 2) == 0);
    if ($urandom_range(0, 6) == 0) d.e = 0;
    d.tag = next_tag++;
    program_job(d.tag, 12);
    prog_rdm_delay[d.tag] = $urandom_range(0, 80);
    prog_dec_delay[d.tag] = $urandom_range(0, 120);
    prog_out_delay[d.tag] = $urandom_range(0, 60);
    prog_enc_delay[d.tag] = $urandom_range(0, 150);
    if (n % 50 == 0) prog_rec_status[d.tag] = DMA_BUS_ERROR;
    send(d, 1 + $urandom_range(0, ROWS_USED - 1), $urandom_range(0, 7), tag);
    if ($urandom_range(0, 9) == 0) repeat ($urandom_range(1, 300)) @(posedge clk);
  end
  wait_quiet();
  pop_log_and_check();
  expect_true("encode records in the mix", records_enc > 100);
  expect_true("records passed older jobs of the other engine", records_crossed > 10);
  apb_expect(REG_STAT_COMPLETED, tally_completed);
  apb_expect(REG_STAT_DESC_ERROR, tally_desc_error);
  apb_expect(REG_STAT_FAULT, tally_fault);
  apb_expect(REG_STAT_HALF_ITERS, tally_half_iters);
endtask

// Tags of one engine that have no record yet
function automatic int open_jobs(bit encode);
  int count = 0;
  foreach (job_desc[tag]) begin
    if (job_enc[tag] == encode && !job_retired[tag]) count++;
  end
  return count;
endfunction

// One engine stalled must not stop the other
task automatic share_phase(bit stalled_enc);
  int waited = 0;
  string stalled = stalled_enc ? "encoder" : "decoder";
  string other = stalled_enc ? "decoder" : "encoder";
  $display("[%0d] enc_share: %s stalled with a backlog", cycle, stalled);
  dec_held_max = 0;
  enc_held_max = 0;
  if (stalled_enc) enc_ready_pct = 0;
  else dec_ready_pct = 0;
  // Bind work queues 0 to 3 to the decoder and 4 to 7 to the encoder, as
  // software would, so that no job of one engine waits for the other's flow
  for (int n = 0; n < JOB_NUM + 4; n++) begin
    if (stalled_enc) send_job(small_enc_desc(), 0, 4, 7);
    else send_job(small_desc(), 0, 0, 3);
  end
  repeat (400) @(posedge clk);
  expect_true($sformatf("%s backlog still queued", stalled),
              (stalled_enc ? sub_enc_q.size() : sub_q.size()) > 0);
  for (int n = 0; n < 10; n++) begin
    if (stalled_enc) send_job(small_desc(), 0, 0, 3);
    else send_job(small_enc_desc(), 0, 4, 7);
  end
  while (open_jobs(
      !stalled_enc
  ) > 0 && waited < 40000) begin
    @(posedge clk);
    waited++;
  end
  $display("[%0d] enc_share: %s finished its jobs in %0d cycles, %s holds %0d", cycle, other,
           waited, stalled, stalled_enc ? enc_held_max : dec_held_max);
  expect_eq($sformatf("%s jobs left while the %s stalls", other, stalled), 0, open_jobs(!stalled_enc
            ));
  expect_eq($sformatf("%s jobs done while it stalls", stalled), JOB_NUM + 4, open_jobs(stalled_enc));
  expect_eq($sformatf("entries held by the stalled %s", stalled), JOB_NUM - 2,
            stalled_enc ? enc_held_max : dec_held_max);
  enc_ready_pct = 100;
  dec_ready_pct = 100;
  wait_quiet();
endtask

task automatic test_enc_share();
  int unsigned tag;
  desc_t d;
  share_phase(0);
  share_phase(1);

  // Both engines backlogged and slow
  $display("[%0d] enc_share: both engines backlogged", cycle);
  rdm_ready_pct = 50;
  dec_ready_pct = 30;
  enc_ready_pct = 30;
  for (int n = 0; n < 60; n++) begin
    d = (n % 2) ? small_enc_desc() : small_desc();
    d.tag = next_tag++;
    program_job(d.tag, 5);
    prog_enc_delay[d.tag] = $urandom_range(20, 200);
    prog_dec_delay[d.tag] = $urandom_range(20, 200);
    send(d, 1 + $urandom_range(0, ROWS_USED - 1), $urandom_range(0, 7), tag);
  end
endtask

// Abort or drain with encode jobs queued, waiting and on the encoder
task automatic test_enc_block(int op, bit is_wq);
  int unsigned tag;
  int index = is_wq ? 5 : 3;
  int refused = 0;
  bit accepted;
  bit caught = 0;
  logic [31:0] data;
  desc_t d;
  enc_stages = 3;
  rdm_ready_pct = 70;
  dec_ready_pct = 60;
  enc_ready_pct = 70;
  rec_ready_pct = 70;

  $display("[%0d] %s: traffic before the command", cycle, test_name);
  for (int n = 0; n < 44; n++) begin
    bit target = (n >= 12 && n < 26);
    d = (n % 3 == 0) ? small_desc() : small_enc_desc();
    d.tag = next_tag++;
    program_job(d.tag, 5);
    prog_enc_delay[d.tag] = $urandom_range(10, 120);
    prog_rdm_delay[d.tag] = $urandom_range(10, 120);
    prog_dec_delay[d.tag] = $urandom_range(10, 160);
    if (target) begin
      prog_enc_delay[d.tag] = $urandom_range(200, 500);
      prog_dec_delay[d.tag] = $urandom_range(200, 400);
      send(d, is_wq ? 1 + n % ROWS_USED : index, is_wq ? index : n % 4, tag);
    end else begin
      send(d, 1 + n % ROWS_USED, n % 4, tag);
    end
    if (n == 25) begin
      for (int c = 0; c < 8000 && !caught; c++) begin
        int on_encoder = 0;
        @(posedge clk);
        foreach (enc_q[k]) begin
          if (target_hit(job_handle[enc_q[k].tag], job_wq[enc_q[k].tag], is_wq, index))
            on_encoder++;
        end
        if (on_encoder >= 2) caught = 1;
        if (op != CMD_OP_ABORT && c == 300) break;
      end
      dispatch_hold = 1;
    end
  end

  $display("[%0d] %s: command with %0d target jobs outstanding, %0d on the encoder", cycle,
           test_name, outstanding(is_wq, index), enc_q.size());
  if (op == CMD_OP_ABORT) begin
    expect_true("two target jobs on the encoder at the command", caught);
    foreach (job_desc[t]) begin
      if (target_hit(job_handle[t], job_wq[t], is_wq, index) && !job_retired[t])
        job_may_abort[t] = 1;
    end
  end
  expect_true("target has queued jobs at the command", outstanding(is_wq, index) > 2);
  tb_abort_cmd = (op == CMD_OP_ABORT);
  apb_write(REG_CMD, op | (is_wq << 2) | (index << 8));
  repeat (3) @(posedge clk);
  expect_eq("blk_valid after the command", 1, blk_valid);

  // Keep submitting, the target's writes are refused
  for (int n = 0; n < 16; n++) begin
    d = (n % 2) ? small_enc_desc() : small_desc();
    d.tag = next_tag++;
    program_job(d.tag, 0);
    submit(d, 1 + n % ROWS_USED, pasid_of_row[1+n%ROWS_USED], 0, n % 4 + (n & 4), tag, accepted);
    if (!accepted) refused++;
  end
  expect_true("the blocked target refused submissions", refused > 0);

  repeat (400) @(posedge clk);
  apb_read(REG_CMD_STATUS, data);
  if (outstanding(is_wq, index) > 0)
    expect_eq("CMD_STATUS while target jobs are outstanding", 2'b01, data[1:0]);
  dispatch_hold = 0;
  for (int polls = 0; polls < 20000; polls++) begin
    apb_read(REG_CMD_STATUS, data);
    if (data[1]) break;
  end
  $display("[%0d] %s: done with %0d target jobs outstanding", cycle, test_name, outstanding(
           is_wq, index));
  expect_eq("target jobs outstanding at done", 0, outstanding(is_wq, index));
  expect_eq("CMD_STATUS at done", 2'b10, data[1:0]);

  // Release and run the target again
  run_command(CMD_OP_RELEASE, 0, 0);
  for (int n = 0; n < 10; n++) begin
    d = (n % 2) ? small_enc_desc() : small_desc();
    d.tag = next_tag++;
    program_job(d.tag, 0);
    send(d, is_wq ? 1 + n % ROWS_USED : index, is_wq ? index : n % 4, tag);
  end
  wait_quiet();
  apb_expect(REG_STAT_ABORTED, tally_aborted);
  $display("[%0d] %s: %0d encoder cancels, %0d aborted records", cycle, test_name, enc_cancels,
           tally_aborted);
  if (op == CMD_OP_ABORT) begin
    expect_true("the abort cancelled several encoder jobs", enc_cancels > 1);
    expect_true("the abort produced ABORTED records", tally_aborted > 0);
  end else begin
    expect_eq("ABORTED records after a drain", 0, tally_aborted);
  end
endtask

// Reset with encode jobs on the encoder
task automatic mixed_traffic(int jobs);
  int unsigned tag;
  desc_t d;
  for (int n = 0; n < jobs; n++) begin
    d = $urandom_range(0, 1) ? small_enc_desc() : small_desc();
    d.irq = $urandom_range(0, 1);
    d.tag = next_tag++;
    program_job(d.tag, 10);
    prog_enc_delay[d.tag] = $urandom_range(20, 150);
    prog_rdm_delay[d.tag] = $urandom_range(20, 100);
    prog_dec_delay[d.tag] = $urandom_range(20, 100);
    send(d, 1 + $urandom_range(0, ROWS_USED - 1), $urandom_range(0, 7), tag);
  end
endtask

task automatic test_enc_reset();
  for (int round = 0; round < 3; round++) begin
    $display("[%0d] enc_reset: traffic, round %0d", cycle, round);
    apb_write(REG_ERR_VECTOR, 32'h8000_0077);
    mixed_traffic(30);
    case (round)
      0: wait (enc_q.size() > 0);
      1: wait (enc_q.size() > 1 && rec_busy);
      default: wait (enc_start_valid);
    endcase
    repeat ($urandom_range(0, 3)) @(posedge clk);
    $display("[%0d] enc_reset: asserted with %0d jobs on the encoder", cycle, enc_q.size());
    reset_all(1, round != 1);
    expect_eq("encoder start after reset", 0, enc_start_valid);
    apb_expect(REG_STAT_COMPLETED, 0);
    init_done = 1'b1;
    mixed_traffic(20);
    wait_quiet();
    apb_expect(REG_STAT_COMPLETED, tally_completed);
  end
endtask

// Pipeline steering: keep the other pipelines out, send, and wait for the start
task automatic wait_rdm_start(int unsigned tag, int limit = 5000);
  int waited = 0;
  while (!job_pipe.exists(tag) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  expect_true($sformatf("tag %0d reached a rate dematcher within %0d cycles", tag, limit),
              job_pipe.exists(tag));
endtask

// A pipeline that waits for a page takes no job, whatever its work ahead,
// so a page wait on every other pipeline steers the next fill
task automatic steer_to(int pipe);
  for (int p = 0; p < DEC_NUM; p++) pipe_rdm_pr_wait[p] = (p != pipe);
endtask

task automatic steer_release();
  for (int p = 0; p < DEC_NUM; p++) pipe_rdm_pr_wait[p] = 0;
endtask

task automatic send_on(desc_t d, int row, int wq, int pipe, output int unsigned tag);
  steer_to(pipe);
  send(d, row, wq, tag);
  wait_rdm_start(tag);
  expect_eq($sformatf("pipeline of tag %0d", tag), pipe, job_pipe.exists(tag) ? job_pipe[tag] : -1);
endtask

task automatic make_cb(output desc_t d, input int ctx, input bit first, input bit last,
                       input int stop = 0);
  d = base_desc(lte_k($urandom_range(0, 10)));
  d.tb = 1;
  d.tb_ctx = ctx;
  d.tb_first = first;
  d.tb_last = last;
  d.stop = stop;
  d.tag = next_tag++;
  program_job(d.tag, 0);
  prog_rdm_delay[d.tag] = 2;
  prog_dec_delay[d.tag] = 10;
  prog_out_delay[d.tag] = 2;
endtask

// Short jobs of other flows retire while a long job holds the other pipeline
task automatic test_flow_retire();
  int unsigned long_tag;
  int unsigned tag;
  int unsigned same_flow[$];
  int short_records;
  int records_before;
  desc_t d;
  rdm_ready_pct = 100;
  dec_ready_pct = 100;
  rec_ready_pct = 80;

  $display("[%0d] flow_retire: long job on pipeline %0d", cycle, DEC_NUM - 1);
  d = small_desc();
  d.tag = next_tag++;
  program_job(d.tag, 0);
  prog_rdm_delay[d.tag] = 5;
  prog_dec_delay[d.tag] = 8000;
  send_on(d, 1, 0, DEC_NUM - 1, long_tag);
  while (dec_cur_tag[DEC_NUM-1] != long_tag) @(posedge clk);

  // Keep the long job's pipeline from filling more, so short jobs use pipeline 0
  steer_to(0);
  for (int n = 0; n < 3; n++) begin
    d = small_desc();
    d.tag = next_tag++;
    program_job(d.tag, 0);
    prog_dec_delay[d.tag] = $urandom_range(5, 20);
    send(d, 1, 0, tag);
    same_flow.push_back(tag);
  end
  records_before = records_seen;
  for (int n = 0; n < 3 * JOB_NUM; n++) begin
    d = small_desc();
    d.irq = $urandom_range(0, 1);
    d.tag = next_tag++;
    program_job(d.tag, 10);
    prog_rdm_delay[d.tag] = $urandom_range(2, 20);
    prog_dec_delay[d.tag] = $urandom_range(5, 30);
    prog_out_delay[d.tag] = $urandom_range(0, 10);
    send(d, 2 + n % (ROWS_USED - 1), n % 8, tag);
  end

  // Every short job of another flow gets its record while the long job decodes
  while (records_seen - records_before < 3 * JOB_NUM && dec_cur_tag[DEC_NUM-1] == long_tag)
    @(posedge clk);
  short_records = records_seen - records_before;
  $display("[%0d] flow_retire: %0d records while the long job decodes, %0d passed older jobs",
           cycle, short_records, records_passed);
  expect_true("the long job still decodes", dec_cur_tag[DEC_NUM-1] == long_tag);
  expect_eq("records of other flows while the long job decodes", 3 * JOB_NUM, short_records);
  foreach (same_flow[n]) begin
    expect_true($sformatf("tag %0d of the long job's flow waits for its record", same_flow[n]),
                !job_retired[same_flow[n]]);
  end
  steer_release();
endtask

// Context events with CBs on both pipelines
task automatic test_ctx_pipes();
  int unsigned first_tag;
  int unsigned last_tag;
  int unsigned next_first;
  int unsigned next_last;
  int unsigned tag;
  int other = DEC_NUM - 1;
  desc_t d;
  rdm_ready_pct = 100;
  dec_ready_pct = 100;

  $display("[%0d] ctx_pipes: last CB waits on pipeline %0d for a long first CB", cycle, other);
  make_cb(d, 5, 1, 0);
  prog_dec_delay[d.tag] = 600;
  send_on(d, 1, 1, 0, first_tag);
  make_cb(d, 5, 0, 0);
  send_on(d, 1, 1, other, tag);
  make_cb(d, 5, 0, 1, 2);
  prog_dec_delay[d.tag] = 400;
  send_on(d, 1, 1, other, last_tag);

  // The next TB reopens the context while the last CB waits, and its first
  // CB decodes on pipeline 0 before the last CB has ended
  make_cb(d, 5, 1, 0);
  send_on(d, 1, 1, 0, next_first);
  make_cb(d, 5, 0, 1, 2);
  send_on(d, 1, 1, 0, next_last);
  steer_release();
  wait_quiet();
  expect_true("the last CB read its context", last_start_cycle.exists(last_tag));
  expect_true("the next TB's last CB read its context", last_start_cycle.exists(next_last));
  if (DEC_NUM > 1)
    expect_true("the next TB's first CB ended while the last CB decoded",
                done_cycle[next_first] > last_start_cycle[last_tag] &&
                done_cycle[next_first] < done_cycle[last_tag]);
  expect_true("the next TB's last CB read after the last CB ended",
              last_start_cycle[next_last] > done_cycle[last_tag]);

  $display("[%0d] ctx_pipes: transport blocks spread over both pipelines", cycle);
  rdm_ready_pct = 60;
  dec_ready_pct = 60;
  for (int tb_num = 0; tb_num < 40; tb_num++) begin
    int ctx = tb_num % 3;
    int row = 1 + tb_num % 3;
    int cbs = $urandom_range(1, 5);
    for (int n = 0; n < cbs; n++) begin
      make_cb(d, ctx, n == 0, n == cbs - 1, (n == cbs - 1 && n > 0) ? $urandom_range(0, 2) : 0);
      program_job(d.tag, 8);
      prog_rdm_delay[d.tag] = $urandom_range(0, 60);
      prog_dec_delay[d.tag] = $urandom_range(0, 300);
      prog_out_delay[d.tag] = $urandom_range(0, 40);
      send(d, row, $urandom_range(0, 1) ? 1 : 6, tag);
    end
  end
  wait_quiet();
  $display("[%0d] ctx_pipes: %0d folds, %0d settles, %0d context reads", cycle, ctx_folds,
           ctx_settles, ctx_reads);
  expect_true("context reads on both pipelines", ctx_reads > 20);
  expect_true("folds and settles", ctx_folds > 40 && ctx_settles > 0);
endtask

// An abort of an earlier CB while its last CB waits on the other pipeline
task automatic dr12_case(bit is_wq, bit last_elsewhere);
  int unsigned first_tag;
  int unsigned last_tag;
  int unsigned tag;
  int other = DEC_NUM - 1;
  int index = is_wq ? 2 : 2;
  desc_t d;
  $display("[%0d] %s: abort of the first CB's %s, last CB %s", cycle, test_name,
           is_wq ? "work queue" : "row", last_elsewhere ? "outside the target" : "in the target");
  // With two pipelines the first CB is still filling, as with a long
  // input; with one it is still decoding, ahead of the last CB
  make_cb(d, 9, 1, 0);
  if (DEC_NUM > 1) prog_rdm_delay[d.tag] = 3000;
  else prog_dec_delay[d.tag] = 3000;
  send_on(d, 2, 2, 0, first_tag);
  steer_release();
  make_cb(d, 9, 0, 1, 2);
  send(d, 2, last_elsewhere ? 3 : 2, last_tag);

  // The last CB waits in the table for the first CB's event, before its fill
  while (!job_seq.exists(last_tag)) @(posedge clk);
  repeat (50) @(posedge clk);
  expect_true("the last CB has not started its fill", !job_pipe.exists(last_tag));
  if (DEC_NUM > 1) expect_true("the first CB still fills", rdm_cur_tag[0] == first_tag);
  else expect_true("the first CB still decodes", dec_cur_tag[0] == first_tag);
  job_may_abort[first_tag] = 1;
  job_expect[first_tag] = rec_base(first_tag, job_pasid[first_tag], job_wq[first_tag], ST_ABORTED);
  if (!last_elsewhere) begin
    job_may_abort[last_tag] = 1;
    job_expect[last_tag] = rec_base(last_tag, job_pasid[last_tag], job_wq[last_tag], ST_ABORTED);
  end
  run_command(CMD_OP_ABORT, is_wq, index);
  run_command(CMD_OP_RELEASE, 0, 0);
  wait_quiet();
  expect_true("the first CB has its record", job_retired[first_tag]);
  expect_true("the last CB has its record", job_retired[last_tag]);
  if (last_elsewhere) expect_true("the last CB decoded", job_in_core.exists(last_tag));

  // The context runs the next transport block on both pipelines
  make_cb(d, 9, 1, 0);
  send_on(d, 3, 4, 0, first_tag);
  make_cb(d, 9, 0, 1, 2);
  send_on(d, 3, 4, other, last_tag);
  steer_release();
  wait_quiet();
  expect_true("the next TB's last CB read its context", last_start_cycle.exists(last_tag));
endtask

task automatic test_dr12(bit is_wq);
  rdm_ready_pct = 100;
  dec_ready_pct = 100;
  dr12_case(is_wq, 0);
  if (is_wq) dr12_case(is_wq, 1);
endtask

// Every entry in use: fourteen decode jobs and two encode jobs
task automatic test_full_table();
  int unsigned tag;
  int held_max = 0;
  desc_t d;
  dec_ready_pct = 0;
  enc_ready_pct = 0;
  $display("[%0d] full_table: both engines stalled", cycle);
  for (int n = 0; n < JOB_NUM + 4; n++) begin
    d = small_desc();
    d.tag = next_tag++;
    program_job(d.tag, 0);
    send(d, 1 + n % ROWS_USED, n % 8, tag);
  end
  for (int n = 0; n < 4; n++) send_job(small_enc_desc(), 0);
  for (int c = 0; c < 1500; c++) begin
    @(posedge clk);
    if (disp_q.size() + disp_enc_q.size() > held_max) held_max = disp_q.size() + disp_enc_q.size();
  end
  $display("[%0d] full_table: %0d decode and %0d encode jobs held", cycle, disp_q.size(),
           disp_enc_q.size());
  expect_eq("jobs held in the table", JOB_NUM, held_max);
  expect_eq("jobs held at the end of the stall", JOB_NUM, disp_q.size() + disp_enc_q.size());
  expect_true("each engine holds its reserve", disp_q.size() >= 2 && disp_enc_q.size() >= 2);
  expect_true("a decode job waits at the dispatch port", dec_disp_valid && !dec_disp_ready);
  expect_eq("input buffers filled", 2 * DEC_NUM, buffers_busy());
  dec_ready_pct = 100;
  enc_ready_pct = 100;
endtask

// Work ahead, in cycles, above which a fill may wait for a pipeline that
// cannot take it yet
localparam int PIPE_LEVEL = 1024;

// Decoder cost of a valid decode descriptor, from the cycle function of
// the microarchitecture (section Cost functions)
function automatic int spec_dec_cost(desc_t d);
  int p = (d.k % 32 == 0) ? 16 : ((d.k % 16 == 0) ? 8 : 4);
  int b = d.k / p;
  int border = (d.w / 4 < b / 2) ? d.w / 4 : b / 2;
  int latency = d.w / 2 + 8 + 12;
  if (d.overlap) return d.hi * (b / 2 + border) + latency + 24;
  return border + d.hi * (b / 2 + latency) + 24;
endfunction

// Decode job of a given size with no early stop
function automatic desc_t sized_desc(int k, int hi, int w);
  desc_t d = base_desc(k);
  d.overlap = 0;
  d.stop = 0;
  d.hi = hi;
  d.w = w;
  d.tag = next_tag++;
  return d;
endfunction

// Assignment: the pipeline with less work ahead, one start at a time in dispatch order
task automatic assign_step(string what, int expected_pipe);
  int unsigned tag;
  desc_t d = sized_desc(512, 4, 32);
  program_job(d.tag, 0);
  prog_rdm_delay[d.tag] = 3;
  send(d, 1 + d.tag % ROWS_USED, d.tag % 8, tag);
  if (expected_pipe < 0) begin
    repeat (300) @(posedge clk);
    expect_true($sformatf("%s: no start while every buffer is full", what), !job_pipe.exists(tag));
    return;
  end
  wait_rdm_start(tag);
  expect_eq($sformatf("%s: pipeline of tag %0d", what, tag), expected_pipe,
            job_pipe.exists(tag) ? job_pipe[tag] : -1);
  repeat (10) @(posedge clk);
endtask

task automatic test_assign();
  int unsigned tag;
  desc_t d;
  rdm_ready_pct = 100;
  dec_ready_pct = 100;
  for (int p = 0; p < DEC_NUM; p++) pipe_dec_hold[p] = 1;
  $display("[%0d] assign: cores stalled, jobs of equal cost", cycle);
  assign_step("both idle", 0);
  if (DEC_NUM > 1) begin
    pipe_rdm_hold[0] = 1;
    assign_step("pipeline 0 holds work, its rate dematcher busy", 1);
    pipe_rdm_hold[0] = 0;
    assign_step("equal work, one buffer each", 0);
    assign_step("pipeline 0 holds more work", 1);
    assign_step("both full", -1);
    pipe_dec_hold[1] = 0;
    wait_rdm_start(next_tag - 1);
    expect_eq("pipeline after pipeline 1 frees a buffer", 1, job_pipe[next_tag-1]);
  end else begin
    assign_step("one buffer used", 0);
    assign_step("both full", -1);
    pipe_dec_hold[0] = 0;
    wait_rdm_start(next_tag - 1);
  end
  for (int p = 0; p < DEC_NUM; p++) pipe_dec_hold[p] = 0;
  wait_quiet();

  // Starts follow dispatch order whatever the readiness of each pipeline
  $display("[%0d] assign: random readiness", cycle);
  rdm_ready_pct = 30;
  dec_ready_pct = 40;
  for (int n = 0; n < 200; n++) begin
    d = small_desc();
    d.tag = next_tag++;
    program_job(d.tag, 5);
    prog_rdm_delay[d.tag] = $urandom_range(0, 30);
    prog_dec_delay[d.tag] = $urandom_range(0, 60);
    send(d, 1 + $urandom_range(0, ROWS_USED - 1), $urandom_range(0, 7), tag);
  end
  wait_quiet();
  for (int p = 0; p < DEC_NUM; p++) begin
    $display("[%0d] assign: pipeline %0d took %0d fills and %0d decodes", cycle, p, rdm_starts[p],
             dec_starts[p]);
    expect_true($sformatf("pipeline %0d used", p), rdm_starts[p] > 20);
  end
endtask

// Pipeline choice by decode work ahead
task automatic choice_send(desc_t d, int row, int wq, int rdm_delay, int dec_delay,
                           output int unsigned tag);
  program_job(d.tag, 0);
  prog_rdm_delay[d.tag] = rdm_delay;
  prog_dec_delay[d.tag] = dec_delay;
  prog_out_delay[d.tag] = 4;
  send(d, row, wq, tag);
endtask

task automatic choice_expect(string what, int unsigned tag, int expected_pipe, int limit = 200);
  wait_rdm_start(tag, limit);
  expect_eq($sformatf("%s: pipeline of tag %0d", what, tag), expected_pipe,
            job_pipe.exists(tag) ? job_pipe[tag] : -1);
endtask

task automatic choice_no_fill(string what, int unsigned tag, int cycles = 300);
  repeat (cycles) @(posedge clk);
  expect_true($sformatf("%s: tag %0d has no fill after %0d cycles", what, tag, cycles),
              !job_pipe.exists(tag));
endtask

// Busy cycles in which a rate dematcher holds a fill for its lighter
// pipeline, and the margin below them in which no fill may start yet
localparam int FRESH_CYCLES = 256;
localparam int FRESH_MARGIN = 16;

// Hold the rate dematcher of pipe_busy from now on, and expect no fill of
// the job until that dematcher has been busy for nearly FRESH_CYCLES, then
// its fill to pipe_open within 60 cycles of them
task automatic choice_fresh_send(string what, desc_t d, int pipe_busy, int pipe_open);
  int unsigned tag;
  longint held;
  pipe_rdm_hold[pipe_busy] = 1;
  held = cycle;
  choice_send(d, 3, 2, 3, 20, tag);
  while (cycle < held + FRESH_CYCLES - FRESH_MARGIN) @(posedge clk);
  expect_true($sformatf("%s: tag %0d has no fill after %0d busy cycles", what, tag, cycle - held),
              !job_pipe.exists(tag));
  choice_expect($sformatf("%s, after %0d busy cycles", what, FRESH_CYCLES), tag, pipe_open,
                FRESH_MARGIN + 60);
  $display("[%0d] pipe_choice: tag %0d filled by %0d cycles after rate dematcher %0d turned busy",
           cycle, tag, cycle - held, pipe_busy);
  pipe_rdm_hold[pipe_busy] = 0;
endtask

task automatic wait_in_core(int unsigned tag, int pipe, output longint started);
  int waited = 0;
  while (dec_cur_tag[pipe] != tag && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  started = cycle;
  expect_true($sformatf("tag %0d decodes on pipeline %0d", tag, pipe), dec_cur_tag[pipe] == tag);
endtask

// Stall both cores and fill one job into each pipeline, so that the work
// ahead stays at the two costs
task automatic choice_load(desc_t first, desc_t second);
  int unsigned tag;
  for (int p = 0; p < DEC_NUM; p++) pipe_dec_hold[p] = 1;
  first.tag  = next_tag++;
  second.tag = next_tag++;
  choice_send(first, 1, 0, 3, 20, tag);
  choice_expect("tie at no work", tag, 0);
  choice_send(second, 2, 1, 3, 20, tag);
  choice_expect("pipeline 1 without work", tag, 1);
  repeat (10) @(posedge clk);
endtask

task automatic choice_quiet();
  for (int p = 0; p < DEC_NUM; p++) begin
    pipe_rdm_hold[p] = 0;
    pipe_dec_hold[p] = 0;
    pipe_rdm_pr_wait[p] = 0;
    pipe_dec_pr_wait[p] = 0;
  end
  wait_quiet();
endtask

task automatic test_pipe_choice();
  int unsigned long_tag;
  int unsigned mid_tag;
  int unsigned tag;
  int unsigned late_tag;
  longint started;
  int long_cost;
  int mid_cost;
  int short_cost;
  desc_t long_desc;
  desc_t mid_desc;
  desc_t short_desc;
  desc_t level_desc;
  desc_t above_desc;
  desc_t d;
  rdm_ready_pct = 100;
  dec_ready_pct = 100;
  long_desc = sized_desc(6144, 16, 64);
  long_cost = spec_dec_cost(long_desc);
  mid_desc = sized_desc(2048, 8, 32);
  mid_cost = spec_dec_cost(mid_desc);
  $display("[%0d] pipe_choice: long job costs %0d cycles, middle job %0d", cycle, long_cost,
           mid_cost);
  if (DEC_NUM < 2) begin
    $display("[%0d] pipe_choice: one pipeline, every job on pipeline 0", cycle);
    choice_send(long_desc, 1, 0, 20, 3000, long_tag);
    choice_expect("idle pipeline", long_tag, 0);
    choice_send(sized_desc(40, 2, 32), 2, 1, 5, 20, tag);
    choice_expect("second buffer behind a long decode", tag, 0);
    choice_quiet();
    return;
  end

  // An idle pipeline takes a short job at once, not a busy core's second buffer
  $display("[%0d] pipe_choice: idle pipeline against a long decode", cycle);
  choice_send(long_desc, 1, 0, 20, 3000, long_tag);
  choice_expect("both idle", long_tag, 0);
  wait_in_core(long_tag, 0, started);
  repeat (200) @(posedge clk);
  choice_send(sized_desc(40, 2, 32), 2, 1, 5, 20, tag);
  choice_expect("short job beside a long decode", tag, 1, 60);
  choice_quiet();

  // A job waits for the pipeline with less work while its rate dematcher is
  // busy and the open pipeline has more than PIPE_LEVEL cycles more work
  $display("[%0d] pipe_choice: wait for the busy rate dematcher of the lighter pipeline", cycle);
  long_desc.tag = next_tag++;
  choice_send(long_desc, 1, 0, 20, 3000, long_tag);
  choice_expect("both idle", long_tag, 0);
  wait_in_core(long_tag, 0, started);
  pipe_dec_hold[1] = 1;
  mid_desc.tag = next_tag++;
  choice_send(mid_desc, 2, 1, 5, 20, mid_tag);
  choice_expect("middle job beside a long decode", mid_tag, 1);
  repeat (10) @(posedge clk);
  pipe_rdm_hold[1] = 1;
  choice_send(sized_desc(40, 2, 32), 3, 2, 5, 20, tag);
  choice_no_fill("rate dematcher 1 busy, pipeline 0 open with more work", tag);
  pipe_rdm_hold[1] = 0;
  choice_expect("rate dematcher 1 ready again", tag, 1);
  choice_quiet();

  // Expect each fill from the rule on the costs that the testbench computes
  short_desc = sized_desc(40, 2, 32);
  short_cost = spec_dec_cost(short_desc);
  $display("[%0d] pipe_choice: short job costs %0d cycles, level %0d", cycle, short_cost,
           PIPE_LEVEL);
  expect_true("middle and short jobs within the level",
              mid_cost - short_cost > 2 && mid_cost - short_cost <= PIPE_LEVEL);
  expect_true("long and short jobs beyond the level", long_cost - short_cost > PIPE_LEVEL);

  // Go to the open pipeline within PIPE_LEVEL once the lighter one's rate
  // dematcher has been busy for FRESH_CYCLES
  $display("[%0d] pipe_choice: open pipeline within the level of a long-busy lighter one", cycle);
  choice_load(mid_desc, short_desc);
  choice_fresh_send($sformatf("rate dematcher 1 busy, pipeline 0 open with %0d more cycles",
                              mid_cost - short_cost), sized_desc(40, 2, 32), 1, 0);
  choice_quiet();
  choice_load(short_desc, mid_desc);
  choice_fresh_send($sformatf("rate dematcher 0 busy, pipeline 1 open with %0d more cycles",
                              mid_cost - short_cost), sized_desc(40, 2, 32), 0, 1);
  choice_quiet();

  // Wait for the lighter pipeline while its rate dematcher is busy for
  // fewer than FRESH_CYCLES, and go there once it is ready
  $display("[%0d] pipe_choice: open pipeline within the level of a briefly busy lighter one", cycle);
  choice_load(mid_desc, short_desc);
  pipe_rdm_hold[1] = 1;
  started = cycle;
  choice_send(sized_desc(40, 2, 32), 3, 2, 3, 20, tag);
  choice_no_fill("rate dematcher 1 busy, pipeline 0 open within the level", tag, 150);
  expect_true($sformatf("rate dematcher 1 released after %0d busy cycles", cycle - started),
              cycle - started < FRESH_CYCLES - FRESH_MARGIN);
  pipe_rdm_hold[1] = 0;
  choice_expect("rate dematcher 1 ready again before its busy limit", tag, 1, 60);
  choice_quiet();
  choice_load(short_desc, mid_desc);
  pipe_rdm_hold[0] = 1;
  started = cycle;
  choice_send(sized_desc(40, 2, 32), 3, 2, 3, 20, tag);
  choice_no_fill("rate dematcher 0 busy, pipeline 1 open within the level", tag, 150);
  expect_true($sformatf("rate dematcher 0 released after %0d busy cycles", cycle - started),
              cycle - started < FRESH_CYCLES - FRESH_MARGIN);
  pipe_rdm_hold[0] = 0;
  choice_expect("rate dematcher 0 ready again before its busy limit", tag, 0, 60);
  choice_quiet();

  // Take the level itself, and hold one cycle above it
  $display("[%0d] pipe_choice: work ahead at the level and one above", cycle);
  level_desc = sized_desc(832, 16, 32);
  above_desc = sized_desc(1152, 14, 30);
  expect_eq("cost at the level", PIPE_LEVEL, spec_dec_cost(level_desc));
  expect_eq("cost above the level", PIPE_LEVEL + 1, spec_dec_cost(above_desc));
  for (int p = 0; p < DEC_NUM; p++) pipe_dec_hold[p] = 1;
  level_desc.tag = next_tag++;
  choice_send(level_desc, 1, 0, 3, 20, tag);
  choice_expect("tie at no work", tag, 0);
  repeat (10) @(posedge clk);
  choice_fresh_send("rate dematcher 1 busy, pipeline 0 open at the level", sized_desc(40, 2, 32), 1, 0);
  choice_quiet();
  for (int p = 0; p < DEC_NUM; p++) pipe_dec_hold[p] = 1;
  above_desc.tag = next_tag++;
  choice_send(above_desc, 1, 0, 3, 20, tag);
  choice_expect("tie at no work", tag, 0);
  repeat (10) @(posedge clk);
  pipe_rdm_hold[1] = 1;
  choice_send(sized_desc(40, 2, 32), 2, 1, 3, 20, tag);
  choice_no_fill("rate dematcher 1 busy, pipeline 0 open one cycle above the level", tag);
  pipe_rdm_hold[1] = 0;
  choice_expect("rate dematcher 1 ready again", tag, 1);
  choice_quiet();

  // Hold for the busy lighter pipeline 0 while pipeline 1 is beyond the level
  $display("[%0d] pipe_choice: open pipeline 1 beyond the level of a busy pipeline 0", cycle);
  choice_load(short_desc, long_desc);
  pipe_rdm_hold[0] = 1;
  choice_send(sized_desc(40, 2, 32), 3, 2, 3, 20, tag);
  choice_no_fill($sformatf("rate dematcher 0 busy, pipeline 1 open with %0d more cycles",
                           long_cost - short_cost), tag);
  pipe_rdm_hold[0] = 0;
  choice_expect("rate dematcher 0 ready again", tag, 0);
  choice_quiet();

  // Both open within the level: the lighter one, whichever it is
  $display("[%0d] pipe_choice: both open within the level", cycle);
  choice_load(mid_desc, short_desc);
  choice_send(sized_desc(40, 2, 32), 3, 2, 3, 20, tag);
  choice_expect("both open, pipeline 1 lighter", tag, 1);
  choice_quiet();
  choice_load(short_desc, mid_desc);
  choice_send(sized_desc(40, 2, 32), 3, 2, 3, 20, tag);
  choice_expect("both open, pipeline 0 lighter", tag, 0);
  choice_quiet();

  // Equal work goes to the lower pipeline that can take the fill
  $display("[%0d] pipe_choice: ties with the cores stalled", cycle);
  for (int p = 0; p < DEC_NUM; p++) pipe_dec_hold[p] = 1;
  d = sized_desc(512, 4, 32);
  choice_send(d, 1, 0, 3, 20, tag);
  choice_expect("tie at no work", tag, 0);
  d.tag = next_tag++;
  choice_send(d, 2, 1, 3, 20, tag);
  choice_expect("pipeline 1 without work", tag, 1);
  d.tag = next_tag++;
  choice_send(d, 3, 2, 3, 20, tag);
  choice_expect("tie at one job each", tag, 0);
  choice_quiet();
  for (int p = 0; p < DEC_NUM; p++) pipe_dec_hold[p] = 1;
  d.tag = next_tag++;
  choice_send(d, 1, 0, 3, 20, tag);
  choice_expect("tie at no work", tag, 0);
  d.tag = next_tag++;
  choice_send(d, 2, 1, 3, 20, tag);
  choice_expect("pipeline 1 without work", tag, 1);
  repeat (10) @(posedge clk);
  pipe_rdm_hold[0] = 1;
  d.tag = next_tag++;
  choice_send(d, 3, 2, 3, 20, tag);
  choice_expect("tie at one job each, rate dematcher 0 busy", tag, 1);
  pipe_rdm_hold[0] = 0;
  choice_quiet();

  // A page-waiting pipeline is passed over even with less work ahead
  $display("[%0d] pipe_choice: page waits", cycle);
  for (int p = 0; p < DEC_NUM; p++) pipe_dec_hold[p] = 1;
  mid_desc.tag = next_tag++;
  choice_send(mid_desc, 1, 0, 3, 20, mid_tag);
  choice_expect("both idle", mid_tag, 0);
  pipe_rdm_pr_wait[1] = 1;
  choice_send(sized_desc(40, 2, 32), 2, 1, 3, 20, tag);
  choice_expect("rate dematcher 1 waits for a page", tag, 0);
  choice_quiet();
  for (int p = 0; p < DEC_NUM; p++) pipe_dec_hold[p] = 1;
  mid_desc.tag = next_tag++;
  choice_send(mid_desc, 1, 0, 3, 20, mid_tag);
  choice_expect("both idle", mid_tag, 0);
  pipe_dec_pr_wait[1] = 1;
  choice_send(sized_desc(40, 2, 32), 2, 1, 3, 20, tag);
  choice_expect("core 1 waits for a page", tag, 0);
  choice_quiet();
  for (int p = 0; p < DEC_NUM; p++) pipe_dec_hold[p] = 1;
  mid_desc.tag = next_tag++;
  choice_send(mid_desc, 1, 0, 3, 20, mid_tag);
  choice_expect("both idle", mid_tag, 0);
  pipe_rdm_pr_wait[1] = 1;
  pipe_rdm_hold[0] = 1;
  choice_send(sized_desc(40, 2, 32), 2, 1, 3, 20, tag);
  choice_no_fill("pipeline 1 waits for a page, rate dematcher 0 busy", tag);
  pipe_rdm_pr_wait[1] = 0;
  choice_expect("page wait of pipeline 1 over", tag, 1);
  choice_quiet();

  // A pipeline with a block_on_fault job that may still fault is passed over
  $display("[%0d] pipe_choice: block_on_fault job on the lighter pipeline", cycle);
  cfg_wq_pr_enable <= 8'b0000_0010;
  repeat (2) @(posedge clk);
  for (int p = 0; p < DEC_NUM; p++) pipe_dec_hold[p] = 1;
  mid_desc.tag = next_tag++;
  choice_send(mid_desc, 1, 0, 3, 20, mid_tag);
  choice_expect("both idle", mid_tag, 0);
  d = sized_desc(40, 2, 32);
  d.block_on_fault = 1;
  choice_send(d, 2, 1, 3, 20, tag);
  choice_expect("block_on_fault job, pipeline 1 without work", tag, 1);
  choice_send(sized_desc(40, 2, 32), 3, 2, 3, 20, tag);
  choice_expect("pipeline 1 holds a block_on_fault job", tag, 0);
  choice_quiet();
  cfg_wq_pr_enable <= '0;
  repeat (2) @(posedge clk);

  // An early-stopped decode gives back the rest of its cost with its buffer
  $display("[%0d] pipe_choice: early stop frees the work of a long job", cycle);
  long_desc.tag = next_tag++;
  choice_send(long_desc, 1, 0, 20, 300, long_tag);
  choice_expect("both idle", long_tag, 0);
  wait_in_core(long_tag, 0, started);
  pipe_dec_hold[1] = 1;
  mid_desc.tag = next_tag++;
  choice_send(mid_desc, 2, 1, 5, 20, mid_tag);
  choice_expect("middle job beside a long decode", mid_tag, 1);
  while (dec_cur_tag[0] == long_tag) @(posedge clk);
  repeat (20) @(posedge clk);
  choice_send(sized_desc(40, 2, 32), 3, 2, 5, 20, tag);
  choice_expect("long job stopped early, its buffer free", tag, 0);
  choice_quiet();

  // The work of a decode falls by one each cycle from its start
  $display("[%0d] pipe_choice: countdown of a long decode against a stalled core", cycle);
  long_desc.tag = next_tag++;
  choice_send(long_desc, 1, 0, 20, 6000, long_tag);
  choice_expect("both idle", long_tag, 0);
  wait_in_core(long_tag, 0, started);
  pipe_dec_hold[1] = 1;
  mid_desc.tag = next_tag++;
  choice_send(mid_desc, 2, 1, 5, 20, mid_tag);
  choice_expect("middle job beside a long decode", mid_tag, 1);
  while (cycle < started + long_cost - mid_cost - 250) @(posedge clk);
  choice_send(sized_desc(40, 2, 32), 3, 2, 5, 20, tag);
  choice_expect($sformatf("long job at about %0d cycles of work", mid_cost + 250), tag, 1);
  late_tag = tag;
  d = sized_desc(40, 2, 32);
  while (cycle < started + long_cost - mid_cost - spec_dec_cost(d) + 250) @(posedge clk);
  choice_send(d, 4, 3, 5, 20, tag);
  choice_expect($sformatf("long job at about %0d cycles of work, pipeline 1 full",
                          mid_cost + spec_dec_cost(d) - 250), tag, 0);
  expect_true("tag of the first countdown step filled", job_pipe.exists(late_tag));
  choice_quiet();
endtask

// Work ahead given back by jobs that end without a full decode, and by reset.
// Pipeline 1 holds a filled job whose core is stalled, so a pipeline 0 that
// kept the rest of a long job's cost would lose the next job to pipeline 1.
task automatic pipe_clear_setup(string what, int rdm_status, int dec_delay, int rdm_delay,
                                output int unsigned long_tag, output int unsigned mid_tag);
  desc_t long_desc;
  desc_t mid_desc;
  longint started;
  long_desc = sized_desc(6144, 16, 64);
  long_desc.tag = next_tag++;
  program_job(long_desc.tag, 0);
  prog_rdm_status[long_desc.tag] = rdm_status;
  prog_rdm_delay[long_desc.tag] = rdm_delay;
  prog_dec_delay[long_desc.tag] = dec_delay;
  prog_out_delay[long_desc.tag] = 4;
  send(long_desc, 1, 0, long_tag);
  choice_expect($sformatf("%s: both idle", what), long_tag, 0);
  if (rdm_status == DMA_OK) wait_in_core(long_tag, 0, started);
  pipe_dec_hold[1] = 1;
  mid_desc = sized_desc(2048, 8, 32);
  mid_desc.tag = next_tag++;
  choice_send(mid_desc, 2, 1, 5, 20, mid_tag);
  choice_expect($sformatf("%s: middle job beside the long job", what), mid_tag, 1);
  wait_rdm_done(mid_tag);
endtask

task automatic wait_rdm_done(int unsigned tag, int limit = 2000);
  int waited = 0;
  while (rdm_cur_tag[job_pipe.exists(tag) ? job_pipe[tag] : 0] == tag && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  repeat (10) @(posedge clk);
endtask

task automatic test_pipe_clear();
  int unsigned long_tag;
  int unsigned mid_tag;
  int unsigned tag;
  rdm_ready_pct = 100;
  dec_ready_pct = 100;
  if (DEC_NUM < 2) begin
    $display("[%0d] pipe_clear: one pipeline, nothing to choose", cycle);
    return;
  end

  // An aborted decode gives back the rest of its cost
  $display("[%0d] pipe_clear: work-queue abort of a long decode on pipeline 0", cycle);
  pipe_clear_setup("abort", DMA_OK, 6000, 20, long_tag, mid_tag);
  job_may_abort[long_tag] = 1;
  run_command(CMD_OP_ABORT, 1, 0);
  run_command(CMD_OP_RELEASE, 0, 0);
  while (dec_cur_tag[0] == long_tag) @(posedge clk);
  repeat (40) @(posedge clk);
  choice_send(sized_desc(40, 2, 32), 3, 2, 5, 20, tag);
  choice_expect("abort: pipeline 0 without work", tag, 0);
  choice_quiet();
  expect_record("abort: long job", long_tag, ST_ABORTED);

  // A failed fill gives back the cost loaded for it
  $display("[%0d] pipe_clear: fill of a long job on pipeline 0 faults", cycle);
  pipe_clear_setup("fill fault", DMA_FAULT, 20, 400, long_tag, mid_tag);
  while (!job_retired[long_tag]) @(posedge clk);
  repeat (10) @(posedge clk);
  choice_send(sized_desc(40, 2, 32), 3, 2, 5, 20, tag);
  choice_expect("fill fault: pipeline 0 without work", tag, 0);
  choice_quiet();

  // Reset clears the work of both pipelines
  $display("[%0d] pipe_clear: reset with a long decode on pipeline 0", cycle);
  pipe_clear_setup("reset", DMA_OK, 6000, 20, long_tag, mid_tag);
  repeat (50) @(posedge clk);
  reset_all();
  init_done = 1'b1;
  for (int p = 0; p < DEC_NUM; p++) pipe_dec_hold[p] = 1;
  choice_send(sized_desc(40, 2, 32), 3, 2, 5, 20, tag);
  choice_expect("reset: tie at no work", tag, 0);
  clear_expect_second(tag);
  choice_quiet();
endtask

// After a tie at no work, the next job goes to the pipeline still without work
task automatic clear_expect_second(int unsigned first_tag);
  int unsigned tag;
  wait_rdm_done(first_tag);
  repeat (10) @(posedge clk);
  choice_send(sized_desc(40, 2, 32), 4, 3, 5, 20, tag);
  choice_expect("reset: pipeline 1 without work", tag, 1);
endtask

// Transport blocks on both pipelines with work-queue aborts between them.
// Row aborts are left out: they close contexts, which the model does not see.
task automatic test_ctx_abort();
  int unsigned tag;
  bit accepted;
  desc_t d;
  rdm_ready_pct = 60;
  dec_ready_pct = 60;
  for (int round = 0; round < 8; round++) begin
    int wq = (round % 2) ? 1 : 6;
    $display("[%0d] ctx_abort: round %0d, abort of work queue %0d", cycle, round, wq);
    for (int tb_num = 0; tb_num < 6; tb_num++) begin
      int ctx = $urandom_range(0, 2);
      int row = 1 + ctx;
      int cbs = $urandom_range(1, 4);
      for (int n = 0; n < cbs; n++) begin
        make_cb(d, ctx, n == 0, n == cbs - 1, (n == cbs - 1 && n > 0) ? $urandom_range(0, 2) : 0);
        program_job(d.tag, 5);
        prog_rdm_delay[d.tag] = $urandom_range(0, 200);
        prog_dec_delay[d.tag] = $urandom_range(0, 300);
        prog_out_delay[d.tag] = $urandom_range(0, 30);
        submit(d, row, pasid_of_row[row], row & 1, $urandom_range(0, 1) ? 1 : 6, tag, accepted);
      end
    end
    repeat ($urandom_range(100, 600)) @(posedge clk);

    // Let the checks empty, so that every dispatched job is valid or not before the abort
    dispatch_hold = 1;
    while (disp_busy || disp_enc_busy) @(posedge clk);
    repeat (60) @(posedge clk);
    foreach (job_desc[t]) begin
      if (job_wq[t] == wq && !job_retired[t]) job_may_abort[t] = 1;
    end
    run_command_start(CMD_OP_ABORT, 1, wq);
    repeat (4) @(posedge clk);
    dispatch_hold = 0;
    run_command_wait(CMD_OP_ABORT, 1, wq);
    run_command(CMD_OP_RELEASE, 0, 0);
  end
  wait_quiet();
  $display("[%0d] ctx_abort: %0d folds, %0d settles, %0d context reads, %0d aborted records",
           cycle, ctx_folds, ctx_settles, ctx_reads, tally_aborted);
  expect_true("aborted records", tally_aborted > 0);
  expect_true("context reads", ctx_reads > 5);
endtask

// CBs that an abort ends at dispatch. A work-queue abort leaves the context
// rules in force for a CB that passes its checks, a row abort opens nothing.
int queued_mid_hits = 0;
int queued_last_cycle_closes = 0;
bit check_busy_before = 0;
bit check_hit_before = 0;
bit check_close_before = 0;

// Count checks that an abort hit part-way through. The checks are idle for
// at least one cycle between jobs, so a rise of the hit while they stay busy
// belongs to one job.
always @(posedge clk) begin
  if (rst_n) begin
    if (check_busy_before && !check_hit_before && u_job.u_check.busy && u_job.check_hit)
      queued_mid_hits++;
    if (check_close_before && u_job.u_check.out_valid) queued_last_cycle_closes++;
    check_busy_before  <= u_job.u_check.busy;
    check_hit_before   <= u_job.check_hit;
    check_close_before <= u_job.u_check.busy && u_job.u_check.close_valid &&
        (u_job.u_check.close_handle == u_job.u_check.handle);
  end
end

task automatic expect_record(string what, int unsigned tag, int status, int code = 0);
  expect_true($sformatf("%s (tag %0d) has its record", what, tag), record_seen.exists(tag));
  if (!record_seen.exists(tag)) return;
  expect_eq($sformatf("%s (tag %0d) status", what, tag), status, record_seen[tag][7:0]);
  expect_eq($sformatf("%s (tag %0d) check code", what, tag), code, record_seen[tag][15:8]);
endtask

// Abort a target while one CB waits in the queue, then let the CB dispatch
task automatic abort_queued_cb(desc_t d, int row, int wq, bit is_wq, output int unsigned tag);
  int index = is_wq ? wq : row;
  dispatch_hold = 1;
  while (disp_busy || disp_enc_busy) @(posedge clk);
  send(d, row, wq, tag);
  run_command_start(CMD_OP_ABORT, is_wq, index);
  while (!blk_valid) @(posedge clk);
  dispatch_hold = 0;
  while (!job_seq.exists(tag)) @(posedge clk);
  expect_true($sformatf("tag %0d dispatched during the abort", tag), job_must_abort[tag]);
  run_command_wait(CMD_OP_ABORT, is_wq, index);
  run_command(CMD_OP_RELEASE, 0, 0);
endtask

// Start an abort and let the held queue go, the queue lead cycles ahead
task automatic abort_near_dispatch(bit is_wq, int index, int lead);
  fork
    begin
      if (lead > 0) repeat (lead) @(posedge clk);
      run_command_start(CMD_OP_ABORT, is_wq, index);
    end
    begin
      if (lead < 0) repeat (-lead) @(posedge clk);
      dispatch_hold = 0;
    end
  join
endtask

task automatic wait_dispatched(int unsigned tag);
  while (!job_seq.exists(tag)) @(posedge clk);
endtask

task automatic test_ctx_queued();
  int unsigned first_tag;
  int unsigned middle_tag;
  int unsigned last_tag;
  int unsigned next_first;
  int unsigned next_last;
  desc_t d;
  rdm_ready_pct = 100;
  dec_ready_pct = 100;

  // Work-queue abort of a queued first CB opens its context
  $display("[%0d] ctx_queued: work-queue abort of a queued first CB", cycle);
  make_cb(d, 10, 1, 0);
  abort_queued_cb(d, 2, 1, 1, first_tag);
  make_cb(d, 10, 0, 0);
  send(d, 2, 2, middle_tag);
  make_cb(d, 10, 0, 1);
  send(d, 2, 2, last_tag);
  wait_quiet();
  expect_record("aborted first CB", first_tag, ST_ABORTED);
  expect_record("middle CB after it", middle_tag, ST_OK);
  expect_record("last CB after it", last_tag, ST_OK);

  // Work-queue abort of a queued last CB closes its context
  $display("[%0d] ctx_queued: work-queue abort of a queued last CB", cycle);
  make_cb(d, 11, 1, 0);
  send(d, 2, 2, first_tag);
  make_cb(d, 11, 0, 0);
  send(d, 2, 2, middle_tag);
  wait_dispatched(middle_tag);
  make_cb(d, 11, 0, 1);
  abort_queued_cb(d, 2, 1, 1, last_tag);
  make_cb(d, 11, 1, 0);
  send(d, 3, 3, next_first);
  make_cb(d, 11, 0, 1);
  send(d, 3, 3, next_last);
  wait_quiet();
  expect_record("first CB", first_tag, ST_OK);
  expect_record("middle CB", middle_tag, ST_OK);
  expect_record("aborted last CB", last_tag, ST_ABORTED);
  expect_record("first CB of another PASID", next_first, ST_OK);
  expect_record("last CB of another PASID", next_last, ST_OK);

  // A failing CB leaves the context as it was
  $display("[%0d] ctx_queued: work-queue abort of a queued first CB that fails a check", cycle);
  make_cb(d, 14, 1, 0);
  d.f1 = d.k;
  abort_queued_cb(d, 2, 1, 1, first_tag);
  make_cb(d, 14, 0, 1);
  send(d, 2, 2, last_tag);
  make_cb(d, 14, 1, 1);
  send(d, 3, 3, next_first);
  wait_quiet();
  expect_record("aborted first CB with a bad QPP", first_tag, ST_ABORTED);
  expect_record("last CB after it", last_tag, ST_DESC_ERROR, FIELD_TB_CTX);
  expect_record("single CB of another PASID", next_first, ST_OK);

  // Row abort of a queued first CB opens nothing
  $display("[%0d] ctx_queued: row abort of a queued first CB", cycle);
  make_cb(d, 12, 1, 0);
  abort_queued_cb(d, 1, 3, 0, first_tag);
  make_cb(d, 12, 0, 0);
  send(d, 1, 3, middle_tag);
  make_cb(d, 12, 1, 0);
  send(d, 4, 4, next_first);
  make_cb(d, 12, 0, 1);
  send(d, 4, 4, next_last);
  wait_quiet();
  expect_record("aborted first CB", first_tag, ST_ABORTED);
  expect_record("middle CB of the aborted row", middle_tag, ST_DESC_ERROR, FIELD_TB_CTX);
  expect_record("first CB of another PASID", next_first, ST_OK);
  expect_record("last CB of another PASID", next_last, ST_OK);

  // Row abort of a queued last CB: the abort closes the context
  $display("[%0d] ctx_queued: row abort of a queued last CB", cycle);
  make_cb(d, 13, 1, 0);
  send(d, 1, 4, first_tag);
  make_cb(d, 13, 0, 0);
  send(d, 1, 4, middle_tag);
  wait_dispatched(middle_tag);
  job_may_abort[first_tag] = 1;
  job_may_abort[middle_tag] = 1;
  make_cb(d, 13, 0, 1);
  abort_queued_cb(d, 1, 4, 0, last_tag);
  lgz_model_close_contexts(pasid_of_row[1]);
  make_cb(d, 13, 1, 0);
  send(d, 4, 4, next_first);
  make_cb(d, 13, 0, 1);
  send(d, 4, 4, next_last);
  wait_quiet();
  expect_record("aborted last CB", last_tag, ST_ABORTED);
  expect_record("first CB of another PASID", next_first, ST_OK);
  expect_record("last CB of another PASID", next_last, ST_OK);

  // Sweep the abort across the checks of a first CB
  $display("[%0d] ctx_queued: work-queue aborts across the checks of a first CB", cycle);
  for (int offset = 0; offset < 32; offset++) begin
    make_cb(d, 15, 1, 0);
    dispatch_hold = 1;
    while (disp_busy || disp_enc_busy) @(posedge clk);
    send(d, 2, 1, first_tag);
    job_may_abort[first_tag] = 1;
    abort_near_dispatch(1, 1, offset - 12);
    wait_dispatched(first_tag);
    run_command_wait(CMD_OP_ABORT, 1, 1);
    run_command(CMD_OP_RELEASE, 0, 0);
    make_cb(d, 15, 0, 1);
    send(d, 2, 2, last_tag);
    wait_quiet();
    expect_record($sformatf("last CB after an abort at offset %0d", offset), last_tag, ST_OK);
  end
  $display("[%0d] ctx_queued: %0d checks hit part-way by an abort", cycle, queued_mid_hits);
  expect_true("an abort hit a check part-way", queued_mid_hits > 0);

  // Sweep a row abort across the checks of a first CB of that row
  $display("[%0d] ctx_queued: row aborts across the checks of a first CB", cycle);
  for (int offset = 0; offset < 32; offset++) begin
    make_cb(d, 9, 1, 0);
    dispatch_hold = 1;
    while (disp_busy || disp_enc_busy) @(posedge clk);
    send(d, 1, 5, first_tag);
    job_may_abort[first_tag] = 1;
    abort_near_dispatch(0, 1, offset - 12);
    wait_dispatched(first_tag);
    run_command_wait(CMD_OP_ABORT, 0, 1);
    run_command(CMD_OP_RELEASE, 0, 0);
    lgz_model_close_contexts(pasid_of_row[1]);
    make_cb(d, 9, 1, 1);
    send(d, 4, 4, next_first);
    wait_quiet();
    expect_record($sformatf("single CB of another PASID after a row abort at offset %0d", offset),
                  next_first, ST_OK);
  end
  $display("[%0d] ctx_queued: %0d checks ended in the command cycle of their row's abort", cycle,
           queued_last_cycle_closes);
  expect_true("a check ended in the command cycle of its row's abort",
              queued_last_cycle_closes > 0);
endtask

// A work queue rebound to the other engine while a job of it still runs:
// records of the row and work queue stay in submission order
task automatic test_rebind();
  int unsigned long_tag;
  int unsigned enc_tag;
  int unsigned wrong_tag;
  desc_t d;
  $display("[%0d] rebind: a long decode job on row 1, work queue 3", cycle);
  d = small_desc();
  d.tag = next_tag++;
  program_job(d.tag, 0);
  prog_dec_delay[d.tag] = 3000;
  send(d, 1, 3, long_tag);
  while (!job_in_core.exists(long_tag)) @(posedge clk);

  // The same row and work queue, now served by the encoder
  d = small_enc_desc();
  d.tag = next_tag++;
  program_job(d.tag, 0);
  prog_enc_delay[d.tag] = 5;
  send(d, 1, 3, enc_tag);
  d = small_desc();
  d.tag = next_tag++;
  program_job(d.tag, 0);
  port_force = 1;
  send(d, 1, 3, wrong_tag);
  port_force = -1;

  // Other flows on the encoder pass the long job
  for (int n = 0; n < 6; n++) send_job(small_enc_desc(), 0, 4, 7);
  wait_quiet();
  $display("[%0d] rebind: records %0d, %0d and %0d of the flow", cycle, record_index[long_tag],
           record_index[enc_tag], record_index[wrong_tag]);
  expect_true("the encode job's record after the long job's",
              record_index[enc_tag] > record_index[long_tag]);
  expect_true("the refused descriptor's record after the encode job's",
              record_index[wrong_tag] > record_index[enc_tag]);
  expect_true("encode jobs of other flows passed the long job", records_crossed > 0);
endtask

// Validation code 14 and the pr field of FAULT records
task automatic test_pr_validate();
  int unsigned tag;
  int unsigned first_tag;
  desc_t d;
  int bad;
  cfg_wq_pr_enable <= 8'b1010_0101;
  repeat (2) @(posedge clk);

  $display("[%0d] pr_validate: block_on_fault on work queues with and without pr_enable", cycle);
  for (int n = 0; n < 96; n++) begin
    d = (n % 3 == 2) ? small_enc_desc() : small_desc();
    d.block_on_fault = (n % 4 != 3);
    d.tag = next_tag++;

    // Fail an earlier check on some jobs, which then keeps its own code
    bad = (n / 8) % 4;
    if (bad == 1) d.e = 0;
    else if (bad == 2) d.rsvd[32*$urandom_range(0, 7)+:32] = $urandom() | 32'h8000_0000;
    else if (bad == 3 && d.opcode == OP_DECODE) d.f1 = d.k;
    program_job(d.tag, 20);
    send(d, 1 + n % ROWS_USED, n % 8, tag);
  end
  wait_quiet();
  $display("[%0d] pr_validate: %0d jobs refused with code 14", cycle, pr_refusals);
  expect_true("jobs refused with code 14", pr_refusals >= 9);

  // A first CB refused by check 14 leaves its context closed, so the last CB
  // after it fails check 12
  $display("[%0d] pr_validate: a refused first CB opens no context", cycle);
  make_cb(d, 7, 1, 0);
  d.block_on_fault = 1;
  send(d, 1, 1, first_tag);
  make_cb(d, 7, 0, 1);
  send(d, 1, 1, tag);
  wait_quiet();
  expect_record("refused first CB", first_tag, ST_DESC_ERROR, FIELD_PR);
  expect_record("last CB after it", tag, ST_DESC_ERROR, FIELD_TB_CTX);

  // A first CB allowed on a pr_enable work queue opens it as usual
  make_cb(d, 7, 1, 0);
  d.block_on_fault = 1;
  send(d, 1, 2, first_tag);
  make_cb(d, 7, 0, 1);
  d.block_on_fault = 1;
  send(d, 1, 2, tag);
  wait_quiet();
  expect_record("allowed first CB", first_tag, ST_OK);
  expect_record("allowed last CB", tag, ST_OK);

  // FAULT records carry the outcome of each stream's page request
  $display("[%0d] pr_validate: pr field of FAULT records from every stream", cycle);
  for (int n = 0; n < 48; n++) begin
    d = (n % 3 == 2) ? small_enc_desc() : small_desc();
    d.block_on_fault = 1;
    d.tag = next_tag++;
    program_job(d.tag, 0);
    prog_rdm_pr[d.tag] = n % 4;
    prog_dec_pr[d.tag] = n % 4;
    prog_enc_pr[d.tag] = n % 4;
    case ((n / 4) % 4)
      0: prog_rdm_status[d.tag] = DMA_FAULT;
      1: prog_dec_status[d.tag] = DMA_FAULT;
      2: prog_enc_status[d.tag] = DMA_FAULT;
      default: begin
        prog_rdm_status[d.tag] = DMA_BUS_ERROR;
        prog_enc_status[d.tag] = DMA_BUS_ERROR;
      end
    endcase
    send(d, 1 + n % ROWS_USED, 0, tag);
  end
  wait_quiet();
  expect_true("FAULT records", tally_fault > 20);
  cfg_wq_pr_enable <= '0;
endtask

// A last CB and a HARQ retransmission wait in the table behind a long
// fill, and later jobs that depend on nothing pass them
task automatic pass_case(bit harq);
  int unsigned first_tag;
  int unsigned wait_tag;
  int unsigned tag;
  int unsigned free_tags[$];
  int records_before;
  longint image = 64'h0005_0000;
  desc_t d;
  $display("[%0d] wait_pass: %s behind a fill of 1,500 cycles", cycle,
           harq ? "a HARQ retransmission" : "a last CB");
  if (harq) begin
    d = small_desc();
    d.harq_out = 1;
    d.harq_addr = image;
    d.tag = next_tag++;
    program_job(d.tag, 0);
  end else begin
    make_cb(d, 11, 1, 0);
  end
  prog_rdm_delay[d.tag] = 1500;
  send_on(d, 1, 2, 0, first_tag);
  steer_release();

  // The job that must wait
  if (harq) begin
    d = small_desc();
    d.harq_in  = 1;
    d.harq_out = 1;
    d.harq_addr = image + 64;
    d.tag = next_tag++;
    program_job(d.tag, 0);
  end else begin
    make_cb(d, 11, 0, 1, 2);
  end
  send(d, 1, 2, wait_tag);

  // Jobs that depend on nothing: plain jobs, and with HARQ the same image
  // under another PASID and a disjoint image of the same PASID
  records_before = records_seen;
  for (int n = 0; n < 6; n++) begin
    d = small_desc();
    d.tag = next_tag++;
    program_job(d.tag, 0);
    if (harq && n < 2) begin
      d.harq_in = 1;
      d.harq_out = 1;
      d.harq_addr = (n == 0) ? image : image + 64'h10_0000;
    end
    prog_dec_delay[d.tag] = 20;
    send(d, (harq && n == 1) ? 1 : 2 + n % (ROWS_USED - 1), 3, tag);
    free_tags.push_back(tag);
  end
  // With one pipeline the long fill holds the only rate dematcher, and the
  // wait reference checks each later fill
  if (DEC_NUM > 1) begin
    while (!job_pipe.exists(free_tags[$]) && rdm_cur_tag[0] == first_tag) @(posedge clk);
    repeat (20) @(posedge clk);
    expect_true("the waiting job has not started its fill", !job_pipe.exists(wait_tag));
    foreach (free_tags[n]) begin
      expect_true($sformatf("independent tag %0d started its fill", free_tags[n]),
                  job_pipe.exists(free_tags[n]));
    end
    while (records_seen - records_before < free_tags.size() && rdm_cur_tag[0] == first_tag)
      @(posedge clk);
    expect_true("the long fill still runs", rdm_cur_tag[0] == first_tag);
    foreach (free_tags[n]) begin
      expect_true($sformatf("independent tag %0d has its record while the long fill runs",
                            free_tags[n]), job_retired[free_tags[n]]);
    end
  end
  wait_quiet();
  expect_true("the waiting job decoded", job_in_core.exists(wait_tag));
  if (harq)
    expect_true("the retransmission filled after the first job finished with the image",
                first_offer_cycle[wait_tag] > image_done_cycle[first_tag]);
  else
    expect_true("the last CB filled after the first CB ended",
                first_offer_cycle[wait_tag] > done_cycle[first_tag]);
endtask

// A job that passes a waiting one and fills first on a pipeline decodes
// first there, also when the waiting job then fills the other buffer
task automatic fill_order_case();
  int unsigned first_tag;
  int unsigned wait_tag;
  int unsigned pass_tag;
  desc_t d;
  $display("[%0d] wait_pass: fill order on pipeline 0 after a pass", cycle);
  pipe_dec_hold[0] = 1;
  d = small_desc();
  d.harq_out = 1;
  d.harq_addr = 64'h0009_0000;
  d.tag = next_tag++;
  program_job(d.tag, 0);
  prog_rdm_delay[d.tag] = 300;
  send_on(d, 1, 2, 1, first_tag);
  steer_to(0);
  d = small_desc();
  d.harq_in = 1;
  d.harq_out = 1;
  d.harq_addr = 64'h0009_0000;
  d.tag = next_tag++;
  program_job(d.tag, 0);
  send(d, 1, 2, wait_tag);
  d = small_desc();
  d.tag = next_tag++;
  program_job(d.tag, 0);
  send(d, 2, 3, pass_tag);
  wait_rdm_start(pass_tag);
  wait_rdm_start(wait_tag, 2000);
  repeat (20) @(posedge clk);
  expect_eq("pipeline of the passing job", 0, job_pipe.exists(pass_tag) ? job_pipe[pass_tag] : -1);
  expect_eq("pipeline of the waiting job", 0, job_pipe.exists(wait_tag) ? job_pipe[wait_tag] : -1);
  expect_true("the passing job filled first",
              first_offer_cycle[pass_tag] < first_offer_cycle[wait_tag]);
  pipe_dec_hold[0] = 0;
  while (!job_in_core.exists(pass_tag) && !job_in_core.exists(wait_tag)) @(posedge clk);
  expect_true("the passing job decodes first on pipeline 0",
              job_in_core.exists(pass_tag) && !job_in_core.exists(wait_tag));
  steer_release();
  wait_quiet();
endtask

task automatic test_wait_pass();
  rdm_ready_pct = 100;
  dec_ready_pct = 100;
  pass_case(0);
  pass_case(1);
  if (DEC_NUM > 1) fill_order_case();

  // Random HARQ jobs of two PASIDs on four images, with faults and aborts of
  // nothing, checked by the wait reference at every fill
  $display("[%0d] wait_pass: 200 random jobs on shared images and contexts", cycle);
  rdm_ready_pct = 60;
  dec_ready_pct = 60;
  for (int n = 0; n < 200; n++) begin
    desc_t d;
    int unsigned tag;
    int kind = $urandom_range(0, 3);
    if (kind == 0) begin
      make_cb(d, n % 2, 1, 0);
    end else if (kind == 1) begin
      make_cb(d, n % 2, 0, 1, $urandom_range(0, 2));
    end else begin
      d = small_desc();
      d.tag = next_tag++;
      d.harq_in = $urandom_range(0, 1);
      d.harq_out = $urandom_range(0, 1);
      d.harq_addr = 64'h0007_0000 + 64'h2000 * $urandom_range(0, 3) + $urandom_range(0, 255);
    end
    program_job(d.tag, 5);
    prog_rdm_delay[d.tag] = $urandom_range(0, 120);
    prog_dec_delay[d.tag] = $urandom_range(0, 80);
    send(d, 1 + $urandom_range(0, 1), $urandom_range(0, 7), tag);
  end
  wait_quiet();
  $display("[%0d] wait_pass: %0d fills after a wait, %0d passes of a waiting job", cycle,
           waits_seen, passes_seen);
  expect_true("jobs waited", waits_seen > 20);
  // One pipeline passes a waiting job only while its single rate dematcher
  // is free, so fewer passes are required there
  expect_true("jobs passed waiting ones", passes_seen > ((DEC_NUM > 1) ? 20 : 3));
endtask

// No assignment to a pipeline that waits for a page, no encode start while
// the encoder waits for one
task automatic pr_wait_step(string what, int expected_pipe);
  int unsigned tag;
  desc_t d = small_desc();
  d.tag = next_tag++;
  program_job(d.tag, 0);
  send(d, 1, 0, tag);
  if (expected_pipe < 0) begin
    repeat (300) @(posedge clk);
    expect_true($sformatf("%s: no fill", what), !job_pipe.exists(tag));
    return;
  end
  wait_rdm_start(tag);
  expect_eq($sformatf("%s: pipeline of tag %0d", what, tag), expected_pipe,
            job_pipe.exists(tag) ? job_pipe[tag] : -1);
endtask

task automatic test_pr_wait();
  int unsigned tag;
  int enc_takes;
  rdm_ready_pct = 100;
  dec_ready_pct = 100;
  $display("[%0d] pr_wait: pipelines that wait for a page", cycle);
  pipe_rdm_pr_wait[0] = 1'b1;
  if (DEC_NUM > 1) begin
    pr_wait_step("rate dematcher 0 waits", 1);
    pr_wait_step("rate dematcher 0 still waits", 1);
    pipe_dec_pr_wait[1] = 1'b1;
    pr_wait_step("rate dematcher 0 and core 1 wait", -1);
    pipe_rdm_pr_wait[0] = 1'b0;
    wait_rdm_start(next_tag - 1);
    expect_eq("pipeline after rate dematcher 0 resumes", 0, job_pipe[next_tag-1]);
    pipe_dec_pr_wait[0] = 1'b1;
    pipe_dec_pr_wait[1] = 1'b0;
    pr_wait_step("core 0 waits", 1);
    pipe_dec_pr_wait[0] = 1'b0;
  end else begin
    pr_wait_step("rate dematcher waits", -1);
    pipe_rdm_pr_wait[0] = 1'b0;
    pipe_dec_pr_wait[0] = 1'b1;
    repeat (300) @(posedge clk);
    expect_true("core waits: no fill", !job_pipe.exists(next_tag - 1));
    pipe_dec_pr_wait[0] = 1'b0;
    wait_rdm_start(next_tag - 1);
  end
  wait_quiet();

  $display("[%0d] pr_wait: the encoder waits for a page", cycle);
  enc_pr_wait = 1'b1;
  enc_takes = enc_starts_seen;
  send_job(small_enc_desc(), 0);
  repeat (300) @(posedge clk);
  expect_eq("encode starts while the encoder waits", enc_takes, enc_starts_seen);
  enc_pr_wait = 1'b0;
  wait_quiet();
  expect_eq("encode starts after the wait", enc_takes + 1, enc_starts_seen);

  // Random waits on every pipeline and the encoder under traffic
  $display("[%0d] pr_wait: random page waits under traffic", cycle);
  fork
    begin
      mixed_traffic(150);
      wait_quiet();
    end
    begin
      repeat (5) @(posedge clk);
      while (sub_q.size() > 0 || sub_enc_q.size() > 0 || disp_q.size() > 0 || disp_enc_q.size() > 0) begin
        repeat ($urandom_range(5, 80)) @(posedge clk);
        for (int p = 0; p < DEC_NUM; p++) begin
          pipe_rdm_pr_wait[p] = ($urandom_range(0, 3) == 0);
          pipe_dec_pr_wait[p] = ($urandom_range(0, 3) == 0);
        end
        enc_pr_wait = ($urandom_range(0, 3) == 0);
      end
      for (int p = 0; p < DEC_NUM; p++) begin
        pipe_rdm_pr_wait[p] = 1'b0;
        pipe_dec_pr_wait[p] = 1'b0;
      end
      enc_pr_wait = 1'b0;
    end
  join
endtask

// Page request pools: entries of pr_enable work queues per engine
task automatic pool_fill(int jobs, int wq, bit enc);
  int unsigned tag;
  desc_t d;
  for (int n = 0; n < jobs; n++) begin
    d = enc ? small_enc_desc() : small_desc();
    d.tag = next_tag++;
    program_job(d.tag, 0);
    if (enc) begin
      port_force = 1;
      send(d, 1 + n % ROWS_USED, wq, tag);
      port_force = -1;
    end else begin
      send(d, 1 + n % ROWS_USED, wq, tag);
    end
  end
endtask

function automatic int queued_on(int wq);
  int count = 0;
  foreach (sub_q[n]) count += (job_wq[sub_q[n]] == wq);
  foreach (sub_enc_q[n]) count += (job_wq[sub_enc_q[n]] == wq);
  return count;
endfunction

task automatic test_pr_pool();
  rdm_ready_pct = 0;
  dec_ready_pct = 0;
  enc_ready_pct = 0;
  cfg_wq_pr_enable <= 8'b0010_0110;
  cfg_pr_pool_dec <= 3;
  cfg_pr_pool_enc <= 2;
  repeat (2) @(posedge clk);
  pool_ref_max = '{0, 0};
  pool_excused_takes = '{0, 0};

  $display("[%0d] pr_pool: engines stalled, pools of 3 and 2", cycle);
  pool_fill(6, 1, 0);
  pool_fill(6, 0, 0);
  pool_fill(4, 2, 0);
  pool_fill(4, 5, 1);
  pool_fill(3, 4, 1);
  repeat (600) @(posedge clk);
  $display("[%0d] pr_pool: %0d and %0d pool entries, %0d and %0d jobs queued", cycle,
           pool_ref[0], pool_ref[1], sub_q.size(), sub_enc_q.size());
  expect_eq("decoder pool entries", 3, pool_ref[0]);
  expect_eq("encoder pool entries", 2, pool_ref[1]);
  expect_true("decoder pool full", dec_pr_full);
  expect_true("encoder pool full", enc_pr_full);
  expect_eq("jobs of other work queues dispatched", 0, queued_on(0) + queued_on(4));
  expect_eq("decoder jobs of pr_enable work queues held back", 7, queued_on(1) + queued_on(2));

  // Lower the pools below the counts: no job was chosen before the change,
  // so nothing more is taken and the counts only fall as the engines run
  $display("[%0d] pr_pool: pools lowered to 1 with the engines running", cycle);
  cfg_pr_pool_dec <= 1;
  cfg_pr_pool_enc <= 1;
  repeat (50) @(posedge clk);
  expect_eq("decoder pool entries after lowering", 3, pool_ref[0]);
  rdm_ready_pct = 100;
  dec_ready_pct = 100;
  enc_ready_pct = 100;
  while (pool_ref[0] > 1 || pool_ref[1] > 1) @(posedge clk);
  pool_ref_max = '{pool_ref[0], pool_ref[1]};
  wait_quiet();
  expect_true("decoder pool stayed at 1 once reached", pool_ref_max[0] <= 1);
  expect_true("encoder pool stayed at 1 once reached", pool_ref_max[1] <= 1);

  // Raise the pools: more jobs of pr_enable work queues are held at once
  $display("[%0d] pr_pool: pools raised to 14 with the engines stalled", cycle);
  rdm_ready_pct = 0;
  dec_ready_pct = 0;
  enc_ready_pct = 0;
  cfg_pr_pool_dec <= 14;
  cfg_pr_pool_enc <= 14;
  pool_ref_max = '{0, 0};
  pool_fill(8, 1, 0);
  pool_fill(3, 5, 1);
  repeat (600) @(posedge clk);
  expect_eq("decoder pool entries after raising", 8, pool_ref[0]);
  expect_eq("encoder pool entries after raising", 3, pool_ref[1]);
  rdm_ready_pct = 100;
  dec_ready_pct = 100;
  enc_ready_pct = 100;
  wait_quiet();
  $display("[%0d] pr_pool: full %0d and %0d cycles", cycle, pool_full_cycles[0],
           pool_full_cycles[1]);
  expect_eq("decoder takes at a full pool", 0, pool_excused_takes[0]);
  expect_eq("encoder takes at a full pool", 0, pool_excused_takes[1]);
  cfg_wq_pr_enable <= '0;
  cfg_pr_pool_dec <= PR_POOL_RESET;
  cfg_pr_pool_enc <= PR_POOL_RESET;
endtask

// Wait for a descriptor of a work queue that waits at the decoder port
task automatic wait_port_held(int wq, string what, output bit held);
  held = 0;
  for (int n = 0; n < 400 && !held; n++) begin
    @(posedge clk);
    held = dec_disp_valid && !dec_disp_ready && (dec_disp_wq == wq);
  end
  expect_true($sformatf("%s: a wq %0d descriptor waits at the decoder port", what, wq), held);
endtask

// Wait for the decoder port to take what it holds
task automatic wait_port_taken(string what, int limit);
  int waited = 0;
  while (dec_disp_valid && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  $display("[%0d] %s: waited %0d cycles, descriptor still at the port: %0d", cycle, what, waited,
           dec_disp_valid);
  expect_true($sformatf("%s: the held descriptor was taken within %0d cycles", what, limit),
              !dec_disp_valid);
endtask

// A change that fills the pool under a descriptor already at the port
task automatic test_pr_pool_lower();
  bit held;
  int count_at_change;
  rdm_ready_pct = 0;
  dec_ready_pct = 0;
  enc_ready_pct = 0;
  cfg_wq_pr_enable <= 8'b0000_0010;
  cfg_pr_pool_dec <= 3;
  repeat (2) @(posedge clk);
  pool_excused_takes = '{0, 0};

  // Lower the pool while the third page request job waits at the port
  $display("[%0d] pr_pool_lower: pool of 3, engines stalled", cycle);
  pool_fill(1, 1, 0);
  repeat (100) @(posedge clk);
  expect_eq("decoder pool entries before the burst", 1, pool_ref[0]);
  dispatch_hold = 1;
  pool_fill(2, 1, 0);
  dispatch_hold = 0;
  wait_port_held(1, "pr_pool_lower", held);
  count_at_change = pool_ref[0];
  cfg_pr_pool_dec <= 1;
  @(posedge clk);
  $display("[%0d] pr_pool_lower: pool lowered to 1 with %0d entries and a wq 1 descriptor at the port",
           cycle, count_at_change);
  expect_eq("decoder pool entries when the pool was lowered", 2, count_at_change);
  expect_true("decoder pool full after lowering", dec_pr_full);
  wait_port_taken("pr_pool_lower", 100);
  repeat (20) @(posedge clk);
  expect_eq("decoder pool entries after the take", 3, pool_ref[0]);
  expect_eq("takes excused by the lowered pool", 1, pool_excused_takes[0]);

  // Let other work queues pass while later page request jobs wait
  pool_fill(1, 1, 0);
  pool_fill(2, 0, 0);
  pool_fill(1, 3, 0);
  repeat (400) @(posedge clk);
  $display("[%0d] pr_pool_lower: %0d pool entries, %0d jobs of wq 1 and %0d of wq 0 and 3 queued",
           cycle, pool_ref[0], queued_on(1), queued_on(0) + queued_on(3));
  expect_eq("jobs of other work queues dispatched", 0, queued_on(0) + queued_on(3));
  expect_eq("page request job held back", 1, queued_on(1));
  expect_eq("decoder pool entries while held back", 3, pool_ref[0]);

  // Run the engines: the count only falls until it is below the pool
  rdm_ready_pct = 100;
  dec_ready_pct = 100;
  enc_ready_pct = 100;
  while (pool_ref[0] > 1) @(posedge clk);
  pool_ref_max = '{pool_ref[0], pool_ref[1]};
  wait_quiet();
  expect_true("decoder pool stayed at 1 once reached", pool_ref_max[0] <= 1);
  expect_eq("takes excused after the pool was lowered", 1, pool_excused_takes[0]);

  // Set pr_enable of a work queue while its descriptor waits at the port
  $display("[%0d] pr_pool_lower: pool of 1, pr_enable set with a wq 0 descriptor at the port", cycle);
  rdm_ready_pct = 0;
  dec_ready_pct = 0;
  enc_ready_pct = 0;
  pool_fill(1, 1, 0);
  repeat (100) @(posedge clk);
  expect_eq("decoder pool entries before pr_enable", 1, pool_ref[0]);
  dispatch_hold = 1;
  pool_fill(2, 0, 0);
  dispatch_hold = 0;
  wait_port_held(0, "pr_pool_lower", held);
  cfg_wq_pr_enable <= 8'b0000_0011;
  @(posedge clk);
  wait_port_taken("pr_pool_lower", 100);
  repeat (20) @(posedge clk);
  expect_eq("decoder pool entries after pr_enable", 2, pool_ref[0]);
  expect_eq("takes excused by pr_enable", 2, pool_excused_takes[0]);
  pool_fill(1, 0, 0);
  pool_fill(1, 3, 0);
  repeat (400) @(posedge clk);
  expect_eq("job of a work queue without pr_enable dispatched", 0, queued_on(3));
  expect_eq("job of the newly enabled work queue held back", 1, queued_on(0));
  rdm_ready_pct = 100;
  dec_ready_pct = 100;
  enc_ready_pct = 100;
  while (pool_ref[0] > 1) @(posedge clk);
  pool_ref_max = '{pool_ref[0], pool_ref[1]};
  wait_quiet();
  expect_true("decoder pool stayed at 1 after pr_enable", pool_ref_max[0] <= 1);
  expect_eq("takes excused in the test", 2, pool_excused_takes[0]);
  cfg_wq_pr_enable <= '0;
  cfg_pr_pool_dec <= PR_POOL_RESET;
  cfg_pr_pool_enc <= PR_POOL_RESET;
endtask

// Pick the test
initial begin
  if (!$value$plusargs("test=%s", test_name)) test_name = "order";
  $display("[0] test %s, %0d decoder pipelines", test_name, DEC_NUM);
  reset_all();
  init_done = 1'b1;
  case (test_name)
    "regs": begin
      init_done = 1'b0;
      test_regs();
    end
    "stats": test_stats();
    "validate": test_validate();
    "kscan": test_kscan();
    "order": test_order();
    "ctx": test_ctx();
    "abort_row": test_block(CMD_OP_ABORT, 0);
    "abort_wq": test_block(CMD_OP_ABORT, 1);
    "drain_row": test_block(CMD_OP_DRAIN, 0);
    "drain_wq": test_block(CMD_OP_DRAIN, 1);
    "recfault": test_recfault();
    "errlog": test_errlog();
    "reset": test_reset();
    "enc_validate": test_enc_validate();
    "enc_mixed": test_enc_mixed();
    "enc_share": test_enc_share();
    "enc_abort_row": test_enc_block(CMD_OP_ABORT, 0);
    "enc_abort_wq": test_enc_block(CMD_OP_ABORT, 1);
    "enc_drain_wq": test_enc_block(CMD_OP_DRAIN, 1);
    "enc_reset": test_enc_reset();
    "flow_retire": test_flow_retire();
    "ctx_pipes": test_ctx_pipes();
    "dr12_wq": test_dr12(1);
    "dr12_row": test_dr12(0);
    "full_table": test_full_table();
    "assign": test_assign();
    "pipe_choice": test_pipe_choice();
    "pipe_clear": test_pipe_clear();
    "ctx_abort": test_ctx_abort();
    "rebind": test_rebind();
    "ctx_queued": test_ctx_queued();
    "pr_validate": test_pr_validate();
    "wait_pass": test_wait_pass();
    "pr_wait": test_pr_wait();
    "pr_pool": test_pr_pool();
    "bof_pipe": test_bof_pipe();
    "pr_pool_lower": test_pr_pool_lower();
    default: $fatal(1, "unknown test %s", test_name);
  endcase
  finish_test();
end

// A pipeline that holds a block_on_fault job takes no other job until that
// job's decode has ended
longint bof_fill_cycle[int unsigned];
bit bof_watch = 0;

always @(posedge clk) begin
  if (rst_n && bof_watch) begin
    for (int p = 0; p < DEC_NUM; p++) begin
      if (rdm_start_valid[p] && rdm_start_ready[p])
        bof_fill_cycle[rdm_start_desc[p*DESC_W+192+:32]] = cycle;
    end
  end
end

task automatic bof_later_jobs(int count, ref int unsigned tags[$]);
  int unsigned tag;
  desc_t d;
  for (int n = 0; n < count; n++) begin
    d = small_desc();
    d.tag = next_tag++;
    program_job(d.tag, 0);
    prog_rdm_delay[d.tag] = $urandom_range(5, 30);
    prog_dec_delay[d.tag] = $urandom_range(5, 30);
    prog_out_delay[d.tag] = $urandom_range(0, 10);
    send(d, 1 + n % ROWS_USED, 1 + n % 3, tag);
    tags.push_back(tag);
  end
endtask

task automatic test_bof_pipe();
  int unsigned held;
  int unsigned plain;
  int unsigned tag;
  int unsigned later[$];
  int on_other;
  desc_t d;
  rdm_ready_pct = 100;
  dec_ready_pct = 100;
  cfg_wq_pr_enable <= 8'b0000_0001;
  bof_watch = 1;
  repeat (2) @(posedge clk);

  // Fill a block_on_fault job on pipeline 0 with a long decode
  $display("[%0d] bof_pipe: block_on_fault job on pipeline 0, later jobs of other queues",
           cycle);
  d = small_desc();
  d.block_on_fault = 1;
  d.tag = next_tag++;
  program_job(d.tag, 0);
  prog_rdm_delay[d.tag] = 20;
  prog_dec_delay[d.tag] = 900;
  prog_out_delay[d.tag] = 60;
  send_on(d, 1, 0, 0, held);
  steer_release();

  // Send later jobs while it decodes; pipeline 0 keeps a free buffer and a
  // ready rate dematcher throughout
  bof_later_jobs(8, later);
  while (!done_cycle.exists(held)) @(posedge clk);
  $display("[%0d] bof_pipe: tag %0d filled at %0d, decode done at %0d", cycle, held,
           bof_fill_cycle[held], done_cycle[held]);
  on_other = 0;
  foreach (later[n]) begin
    tag = later[n];
    if (!bof_fill_cycle.exists(tag) || bof_fill_cycle[tag] > done_cycle[held]) continue;
    expect_true($sformatf("tag %0d filled on pipeline %0d at %0d, before the decode done of tag %0d",
                          tag, job_pipe[tag], bof_fill_cycle[tag], held), job_pipe[tag] != 0);
    on_other++;
  end
  $display("[%0d] bof_pipe: %0d of %0d later jobs filled during the decode", cycle, on_other,
           later.size());
  if (DEC_NUM > 1) expect_eq("later jobs filled on pipeline 1 during the decode", later.size(),
                             on_other);
  else expect_eq("later jobs filled during the decode", 0, on_other);
  wait_quiet();
  foreach (later[n])
    expect_true($sformatf("later tag %0d filled", later[n]), bof_fill_cycle.exists(later[n]));

  // The pipeline takes jobs again once the block_on_fault job has ended
  steer_to(0);
  d = small_desc();
  d.tag = next_tag++;
  program_job(d.tag, 0);
  send_on(d, 1, 1, 0, tag);
  steer_release();
  wait_quiet();

  // A block_on_fault job may go to a pipeline that holds only other jobs
  $display("[%0d] bof_pipe: block_on_fault job behind a plain decode on pipeline 0", cycle);
  d = small_desc();
  d.tag = next_tag++;
  program_job(d.tag, 0);
  prog_dec_delay[d.tag] = 400;
  send_on(d, 1, 1, 0, plain);
  d = small_desc();
  d.block_on_fault = 1;
  d.tag = next_tag++;
  program_job(d.tag, 0);
  prog_dec_delay[d.tag] = 200;
  send_on(d, 2, 0, 0, held);
  expect_true($sformatf("tag %0d filled while plain tag %0d decodes", held, plain),
              !done_cycle.exists(plain));
  steer_release();
  wait_quiet();

  // Aborted or failed block_on_fault jobs free their pipeline too
  $display("[%0d] bof_pipe: failed block_on_fault fills and decodes", cycle);
  for (int n = 0; n < 4; n++) begin
    d = small_desc();
    d.block_on_fault = 1;
    d.tag = next_tag++;
    program_job(d.tag, 0);
    if (n % 2 == 0) prog_rdm_status[d.tag] = DMA_FAULT;
    else prog_dec_status[d.tag] = DMA_FAULT;
    send_on(d, 1, 0, 0, held);
    steer_release();
    wait_quiet();
    steer_to(0);
    d = small_desc();
    d.tag = next_tag++;
    program_job(d.tag, 0);
    send_on(d, 2, 1, 0, tag);
    steer_release();
    wait_quiet();
  end

  // Random traffic with block_on_fault on every other queue, checked by the
  // bound assertions
  $display("[%0d] bof_pipe: random traffic with block_on_fault jobs", cycle);
  cfg_wq_pr_enable <= 8'b0101_0101;
  rdm_ready_pct = 60;
  dec_ready_pct = 60;
  for (int n = 0; n < 120; n++) begin
    d = small_desc();
    d.tag = next_tag++;
    d.block_on_fault = (n % 3 == 0);
    program_job(d.tag, 5);
    prog_dec_delay[d.tag] = $urandom_range(0, 120);
    send(d, 1 + $urandom_range(0, ROWS_USED - 1), d.block_on_fault ? 2 * $urandom_range(0, 3) :
                                                                     $urandom_range(0, 7), tag);
  end
  wait_quiet();
  bof_watch = 0;
  cfg_wq_pr_enable <= '0;
  rdm_ready_pct = 100;
  dec_ready_pct = 100;
endtask
