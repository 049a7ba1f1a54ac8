// QPP address generators

module lgz_qpp_gen (
    clk,
    job_load,
    restart,
    advance,
    cfg_sub_len,
    cfg_lanes_log2,
    init_pi_even,
    init_delta_even,
    init_pi_odd,
    init_delta_odd,
    init_delta_inc,
    keys_even,
    keys_odd,
    row_even,
    row_odd
);
  `include "lgz_params.vh"
  `include "lgz_core.vh"
  `include "lgz_qpp.vh"

  input wire clk;
  input wire job_load;
  input wire restart;
  input wire advance;
  input wire [SUB_W-1:0] cfg_sub_len;
  input wire [2:0] cfg_lanes_log2;
  input wire [LANES*MR_W-1:0] init_pi_even;
  input wire [LANES*MR_W-1:0] init_delta_even;
  input wire [LANES*MR_W-1:0] init_pi_odd;
  input wire [LANES*MR_W-1:0] init_delta_odd;
  input wire [MR_W-1:0] init_delta_inc;
  output wire [LANES*LANE_W-1:0] keys_even;
  output wire [LANES*LANE_W-1:0] keys_odd;
  output wire [ROW_W-1:0] row_even;
  output wire [ROW_W-1:0] row_odd;

  reg [LANES*MR_W-1:0] job_pi_even;
  reg [LANES*MR_W-1:0] job_delta_even;
  reg [LANES*MR_W-1:0] job_pi_odd;
  reg [LANES*MR_W-1:0] job_delta_odd;
  reg [MR_W-1:0] delta_inc;
  reg [LANES*MR_W-1:0] pi_even;
  reg [LANES*MR_W-1:0] delta_even;
  reg [LANES*MR_W-1:0] pi_odd;
  reg [LANES*MR_W-1:0] delta_odd;
  wire [LANE_W-1:0] bank_mask;

  assign bank_mask = (4'd1 << cfg_lanes_log2) - 4'd1;

  // Keep the job's start values for every interleaved half-iteration
  always @(posedge clk) begin
    if (job_load) begin
      job_pi_even <= init_pi_even;
      job_delta_even <= init_delta_even;
      job_pi_odd <= init_pi_odd;
      job_delta_odd <= init_delta_odd;
      delta_inc <= init_delta_inc;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [LANE_W-1:0] LANE_ID = lane;

      // Step pi by delta and delta by 8 f2
      always @(posedge clk) begin
        if (job_load) begin
          pi_even[lane*MR_W+:MR_W] <= init_pi_even[lane*MR_W+:MR_W];
          delta_even[lane*MR_W+:MR_W] <= init_delta_even[lane*MR_W+:MR_W];
          pi_odd[lane*MR_W+:MR_W] <= init_pi_odd[lane*MR_W+:MR_W];
          delta_odd[lane*MR_W+:MR_W] <= init_delta_odd[lane*MR_W+:MR_W];
        end else if (restart) begin
          pi_even[lane*MR_W+:MR_W] <= job_pi_even[lane*MR_W+:MR_W];
          delta_even[lane*MR_W+:MR_W] <= job_delta_even[lane*MR_W+:MR_W];
          pi_odd[lane*MR_W+:MR_W] <= job_pi_odd[lane*MR_W+:MR_W];
          delta_odd[lane*MR_W+:MR_W] <= job_delta_odd[lane*MR_W+:MR_W];
        end else if (advance) begin
          pi_even[lane*MR_W+:MR_W] <= mr_add(
              pi_even[lane*MR_W+:MR_W], delta_even[lane*MR_W+:MR_W], cfg_sub_len, bank_mask
          );
          delta_even[lane*MR_W+:MR_W] <= mr_add(
              delta_even[lane*MR_W+:MR_W], delta_inc, cfg_sub_len, bank_mask
          );
          pi_odd[lane*MR_W+:MR_W] <= mr_add(
              pi_odd[lane*MR_W+:MR_W], delta_odd[lane*MR_W+:MR_W], cfg_sub_len, bank_mask
          );
          delta_odd[lane*MR_W+:MR_W] <= mr_add(
              delta_odd[lane*MR_W+:MR_W], delta_inc, cfg_sub_len, bank_mask
          );
        end
      end

      // Give idle lanes their own index so that they never collide
      assign keys_even[lane*LANE_W+:LANE_W] = ((LANE_ID & ~bank_mask) != {LANE_W{1'b0}}) ? LANE_ID :
          pi_even[lane*MR_W+SUB_W+:LANE_W];
      assign keys_odd[lane*LANE_W+:LANE_W] = ((LANE_ID & ~bank_mask) != {LANE_W{1'b0}}) ? LANE_ID :
          pi_odd[lane*MR_W+SUB_W+:LANE_W];
    end
  endgenerate

  // Use lane 0's offset as the common row
  assign row_even = pi_even[SUB_W-1:1];
  assign row_odd  = pi_odd[SUB_W-1:1];

endmodule
