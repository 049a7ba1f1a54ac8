// Encoder cycle function

// Needs K_W, F_W, E_W and NCB_W from lgz_params.vh. A module includes this
// file inside its body and may call only some of the functions.
localparam ENC_COST_W = 17;
localparam ENC_SHIFT_W = 3;
localparam ENC_NULL_W = 8;
localparam ENC_ROWS_W = K_W - 4;

// The functions read only parts of their inputs and rounding sums
/* verilator lint_off UNUSEDSIGNAL */

// Lower bound n of the non-NULL positions below Ncb
function automatic [NCB_W-1:0] lgz_enc_cost_real;
  input [K_W-1:0] k;
  input [F_W-1:0] f;
  input [NCB_W-1:0] ncb;
  reg [ENC_ROWS_W-1:0] rows;
  reg [NCB_W-1:0] k_pi;
  reg [4:0] dummies;
  reg [ENC_NULL_W-1:0] sys_nulls;
  reg [ENC_NULL_W-1:0] nulls;
  begin
    rows = {1'b0, k[K_W-1:5]} + 1'b1;
    k_pi = {1'b0, rows, 5'd0};
    dummies = 5'd28 - k[4:0];
    sys_nulls = {3'd0, dummies} + {2'd0, f};
    nulls = (ncb > k_pi) ? {sys_nulls[ENC_NULL_W-2:0], 1'b0} + {3'd0, dummies} : sys_nulls;
    lgz_enc_cost_real = (ncb > {{(NCB_W - ENC_NULL_W) {1'b0}}, nulls}) ?
        ncb - {{(NCB_W - ENC_NULL_W) {1'b0}}, nulls} : {{(NCB_W - 1) {1'b0}}, 1'b1};
  end
endfunction

// A matrix of fewer than 64 rows, K < 2016
function automatic lgz_enc_cost_small;
  input [K_W-1:0] k;
  begin
    lgz_enc_cost_small = (k[K_W-1:5] < 8'd63);
  end
endfunction

// Output through the linear copy
function automatic lgz_enc_cost_copy;
  input [K_W-1:0] k;
  input [E_W-1:0] e;
  input [NCB_W-1:0] real_low;
  begin
    lgz_enc_cost_copy = lgz_enc_cost_small(k) && (e > {{(E_W - NCB_W) {1'b0}}, real_low});
  end
endfunction

// Word multiplier of a short copy, as a shift
function automatic [ENC_SHIFT_W-1:0] lgz_enc_cost_shift;
  input [NCB_W-1:0] real_low;
  begin
    if (real_low[NCB_W-1:6] != {(NCB_W - 6) {1'b0}}) lgz_enc_cost_shift = 3'd0;
    else if (real_low[5:4] != 2'd0) lgz_enc_cost_shift = 3'd1;
    else if (real_low[3]) lgz_enc_cost_shift = 3'd2;
    else if (real_low[2]) lgz_enc_cost_shift = 3'd3;
    else if (real_low[1]) lgz_enc_cost_shift = 3'd4;
    else lgz_enc_cost_shift = 3'd5;
  end
endfunction

// Engine cycles of an encode job, without the job gap
function automatic [ENC_COST_W-1:0] lgz_enc_cost_cycles;
  input [K_W-1:0] k;
  input [E_W-1:0] e;
  input [NCB_W-1:0] ncb;
  input [NCB_W-1:0] real_low;
  reg [K_W:0] k_round;
  reg [E_W:0] e_round;
  reg [ENC_COST_W-1:0] words;
  reg [ENC_COST_W-1:0] rsc;
  reg [ENC_COST_W-1:0] output_words;
  reg [ENC_COST_W-1:0] walk;
  reg small_matrix;
  reg use_copy;
  begin
    k_round = {1'b0, k} + 14'd11;
    e_round = {1'b0, e} + 18'd63;
    rsc = {{(ENC_COST_W - K_W + 2) {1'b0}}, k_round[K_W:3]};
    words = {{(ENC_COST_W - E_W + 5) {1'b0}}, e_round[E_W:6]};
    small_matrix = lgz_enc_cost_small(k);
    use_copy = lgz_enc_cost_copy(k, e, real_low);
    output_words = use_copy ? words << lgz_enc_cost_shift(real_low) : words;
    walk = {ENC_COST_W{1'b0}};
    if (use_copy) walk = {{(ENC_COST_W - NCB_W + 6) {1'b0}}, ncb[NCB_W-1:6]};
    if (small_matrix) walk = walk + 17'd64;
    lgz_enc_cost_cycles = rsc + output_words + walk;
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */
