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
  `include "lgz_dec_cost.vh"
  input wire [DESC_W-1:0] desc;
  input wire engine;
  output wire [COST_W-1:0] cost;

  wire [K_W-1:0] k;
  wire [E_W-1:0] e;
  wire [COST_W-1:0] dec_cost;
  wire [COST_W-1:0] enc_cost;
  wire [F_W-1:0] filler;
  wire [NCB_W-1:0] ncb;
  wire [NCB_W-1:0] enc_real;
  wire [ENC_COST_W-1:0] enc_cycles;
  wire [ENC_COST_W:0] enc_charge;

  assign k = desc[DESC_K_LSB+:K_W];
  assign e = desc[DESC_E_LSB+:E_W];
  assign filler = desc[DESC_F_LSB+:F_W];
  assign ncb = desc[DESC_NCB_LSB+:NCB_W];

  assign dec_cost = lgz_dec_cost(desc);

  // Charge an encoder job its cycle function and the gap, saturated
  assign enc_real = lgz_enc_cost_real(k, filler, ncb);
  assign enc_cycles = lgz_enc_cost_cycles(k, e, ncb, enc_real);
  assign enc_charge = {1'b0, enc_cycles} + JOB_GAP;
  assign enc_cost = (enc_charge[ENC_COST_W:COST_W] != 2'd0) ? {COST_W{1'b1}} : enc_charge[COST_W-1:0];

  assign cost = engine ? enc_cost : dec_cost;

endmodule
