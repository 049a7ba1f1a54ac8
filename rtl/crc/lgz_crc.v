// Parallel CRC and stop verdict

module lgz_crc (
    clk,
    rst_n,
    prep_start,
    prep_table_set,
    prep_k,
    prep_sub_len,
    prep_lanes_log2,
    prep_filler,
    prep_cb_crc24b,
    prep_busy,
    job_load,
    job_table_set,
    job_ctx,
    in_valid,
    in_first,
    in_last,
    in_row_even,
    in_row_odd,
    in_hard_even,
    in_hard_odd,
    verdict_valid,
    verdict_pass,
    verdict_tb_pass,
    verdict_crc,
    verdict_shift
);
  `include "lgz_params.vh"
  `include "lgz_core.vh"

  input wire clk;
  input wire rst_n;
  input wire prep_start;
  input wire prep_table_set;
  input wire [K_W-1:0] prep_k;
  input wire [SUB_W-1:0] prep_sub_len;
  input wire [2:0] prep_lanes_log2;
  input wire [F_W-1:0] prep_filler;
  input wire prep_cb_crc24b;
  output wire prep_busy;
  input wire job_load;
  input wire job_table_set;
  input wire [CRC_W-1:0] job_ctx;
  input wire in_valid;
  input wire in_first;
  input wire in_last;
  input wire [ROW_W-1:0] in_row_even;
  input wire [ROW_W-1:0] in_row_odd;
  input wire [LANES-1:0] in_hard_even;
  input wire [LANES-1:0] in_hard_odd;
  output wire verdict_valid;
  output wire verdict_pass;
  output wire verdict_tb_pass;
  output wire [CRC_W-1:0] verdict_crc;
  output wire [CRC_W-1:0] verdict_shift;

  localparam [1:0] PREP_IDLE = 2'd0;
  localparam [1:0] PREP_TABLE = 2'd1;
  localparam [1:0] PREP_LANES = 2'd2;
  localparam [1:0] PREP_LENGTH = 2'd3;
  localparam VERDICT_DELAY = CRC_LAT - 5;
  localparam [CRC_W-1:0] ONE = {{(CRC_W - 1) {1'b0}}, 1'b1};

  // Preparation state
  reg [1:0] prep_state;
  reg prep_set;
  reg [SUB_W-1:0] prep_offset;
  reg [LANE_W-1:0] prep_lane;
  reg [LANE_W-1:0] prep_lane_down;
  reg [LANE_W-1:0] prep_last_lane;
  reg [SUB_W-1:0] prep_len;
  reg [3:0] prep_bit;
  reg [K_W-1:0] prep_payload;
  wire payload_bit;
  wire lane_idle;
  reg [CRC_W-1:0] prep_term_b;
  reg [CRC_W-1:0] prep_term_a;
  reg [CRC_W-1:0] prep_shift_b;
  reg [CRC_W-1:0] prep_shift_a;
  reg [CRC_W-1:0] prep_const_b;
  reg [CRC_W-1:0] prep_const_a;
  reg [CRC_W-1:0] prep_power;
  reg signed [K_W+1:0] prep_low_left;
  reg signed [K_W+1:0] prep_high_left;

  // Per-job constants, two sets
  reg [CRC_W-1:0] lane_const_b[0:1][0:LANES-1];
  reg [CRC_W-1:0] lane_const_a[0:1][0:LANES-1];
  reg [F_W-1:0] lane_low[0:1][0:LANES-1];
  reg [SUB_W-1:0] lane_high[0:1][0:LANES-1];
  reg [CRC_W-1:0] length_shift[0:1];
  reg active_set;

  // Start context of the decoding job
  reg [CRC_W-1:0] base_value;
  reg [CRC_W-1:0] base_shifted;
  reg [CRC_W-1:0] job_shift;
  reg base_pending;

  // Accumulation pipeline
  reg [2:0] stage_valid;
  reg [2:0] stage_first;
  reg [3:0] stage_last;
  reg [ROW_W-1:0] row_even_q;
  reg [ROW_W-1:0] row_odd_q;
  reg [LANES-1:0] hard_even_q;
  reg [LANES-1:0] hard_odd_q;
  reg [CRC_W-1:0] sum_b_even_q;
  reg [CRC_W-1:0] sum_b_odd_q;
  reg [CRC_W-1:0] sum_a_even_q;
  reg [CRC_W-1:0] sum_a_odd_q;
  reg [CRC_W-1:0] term_b_even_q;
  reg [CRC_W-1:0] term_b_odd_q;
  reg [CRC_W-1:0] term_a_even_q;
  reg [CRC_W-1:0] term_a_odd_q;
  reg [CRC_W-1:0] product_b_q;
  reg [CRC_W-1:0] product_a_q;
  reg [CRC_W-1:0] remainder_b;
  reg [CRC_W-1:0] remainder_a;
  reg [VERDICT_DELAY:0] verdict_valid_q;
  reg [VERDICT_DELAY:0] verdict_pass_q;
  reg [VERDICT_DELAY:0] verdict_tb_pass_q;
  reg [CRC_W-1:0] verdict_crc_q[0:VERDICT_DELAY];
  wire [CRC_W-1:0] table_b_even[0:1];
  wire [CRC_W-1:0] table_b_odd[0:1];
  wire [CRC_W-1:0] table_a_even[0:1];
  wire [CRC_W-1:0] table_a_odd[0:1];
  wire [CRC_W-1:0] total_a;
  reg [CRC_W-1:0] sum_b_even;
  reg [CRC_W-1:0] sum_b_odd;
  reg [CRC_W-1:0] sum_a_even;
  reg [CRC_W-1:0] sum_a_odd;
  reg [SUB_W-1:0] offset_even;
  reg [SUB_W-1:0] offset_odd;
  reg payload_even;
  reg payload_odd;

  integer lane;
  integer stage;

  `include "lgz_gf2.vh"

  // Multiply a residue by x
  function automatic [CRC_W-1:0] times_x;
    input [CRC_W-1:0] a;
    input [CRC_W-1:0] poly;
    begin
      times_x = {a[CRC_W-2:0], 1'b0} ^ (a[CRC_W-1] ? poly : {CRC_W{1'b0}});
    end
  endfunction

  assign prep_busy   = (prep_state != PREP_IDLE);

  // Walk all 16 lanes, top down for the constants, so that idle lanes get zeros
  assign lane_idle   = (prep_lane_down > prep_last_lane);
  assign payload_bit = |(prep_payload & ({{(K_W - 1) {1'b0}}, 1'b1} << prep_bit));

  // Walk the rows from B/2-1 down, then the lanes, then the payload length. A
  // start while busy begins again for the job that replaced the running one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_state <= PREP_IDLE;
      prep_set <= 1'b0;
      prep_offset <= {SUB_W{1'b0}};
      prep_lane <= {LANE_W{1'b0}};
      prep_lane_down <= {LANE_W{1'b0}};
      prep_last_lane <= {LANE_W{1'b0}};
      prep_len <= {SUB_W{1'b0}};
      prep_bit <= 4'd0;
      active_set <= 1'b0;
    end else begin
      if (job_load) active_set <= job_table_set;
      case (prep_start ? PREP_IDLE : prep_state)
        PREP_IDLE: begin
          if (prep_start) begin
            prep_state <= PREP_TABLE;
            prep_set <= prep_table_set;
            prep_offset <= {1'b0, prep_sub_len[SUB_W-1:1]} - 1'b1;
            prep_len <= prep_sub_len;
            prep_last_lane <= (4'd1 << prep_lanes_log2) - 4'd1;
          end
        end
        PREP_TABLE: begin
          if (prep_offset == {SUB_W{1'b0}}) begin
            prep_state <= PREP_LANES;
            prep_lane <= {LANE_W{1'b0}};
            prep_lane_down <= {LANE_W{1'b1}};
          end else begin
            prep_offset <= prep_offset - 1'b1;
          end
        end
        PREP_LANES: begin
          prep_lane <= prep_lane + 1'b1;
          prep_lane_down <= prep_lane_down - 1'b1;
          if (prep_lane == {LANE_W{1'b1}}) begin
            prep_state <= PREP_LENGTH;
            prep_bit   <= K_W - 1;
          end
        end
        PREP_LENGTH: begin
          prep_bit <= prep_bit - 1'b1;
          if (prep_bit == 4'd0) prep_state <= PREP_IDLE;
        end
        default: prep_state <= PREP_IDLE;
      endcase
    end
  end

  // Form the offset terms, x^B, the lane constants, the limits and x^len
  always @(posedge clk) begin
    case (prep_start ? PREP_IDLE : prep_state)
      PREP_IDLE: begin
        prep_term_b <= CRC24B_POLY;
        prep_term_a <= prep_cb_crc24b ? ONE : CRC24A_POLY;
        prep_shift_b <= ONE;
        prep_shift_a <= ONE;
        prep_const_b <= ONE;
        prep_const_a <= ONE;
        prep_power <= ONE;
        prep_low_left <= {{(K_W + 2 - F_W) {1'b0}}, prep_filler};
        prep_high_left <= {2'b00, prep_k} - (prep_cb_crc24b ? 15'sd24 : 15'sd0);
        prep_payload <= (prep_cb_crc24b && ({1'b0, prep_k} < {{(K_W - F_W + 1) {1'b0}}, prep_filler} + 14'd24)) ?
            {K_W{1'b0}} : prep_k - {{(K_W - F_W) {1'b0}}, prep_filler} - (prep_cb_crc24b ? 13'd24 : 13'd0);
      end
      PREP_TABLE: begin
        prep_term_b  <= times_x(times_x(prep_term_b, CRC24B_POLY), CRC24B_POLY);
        prep_term_a  <= times_x(times_x(prep_term_a, CRC24A_POLY), CRC24A_POLY);
        prep_shift_b <= times_x(times_x(prep_shift_b, CRC24B_POLY), CRC24B_POLY);
        prep_shift_a <= times_x(times_x(prep_shift_a, CRC24A_POLY), CRC24A_POLY);
      end
      PREP_LANES: begin
        lane_const_b[prep_set][prep_lane_down] <= lane_idle ? {CRC_W{1'b0}} : prep_const_b;
        lane_const_a[prep_set][prep_lane_down] <= lane_idle ? {CRC_W{1'b0}} : prep_const_a;
        if (!lane_idle) begin
          prep_const_b <= gf_mul(prep_const_b, prep_shift_b, CRC24B_POLY);
          prep_const_a <= gf_mul(prep_const_a, prep_shift_a, CRC24A_POLY);
        end
        lane_low[prep_set][prep_lane] <= (prep_low_left > 0) ? prep_low_left[F_W-1:0] : {F_W{1'b0}};
        lane_high[prep_set][prep_lane] <= (prep_high_left <= 0) ? {SUB_W{1'b0}} :
            (prep_high_left >= $signed(
            {{(K_W + 2 - SUB_W) {1'b0}}, prep_len}
        )) ? prep_len : prep_high_left[SUB_W-1:0];
        prep_low_left <= prep_low_left - $signed({{(K_W + 2 - SUB_W) {1'b0}}, prep_len});
        prep_high_left <= prep_high_left - $signed({{(K_W + 2 - SUB_W) {1'b0}}, prep_len});
      end
      PREP_LENGTH: begin
        if (payload_bit)
          prep_power <= times_x(gf_mul(prep_power, prep_power, CRC24A_POLY), CRC24A_POLY);
        else prep_power <= gf_mul(prep_power, prep_power, CRC24A_POLY);
        if (prep_bit == 4'd0) begin
          length_shift[prep_set] <= prep_payload[0] ?
              times_x(gf_mul(prep_power, prep_power, CRC24A_POLY), CRC24A_POLY) :
              gf_mul(prep_power, prep_power, CRC24A_POLY);
        end
      end
      default: begin
      end
    endcase
  end

  genvar set;
  generate
    for (set = 0; set < 2; set = set + 1) begin : g_set
      wire fill;

      assign fill = (prep_state == PREP_TABLE) && (prep_set == set);

      lgz_ram_1r1w #(
          .DEPTH (ROWS),
          .WIDTH (2 * CRC_W),
          .ADDR_W(ROW_W)
      ) u_table_even (
          .clk  (clk),
          .re   (in_valid && active_set == set),
          .raddr(in_row_even),
          .rdata({table_a_even[set], table_b_even[set]}),
          .we   (fill),
          .waddr(prep_offset[ROW_W-1:0]),
          .wdata({times_x(prep_term_a, CRC24A_POLY), times_x(prep_term_b, CRC24B_POLY)})
      );

      lgz_ram_1r1w #(
          .DEPTH (ROWS),
          .WIDTH (2 * CRC_W),
          .ADDR_W(ROW_W)
      ) u_table_odd (
          .clk  (clk),
          .re   (in_valid && active_set == set),
          .raddr(in_row_odd),
          .rdata({table_a_odd[set], table_b_odd[set]}),
          .we   (fill),
          .waddr(prep_offset[ROW_W-1:0]),
          .wdata({prep_term_a, prep_term_b})
      );
    end
  endgenerate

  // Shift the given context by x^len in the cycle after the load
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_pending <= 1'b0;
    end else begin
      base_pending <= job_load;
    end
  end

  always @(posedge clk) begin
    if (job_load) base_value <= job_ctx;
    if (base_pending) begin
      base_shifted <= gf_mul(base_value, length_shift[active_set], CRC24A_POLY);
      job_shift <= length_shift[active_set];
    end
  end

  // Register the bits while the tables read
  always @(posedge clk) begin
    row_even_q  <= in_row_even;
    row_odd_q   <= in_row_odd;
    hard_even_q <= in_hard_even;
    hard_odd_q  <= in_hard_odd;
  end

  // Add the lane constants selected by the bits, filler and CRC24B bits left out of CRC24A
  always @(*) begin
    sum_b_even  = {CRC_W{1'b0}};
    sum_b_odd   = {CRC_W{1'b0}};
    sum_a_even  = {CRC_W{1'b0}};
    sum_a_odd   = {CRC_W{1'b0}};
    offset_even = {row_even_q, 1'b0};
    offset_odd  = {row_odd_q, 1'b1};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      payload_even = (offset_even >= {3'b000, lane_low[active_set][lane]});
      payload_odd  = (offset_odd >= {3'b000, lane_low[active_set][lane]});
      if (hard_even_q[lane] && payload_even)
        sum_b_even = sum_b_even ^ lane_const_b[active_set][lane];
      if (hard_odd_q[lane] && payload_odd) sum_b_odd = sum_b_odd ^ lane_const_b[active_set][lane];
      if (hard_even_q[lane] && payload_even && offset_even < lane_high[active_set][lane])
        sum_a_even = sum_a_even ^ lane_const_a[active_set][lane];
      if (hard_odd_q[lane] && payload_odd && offset_odd < lane_high[active_set][lane])
        sum_a_odd = sum_a_odd ^ lane_const_a[active_set][lane];
    end
  end

  // Scale by the offset terms and accumulate
  always @(posedge clk) begin
    sum_b_even_q <= sum_b_even;
    sum_b_odd_q <= sum_b_odd;
    sum_a_even_q <= sum_a_even;
    sum_a_odd_q <= sum_a_odd;
    term_b_even_q <= table_b_even[active_set];
    term_b_odd_q <= table_b_odd[active_set];
    term_a_even_q <= table_a_even[active_set];
    term_a_odd_q <= table_a_odd[active_set];
    product_b_q <= gf_mul(
        sum_b_even_q, term_b_even_q, CRC24B_POLY
    ) ^ gf_mul(
        sum_b_odd_q, term_b_odd_q, CRC24B_POLY
    );
    product_a_q <= gf_mul(
        sum_a_even_q, term_a_even_q, CRC24A_POLY
    ) ^ gf_mul(
        sum_a_odd_q, term_a_odd_q, CRC24A_POLY
    );
    if (stage_valid[2]) begin
      remainder_b <= stage_first[2] ? product_b_q : remainder_b ^ product_b_q;
      remainder_a <= stage_first[2] ? product_a_q : remainder_a ^ product_a_q;
    end
  end

  // Put the context in front of this block's payload
  assign total_a = base_shifted ^ remainder_a;

  // Hand the verdicts out CRC_LAT cycles after the last bit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 3'd0;
      stage_first <= 3'd0;
      stage_last <= 4'd0;
      verdict_valid_q <= {(VERDICT_DELAY + 1) {1'b0}};
      verdict_pass_q <= {(VERDICT_DELAY + 1) {1'b0}};
      verdict_tb_pass_q <= {(VERDICT_DELAY + 1) {1'b0}};
    end else begin
      stage_valid <= {stage_valid[1:0], in_valid};
      stage_first <= {stage_first[1:0], in_valid && in_first};
      stage_last <= {stage_last[2:0], in_valid && in_last};
      verdict_valid_q <= {verdict_valid_q[VERDICT_DELAY-1:0], stage_last[3]};
      verdict_pass_q <= {verdict_pass_q[VERDICT_DELAY-1:0], remainder_b == {CRC_W{1'b0}}};
      verdict_tb_pass_q <= {verdict_tb_pass_q[VERDICT_DELAY-1:0], total_a == {CRC_W{1'b0}}};
    end
  end

  // Carry the payload CRC24A alongside, without the context
  always @(posedge clk) begin
    verdict_crc_q[0] <= remainder_a;
    for (stage = 1; stage <= VERDICT_DELAY; stage = stage + 1)
    verdict_crc_q[stage] <= verdict_crc_q[stage-1];
  end

  assign verdict_valid = verdict_valid_q[VERDICT_DELAY];
  assign verdict_pass = verdict_pass_q[VERDICT_DELAY];
  assign verdict_tb_pass = verdict_tb_pass_q[VERDICT_DELAY];
  assign verdict_crc = verdict_crc_q[VERDICT_DELAY];
  assign verdict_shift = job_shift;

endmodule
