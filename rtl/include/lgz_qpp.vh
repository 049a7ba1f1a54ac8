// QPP unit functions

// Add two positions modulo K with one carry from offset into bank
function automatic [MR_W-1:0] mr_add;
  input [MR_W-1:0] a;
  input [MR_W-1:0] b;
  input [SUB_W-1:0] sub_len;
  input [LANE_W-1:0] bank_mask;
  reg [SUB_W:0] offset_sum;
  reg [SUB_W+1:0] offset_wrap;
  reg carry;
  reg [LANE_W-1:0] bank_sum;
  begin
    offset_sum = {1'b0, a[SUB_W-1:0]} + {1'b0, b[SUB_W-1:0]};
    offset_wrap = {1'b0, offset_sum} - {2'b00, sub_len};
    carry = !offset_wrap[SUB_W+1];
    bank_sum = a[MR_W-1:SUB_W] + b[MR_W-1:SUB_W] + {{(LANE_W - 1) {1'b0}}, carry};
    mr_add = {bank_sum & bank_mask, carry ? offset_wrap[SUB_W-1:0] : offset_sum[SUB_W-1:0]};
  end
endfunction

// Return the compare distance k of a layer
function automatic integer layer_span;
  input integer layer;
  integer group;
  integer first;
  begin
    group = 0;
    first = 0;
    while (first + group + 1 <= layer) begin
      first = first + group + 1;
      group = group + 1;
    end
    layer_span = (1 << group) >> (layer - first);
  end
endfunction

// Return the merge size p of a layer
function automatic integer layer_merge;
  input integer layer;
  integer group;
  integer first;
  begin
    group = 0;
    first = 0;
    while (first + group + 1 <= layer) begin
      first = first + group + 1;
      group = group + 1;
    end
    layer_merge = 1 << group;
  end
endfunction

// Tell whether a lane is the low end of a comparator in a layer
function automatic layer_low;
  input integer layer;
  input integer lane;
  integer span;
  integer merge;
  integer phase;
  begin
    span  = layer_span(layer);
    merge = layer_merge(layer);
    phase = span % merge;
    if (lane < phase || lane + span >= LANES) layer_low = 1'b0;
    else if (((lane - phase) % (2 * span)) >= span) layer_low = 1'b0;
    else layer_low = (lane / (2 * merge)) == ((lane + span) / (2 * merge));
  end
endfunction

// Tell whether a sorted key vector holds two equal neighbours
function automatic has_duplicate;
  input [LANES*LANE_W-1:0] sorted;
  integer lane;
  begin
    has_duplicate = 1'b0;
    for (lane = 0; lane < LANES - 1; lane = lane + 1) begin
      if (sorted[lane*LANE_W+:LANE_W] == sorted[(lane+1)*LANE_W+:LANE_W]) has_duplicate = 1'b1;
    end
  end
endfunction
