// Output streamer against its mutant

module lgz_itc_stream_equiv (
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
    str_data_even,
    str_data_odd,
    owr_cmd_ready,
    owr_wr_ready,
    owr_done_valid,
    owr_done_status,
    owr_done_bytes,
    owr_done_addr,
    owr_done_pr
);
  `include "lgz_params.vh"
  `include "lgz_core.vh"
  localparam SYS_W = LANES * LLR_W;
  localparam [2:0] ST_IDLE = 3'd0;

  input logic clk;
  input logic rst_n;
  input logic start;
  input logic [PASID_W-1:0] cfg_pasid;
  input logic cfg_priv;
  input logic [ADDR_W-1:0] cfg_addr;
  input logic [K_W-1:0] cfg_k;
  input logic [F_W-1:0] cfg_filler;
  input logic [SUB_W-1:0] cfg_sub_len;
  input logic [2:0] cfg_lanes_log2;
  input logic cfg_out_llr;
  input logic cfg_buf;
  input logic cfg_block;
  input logic [SYS_W-1:0] str_data_even;
  input logic [SYS_W-1:0] str_data_odd;
  input logic owr_cmd_ready;
  input logic owr_wr_ready;
  input logic owr_done_valid;
  input logic [DMA_STATUS_W-1:0] owr_done_status;
  input logic [LEN_W-1:0] owr_done_bytes;
  input logic [ADDR_W-1:0] owr_done_addr;
  input logic [PR_OUT_W-1:0] owr_done_pr;

  logic [1:0] str_valid;
  logic [1:0] str_buf;
  logic [LANES*ROW_W-1:0] str_rows[2];
  logic [1:0] owr_cmd_valid;
  logic [PASID_W-1:0] owr_cmd_pasid[2];
  logic [1:0] owr_cmd_priv;
  logic [ADDR_W-1:0] owr_cmd_addr[2];
  logic [LEN_W-1:0] owr_cmd_len[2];
  logic [1:0] owr_cmd_block;
  logic [1:0] owr_wr_valid;
  logic [BEAT_W-1:0] owr_wr_data[2];
  logic [1:0] done;
  logic [DMA_STATUS_W-1:0] done_status[2];
  logic [LEN_W-1:0] done_bytes[2];
  logic [ADDR_W-1:0] done_addr[2];
  logic [PR_OUT_W-1:0] done_pr[2];

  lgz_itc_stream u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .cfg_pasid      (cfg_pasid),
      .cfg_priv       (cfg_priv),
      .cfg_addr       (cfg_addr),
      .cfg_k          (cfg_k),
      .cfg_filler     (cfg_filler),
      .cfg_sub_len    (cfg_sub_len),
      .cfg_lanes_log2 (cfg_lanes_log2),
      .cfg_out_llr    (cfg_out_llr),
      .cfg_buf        (cfg_buf),
      .cfg_block      (cfg_block),
      .str_valid      (str_valid[0]),
      .str_buf        (str_buf[0]),
      .str_rows       (str_rows[0]),
      .str_data_even  (str_data_even),
      .str_data_odd   (str_data_odd),
      .owr_cmd_valid  (owr_cmd_valid[0]),
      .owr_cmd_ready  (owr_cmd_ready),
      .owr_cmd_pasid  (owr_cmd_pasid[0]),
      .owr_cmd_priv   (owr_cmd_priv[0]),
      .owr_cmd_addr   (owr_cmd_addr[0]),
      .owr_cmd_len    (owr_cmd_len[0]),
      .owr_cmd_block  (owr_cmd_block[0]),
      .owr_wr_valid   (owr_wr_valid[0]),
      .owr_wr_ready   (owr_wr_ready),
      .owr_wr_data    (owr_wr_data[0]),
      .owr_done_valid (owr_done_valid),
      .owr_done_status(owr_done_status),
      .owr_done_bytes (owr_done_bytes),
      .owr_done_addr  (owr_done_addr),
      .owr_done_pr    (owr_done_pr),
      .done           (done[0]),
      .done_status    (done_status[0]),
      .done_bytes     (done_bytes[0]),
      .done_addr      (done_addr[0]),
      .done_pr        (done_pr[0])
  );

  lgz_itc_stream_mutant u_mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .cfg_pasid      (cfg_pasid),
      .cfg_priv       (cfg_priv),
      .cfg_addr       (cfg_addr),
      .cfg_k          (cfg_k),
      .cfg_filler     (cfg_filler),
      .cfg_sub_len    (cfg_sub_len),
      .cfg_lanes_log2 (cfg_lanes_log2),
      .cfg_out_llr    (cfg_out_llr),
      .cfg_buf        (cfg_buf),
      .cfg_block      (cfg_block),
      .str_valid      (str_valid[1]),
      .str_buf        (str_buf[1]),
      .str_rows       (str_rows[1]),
      .str_data_even  (str_data_even),
      .str_data_odd   (str_data_odd),
      .owr_cmd_valid  (owr_cmd_valid[1]),
      .owr_cmd_ready  (owr_cmd_ready),
      .owr_cmd_pasid  (owr_cmd_pasid[1]),
      .owr_cmd_priv   (owr_cmd_priv[1]),
      .owr_cmd_addr   (owr_cmd_addr[1]),
      .owr_cmd_len    (owr_cmd_len[1]),
      .owr_cmd_block  (owr_cmd_block[1]),
      .owr_wr_valid   (owr_wr_valid[1]),
      .owr_wr_ready   (owr_wr_ready),
      .owr_wr_data    (owr_wr_data[1]),
      .owr_done_valid (owr_done_valid),
      .owr_done_status(owr_done_status),
      .owr_done_bytes (owr_done_bytes),
      .owr_done_addr  (owr_done_addr),
      .owr_done_pr    (owr_done_pr),
      .done           (done[1]),
      .done_status    (done_status[1]),
      .done_bytes     (done_bytes[1]),
      .done_addr      (done_addr[1]),
      .done_pr        (done_pr[1])
  );

  logic started;
  logic same_state;
  logic same_outputs;

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Compare every register of the two copies but the mutated flag
  always @(*) begin
    same_state =
        {u_gold.state, u_gold.length, u_gold.sub_block, u_gold.last_sub_block, u_gold.row_base,
         u_gold.sub_base, u_gold.done_seen, u_gold.seen_status, u_gold.seen_bytes, u_gold.seen_addr,
         u_gold.seen_pr, u_gold.done, u_gold.done_status, u_gold.done_bytes, u_gold.done_addr, u_gold.done_pr, u_gold.read_q,
         u_gold.read_sub_block_q, u_gold.read_skip_q, u_gold.read_count_q, u_gold.pack_data,
         u_gold.pack_count, u_gold.acc, u_gold.fill, u_gold.u_fifo.write_ptr, u_gold.u_fifo.read_ptr,
         u_gold.u_fifo.count} ==
        {u_mutant.state, u_mutant.length, u_mutant.sub_block, u_mutant.last_sub_block,
         u_mutant.row_base, u_mutant.sub_base, u_mutant.done_seen, u_mutant.seen_status,
         u_mutant.seen_bytes, u_mutant.seen_addr, u_mutant.seen_pr, u_mutant.done, u_mutant.done_status,
         u_mutant.done_bytes, u_mutant.done_addr, u_mutant.done_pr, u_mutant.read_q, u_mutant.read_sub_block_q,
         u_mutant.read_skip_q, u_mutant.read_count_q, u_mutant.pack_data, u_mutant.pack_count,
         u_mutant.acc, u_mutant.fill, u_mutant.u_fifo.write_ptr, u_mutant.u_fifo.read_ptr,
         u_mutant.u_fifo.count};
    for (int entry = 0; entry < OUT_FIFO_DEPTH; entry++) begin
      same_state = same_state && (u_gold.u_fifo.mem[entry] == u_mutant.u_fifo.mem[entry]);
    end
  end

  // Compare the ports of the two copies
  always @(*) begin
    same_outputs =
        {str_valid[0], str_buf[0], str_rows[0], owr_cmd_valid[0], owr_cmd_pasid[0], owr_cmd_priv[0],
         owr_cmd_addr[0], owr_cmd_len[0], owr_cmd_block[0], owr_wr_valid[0], owr_wr_data[0], done[0],
         done_status[0], done_bytes[0], done_addr[0], done_pr[0]} ==
        {str_valid[1], str_buf[1], str_rows[1], owr_cmd_valid[1], owr_cmd_pasid[1], owr_cmd_priv[1],
         owr_cmd_addr[1], owr_cmd_len[1], owr_cmd_block[1], owr_wr_valid[1], owr_wr_data[1], done[1],
         done_status[1], done_bytes[1], done_addr[1], done_pr[1]};
  end

  // Let both copies power up alike; only the reset value of the flag differs
  always @(*) if (!started) assume (same_state);

  // Hold the equal state, and let the flag differ only while the streamer
  // idles with an empty accumulator, where nothing reads it
  always @(*) begin
    if (started) begin
      a_same : assert (same_state);
      a_flag :
      assert ((u_gold.pack_valid == u_mutant.pack_valid) ||
                ((u_gold.state == ST_IDLE) && (u_gold.fill == 0)));
      a_outputs : assert (same_outputs);
    end
  end

endmodule
