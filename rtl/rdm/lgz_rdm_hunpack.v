// HARQ image reader

module lgz_rdm_hunpack (
    clk,
    rst_n,
    drain,
    beat_valid,
    beat_ready,
    beat_data,
    chunk_valid,
    chunk_data,
    chunk_take,
    chunk_size,
    flush
);
  `include "lgz_params.vh"
  `include "lgz_rdm.vh"

  input wire clk;
  input wire rst_n;
  input wire drain;
  input wire beat_valid;
  output wire beat_ready;
  input wire [BEAT_W-1:0] beat_data;
  output wire chunk_valid;
  output wire [RDM_CHUNK_BYTES*8-1:0] chunk_data;
  input wire chunk_take;
  input wire [RDM_SIZE_W:0] chunk_size;
  input wire flush;

  reg [5:0] ptr;
  wire head_valid;
  wire [BEAT_W-1:0] head_data;
  wire head_pop;
  wire [6:0] ptr_sum;
  reg [RDM_CHUNK_BYTES*8-1:0] picked;
  reg [6:0] byte_index;
  integer i;
  // The queue depth is not needed, because the head beat is read in place.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RDM_HFIFO_AW:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ptr_sum = {1'b0, ptr} + chunk_size;
  assign head_pop = drain || (chunk_take && ptr_sum[6]) || (flush && (ptr != 6'd0));
  assign chunk_valid = head_valid && !drain;
  assign chunk_data = picked;

  // Take the bytes from the pointer on
  always @* begin
    for (i = 0; i < RDM_CHUNK_BYTES; i = i + 1) begin
      byte_index = {1'b0, ptr} + i[6:0];
      picked[i*8+:8] = byte_index[6] ? 8'd0 : head_data[byte_index[5:0]*8+:8];
    end
  end

  // Queue the read beats
  lgz_fifo #(
      .WIDTH (BEAT_W),
      .DEPTH (RDM_HFIFO_DEPTH),
      .ADDR_W(RDM_HFIFO_AW)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  (beat_data),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_data),
      .count    (count)
  );

  // Step through the head beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ptr <= 6'd0;
    else if (drain || flush) ptr <= 6'd0;
    else if (chunk_take) ptr <= ptr_sum[5:0];
  end

endmodule
