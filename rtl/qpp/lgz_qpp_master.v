// Two-stage master sort

module lgz_qpp_master (
    clk,
    rst_n,
    interleaved,
    keys_even,
    keys_odd,
    early_settings_even,
    early_settings_odd,
    settings_even,
    settings_odd,
    duplicate
);
  `include "lgz_params.vh"
  `include "lgz_core.vh"
  `include "lgz_qpp.vh"

  // Layers below FIRST_LAYER were sorted before the keys arrive
  parameter FIRST_LAYER = 0;

  localparam SPLIT = SORT_LAYERS / 2;

  input wire clk;
  input wire rst_n;
  input wire interleaved;
  input wire [LANES*LANE_W-1:0] keys_even;
  input wire [LANES*LANE_W-1:0] keys_odd;
  input wire [SORT_SET_W-1:0] early_settings_even;
  input wire [SORT_SET_W-1:0] early_settings_odd;
  output reg [SORT_SET_W-1:0] settings_even;
  output reg [SORT_SET_W-1:0] settings_odd;
  output wire duplicate;

  wire [LANES*LANE_W-1:0] identity_keys;
  wire [  SORT_SET_W-1:0] first_set_even;
  wire [  SORT_SET_W-1:0] first_set_odd;
  wire [LANES*LANE_W-1:0] middle_even;
  wire [LANES*LANE_W-1:0] middle_odd;
  reg  [  SORT_SET_W-1:0] first_set_even_q;
  reg  [  SORT_SET_W-1:0] first_set_odd_q;
  reg  [LANES*LANE_W-1:0] middle_even_q;
  reg  [LANES*LANE_W-1:0] middle_odd_q;
  wire [  SORT_SET_W-1:0] second_set_even;
  wire [  SORT_SET_W-1:0] second_set_odd;
  wire [LANES*LANE_W-1:0] sorted_even;
  wire [LANES*LANE_W-1:0] sorted_odd;
  reg  [LANES*LANE_W-1:0] sorted_even_q;
  reg  [LANES*LANE_W-1:0] sorted_odd_q;

  // Build the natural-order keys
  genvar key;
  generate
    for (key = 0; key < LANES; key = key + 1) begin : g_identity
      localparam [LANE_W-1:0] KEY_ID = key;
      assign identity_keys[key*LANE_W+:LANE_W] = KEY_ID;
    end
  endgenerate

  // Sort the first half of the layers. Ten layers do not fit one cycle at
  // 400 MHz, so the settings come two cycles after the keys.
  lgz_qpp_sort #(
      .FIRST_LAYER(FIRST_LAYER),
      .LAST_LAYER (SPLIT)
  ) u_first_even (
      .keys       (keys_even),
      .settings   (first_set_even),
      .sorted_keys(middle_even)
  );

  lgz_qpp_sort #(
      .FIRST_LAYER(FIRST_LAYER),
      .LAST_LAYER (SPLIT)
  ) u_first_odd (
      .keys       (keys_odd),
      .settings   (first_set_odd),
      .sorted_keys(middle_odd)
  );

  // Choose the natural order after the first half rather than before it,
  // because interleaved comes late in the cycle. Sorted keys in natural order
  // pass every comparator unswapped, so the result is the same.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_set_even_q <= {SORT_SET_W{1'b0}};
      first_set_odd_q  <= {SORT_SET_W{1'b0}};
    end else begin
      first_set_even_q <= interleaved ? early_settings_even | first_set_even : {SORT_SET_W{1'b0}};
      first_set_odd_q  <= interleaved ? early_settings_odd | first_set_odd : {SORT_SET_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    middle_even_q <= interleaved ? middle_even : identity_keys;
    middle_odd_q  <= interleaved ? middle_odd : identity_keys;
  end

  // Sort the second half and merge the switch settings
  lgz_qpp_sort #(
      .FIRST_LAYER(SPLIT),
      .LAST_LAYER (SORT_LAYERS)
  ) u_second_even (
      .keys       (middle_even_q),
      .settings   (second_set_even),
      .sorted_keys(sorted_even)
  );

  lgz_qpp_sort #(
      .FIRST_LAYER(SPLIT),
      .LAST_LAYER (SORT_LAYERS)
  ) u_second_odd (
      .keys       (middle_odd_q),
      .settings   (second_set_odd),
      .sorted_keys(sorted_odd)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_even <= {SORT_SET_W{1'b0}};
      settings_odd  <= {SORT_SET_W{1'b0}};
    end else begin
      settings_even <= first_set_even_q | second_set_even;
      settings_odd  <= first_set_odd_q | second_set_odd;
    end
  end

  always @(posedge clk) begin
    sorted_even_q <= sorted_even;
    sorted_odd_q  <= sorted_odd;
  end

  // Flag a shared bank from the sorted keys
  assign duplicate = has_duplicate(sorted_even_q) || has_duplicate(sorted_odd_q);

endmodule
