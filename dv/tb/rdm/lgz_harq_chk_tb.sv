// HARQ image order checker testbench

module lgz_harq_chk_tb;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic [1:0] start_valid = '0;
  logic [1:0] start_ready = '0;
  logic [1:0] hrd_cmd_valid = '0;
  logic [1:0] hrd_cmd_ready = '0;
  logic [39:0] hrd_cmd_pasid = '0;
  logic [127:0] hrd_cmd_addr = '0;
  logic [63:0] hrd_cmd_len = '0;
  logic [1:0] hwr_cmd_valid = '0;
  logic [1:0] hwr_cmd_ready = '0;
  logic [39:0] hwr_cmd_pasid = '0;
  logic [127:0] hwr_cmd_addr = '0;
  logic [63:0] hwr_cmd_len = '0;
  logic [1:0] hwr_done_valid = '0;
  int errors = 0;

  // Count the failures instead of stopping, since half of the cases break the rule on purpose
  lgz_harq_chk #(
      .PIPES (2),
      .REPORT(1'b0)
  ) u_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_ready   (start_ready),
      .hrd_cmd_valid (hrd_cmd_valid),
      .hrd_cmd_ready (hrd_cmd_ready),
      .hrd_cmd_pasid (hrd_cmd_pasid),
      .hrd_cmd_addr  (hrd_cmd_addr),
      .hrd_cmd_len   (hrd_cmd_len),
      .hwr_cmd_valid (hwr_cmd_valid),
      .hwr_cmd_ready (hwr_cmd_ready),
      .hwr_cmd_pasid (hwr_cmd_pasid),
      .hwr_cmd_addr  (hwr_cmd_addr),
      .hwr_cmd_len   (hwr_cmd_len),
      .hwr_done_valid(hwr_done_valid)
  );

  localparam longint IMAGE = 64'h0000_0002_0000_1000;
  localparam int IMAGE_LEN = 3084;

  // Pulse one handshake on a pipeline for a cycle
  task automatic start(int pipe);
    @(negedge clk);
    start_valid[pipe] <= 1'b1;
    start_ready[pipe] <= 1'b1;
    @(negedge clk);
    start_valid[pipe] <= 1'b0;
    start_ready[pipe] <= 1'b0;
  endtask

  task automatic write_open(int pipe, int pasid, longint addr, int len);
    @(negedge clk);
    hwr_cmd_valid[pipe] <= 1'b1;
    hwr_cmd_ready[pipe] <= 1'b1;
    hwr_cmd_pasid[pipe*20+:20] <= 20'(pasid);
    hwr_cmd_addr[pipe*64+:64] <= addr;
    hwr_cmd_len[pipe*32+:32] <= 32'(len);
    @(negedge clk);
    hwr_cmd_valid[pipe] <= 1'b0;
    hwr_cmd_ready[pipe] <= 1'b0;
  endtask

  task automatic write_done(int pipe);
    @(negedge clk);
    hwr_done_valid[pipe] <= 1'b1;
    @(negedge clk);
    hwr_done_valid[pipe] <= 1'b0;
  endtask

  // Offer the read for a few cycles before it is taken, which counts once
  task automatic read_open(int pipe, int pasid, longint addr, int len);
    @(negedge clk);
    hrd_cmd_valid[pipe] <= 1'b1;
    hrd_cmd_pasid[pipe*20+:20] <= 20'(pasid);
    hrd_cmd_addr[pipe*64+:64] <= addr;
    hrd_cmd_len[pipe*32+:32] <= 32'(len);
    repeat (3) @(negedge clk);
    hrd_cmd_ready[pipe] <= 1'b1;
    @(negedge clk);
    hrd_cmd_valid[pipe] <= 1'b0;
    hrd_cmd_ready[pipe] <= 1'b0;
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
    start(0);
    write_open(0, 5, IMAGE, IMAGE_LEN);
    start(1);
    read_open(1, 5, IMAGE + 100, IMAGE_LEN);
    expect_failures("peer write open", 1, seen);

    // The same after the write's done
    seen = u_chk.failures;
    start(0);
    write_open(0, 5, IMAGE, IMAGE_LEN);
    start(1);
    write_done(0);
    read_open(1, 5, IMAGE, IMAGE_LEN);
    expect_failures("peer write done", 0, seen);

    // Another PASID, then a disjoint image on each side, then one shared byte
    seen = u_chk.failures;
    start(0);
    write_open(0, 5, IMAGE, IMAGE_LEN);
    start(1);
    read_open(1, 6, IMAGE, IMAGE_LEN);
    expect_failures("another PASID", 0, seen);
    seen = u_chk.failures;
    start(0);
    write_open(0, 5, IMAGE, IMAGE_LEN);
    start(1);
    read_open(1, 5, IMAGE + 64'(IMAGE_LEN), IMAGE_LEN);
    read_open(1, 5, IMAGE - 64'(IMAGE_LEN), IMAGE_LEN);
    expect_failures("adjacent images", 0, seen);
    seen = u_chk.failures;
    start(0);
    write_open(0, 5, IMAGE, IMAGE_LEN);
    start(1);
    read_open(1, 5, IMAGE + 64'(IMAGE_LEN) - 1, IMAGE_LEN);
    expect_failures("one shared byte", 1, seen);

    // A write of a later job does not order an earlier job's read
    seen = u_chk.failures;
    start(1);
    start(0);
    write_open(0, 5, IMAGE, IMAGE_LEN);
    read_open(1, 5, IMAGE, IMAGE_LEN);
    expect_failures("later job's write", 0, seen);

    // On one pipeline, the next job reads while the write tail is open
    seen = u_chk.failures;
    start(0);
    write_open(0, 5, IMAGE, IMAGE_LEN);
    start(0);
    read_open(0, 5, IMAGE, IMAGE_LEN);
    expect_failures("own write tail", 1, seen);

    // A job's own write does not order its own read
    seen = u_chk.failures;
    start(0);
    write_open(0, 5, IMAGE, IMAGE_LEN);
    read_open(0, 5, IMAGE, IMAGE_LEN);
    expect_failures("own job", 0, seen);

    // A write that wraps past the top of the address space, read in its low part and beside it
    seen = u_chk.failures;
    start(0);
    write_open(0, 5, 64'hFFFF_FFFF_FFFF_FF00, IMAGE_LEN);
    start(1);
    read_open(1, 5, 64'h40, IMAGE_LEN);
    expect_failures("wrapping write", 1, seen);
    seen = u_chk.failures;
    start(0);
    write_open(0, 5, 64'hFFFF_FFFF_FFFF_FF00, IMAGE_LEN);
    start(1);
    read_open(1, 5, 64'h1000, IMAGE_LEN);
    read_open(1, 5, 64'hFFFF_FFFF_FFFF_F000, 64);
    expect_failures("beside a wrapping write", 0, seen);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #20000;
    $fatal(1, "watchdog: the checker test did not end");
  end
endmodule
