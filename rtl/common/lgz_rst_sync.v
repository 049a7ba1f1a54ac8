// Reset synchronizer

module lgz_rst_sync (
  clk,
  rst_n_in,
  rst_n_out
);
  input wire clk;
  input wire rst_n_in;
  output wire rst_n_out;

  reg [1:0] stage;

  // Assert at once, release after two edges
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) stage <= 2'b00;
    else stage <= {stage[0], 1'b1};
  end

  assign rst_n_out = stage[1];

endmodule
