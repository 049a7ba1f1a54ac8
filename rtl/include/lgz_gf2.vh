// Multiplication of CRC residues in GF(2)[x] modulo a generator

// Needs CRC_W. A module includes this file inside its body.

// Give, for one result bit, that bit of x^d mod g for every degree d of a product
function automatic [2*CRC_W-2:0] reduce_mask;
  input [4:0] bit_index;
  input [CRC_W-1:0] poly;
  integer degree;
  reg [CRC_W-1:0] power;
  begin
    power = {{(CRC_W - 1) {1'b0}}, 1'b1};
    for (degree = 0; degree < 2 * CRC_W - 1; degree = degree + 1) begin
      reduce_mask[degree] = power[bit_index];
      power = {power[CRC_W-2:0], 1'b0} ^ (power[CRC_W-1] ? poly : {CRC_W{1'b0}});
    end
  end
endfunction

// Multiply two residues modulo a generator. Form the carry-less product
// first and reduce it with constant masks, so that every bit is a balanced
// XOR tree rather than a chain of 24 conditional shifts.
function automatic [CRC_W-1:0] gf_mul;
  input [CRC_W-1:0] a;
  input [CRC_W-1:0] b;
  input [CRC_W-1:0] poly;
  reg [2*CRC_W-2:0] product;
  reg [2*CRC_W-2:0] shifted;
  reg [CRC_W-1:0] terms;
  integer degree;
  integer index;
  begin
    for (degree = 0; degree < 2 * CRC_W - 1; degree = degree + 1) begin
      for (index = 0; index < CRC_W; index = index + 1) begin
        shifted = {{(CRC_W - 1) {1'b0}}, a} << index;
        terms[index] = shifted[degree] & b[index];
      end
      product[degree] = ^terms;
    end
    for (index = 0; index < CRC_W; index = index + 1) begin
      gf_mul[index] = ^(product & reduce_mask(index[4:0], poly));
    end
  end
endfunction
