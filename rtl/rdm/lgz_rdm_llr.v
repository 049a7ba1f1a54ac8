// Input LLR aligner

module lgz_rdm_llr (
    clk,
    rst_n,
    clear,
    beat_valid,
    beat_ready,
    beat_data,
    grp_valid,
    grp_ready,
    grp_region,
    grp_col,
    grp_off,
    grp_mask,
    grp_index,
    grp_count,
    put_valid,
    put_region,
    put_col,
    put_off,
    put_mask,
    put_data
);
  `include "lgz_params.vh"
  `include "lgz_rdm.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire beat_valid;
  output wire beat_ready;
  input wire [BEAT_W-1:0] beat_data;
  input wire grp_valid;
  output wire grp_ready;
  input wire grp_region;
  input wire [4:0] grp_col;
  input wire [RDM_OFF_W-1:0] grp_off;
  input wire [RDM_SLOTS-1:0] grp_mask;
  input wire [RDM_SLOTS*5-1:0] grp_index;
  input wire [RDM_LEN_W-1:0] grp_count;
  output reg put_valid;
  output reg put_region;
  output reg [4:0] put_col;
  output reg [RDM_OFF_W-1:0] put_off;
  output reg [RDM_SLOTS-1:0] put_mask;
  output reg [RDM_SLOTS*LLR_W-1:0] put_data;

  localparam [LLR_W-1:0] LLR_MIN = 8'h80;
  localparam [LLR_W-1:0] LLR_NEG_MAX = 8'h81;

  reg [BEAT_W-1:0] lo;
  reg [BEAT_W-1:0] hi;
  reg lo_valid;
  reg hi_valid;
  reg [5:0] ptr;
  wire [2*BEAT_W-1:0] window;
  wire [7:0] avail;
  wire take;
  wire [6:0] ptr_sum;
  wire shift;
  wire lo_after;
  wire hi_after;
  reg [RDM_SLOTS*LLR_W-1:0] picked;
  reg [6:0] byte_index;
  reg [LLR_W-1:0] value;
  integer i;

  // Count the bytes on hand
  assign window = {hi, lo};
  assign avail = !lo_valid ? 8'd0 : (8'd64 - {2'd0, ptr} + (hi_valid ? 8'd64 : 8'd0));
  assign take = grp_valid && ({2'd0, grp_count} <= avail);
  assign grp_ready = take;
  assign ptr_sum = {1'b0, ptr} + {1'b0, grp_count};
  assign shift = take && ptr_sum[6];
  assign lo_after = shift ? hi_valid : lo_valid;
  assign hi_after = shift ? 1'b0 : hi_valid;
  assign beat_ready = !clear && (!lo_after || !hi_after);

  // Pick each slot's byte and clamp it
  always @* begin
    for (i = 0; i < RDM_SLOTS; i = i + 1) begin
      byte_index = {1'b0, ptr} + {2'd0, grp_index[i*5+:5]};
      value = window[byte_index*8+:8];
      if (value == LLR_MIN) value = LLR_NEG_MAX;
      picked[i*LLR_W+:LLR_W] = grp_mask[i] ? value : {LLR_W{1'b0}};
    end
  end

  // Hold two beats of the stream
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo_valid <= 1'b0;
      hi_valid <= 1'b0;
      ptr <= 6'd0;
    end else if (clear) begin
      lo_valid <= 1'b0;
      hi_valid <= 1'b0;
      ptr <= 6'd0;
    end else begin
      if (take) ptr <= ptr_sum[5:0];
      lo_valid <= lo_after || (beat_valid && beat_ready);
      hi_valid <= hi_after || (beat_valid && beat_ready && lo_after);
    end
  end

  always @(posedge clk) begin
    if (shift) lo <= hi;
    if (beat_valid && beat_ready) begin
      if (lo_after) hi <= beat_data;
      else lo <= beat_data;
    end
  end

  // Hand the group to the buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      put_valid <= 1'b0;
    end else begin
      put_valid <= take && !clear;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      put_region <= grp_region;
      put_col <= grp_col;
      put_off <= grp_off;
      put_mask <= grp_mask;
      put_data <= picked;
    end
  end

endmodule
