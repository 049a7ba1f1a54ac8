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

  localparam integer STORE_LAST_INDEX = RDM_HSTORE_DEPTH - 1;
  localparam integer STORE_FULL_COUNT = RDM_HSTORE_DEPTH;
  localparam [RDM_HSTORE_AW-1:0] STORE_LAST = STORE_LAST_INDEX[RDM_HSTORE_AW-1:0];
  localparam [RDM_HSTORE_AW:0] STORE_FULL = STORE_FULL_COUNT[RDM_HSTORE_AW:0];
  localparam [RDM_HFIFO_AW:0] QUEUE_FULL = RDM_HFIFO_DEPTH;

  reg [3:0] ptr;
  wire head_valid;
  wire [BEAT_W-1:0] head_data;
  wire head_pop;
  wire [4:0] ptr_sum;
  reg [RDM_CHUNK_BYTES*8-1:0] picked;
  reg [4:0] word_index;
  integer i;
  wire [RDM_HFIFO_AW:0] count;

  // Image store
  reg [RDM_HSTORE_AW-1:0] store_write;
  reg [RDM_HSTORE_AW-1:0] store_read;
  reg [RDM_HSTORE_AW:0] store_count;
  reg fetch_pending;
  wire store_push;
  wire store_fetch;
  wire [BEAT_W-1:0] store_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_ready;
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

  // Take every beat of the image into the store, so that the read can end while folding
  // waits for the HARQ write, which opens only after the read has ended
  assign beat_ready = (store_count != STORE_FULL);
  assign store_push = beat_valid && beat_ready && !drain;
  assign store_fetch = (store_count != {(RDM_HSTORE_AW + 1) {1'b0}}) && !drain &&
                       ({1'b0, count} + {{RDM_HFIFO_AW{1'b0}}, fetch_pending} < {1'b0, QUEUE_FULL});

  lgz_ram_1r1w #(
      .DEPTH (RDM_HSTORE_DEPTH),
      .WIDTH (BEAT_W),
      .ADDR_W(RDM_HSTORE_AW)
  ) u_store (
      .clk  (clk),
      .re   (store_fetch),
      .raddr(store_read),
      .rdata(store_data),
      .we   (store_push),
      .waddr(store_write),
      .wdata(beat_data)
  );

  // Step the store pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_write <= {RDM_HSTORE_AW{1'b0}};
      store_read <= {RDM_HSTORE_AW{1'b0}};
      store_count <= {(RDM_HSTORE_AW + 1) {1'b0}};
      fetch_pending <= 1'b0;
    end else if (drain) begin
      store_write <= {RDM_HSTORE_AW{1'b0}};
      store_read <= {RDM_HSTORE_AW{1'b0}};
      store_count <= {(RDM_HSTORE_AW + 1) {1'b0}};
      fetch_pending <= 1'b0;
    end else begin
      fetch_pending <= store_fetch;
      if (store_push)
        store_write <= (store_write == STORE_LAST) ? {RDM_HSTORE_AW{1'b0}} : store_write + 1'b1;
      if (store_fetch)
        store_read <= (store_read == STORE_LAST) ? {RDM_HSTORE_AW{1'b0}} : store_read + 1'b1;
      if (store_push && !store_fetch) store_count <= store_count + 1'b1;
      else if (store_fetch && !store_push) store_count <= store_count - 1'b1;
    end
  end

  // Queue the fetched beats
  lgz_fifo #(
      .WIDTH (BEAT_W),
      .DEPTH (RDM_HFIFO_DEPTH),
      .ADDR_W(RDM_HFIFO_AW)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_pending && !drain),
      .in_ready (queue_ready),
      .in_data  (store_data),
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
