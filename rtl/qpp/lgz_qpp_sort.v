// Bank index sort network

module lgz_qpp_sort (
    keys,
    settings,
    sorted_keys
);
  `include "lgz_params.vh"
  `include "lgz_core.vh"
  `include "lgz_qpp.vh"

  parameter FIRST_LAYER = 0;
  parameter LAST_LAYER = SORT_LAYERS;

  input wire [LANES*LANE_W-1:0] keys;
  output wire [SORT_SET_W-1:0] settings;
  output wire [LANES*LANE_W-1:0] sorted_keys;

  genvar layer;
  genvar lane;
  generate
    for (layer = 0; layer < SORT_LAYERS; layer = layer + 1) begin : g_layer
      localparam integer SPAN = layer_span(layer);
      wire [LANES*LANE_W-1:0] keys_in;
      wire [LANES*LANE_W-1:0] keys_out;

      if (layer == 0) begin : g_first
        assign keys_in = keys;
      end else begin : g_next
        assign keys_in = g_layer[layer-1].keys_out;
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        if (layer < FIRST_LAYER || layer >= LAST_LAYER) begin : g_skip
          assign settings[layer*LANES+lane] = 1'b0;
          assign keys_out[lane*LANE_W+:LANE_W] = keys_in[lane*LANE_W+:LANE_W];
        end else if (layer_low(layer, lane)) begin : g_low
          wire [LANE_W-1:0] key_low;
          wire [LANE_W-1:0] key_high;
          wire swap;

          // Compare with the partner and keep the smaller key low
          assign key_low = keys_in[lane*LANE_W+:LANE_W];
          assign key_high = keys_in[(lane+SPAN)*LANE_W+:LANE_W];
          assign swap = key_low > key_high;
          assign settings[layer*LANES+lane] = swap;
          assign keys_out[lane*LANE_W+:LANE_W] = swap ? key_high : key_low;
        end else if (lane >= SPAN && layer_low(layer, lane - SPAN)) begin : g_high
          wire [LANE_W-1:0] key_low;
          wire [LANE_W-1:0] key_high;

          assign key_low = keys_in[(lane-SPAN)*LANE_W+:LANE_W];
          assign key_high = keys_in[lane*LANE_W+:LANE_W];
          assign settings[layer*LANES+lane] = 1'b0;
          assign keys_out[lane*LANE_W+:LANE_W] = (key_low > key_high) ? key_low : key_high;
        end else begin : g_pass
          assign settings[layer*LANES+lane] = 1'b0;
          assign keys_out[lane*LANE_W+:LANE_W] = keys_in[lane*LANE_W+:LANE_W];
        end
      end
    end

    assign sorted_keys = g_layer[SORT_LAYERS-1].keys_out;

  endgenerate

endmodule
