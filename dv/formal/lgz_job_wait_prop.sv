// HARQ image wait harness

module lgz_job_wait_prop #(
    parameter int IMAGE_W   = 16,
    parameter int ENTRY_NUM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic range_valid,
    input logic [63:0] range_first,
    input logic [12:0] range_k,
    input logic join_valid,
    input logic [3:0] join_entry,
    input logic join_harq,
    input logic [ENTRY_NUM-1:0] same_pasid,
    input logic [ENTRY_NUM-1:0] image_live
);
  // Cycles from a range to its join that the unit's checks always leave
  localparam int SETTLE = 3;

  logic [ENTRY_NUM-1:0] harq_clear;
  logic started;

  lgz_job_wait #(
      .ENTRY_NUM(ENTRY_NUM),
      .IMAGE_W  (IMAGE_W)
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

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Follow the job in the checks: one range at a time, joined at least
  // SETTLE cycles after it was taken
  logic pending;
  logic [1:0] age;
  logic [IMAGE_W-1:0] pending_first;
  logic [IMAGE_W:0] pending_length;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      age <= '0;
    end else if (range_valid) begin
      pending <= 1'b1;
      age <= 2'd1;
    end else begin
      if (join_valid) pending <= 1'b0;
      if (age != 2'(SETTLE)) age <= age + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (range_valid) begin
      pending_first  <= range_first[IMAGE_W-1:0];
      pending_length <= (IMAGE_W + 1)'(range_k) * (IMAGE_W + 1)'(3) + (IMAGE_W + 1)'(12);
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      assume (!range_valid || !pending);
      assume (!join_valid || (pending && (age == 2'(SETTLE)) && !range_valid));
      assume (5'(join_entry) < 5'(ENTRY_NUM));
    end
  end

  // Images of the joined entries, kept by the harness
  logic [ENTRY_NUM-1:0] held_harq;
  logic [IMAGE_W-1:0] held_first[ENTRY_NUM];
  logic [IMAGE_W:0] held_length[ENTRY_NUM];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_harq <= '0;
    else if (join_valid) held_harq[join_entry] <= join_harq;
  end

  always @(posedge clk) begin
    if (join_valid) begin
      held_first[join_entry]  <= pending_first;
      held_length[join_entry] <= pending_length;
    end
  end

  // Two byte ranges of the address space, taken as arcs of a circle, meet
  // when either one holds the other's first byte
  function automatic logic arcs_meet(logic [IMAGE_W-1:0] first_a, logic [IMAGE_W:0] length_a,
                                     logic [IMAGE_W-1:0] first_b, logic [IMAGE_W:0] length_b);
    logic [IMAGE_W-1:0] b_from_a = first_b - first_a;
    logic [IMAGE_W-1:0] a_from_b = first_a - first_b;
    return ({1'b0, b_from_a} < length_a) || ({1'b0, a_from_b} < length_b);
  endfunction

  // Expected wait mask of the joining entry
  logic [ENTRY_NUM-1:0] expected;
  always @(*) begin
    expected = '0;
    for (int e = 0; e < ENTRY_NUM; e++) begin
      if (join_harq && (4'(e) != join_entry) && held_harq[e] && image_live[e] && same_pasid[e] &&
          arcs_meet(held_first[e], held_length[e], pending_first, pending_length))
        expected[e] = 1'b1;
    end
  end

  logic joined;
  logic [3:0] joined_entry;
  logic [ENTRY_NUM-1:0] joined_mask;
  logic [ENTRY_NUM-1:0] past_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) joined <= 1'b0;
    else joined <= join_valid;
  end

  always @(posedge clk) begin
    joined_entry <= join_entry;
    joined_mask  <= expected;
    past_live    <= image_live;
  end

  // Check the mask of each join against the reference, and its clear output
  always @(*) begin
    if (started && rst_n && joined) begin
      a_join_mask : assert (u_wait.harq_mask[joined_entry] == joined_mask);
      a_join_clear : assert (harq_clear[joined_entry] == !(|(joined_mask & image_live)));
    end
  end

  // Reach a wait on an image that wraps past the top of the address space,
  // for a job whose image lies wholly below the wrap point, and the reverse
  localparam logic [IMAGE_W:0] SPACE = {1'b1, {IMAGE_W{1'b0}}};
  logic [ENTRY_NUM-1:0] wrapped_earlier;
  logic [ENTRY_NUM-1:0] wrapped_later;

  always @(*) begin
    for (int e = 0; e < ENTRY_NUM; e++) begin
      wrapped_earlier[e] = expected[e] && ({1'b0, held_first[e]} + held_length[e] > SPACE) &&
          ({1'b0, pending_first} + pending_length <= SPACE) && (pending_first < held_first[e]);
      wrapped_later[e] = expected[e] && ({1'b0, pending_first} + pending_length > SPACE) &&
          ({1'b0, held_first[e]} + held_length[e] <= SPACE) && (held_first[e] < pending_first);
    end
  end

  always @(*) begin
    if (started && rst_n && join_valid) begin
      c_wrapped_earlier : cover (|wrapped_earlier);
      c_wrapped_later : cover (|wrapped_later);
    end
  end

endmodule
