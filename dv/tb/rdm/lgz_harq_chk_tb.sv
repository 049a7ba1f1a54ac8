// HARQ image order checker testbench

module lgz_harq_chk_tb;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic [1:0] start_valid = '0;
  logic [1:0] start_ready = '0;
  logic [7:0] start_job = '0;
  logic [1023:0] start_desc = '0;
  logic [39:0] start_pasid = '0;
  logic [1:0] done_valid = '0;
  logic [7:0] done_job = '0;
  logic [1:0] hrd_cmd_valid = '0;
  logic [1:0] hrd_cmd_ready = '0;
  logic [1:0] hrd_done_valid = '0;
  logic [3:0] hrd_done_status = '0;
  logic [1:0] hwr_cmd_valid = '0;
  logic [1:0] hwr_cmd_ready = '0;
  logic [1:0] hwr_done_valid = '0;
  int errors = 0;

  // Count the failures instead of stopping, since half of the cases break the rule on purpose
  lgz_harq_chk #(
      .PIPES (2),
      .REPORT(1'b0)
  ) u_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (start_valid),
      .start_ready    (start_ready),
      .start_job      (start_job),
      .start_desc     (start_desc),
      .start_pasid    (start_pasid),
      .done_valid     (done_valid),
      .done_job       (done_job),
      .hrd_cmd_valid  (hrd_cmd_valid),
      .hrd_cmd_ready  (hrd_cmd_ready),
      .hrd_done_valid (hrd_done_valid),
      .hrd_done_status(hrd_done_status),
      .hwr_cmd_valid  (hwr_cmd_valid),
      .hwr_cmd_ready  (hwr_cmd_ready),
      .hwr_done_valid (hwr_done_valid)
  );

  // A K=1024 image is 3084 bytes
  localparam longint IMAGE = 64'h0000_0002_0000_1000;
  localparam int K = 1024;
  localparam int IMAGE_LEN = 3 * K + 12;

  // Start a job on a pipeline with its HARQ flags and image
  task automatic start(int pipe, int job, int pasid, longint addr, bit harq_in, bit harq_out,
                       int k = K);
    logic [511:0] desc;
    desc = '0;
    desc[7:0] = 8'h01;
    desc[10] = harq_in;
    desc[11] = harq_out;
    desc[32+:13] = 13'(k);
    desc[320+:64] = addr;
    @(negedge clk);
    start_valid[pipe] <= 1'b1;
    start_ready[pipe] <= 1'b1;
    start_job[pipe*4+:4] <= 4'(job);
    start_desc[pipe*512+:512] <= desc;
    start_pasid[pipe*20+:20] <= 20'(pasid);
    @(negedge clk);
    start_valid[pipe] <= 1'b0;
    start_ready[pipe] <= 1'b0;
  endtask

  task automatic job_done(int pipe, int job);
    @(negedge clk);
    done_valid[pipe] <= 1'b1;
    done_job[pipe*4+:4] <= 4'(job);
    @(negedge clk);
    done_valid[pipe] <= 1'b0;
  endtask

  // Offer a command for a few cycles before it is taken, which counts once
  task automatic read_open(int pipe);
    @(negedge clk);
    hrd_cmd_valid[pipe] <= 1'b1;
    repeat (3) @(negedge clk);
    hrd_cmd_ready[pipe] <= 1'b1;
    @(negedge clk);
    hrd_cmd_valid[pipe] <= 1'b0;
    hrd_cmd_ready[pipe] <= 1'b0;
  endtask

  task automatic write_open(int pipe);
    @(negedge clk);
    hwr_cmd_valid[pipe] <= 1'b1;
    repeat (2) @(negedge clk);
    hwr_cmd_ready[pipe] <= 1'b1;
    @(negedge clk);
    hwr_cmd_valid[pipe] <= 1'b0;
    hwr_cmd_ready[pipe] <= 1'b0;
  endtask

  task automatic read_done(int pipe, logic [1:0] status = 2'd0);
    @(negedge clk);
    hrd_done_valid[pipe] <= 1'b1;
    hrd_done_status[pipe*2+:2] <= status;
    @(negedge clk);
    hrd_done_valid[pipe] <= 1'b0;
    hrd_done_status[pipe*2+:2] <= 2'd0;
  endtask

  task automatic write_done(int pipe);
    @(negedge clk);
    hwr_done_valid[pipe] <= 1'b1;
    @(negedge clk);
    hwr_done_valid[pipe] <= 1'b0;
  endtask

  // Close the case and compare the failures it raised with the expected count
  task automatic expect_failures(string name, int expected, int seen);
    repeat (2) @(negedge clk);
    $display("case %s: %0d failures, expected %0d", name, u_chk.failures - seen, expected);
    if (u_chk.failures - seen != expected) begin
      $error("case %s: the checker raised %0d failures, expected %0d", name, u_chk.failures - seen,
             expected);
      errors++;
    end
    rst_n <= 1'b0;
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    int seen;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;

    // The later job on the other pipeline reads while the earlier write is open
    seen = u_chk.failures;
    start(0, 1, 5, IMAGE, 0, 1);
    write_open(0);
    start(1, 2, 5, IMAGE + 100, 1, 0);
    read_open(1);
    expect_failures("peer write open", 1, seen);

    // The same before the earlier write has opened
    seen = u_chk.failures;
    start(0, 1, 5, IMAGE, 0, 1);
    start(1, 2, 5, IMAGE, 1, 1);
    read_open(1);
    expect_failures("peer write not yet open", 1, seen);

    // The same after the write's done, and after a job that ended without its write
    seen = u_chk.failures;
    start(0, 1, 5, IMAGE, 0, 1);
    write_open(0);
    write_done(0);
    start(1, 2, 5, IMAGE, 1, 0);
    read_open(1);
    expect_failures("peer write done", 0, seen);
    seen = u_chk.failures;
    start(0, 1, 5, IMAGE, 1, 1);
    job_done(0, 1);
    start(1, 2, 5, IMAGE, 1, 1);
    read_open(1);
    read_done(1);
    write_open(1);
    expect_failures("earlier job ended early", 0, seen);

    // Another PASID, then a disjoint image on each side, then one shared byte
    seen = u_chk.failures;
    start(0, 1, 5, IMAGE, 0, 1);
    write_open(0);
    start(1, 2, 6, IMAGE, 1, 0);
    read_open(1);
    expect_failures("another PASID", 0, seen);
    seen = u_chk.failures;
    start(0, 1, 5, IMAGE, 0, 1);
    write_open(0);
    start(1, 2, 5, IMAGE + 64'(IMAGE_LEN), 1, 0);
    read_open(1);
    start(1, 3, 5, IMAGE - 64'(IMAGE_LEN), 1, 0);
    read_open(1);
    expect_failures("adjacent images", 0, seen);
    seen = u_chk.failures;
    start(0, 1, 5, IMAGE, 0, 1);
    write_open(0);
    start(1, 2, 5, IMAGE + 64'(IMAGE_LEN) - 1, 1, 0);
    read_open(1);
    expect_failures("one shared byte", 1, seen);

    // A later job writes while an earlier job's read is pending, then after it ended
    seen = u_chk.failures;
    start(1, 1, 5, IMAGE, 1, 0);
    start(0, 2, 5, IMAGE, 0, 1);
    write_open(0);
    read_open(1);
    expect_failures("later write before an earlier read", 1, seen);
    seen = u_chk.failures;
    start(1, 1, 5, IMAGE, 1, 0);
    read_open(1);
    read_done(1);
    start(0, 2, 5, IMAGE, 0, 1);
    write_open(0);
    expect_failures("later write after an earlier read", 0, seen);

    // Two later writes of the image while an earlier write is pending
    seen = u_chk.failures;
    start(0, 1, 5, IMAGE, 0, 1);
    write_open(0);
    start(1, 2, 5, IMAGE, 0, 1);
    write_open(1);
    expect_failures("write after write", 1, seen);

    // On one pipeline, the next job reads while the write tail is open
    seen = u_chk.failures;
    start(0, 1, 5, IMAGE, 0, 1);
    write_open(0);
    start(0, 2, 5, IMAGE, 1, 1);
    read_open(0);
    expect_failures("own write tail", 1, seen);

    // A job's own write opens only after its own read ended with OK
    seen = u_chk.failures;
    start(0, 1, 5, IMAGE, 1, 1);
    read_open(0);
    write_open(0);
    read_done(0);
    expect_failures("own write before own read ended", 1, seen);
    seen = u_chk.failures;
    start(0, 1, 5, IMAGE, 1, 1);
    read_open(0);
    read_done(0);
    write_open(0);
    expect_failures("own write after own read", 0, seen);
    seen = u_chk.failures;
    start(0, 1, 5, IMAGE, 1, 1);
    read_open(0);
    read_done(0, 2'd1);
    write_open(0);
    expect_failures("own write after a failed own read", 1, seen);

    // A write that wraps past the top of the address space, read in its low part and beside it
    seen = u_chk.failures;
    start(0, 1, 5, 64'hFFFF_FFFF_FFFF_FF00, 0, 1);
    write_open(0);
    start(1, 2, 5, 64'h40, 1, 0);
    read_open(1);
    expect_failures("wrapping write", 1, seen);
    seen = u_chk.failures;
    start(0, 1, 5, 64'hFFFF_FFFF_FFFF_FF00, 0, 1);
    write_open(0);
    start(1, 2, 5, 64'h1000, 1, 0);
    read_open(1);
    start(1, 3, 5, 64'hFFFF_FFFF_FFFF_F000, 1, 0, 40);
    read_open(1);
    expect_failures("beside a wrapping write", 0, seen);

    if (errors == 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
    else
      $display("TEST FAILED with %0d errors, %0d checker failures", errors, lgz_check_pkg::failures);
    $finish;
  end

  initial begin
    #20000;
    $fatal(1, "watchdog: the checker test did not end");
  end
endmodule
