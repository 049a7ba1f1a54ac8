// Output streamer

module lgz_itc_stream (
    clk,
    rst_n,
    start,
    cfg_pasid,
    cfg_priv,
    cfg_addr,
    cfg_k,
    cfg_filler,
    cfg_sub_len,
    cfg_lanes_log2,
    cfg_out_llr,
    cfg_buf,
    cfg_block,
    str_valid,
    str_buf,
    str_rows,
    str_data_even,
    str_data_odd,
    owr_cmd_valid,
    owr_cmd_ready,
    owr_cmd_pasid,
    owr_cmd_priv,
    owr_cmd_addr,
    owr_cmd_len,
    owr_cmd_block,
    owr_wr_valid,
    owr_wr_ready,
    owr_wr_data,
    owr_done_valid,
    owr_done_status,
    owr_done_bytes,
    owr_done_addr,
    owr_done_pr,
    done,
    done_status,
    done_bytes,
    done_addr,
    done_pr
);
  `include "lgz_params.vh"
  `include "lgz_core.vh"

  localparam SYS_W = LANES * LLR_W;
  localparam CHUNK_W = CHUNK * LLR_W;
  localparam ACC_W = BEAT_W + CHUNK_W;
  localparam FILL_W = 10;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [PASID_W-1:0] cfg_pasid;
  input wire cfg_priv;
  input wire [ADDR_W-1:0] cfg_addr;
  input wire [K_W-1:0] cfg_k;
  input wire [F_W-1:0] cfg_filler;
  input wire [SUB_W-1:0] cfg_sub_len;
  input wire [2:0] cfg_lanes_log2;
  input wire cfg_out_llr;
  input wire cfg_buf;
  input wire cfg_block;
  output wire str_valid;
  output wire str_buf;
  output reg [LANES*ROW_W-1:0] str_rows;
  input wire [SYS_W-1:0] str_data_even;
  input wire [SYS_W-1:0] str_data_odd;
  output wire owr_cmd_valid;
  input wire owr_cmd_ready;
  output wire [PASID_W-1:0] owr_cmd_pasid;
  output wire owr_cmd_priv;
  output wire [ADDR_W-1:0] owr_cmd_addr;
  output wire [LEN_W-1:0] owr_cmd_len;
  output wire owr_cmd_block;
  output wire owr_wr_valid;
  input wire owr_wr_ready;
  output wire [BEAT_W-1:0] owr_wr_data;
  input wire owr_done_valid;
  input wire [DMA_STATUS_W-1:0] owr_done_status;
  input wire [LEN_W-1:0] owr_done_bytes;
  input wire [ADDR_W-1:0] owr_done_addr;
  input wire [PR_OUT_W-1:0] owr_done_pr;
  output reg done;
  output reg [DMA_STATUS_W-1:0] done_status;
  output reg [LEN_W-1:0] done_bytes;
  output reg [ADDR_W-1:0] done_addr;
  output reg [PR_OUT_W-1:0] done_pr;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CMD = 3'd1;
  localparam [2:0] ST_READ = 3'd2;
  localparam [2:0] ST_FLUSH = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;

  reg [2:0] state;
  reg [LEN_W-1:0] length;
  reg [LANE_W-1:0] sub_block;
  reg [LANE_W-1:0] last_sub_block;
  reg [ROW_W-1:0] row_base;
  reg [K_W-1:0] sub_base;
  reg done_seen;
  reg [DMA_STATUS_W-1:0] seen_status;
  reg [LEN_W-1:0] seen_bytes;
  reg [ADDR_W-1:0] seen_addr;
  reg [PR_OUT_W-1:0] seen_pr;

  // Pipeline: read, then compact, then append
  reg read_q;
  reg [LANE_W-1:0] read_sub_block_q;
  reg [5:0] read_skip_q;
  reg [5:0] read_count_q;
  reg pack_valid;
  reg [CHUNK_W-1:0] pack_data;
  reg [5:0] pack_count;
  reg [ACC_W-1:0] acc;
  reg [FILL_W-1:0] fill;

  wire issue;
  wire [K_W-1:0] payload;
  wire [K_W-4:0] payload_bytes;
  wire [5:0] read_keep;
  wire [SUB_W:0] remaining;
  wire [5:0] chunk_count;
  wire [K_W:0] chunk_pos;
  wire [5:0] chunk_skip;
  wire last_chunk_of_sub;
  wire fifo_in_valid;
  wire fifo_in_ready;
  wire [BEAT_W-1:0] fifo_in_data;
  wire fifo_out_valid;
  wire fifo_out_ready;
  wire [OUT_FIFO_AW:0] fifo_count;
  wire [2:0] in_flight;
  reg [LANE_W-1:0] source_bank;
  reg [CHUNK_W-1:0] chunk_bytes;
  reg [CHUNK_W-1:0] compact_bytes;
  reg [CHUNK_W-1:0] append_bits;
  reg [FILL_W-1:0] append_len;
  reg [ACC_W-1:0] merged;
  reg [FILL_W:0] merged_fill;

  integer index;

  assign owr_cmd_valid = (state == ST_CMD);
  assign owr_cmd_pasid = cfg_pasid;
  assign owr_cmd_priv = cfg_priv;
  assign owr_cmd_addr = cfg_addr;
  assign owr_cmd_len = length;
  assign owr_cmd_block = cfg_block;
  assign payload = cfg_k - {{(K_W - F_W) {1'b0}}, cfg_filler};
  assign payload_bytes = payload[K_W-1:3] + {{(K_W - 4) {1'b0}}, |payload[2:0]};
  assign read_keep = read_count_q - read_skip_q;

  // Size one chunk of up to 32 offsets of the current sub-block
  assign remaining = {1'b0, cfg_sub_len} - {row_base, 1'b0};
  assign chunk_count = (remaining > CHUNK) ? CHUNK[5:0] : remaining[5:0];
  assign chunk_pos = {1'b0, sub_base} + {{(K_W - ROW_W) {1'b0}}, row_base, 1'b0};
  assign chunk_skip = ({{(K_W + 1 - F_W) {1'b0}}, cfg_filler} <= chunk_pos) ? 6'd0 :
      (({{(K_W + 1 - F_W) {1'b0}}, cfg_filler} - chunk_pos) >= {{(K_W - 5) {1'b0}}, chunk_count}) ?
      chunk_count : cfg_filler - chunk_pos[F_W-1:0];
  assign last_chunk_of_sub = (remaining <= CHUNK);

  // Issue a read only when every chunk in flight still has room
  assign in_flight = {2'b00, read_q} + {2'b00, pack_valid};
  assign issue = (state == ST_READ) &&
      ({{(2 - OUT_FIFO_AW) {1'b0}}, fifo_count} + in_flight < OUT_FIFO_DEPTH);
  assign str_valid = issue;
  assign str_buf = cfg_buf;

  // Address row base + ((bank - sub-block) mod 16) in each bank
  always @(*) begin
    for (index = 0; index < LANES; index = index + 1) begin
      str_rows[index*ROW_W+:ROW_W] = row_base +
          {{(ROW_W - LANE_W) {1'b0}}, index[LANE_W-1:0] - sub_block};
    end
  end

  // Sequence the stream
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      length <= {LEN_W{1'b0}};
      sub_block <= {LANE_W{1'b0}};
      last_sub_block <= {LANE_W{1'b0}};
      row_base <= {ROW_W{1'b0}};
      sub_base <= {K_W{1'b0}};
      done_seen <= 1'b0;
      seen_status <= {DMA_STATUS_W{1'b0}};
      seen_bytes <= {LEN_W{1'b0}};
      seen_addr <= {ADDR_W{1'b0}};
      seen_pr <= PR_OUT_NONE;
      done <= 1'b0;
      done_status <= {DMA_STATUS_W{1'b0}};
      done_bytes <= {LEN_W{1'b0}};
      done_addr <= {ADDR_W{1'b0}};
      done_pr <= PR_OUT_NONE;
    end else begin
      done <= 1'b0;
      if (owr_done_valid) begin
        done_seen   <= 1'b1;
        seen_status <= owr_done_status;
        seen_bytes  <= owr_done_bytes;
        seen_addr   <= owr_done_addr;
        seen_pr     <= owr_done_pr;
      end
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_CMD;
            done_seen <= 1'b0;
            sub_block <= {LANE_W{1'b0}};
            last_sub_block <= (4'd1 << cfg_lanes_log2) - 4'd1;
            row_base <= {ROW_W{1'b0}};
            sub_base <= {K_W{1'b0}};
            length <= cfg_out_llr ? {{(LEN_W - K_W) {1'b0}}, payload} :
                {{(LEN_W - K_W + 3) {1'b0}}, payload_bytes};
          end
        end
        ST_CMD: begin
          if (owr_cmd_ready) state <= ST_READ;
        end
        ST_READ: begin
          if (done_seen || owr_done_valid) begin
            state <= ST_DRAIN;
          end else if (issue) begin
            if (last_chunk_of_sub) begin
              row_base  <= {ROW_W{1'b0}};
              sub_block <= sub_block + 1'b1;
              sub_base  <= sub_base + {{(K_W - SUB_W) {1'b0}}, cfg_sub_len};
              if (sub_block == last_sub_block) state <= ST_FLUSH;
            end else begin
              row_base <= row_base + CHUNK[ROW_W:1];
            end
          end
        end
        ST_FLUSH: begin
          if (done_seen || owr_done_valid) state <= ST_DRAIN;
          else if (!read_q && !pack_valid && fifo_in_ready) state <= ST_WAIT;
        end
        ST_WAIT: begin
          if (done_seen || owr_done_valid) state <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (!fifo_out_valid && !read_q && !pack_valid) begin
            state <= ST_IDLE;
            done <= 1'b1;
            done_status <= seen_status;
            done_bytes <= (seen_status == DMA_OK) ? length : seen_bytes;
            done_addr <= seen_addr;
            done_pr <= seen_pr;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Rotate the banks back to offset order and interleave parities
  always @(*) begin
    for (index = 0; index < LANES; index = index + 1) begin
      source_bank = index[LANE_W-1:0] + read_sub_block_q;
      chunk_bytes[2*index*LLR_W+:LLR_W] = str_data_even[source_bank*LLR_W+:LLR_W];
      chunk_bytes[(2*index+1)*LLR_W+:LLR_W] = str_data_odd[source_bank*LLR_W+:LLR_W];
    end
    compact_bytes = chunk_bytes >> ({read_skip_q, 3'b000});
    for (index = 0; index < CHUNK; index = index + 1) begin
      if (index[5:0] >= read_keep) compact_bytes[index*LLR_W+:LLR_W] = {LLR_W{1'b0}};
    end
  end

  // Track the chunks in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      pack_valid <= 1'b0;
    end else begin
      read_q <= issue;
      pack_valid <= read_q;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      read_sub_block_q <= sub_block;
      read_skip_q <= chunk_skip;
      read_count_q <= chunk_count;
    end
    if (read_q) begin
      pack_data  <= compact_bytes;
      pack_count <= read_keep;
    end
  end

  // Append the chunk as bytes or as packed bits
  always @(*) begin
    append_bits = {CHUNK_W{1'b0}};
    if (cfg_out_llr) begin
      append_bits = pack_data;
      append_len  = {1'b0, pack_count, 3'b000};
    end else begin
      for (index = 0; index < CHUNK; index = index + 1) begin
        append_bits[index] = pack_data[index*LLR_W];
      end
      append_len = {4'b0000, pack_count};
    end
    merged = acc | ({{BEAT_W{1'b0}}, append_bits} << fill);
    merged_fill = {1'b0, fill} + {1'b0, append_len};
  end

  assign fifo_in_valid = (pack_valid && merged_fill >= BEAT_W) ||
      (state == ST_FLUSH && !read_q && !pack_valid && fill != {FILL_W{1'b0}});
  assign fifo_in_data = pack_valid ? merged[BEAT_W-1:0] : acc[BEAT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc  <= {ACC_W{1'b0}};
      fill <= {FILL_W{1'b0}};
    end else if (state == ST_IDLE) begin
      acc  <= {ACC_W{1'b0}};
      fill <= {FILL_W{1'b0}};
    end else if (pack_valid) begin
      if (merged_fill >= BEAT_W) begin
        acc  <= merged >> BEAT_W;
        fill <= merged_fill[FILL_W-1:0] - BEAT_W[FILL_W-1:0];
      end else begin
        acc  <= merged;
        fill <= merged_fill[FILL_W-1:0];
      end
    end else if (fifo_in_valid && fifo_in_ready) begin
      acc  <= {ACC_W{1'b0}};
      fill <= {FILL_W{1'b0}};
    end
  end

  lgz_fifo #(
      .WIDTH (BEAT_W),
      .DEPTH (OUT_FIFO_DEPTH),
      .ADDR_W(OUT_FIFO_AW)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (owr_wr_data),
      .count    (fifo_count)
  );

  // Discard the remaining beats once the stream has ended
  assign owr_wr_valid   = fifo_out_valid && (state != ST_DRAIN);
  assign fifo_out_ready = owr_wr_ready || (state == ST_DRAIN);

endmodule
