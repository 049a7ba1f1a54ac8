// HARQ image wait testbench

module tb_job_wait;
  localparam int EntryNum = 16;
  localparam int Settle = 3;
  localparam int RandomJobs = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic range_valid = 1'b0;
  logic [63:0] range_first = '0;
  logic [12:0] range_k = '0;
  logic join_valid = 1'b0;
  logic [3:0] join_entry = '0;
  logic join_harq = 1'b0;
  logic [EntryNum-1:0] same_pasid = '0;
  logic [EntryNum-1:0] image_live = '0;
  logic [EntryNum-1:0] harq_clear;

  lgz_job_wait #(
      .ENTRY_NUM(EntryNum)
  ) u_wait (
      .clk        (clk),
      .rst_n      (rst_n),
      .range_valid(range_valid),
      .range_first(range_first),
      .range_k    (range_k),
      .join_valid (join_valid),
      .join_entry (join_entry),
      .join_harq  (join_harq),
      .same_pasid (same_pasid),
      .image_live (image_live),
      .harq_clear (harq_clear)
  );

  always #1 clk = !clk;

  // Reference images of the joined entries
  bit held_harq[EntryNum];
  bit [63:0] held_first[EntryNum];
  bit [63:0] held_length[EntryNum];
  int errors = 0;
  int checks = 0;
  int wrapped_waits = 0;
  bit all_live = 1'b1;

  // Two images, taken as arcs of the circle of 64-bit addresses, meet when
  // either one holds the other's first byte
  function automatic bit images_meet(bit [63:0] first_a, bit [63:0] length_a, bit [63:0] first_b,
                                     bit [63:0] length_b);
    return (first_b - first_a < length_a) || (first_a - first_b < length_b);
  endfunction

  function automatic bit wraps(bit [63:0] first, bit [63:0] length);
    return first + length < first;
  endfunction

  // Take one job through the checks and compare its mask with the reference
  task automatic run_job(bit [63:0] first, bit [12:0] k, bit [3:0] entry, bit harq,
                         bit [EntryNum-1:0] pasid_match, int delay);
    bit [63:0] length = 64'(k) * 3 + 12;
    bit [EntryNum-1:0] expected = '0;
    bit [EntryNum-1:0] live;

    @(negedge clk);
    range_valid = 1'b1;
    range_first = first;
    range_k = k;
    @(negedge clk);
    range_valid = 1'b0;
    range_first = $urandom();
    range_k = $urandom();
    repeat (Settle - 1 + delay) begin
      image_live = {$urandom()} & 16'hFFFF;
      @(negedge clk);
    end

    live = all_live ? '1 : ({$urandom()} & 16'hFFFF);
    image_live = live;
    same_pasid = pasid_match;
    join_valid = 1'b1;
    join_entry = entry;
    join_harq = harq;
    for (int e = 0; e < EntryNum; e++) begin
      if (harq && e != entry && held_harq[e] && live[e] && pasid_match[e] &&
          images_meet(held_first[e], held_length[e], first, length)) begin
        expected[e] = 1'b1;
        if (wraps(held_first[e], held_length[e]) != wraps(first, length)) wrapped_waits++;
      end
    end
    @(negedge clk);
    join_valid = 1'b0;
    held_harq[entry] = harq;
    held_first[entry] = first;
    held_length[entry] = length;

    checks++;
    if (u_wait.harq_mask[entry] !== expected) begin
      errors++;
      $display("ERROR job at %h K %0d in entry %0d: mask %h, expected %h", first, k, entry,
               u_wait.harq_mask[entry], expected);
    end
    if (harq_clear[entry] !== !(|(expected & image_live))) begin
      errors++;
      $display("ERROR job at %h K %0d in entry %0d: harq_clear %b with live %h, expected mask %h",
               first, k, entry, harq_clear[entry], image_live, expected);
    end
  endtask

  // Pick a first byte near the wrap point, near 0, near an earlier image or
  // anywhere
  function automatic bit [63:0] pick_first();
    int unsigned choice = $urandom_range(3, 0);
    bit [63:0] base;
    case (choice)
      0: return 64'(0) - 64'($urandom_range(30000, 1));
      1: return 64'($urandom_range(30000, 0));
      2: begin
        base = held_first[$urandom_range(EntryNum - 1, 0)];
        return base + 64'($urandom_range(40000, 0)) - 64'd20000;
      end
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  initial begin
    bit [63:0] wrap_first;
    bit [63:0] inside_first;

    for (int e = 0; e < EntryNum; e++) held_harq[e] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Wait on an image that wraps past zero, from an image wholly below it
    $display("directed: image of K=6144 from 2^64-100, then one from 0 and one from 18400");
    wrap_first = 64'(0) - 64'd100;
    run_job(wrap_first, 13'd6144, 4'd3, 1'b1, '1, 0);
    inside_first = 64'd0;
    run_job(inside_first, 13'd40, 4'd5, 1'b1, '1, 0);
    if (!u_wait.harq_mask[5][3]) $display("ERROR directed: the image from 0 does not wait");
    if (!u_wait.harq_mask[5][3]) errors++;
    run_job(64'd18400, 13'd40, 4'd6, 1'b1, '1, 0);
    if (u_wait.harq_mask[6][3]) $display("ERROR directed: the image from 18400 waits");
    if (u_wait.harq_mask[6][3]) errors++;

    // Wait on an image below the wrap point, from a wrapping image
    $display("directed: image from 200, then a wrapping image that ends at byte 251");
    run_job(64'd200, 13'd40, 4'd7, 1'b1, '1, 0);
    run_job(64'(0) - 64'd6000, 13'd2080, 4'd8, 1'b1, '1, 0);
    if (!u_wait.harq_mask[8][7]) $display("ERROR directed: the wrapping image does not wait");
    if (!u_wait.harq_mask[8][7]) errors++;

    all_live = 1'b0;
    $display("random: %0d jobs", RandomJobs);
    for (int n = 0; n < RandomJobs; n++) begin
      run_job(pick_first(), 13'($urandom_range(6144, 0)), 4'($urandom_range(EntryNum - 1, 0)),
              $urandom_range(3, 0) != 0, {$urandom()} | {$urandom()}, $urandom_range(3, 0));
      if ((n + 1) % 1000 == 0) $display("random: %0d jobs, %0d errors", n + 1, errors);
    end

    $display("%0d masks checked, %0d waits between a wrapping and a plain image", checks,
             wrapped_waits);
    if (wrapped_waits == 0) begin
      errors++;
      $display("ERROR no wait between a wrapping and a plain image was reached");
    end
    if (errors == 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d checker failures", errors, lgz_check_pkg::failures);
    $finish;
  end

endmodule
