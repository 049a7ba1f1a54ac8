// QPP start values

module lgz_qpp_init (
    clk,
    rst_n,
    start,
    start_set,
    out_set,
    cfg_sub_len,
    cfg_lanes_log2,
    cfg_f1,
    cfg_f2,
    busy,
    lane_pi_even,
    lane_delta_even,
    lane_pi_odd,
    lane_delta_odd,
    delta_inc
);
  `include "lgz_params.vh"
  `include "lgz_core.vh"
  `include "lgz_qpp.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire start_set;
  input wire out_set;
  input wire [SUB_W-1:0] cfg_sub_len;
  input wire [2:0] cfg_lanes_log2;
  input wire [K_W-1:0] cfg_f1;
  input wire [K_W-1:0] cfg_f2;
  output wire busy;
  output wire [LANES*MR_W-1:0] lane_pi_even;
  output wire [LANES*MR_W-1:0] lane_delta_even;
  output wire [LANES*MR_W-1:0] lane_pi_odd;
  output wire [LANES*MR_W-1:0] lane_delta_odd;
  output wire [MR_W-1:0] delta_inc;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CONV = 3'd1;
  localparam [2:0] ST_MUL = 3'd2;
  localparam [2:0] ST_MUL_B2 = 3'd3;
  localparam [2:0] ST_CONST = 3'd4;
  localparam [2:0] ST_LANE = 3'd5;
  localparam MUL_STEPS = SUB_W;

  reg [2:0] state;
  reg [3:0] step;
  reg phase;
  reg [LANE_W-1:0] lane;
  reg [LANE_W-1:0] bank_mask;
  reg [SUB_W-1:0] sub_len;
  reg [LANE_W-1:0] last_lane;
  reg fill_set;

  // Start values, one set per input buffer
  reg [LANES*MR_W-1:0] set_pi_even[0:1];
  reg [LANES*MR_W-1:0] set_delta_even[0:1];
  reg [LANES*MR_W-1:0] set_pi_odd[0:1];
  reg [LANES*MR_W-1:0] set_delta_odd[0:1];
  reg [MR_W-1:0] set_delta_inc[0:1];

  // Conversion registers
  reg [K_W:0] rem_f1;
  reg [K_W:0] rem_f2;
  reg [LANE_W-1:0] bank_f1;
  reg [LANE_W-1:0] bank_f2;

  // Working values in mixed radix
  reg [MR_W-1:0] f1_mr;
  reg [MR_W-1:0] f2_mr;
  reg [MR_W-1:0] prod_f1_b;
  reg [MR_W-1:0] prod_f2_b;
  reg [MR_W-1:0] prod_f2_bb;
  reg [MR_W-1:0] f1_x2;
  reg [MR_W-1:0] f2_x2;
  reg [MR_W-1:0] f2_x4;
  reg [MR_W-1:0] sum_odd;
  reg [MR_W-1:0] base_even;
  reg [MR_W-1:0] base_odd;
  reg [MR_W-1:0] lane_step;
  reg [MR_W-1:0] lane_step_inc;
  reg [MR_W-1:0] lane_cross_inc;
  reg [MR_W-1:0] lane_pos;
  reg [MR_W-1:0] lane_diff;
  reg [MR_W-1:0] lane_cross;
  reg [MR_W-1:0] lane_cross_x2;
  reg [MR_W-1:0] pos_odd_part;

  wire [K_W:0] scaled_sub_f1;
  wire [K_W:0] scaled_sub_f2;
  wire [K_W+1:0] diff_f1;
  wire [K_W+1:0] diff_f2;
  wire mul_bit;
  wire [SUB_W-1:0] bit_select;

  assign busy = (state != ST_IDLE);

  // Show the set of the job that loads next
  assign lane_pi_even = set_pi_even[out_set];
  assign lane_delta_even = set_delta_even[out_set];
  assign lane_pi_odd = set_pi_odd[out_set];
  assign lane_delta_odd = set_delta_odd[out_set];
  assign delta_inc = set_delta_inc[out_set];

  // Compare against B shifted to the bank bit under test
  assign scaled_sub_f1 = {{(K_W + 1 - SUB_W) {1'b0}}, sub_len} << step[1:0];
  assign scaled_sub_f2 = scaled_sub_f1;
  assign diff_f1 = {1'b0, rem_f1} - {1'b0, scaled_sub_f1};
  assign diff_f2 = {1'b0, rem_f2} - {1'b0, scaled_sub_f2};
  assign bit_select = {{(SUB_W - 1) {1'b0}}, 1'b1} << step;
  assign mul_bit = |(sub_len & bit_select);

  // Run the start-value program. A start while busy begins again, because the
  // job it was running for has been replaced.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      step <= 4'd0;
      phase <= 1'b0;
      lane <= {LANE_W{1'b0}};
      bank_mask <= {LANE_W{1'b0}};
      sub_len <= {SUB_W{1'b0}};
      last_lane <= {LANE_W{1'b0}};
      fill_set <= 1'b0;
    end else begin
      case (start ? ST_IDLE : state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_CONV;
            step <= 4'd3;
            sub_len <= cfg_sub_len;
            fill_set <= start_set;
            bank_mask <= (4'd1 << cfg_lanes_log2) - 4'd1;
            last_lane <= (4'd1 << cfg_lanes_log2) - 4'd1;
          end
        end
        ST_CONV: begin
          if (step == 4'd0) begin
            state <= ST_MUL;
            step  <= MUL_STEPS - 1;
            phase <= 1'b0;
          end else begin
            step <= step - 4'd1;
          end
        end
        ST_MUL, ST_MUL_B2: begin
          phase <= !phase;
          if (phase) begin
            if (step == 4'd0) begin
              state <= (state == ST_MUL) ? ST_MUL_B2 : ST_CONST;
              step  <= (state == ST_MUL) ? MUL_STEPS - 1 : 4'd0;
            end else begin
              step <= step - 4'd1;
            end
          end
        end
        ST_CONST: begin
          if (step == 4'd3) begin
            state <= ST_LANE;
            lane  <= {LANE_W{1'b0}};
            phase <= 1'b0;
          end else begin
            step <= step + 4'd1;
          end
        end
        ST_LANE: begin
          phase <= !phase;
          if (phase) begin
            lane <= lane + 1'b1;
            if (lane == last_lane) state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Compute the values of each step
  always @(posedge clk) begin
    case (start ? ST_IDLE : state)
      ST_IDLE: begin
        rem_f1  <= {1'b0, cfg_f1};
        rem_f2  <= {1'b0, cfg_f2};
        bank_f1 <= {LANE_W{1'b0}};
        bank_f2 <= {LANE_W{1'b0}};
      end

      // Split f1 and f2 into bank and offset
      ST_CONV: begin
        if (!diff_f1[K_W+1]) begin
          rem_f1 <= diff_f1[K_W:0];
          bank_f1[step[1:0]] <= 1'b1;
        end
        if (!diff_f2[K_W+1]) begin
          rem_f2 <= diff_f2[K_W:0];
          bank_f2[step[1:0]] <= 1'b1;
        end
        prod_f1_b  <= {MR_W{1'b0}};
        prod_f2_b  <= {MR_W{1'b0}};
        prod_f2_bb <= {MR_W{1'b0}};
      end

      // Multiply f1 and f2 by B, one bit of B per two cycles
      ST_MUL: begin
        if (step == MUL_STEPS - 1 && !phase) begin
          f1_mr <= {bank_f1, rem_f1[SUB_W-1:0]};
          f2_mr <= {bank_f2, rem_f2[SUB_W-1:0]};
          prod_f1_b <= mul_bit ? {bank_f1, rem_f1[SUB_W-1:0]} : {MR_W{1'b0}};
          prod_f2_b <= mul_bit ? {bank_f2, rem_f2[SUB_W-1:0]} : {MR_W{1'b0}};
        end else if (!phase) begin
          prod_f1_b <= mr_add(prod_f1_b, prod_f1_b, sub_len, bank_mask);
          prod_f2_b <= mr_add(prod_f2_b, prod_f2_b, sub_len, bank_mask);
        end else if (mul_bit && step != MUL_STEPS - 1) begin
          prod_f1_b <= mr_add(prod_f1_b, f1_mr, sub_len, bank_mask);
          prod_f2_b <= mr_add(prod_f2_b, f2_mr, sub_len, bank_mask);
        end
      end

      // Multiply f2 B by B again
      ST_MUL_B2: begin
        if (!phase) prod_f2_bb <= mr_add(prod_f2_bb, prod_f2_bb, sub_len, bank_mask);
        else if (mul_bit) prod_f2_bb <= mr_add(prod_f2_bb, prod_f2_b, sub_len, bank_mask);
      end

      // Form the per-job constants
      ST_CONST: begin
        if (step == 4'd0) begin
          f1_x2 <= mr_add(f1_mr, f1_mr, sub_len, bank_mask);
          f2_x2 <= mr_add(f2_mr, f2_mr, sub_len, bank_mask);
          sum_odd <= mr_add(f1_mr, f2_mr, sub_len, bank_mask);
          lane_step_inc <= mr_add(prod_f2_bb, prod_f2_bb, sub_len, bank_mask);
          lane_step <= mr_add(prod_f1_b, prod_f2_bb, sub_len, bank_mask);
          lane_cross_inc <= mr_add(prod_f2_b, prod_f2_b, sub_len, bank_mask);
        end else if (step == 4'd1) begin
          f2_x4 <= mr_add(f2_x2, f2_x2, sub_len, bank_mask);
        end else if (step == 4'd2) begin
          set_delta_inc[fill_set] <= mr_add(f2_x4, f2_x4, sub_len, bank_mask);
          base_even <= mr_add(f1_x2, f2_x4, sub_len, bank_mask);
        end else begin
          base_odd <= mr_add(f1_x2, set_delta_inc[fill_set], sub_len, bank_mask);
        end
        lane_pos   <= {MR_W{1'b0}};
        lane_cross <= {MR_W{1'b0}};
      end

      // Walk the lanes: pi(iB), pi(iB+1) and both deltas
      ST_LANE: begin
        if (!phase) begin
          pos_odd_part  <= mr_add(lane_pos, sum_odd, sub_len, bank_mask);
          lane_cross_x2 <= mr_add(lane_cross, lane_cross, sub_len, bank_mask);
          if (lane == {LANE_W{1'b0}}) lane_diff <= lane_step;
        end else begin
          set_pi_even[fill_set][lane*MR_W+:MR_W] <= lane_pos;
          set_pi_odd[fill_set][lane*MR_W+:MR_W] <= mr_add(
              pos_odd_part, lane_cross, sub_len, bank_mask
          );
          set_delta_even[fill_set][lane*MR_W+:MR_W] <= mr_add(
              base_even, lane_cross_x2, sub_len, bank_mask
          );
          set_delta_odd[fill_set][lane*MR_W+:MR_W] <= mr_add(
              base_odd, lane_cross_x2, sub_len, bank_mask
          );
          lane_pos <= mr_add(lane_pos, lane_diff, sub_len, bank_mask);
          lane_diff <= mr_add(lane_diff, lane_step_inc, sub_len, bank_mask);
          lane_cross <= mr_add(lane_cross, lane_cross_inc, sub_len, bank_mask);
        end
      end

      default: begin
      end
    endcase
  end

endmodule
