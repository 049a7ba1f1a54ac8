// HARQ image writer

module lgz_rdm_hpack (
    clk,
    rst_n,
    drain,
    chunk_valid,
    chunk_size,
    chunk_data,
    room,
    flush,
    beat_valid,
    beat_ready,
    beat_data
);
  `include "lgz_params.vh"
  `include "lgz_rdm.vh"

  input wire clk;
  input wire rst_n;
  input wire drain;
  input wire chunk_valid;
  input wire [RDM_SIZE_W:0] chunk_size;
  input wire [RDM_CHUNK_BYTES*8-1:0] chunk_data;
  output wire room;
  input wire flush;
  output wire beat_valid;
  input wire beat_ready;
  output wire [BEAT_W-1:0] beat_data;

  localparam [RDM_HFIFO_AW:0] ROOM_LIMIT = RDM_HFIFO_DEPTH - 3;

  reg [BEAT_W-1:0] pack;
  reg [3:0] ptr;
  reg [RDM_CHUNK_BYTES*8-1:0] masked;
  wire [4:0] ptr_sum;
  wire [BEAT_W-1:0] merged;
  wire push;
  // The room check keeps a slot free for every chunk in flight, so the ready is
  // not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RDM_HFIFO_AW:0] count;
  integer i;

  // Keep only the chunk's own bytes
  always @* begin
    for (i = 0; i < RDM_CHUNK_BYTES; i = i + 1) begin
      masked[i*8+:8] = (i < chunk_size) ? chunk_data[i*8+:8] : 8'd0;
    end
  end

  // Count in 4-byte words, because every chunk size and offset is a multiple of 4
  assign ptr_sum = {1'b0, ptr} + chunk_size[RDM_SIZE_W:2];
  assign merged = pack | ({{(BEAT_W - RDM_CHUNK_BYTES * 8) {1'b0}}, masked} << {ptr, 5'd0});
  assign push = !drain && ((chunk_valid && ptr_sum[4]) ||
                           (flush && (chunk_valid ? (ptr_sum[3:0] != 4'd0) : (ptr != 4'd0))));
  assign room = (count <= ROOM_LIMIT);

  // Fill the beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr  <= 4'd0;
      pack <= {BEAT_W{1'b0}};
    end else if (drain || push) begin
      ptr  <= 4'd0;
      pack <= {BEAT_W{1'b0}};
    end else if (chunk_valid) begin
      ptr  <= ptr_sum[3:0];
      pack <= merged;
    end
  end

  // Queue the write beats
  lgz_fifo #(
      .WIDTH (BEAT_W),
      .DEPTH (RDM_HFIFO_DEPTH),
      .ADDR_W(RDM_HFIFO_AW)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_ready),
      .in_data  (chunk_valid ? merged : pack),
      .out_valid(beat_valid),
      .out_ready(beat_ready || drain),
      .out_data (beat_data),
      .count    (count)
  );

endmodule
