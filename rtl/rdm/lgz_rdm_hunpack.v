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
    chunk_words,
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
  input wire [3:0] chunk_words;
  input wire flush;

  reg [3:0] ptr;
  wire head_valid;
  wire [BEAT_W-1:0] head_data;
  wire head_pop;
  wire [4:0] ptr_sum;
  reg [RDM_CHUNK_BYTES*8-1:0] picked;
  reg [4:0] word_index;
  integer i;
  // The queue depth is not needed, because the head beat is read in place.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RDM_HFIFO_AW:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Count in 4-byte words, because every chunk size and offset is a multiple of 4
  assign ptr_sum = {1'b0, ptr} + {1'b0, chunk_words};
  assign head_pop = drain || (chunk_take && ptr_sum[4]) || (flush && (ptr != 4'd0));
  assign chunk_valid = head_valid && !drain;
  assign chunk_data = picked;

  // Take the words from the pointer on
  always @* begin
    for (i = 0; i < RDM_CHUNK_BYTES / 4; i = i + 1) begin
      word_index = {1'b0, ptr} + i[4:0];
      picked[i*32+:32] = word_index[4] ? 32'd0 : head_data[word_index[3:0]*32+:32];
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
    if (!rst_n) ptr <= 4'd0;
    else if (drain || flush) ptr <= 4'd0;
    else if (chunk_take) ptr <= ptr_sum[3:0];
  end

endmodule
