// Arbiter proof harness

module lgz_rr_arb_prop #(
    parameter int N = 4,
    parameter int INDEX_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic accept,
    input logic [INDEX_W-1:0] watch_in
);
  localparam int WAIT_W = INDEX_W + 2;

  logic [N-1:0] grant;
  logic started;
  logic [INDEX_W-1:0] watch;
  logic [WAIT_W-1:0] passed_over;
  logic waiting;
  logic served;

  lgz_rr_arb #(
      .N(N)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req),
      .grant (grant),
      .accept(accept)
  );

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);
  always @(*) assume (int'(watch) < N);

  // Take the watched index from an input in the first cycle and hold it, because the
  // SystemVerilog reader ignores the anyconst attribute
  always @(posedge clk) if (!started) watch <= watch_in;

  assign waiting = req[watch];
  assign served  = accept && grant[watch];

  // Count grants taken by others while the watched request waits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) passed_over <= '0;
    else if (!waiting || served) passed_over <= '0;
    else if (accept && (|grant)) passed_over <= passed_over + 1'b1;
  end

  // Check the grant
  always @(*) begin
    if (started && rst_n) begin
      a_onehot : assert ((grant & (grant - 1'b1)) == '0);
      a_subset : assert ((grant & ~req) == '0);
      a_live : assert (!(|req) || (|grant));
      a_fair : assert (int'(passed_over) < N);
    end
  end

  // Reach the worst wait
  always @(*) begin
    if (started && rst_n) c_longest_wait : cover (int'(passed_over) == N - 1);
  end

endmodule
