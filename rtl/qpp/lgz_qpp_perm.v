// Slave permutation network

module lgz_qpp_perm (
    settings,
    in_data,
    out_data
);
  `include "lgz_params.vh"
  `include "lgz_core.vh"
  `include "lgz_qpp.vh"

  parameter WIDTH = 8;
  parameter INVERSE = 0;

  input wire [SORT_SET_W-1:0] settings;
  input wire [LANES*WIDTH-1:0] in_data;
  output wire [LANES*WIDTH-1:0] out_data;


  genvar step;
  genvar lane;
  generate
    for (step = 0; step < SORT_LAYERS; step = step + 1) begin : g_step
      // Walk the layers backwards for the inverse permutation
      localparam integer LAYER = INVERSE ? SORT_LAYERS - 1 - step : step;
      localparam integer SPAN = layer_span(LAYER);
      wire [LANES*WIDTH-1:0] data_in;
      wire [LANES*WIDTH-1:0] data_out;

      if (step == 0) begin : g_first
        assign data_in = in_data;
      end else begin : g_next
        assign data_in = g_step[step-1].data_out;
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        if (layer_low(LAYER, lane)) begin : g_low
          assign data_out[lane*WIDTH+:WIDTH] = settings[LAYER*LANES+lane] ?
              data_in[(lane+SPAN)*WIDTH+:WIDTH] : data_in[lane*WIDTH+:WIDTH];
        end else if (lane >= SPAN && layer_low(LAYER, lane - SPAN)) begin : g_high
          assign data_out[lane*WIDTH+:WIDTH] = settings[LAYER*LANES+lane-SPAN] ?
              data_in[(lane-SPAN)*WIDTH+:WIDTH] : data_in[lane*WIDTH+:WIDTH];
        end else begin : g_pass
          assign data_out[lane*WIDTH+:WIDTH] = data_in[lane*WIDTH+:WIDTH];
        end
      end
    end

    assign out_data = g_step[SORT_LAYERS-1].data_out;
  endgenerate

endmodule
