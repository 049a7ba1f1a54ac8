// Parallel CRC and stop verdict

module lgz_crc (
    clk,
    rst_n,
    prep_start,
    prep_sub_len,
    prep_lanes_log2,
    prep_filler,
    prep_busy,
    job_load,
    in_valid,
    in_first,
    in_last,
    in_row_even,
    in_row_odd,
    in_hard_even,
    in_hard_odd,
    verdict_valid,
    verdict_pass
);
  `include "lgz_params.vh"
  `include "lgz_core.vh"

  input wire clk;
  input wire rst_n;
  input wire prep_start;
  input wire [SUB_W-1:0] prep_sub_len;
  input wire [2:0] prep_lanes_log2;
  input wire [F_W-1:0] prep_filler;
  output wire prep_busy;
  input wire job_load;
  input wire in_valid;
  input wire in_first;
  input wire in_last;
  input wire [ROW_W-1:0] in_row_even;
  input wire [ROW_W-1:0] in_row_odd;
  input wire [LANES-1:0] in_hard_even;
  input wire [LANES-1:0] in_hard_odd;
  output wire verdict_valid;
  output wire verdict_pass;

  localparam [1:0] PREP_IDLE = 2'd0;
  localparam [1:0] PREP_TABLE = 2'd1;
  localparam [1:0] PREP_LANES = 2'd2;
  localparam VERDICT_DELAY = CRC_LAT - 5;

  // Preparation state
  reg [1:0] prep_state;
  reg prep_set;
  reg [SUB_W-1:0] prep_offset;
  reg [LANE_W-1:0] prep_lane;
  reg [LANE_W-1:0] prep_last_lane;
  reg [SUB_W-1:0] prep_len;
  reg [CRC_W-1:0] prep_term;
  reg [CRC_W-1:0] prep_block_shift;
  reg [CRC_W-1:0] prep_lane_const;
  reg signed [K_W:0] prep_filler_left;

  // Per-job constants, two sets
  reg [CRC_W-1:0] lane_const[0:1][0:LANES-1];
  reg [F_W-1:0] lane_filler[0:1][0:LANES-1];
  reg active_set;

  // Accumulation pipeline
  reg [2:0] stage_valid;
  reg [2:0] stage_first;
  reg [3:0] stage_last;
  reg [ROW_W-1:0] row_even_q;
  reg [ROW_W-1:0] row_odd_q;
  reg [LANES-1:0] hard_even_q;
  reg [LANES-1:0] hard_odd_q;
  reg [CRC_W-1:0] sum_even_q;
  reg [CRC_W-1:0] sum_odd_q;
  reg [CRC_W-1:0] term_even_q;
  reg [CRC_W-1:0] term_odd_q;
  reg [CRC_W-1:0] product_q;
  reg [CRC_W-1:0] remainder;
  reg [VERDICT_DELAY:0] verdict_valid_q;
  reg [VERDICT_DELAY:0] verdict_pass_q;
  wire [CRC_W-1:0] table_even[0:1];
  wire [CRC_W-1:0] table_odd[0:1];
  reg [CRC_W-1:0] sum_even;
  reg [CRC_W-1:0] sum_odd;

  integer lane;

  // Multiply two residues modulo the generator
  function automatic [CRC_W-1:0] gf_mul;
    input [CRC_W-1:0] a;
    input [CRC_W-1:0] b;
    integer bit_index;
    reg [CRC_W-1:0] shifted;
    begin
      gf_mul  = {CRC_W{1'b0}};
      shifted = a;
      for (bit_index = 0; bit_index < CRC_W; bit_index = bit_index + 1) begin
        if (b[bit_index]) gf_mul = gf_mul ^ shifted;
        shifted = {shifted[CRC_W-2:0], 1'b0} ^ (shifted[CRC_W-1] ? CRC24B_POLY : {CRC_W{1'b0}});
      end
    end
  endfunction

  // Multiply a residue by x
  function automatic [CRC_W-1:0] times_x;
    input [CRC_W-1:0] a;
    begin
      times_x = {a[CRC_W-2:0], 1'b0} ^ (a[CRC_W-1] ? CRC24B_POLY : {CRC_W{1'b0}});
    end
  endfunction

  assign prep_busy = (prep_state != PREP_IDLE);

  // Walk the offsets from B-1 down, then the lanes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_state <= PREP_IDLE;
      prep_set <= 1'b0;
      prep_offset <= {SUB_W{1'b0}};
      prep_lane <= {LANE_W{1'b0}};
      prep_last_lane <= {LANE_W{1'b0}};
      prep_len <= {SUB_W{1'b0}};
      active_set <= 1'b0;
    end else begin
      if (job_load) active_set <= prep_set;
      case (prep_state)
        PREP_IDLE: begin
          if (prep_start) begin
            prep_state <= PREP_TABLE;
            prep_set <= job_load ? !prep_set : !active_set;
            prep_offset <= prep_sub_len - 1'b1;
            prep_len <= prep_sub_len;
            prep_last_lane <= (4'd1 << prep_lanes_log2) - 4'd1;
          end
        end
        PREP_TABLE: begin
          if (prep_offset == {SUB_W{1'b0}}) begin
            prep_state <= PREP_LANES;
            prep_lane  <= {LANE_W{1'b0}};
          end else begin
            prep_offset <= prep_offset - 1'b1;
          end
        end
        PREP_LANES: begin
          prep_lane <= prep_lane + 1'b1;
          if (prep_lane == prep_last_lane) prep_state <= PREP_IDLE;
        end
        default: prep_state <= PREP_IDLE;
      endcase
    end
  end

  // Form the offset terms, x^B, the lane constants and filler limits
  always @(posedge clk) begin
    case (prep_state)
      PREP_IDLE: begin
        prep_term <= CRC24B_POLY;
        prep_block_shift <= {{(CRC_W - 1) {1'b0}}, 1'b1};
        prep_lane_const <= {{(CRC_W - 1) {1'b0}}, 1'b1};
        prep_filler_left <= {{(K_W + 1 - F_W) {1'b0}}, prep_filler};
      end
      PREP_TABLE: begin
        prep_term <= times_x(prep_term);
        prep_block_shift <= times_x(prep_block_shift);
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          lane_const[prep_set][lane]  <= {CRC_W{1'b0}};
          lane_filler[prep_set][lane] <= {F_W{1'b0}};
        end
      end
      PREP_LANES: begin
        lane_const[prep_set][prep_last_lane-prep_lane] <= prep_lane_const;
        prep_lane_const <= gf_mul(prep_lane_const, prep_block_shift);
        lane_filler[prep_set][prep_lane] <= (prep_filler_left > 0) ?
            prep_filler_left[F_W-1:0] : {F_W{1'b0}};
        prep_filler_left <= prep_filler_left - $signed({{(K_W + 1 - SUB_W) {1'b0}}, prep_len});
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
          .WIDTH (CRC_W),
          .ADDR_W(ROW_W)
      ) u_table_even (
          .clk  (clk),
          .re   (in_valid && active_set == set),
          .raddr(in_row_even),
          .rdata(table_even[set]),
          .we   (fill && !prep_offset[0]),
          .waddr(prep_offset[SUB_W-1:1]),
          .wdata(prep_term)
      );

      lgz_ram_1r1w #(
          .DEPTH (ROWS),
          .WIDTH (CRC_W),
          .ADDR_W(ROW_W)
      ) u_table_odd (
          .clk  (clk),
          .re   (in_valid && active_set == set),
          .raddr(in_row_odd),
          .rdata(table_odd[set]),
          .we   (fill && prep_offset[0]),
          .waddr(prep_offset[SUB_W-1:1]),
          .wdata(prep_term)
      );
    end
  endgenerate

  // Register the bits while the tables read
  always @(posedge clk) begin
    row_even_q  <= in_row_even;
    row_odd_q   <= in_row_odd;
    hard_even_q <= in_hard_even;
    hard_odd_q  <= in_hard_odd;
  end

  // Add the lane constants selected by the bits, filler forced to 0
  always @(*) begin
    sum_even = {CRC_W{1'b0}};
    sum_odd  = {CRC_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (hard_even_q[lane] && ({row_even_q, 1'b0} >= {3'b000, lane_filler[active_set][lane]}))
        sum_even = sum_even ^ lane_const[active_set][lane];
      if (hard_odd_q[lane] && ({row_odd_q, 1'b1} >= {3'b000, lane_filler[active_set][lane]}))
        sum_odd = sum_odd ^ lane_const[active_set][lane];
    end
  end

  // Scale by the offset term and accumulate
  always @(posedge clk) begin
    sum_even_q  <= sum_even;
    sum_odd_q   <= sum_odd;
    term_even_q <= table_even[active_set];
    term_odd_q  <= table_odd[active_set];
    product_q   <= gf_mul(sum_even_q, term_even_q) ^ gf_mul(sum_odd_q, term_odd_q);
    if (stage_valid[2]) remainder <= stage_first[2] ? product_q : remainder ^ product_q;
  end

  // Hand the verdict out CRC_LAT cycles after the last bit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 3'd0;
      stage_first <= 3'd0;
      stage_last <= 4'd0;
      verdict_valid_q <= {(VERDICT_DELAY + 1) {1'b0}};
      verdict_pass_q <= {(VERDICT_DELAY + 1) {1'b0}};
    end else begin
      stage_valid <= {stage_valid[1:0], in_valid};
      stage_first <= {stage_first[1:0], in_valid && in_first};
      stage_last <= {stage_last[2:0], in_valid && in_last};
      verdict_valid_q <= {verdict_valid_q[VERDICT_DELAY-1:0], stage_last[3]};
      verdict_pass_q <= {verdict_pass_q[VERDICT_DELAY-1:0], remainder == {CRC_W{1'b0}}};
    end
  end

  assign verdict_valid = verdict_valid_q[VERDICT_DELAY];
  assign verdict_pass  = verdict_pass_q[VERDICT_DELAY];

endmodule
