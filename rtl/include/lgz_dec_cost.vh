// Decoder cycle function

// Needs COST_W from lgz_sfq.vh and the descriptor fields of lgz_desc.vh. A
// module includes this file inside its body.
localparam DEC_COST_LAT_W = 11;

// The function reads only the fields of the cost
/* verilator lint_off UNUSEDSIGNAL */

// Charge a decode job from its raw descriptor fields
function automatic [COST_W-1:0] lgz_dec_cost;
  input [DESC_W-1:0] cost_desc;
  reg [K_W-1:0] k;
  reg [HI_W-1:0] half_iters;
  reg [WIN_W-2:0] window_half;
  reg [WIN_W-3:0] window_quarter;
  reg overlap;
  reg [DEC_COST_LAT_W-1:0] half_sub;
  reg [WIN_W-3:0] border_half;
  reg [DEC_COST_LAT_W-1:0] border_wide;
  reg [DEC_COST_LAT_W-1:0] latency;
  reg [DEC_COST_LAT_W-1:0] per_half;
  reg [COST_W-1:0] product;
  integer bit_index;
  begin
    k = cost_desc[DESC_K_LSB+:K_W];
    half_iters = cost_desc[DESC_HI_LSB+:HI_W];
    window_half = cost_desc[DESC_WIN_LSB+1+:WIN_W-1];
    window_quarter = cost_desc[DESC_WIN_LSB+2+:WIN_W-2];
    overlap = cost_desc[DESC_OVERLAP];

    // Take B/2 as K >> (log2 P + 1)
    half_sub = (k[4:0] == 5'd0) ? {3'b000, k[K_W-1:5]} :
               (k[3:0] == 4'd0) ? {2'b00, k[K_W-1:4]} : {1'b0, k[K_W-1:3]};

    // Take Ab/2 as min(W/4, B/2)
    border_half = (half_sub < {{(DEC_COST_LAT_W - WIN_W + 2) {1'b0}}, window_quarter}) ?
                  half_sub[WIN_W-3:0] : window_quarter;
    border_wide = {{(DEC_COST_LAT_W - WIN_W + 2) {1'b0}}, border_half};

    // Add the window drain, acquisition and pipeline
    latency = {{(DEC_COST_LAT_W - WIN_W + 1) {1'b0}}, window_half} + ACQ_LEN + PIPE;
    per_half = half_sub + (overlap ? border_wide : latency);

    // Multiply by the half-iteration count
    product = {COST_W{1'b0}};
    for (bit_index = 0; bit_index < HI_W; bit_index = bit_index + 1) begin
      if (half_iters[bit_index])
        product = product + ({{(COST_W - DEC_COST_LAT_W) {1'b0}}, per_half} << bit_index);
    end

    // Add the one latency, or the first acquisition reads without overlap
    lgz_dec_cost = product + {{(COST_W - DEC_COST_LAT_W) {1'b0}}, (overlap ? latency : border_wide)} +
                   JOB_GAP;
  end
endfunction

/* verilator lint_on UNUSEDSIGNAL */
