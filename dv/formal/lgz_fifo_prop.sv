// FIFO proof harness

module lgz_fifo_prop #(
    parameter int WIDTH  = 4,
    parameter int DEPTH  = 3,
    parameter int ADDR_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic out_ready,
    input logic pick
);
  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [ADDR_W:0] count;
  logic push;
  logic pop;
  logic started;
  logic [ADDR_W:0] level;
  logic tracked;
  logic [WIDTH-1:0] tracked_data;
  logic [ADDR_W:0] ahead;

  lgz_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Count words in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) level <= '0;
    else level <= level + (ADDR_W + 1)'(push) - (ADDR_W + 1)'(pop);
  end

  // Follow one chosen word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked <= 1'b0;
      tracked_data <= '0;
      ahead <= '0;
    end else if (tracked) begin
      if (pop && (ahead == '0)) tracked <= 1'b0;
      else if (pop) ahead <= ahead - 1'b1;
    end else if (push && pick) begin
      tracked <= 1'b1;
      tracked_data <= in_data;
      ahead <= count - (ADDR_W + 1)'(pop);
    end
  end

  // Check the queue
  always @(*) begin
    if (started && rst_n) begin
      a_no_overflow :
      assert (!(in_ready && (count == (ADDR_W + 1)'(DEPTH))) && (count <= (ADDR_W + 1)'(DEPTH)));
      a_no_underflow : assert (out_valid == (count != '0));
      a_count : assert (count == level);
      a_order :
      assert (!tracked || (ahead < count) && ((ahead != '0) || (out_data == tracked_data)));
    end
  end

  // Reach a full queue behind a tracked word
  always @(*) begin
    if (started && rst_n)
      c_full_tracked : cover (tracked && (ahead == '0) && (count == (ADDR_W + 1)'(DEPTH)) && pop);
  end

endmodule
