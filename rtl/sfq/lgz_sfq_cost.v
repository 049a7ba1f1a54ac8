// Scheduler job cost

module lgz_sfq_cost (
    desc,
    engine,
    cost
);
  `include "lgz_params.vh"
  `include "lgz_desc.vh"
  `include "lgz_sfq.vh"
  `include "lgz_enc_cost.vh"
  input wire [DESC_W-1:0] desc;
  input wire engine;
  output wire [COST_W-1:0] cost;

  localparam LAT_W = 11;
  localparam [LAT_W-1:0] HALF_ITER_TAIL = ACQ_LEN + PIPE;

  wire [K_W-1:0] k;
  wire [HI_W-1:0] half_iters;
  wire [WIN_W-2:0] window_half;
  wire [WIN_W-3:0] window_quarter;
  wire [E_W-1:0] e;
  wire overlap;
  wire [LAT_W-1:0] half_sub;
  wire [WIN_W-3:0] border_half;
  wire [LAT_W-1:0] border_wide;
  wire [LAT_W-1:0] latency;
  wire [LAT_W-1:0] per_half;
  reg [COST_W-1:0] product;
  wire [COST_W-1:0] dec_cost;
  wire [COST_W-1:0] enc_cost;
  wire [F_W-1:0] filler;
  wire [NCB_W-1:0] ncb;
  wire [NCB_W-1:0] enc_real;
  wire [ENC_COST_W-1:0] enc_cycles;
  wire [ENC_COST_W:0] enc_charge;
  integer bit_index;

  assign k = desc[DESC_K_LSB+:K_W];
  assign half_iters = desc[DESC_HI_LSB+:HI_W];
  assign window_half = desc[DESC_WIN_LSB+1+:WIN_W-1];
  assign window_quarter = desc[DESC_WIN_LSB+2+:WIN_W-2];
  assign e = desc[DESC_E_LSB+:E_W];
  assign overlap = desc[DESC_OVERLAP];
  assign filler = desc[DESC_F_LSB+:F_W];
  assign ncb = desc[DESC_NCB_LSB+:NCB_W];

  // Take B/2 as K >> (log2 P + 1)
  assign half_sub = (k[4:0] == 5'd0) ? {3'b000, k[K_W-1:5]} :
                    (k[3:0] == 4'd0) ? {2'b00, k[K_W-1:4]} : {1'b0, k[K_W-1:3]};

  // Take Ab/2 as min(W/4, B/2)
  assign border_half = (half_sub < {{(LAT_W - WIN_W + 2) {1'b0}}, window_quarter}) ?
                       half_sub[WIN_W-3:0] : window_quarter;
  assign border_wide = {{(LAT_W - WIN_W + 2) {1'b0}}, border_half};

  // Add the window drain, acquisition and pipeline
  assign latency = {{(LAT_W - WIN_W + 1) {1'b0}}, window_half} + HALF_ITER_TAIL;
  assign per_half = half_sub + (overlap ? border_wide : latency);

  // Multiply by the half-iteration count
  always @(*) begin
    product = {COST_W{1'b0}};
    for (bit_index = 0; bit_index < HI_W; bit_index = bit_index + 1) begin
      if (half_iters[bit_index])
        product = product + ({{(COST_W - LAT_W) {1'b0}}, per_half} << bit_index);
    end
  end

  // Add the one latency, or the first acquisition reads without overlap
  assign dec_cost = product + {{(COST_W - LAT_W) {1'b0}}, (overlap ? latency : border_wide)} + JOB_GAP;

  // Charge an encoder job its cycle function and the gap, saturated
  assign enc_real = lgz_enc_cost_real(k, filler, ncb);
  assign enc_cycles = lgz_enc_cost_cycles(k, e, ncb, enc_real);
  assign enc_charge = {1'b0, enc_cycles} + JOB_GAP;
  assign enc_cost = (enc_charge[ENC_COST_W:COST_W] != 2'd0) ? {COST_W{1'b1}} : enc_charge[COST_W-1:0];

  assign cost = engine ? enc_cost : dec_cost;

endmodule
