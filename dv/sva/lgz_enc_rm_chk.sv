// Encoder rate matcher checkers

module lgz_enc_rm_chk (
    input logic clk,
    input logic rst_n,
    input logic rm_job_valid,
    input logic rm_job_ready,
    input logic [65:0] rm_job_bits,
    input logic cw_valid,
    input logic cw_tail_valid,
    input logic rm_load_drop,
    input logic om_valid,
    input logic om_ready,
    input logic [63:0] om_data,
    input logic om_last,
    input logic rm_out_drop,
    input logic [1:0] state0,
    input logic [1:0] state1,
    input logic load_sel,
    input logic out_sel,
    input logic wr_en,
    input logic grp_valid,
    input logic [1:0] out_state,
    input logic [11:0] cfg_words
);
  localparam logic [1:0] ST_LOAD = 2'd1;
  localparam logic [1:0] ST_FULL = 2'd2;
  localparam logic [1:0] ST_OUT = 2'd3;
  localparam logic [1:0] OS_IDLE = 2'd0;
  localparam logic [1:0] OS_START = 2'd1;
  localparam int IDLE_LIMIT = 4096;

  int failures = 0;
  logic [1:0] load_state;
  logic [1:0] out_store_state;
  logic job_out;
  int idle_cycles;
  int words;

  assign load_state = load_sel ? state1 : state0;
  assign out_store_state = out_sel ? state1 : state0;
  assign job_out = (out_store_state == ST_OUT) && (out_state != OS_IDLE) && (out_state != OS_START);

  // Output words hold until taken, unless the job is dropped
  a_om_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    om_valid && !om_ready && !rm_out_drop |=> om_valid && $stable(
      om_data
  ) && $stable(
      om_last
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("output word dropped or changed before it was taken");
  end

  a_om_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({om_valid, rm_job_ready}))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("output valid or job ready is unknown");
  end

  // The environment holds a job claim until it is taken
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rm_job_valid && !rm_job_ready |=> rm_job_valid && $stable(
      rm_job_bits
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("job claim dropped or changed before it was taken");
  end

  // Groups and tails come only for a job that holds a store
  a_cw_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cw_valid || cw_tail_valid) && !rm_load_drop |-> load_state == ST_LOAD)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("codeword group without a claimed store");
  end

  // The tail is a transfer of its own
  a_tail_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(cw_valid && cw_tail_valid))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("codeword group and tail in one cycle");
  end

  // Rows are written only into the loading store, never into one being output
  a_write_loading :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> load_state == ST_LOAD)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("interleaver row written into a store that is not loading");
  end

  a_write_not_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_en |-> !((load_sel == out_sel) && ((out_store_state == ST_OUT) || (out_store_state == ST_FULL))))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("interleaver row written into the store being output");
  end

  // Groups are read only from the store being output
  a_read_out :
  assert property (@(posedge clk) disable iff (!rst_n) grp_valid |-> out_store_state == ST_OUT)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("group read from a store that is not being output");
  end

  // A claim is offered only for a free store, and one job loads at a time
  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((state0 == ST_LOAD) && (state1 == ST_LOAD)))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("both stores loading");
  end

  a_one_out :
  assert property (@(posedge clk) disable iff (!rst_n) !((state0 == ST_OUT) && (state1 == ST_OUT)))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("both stores being output");
  end

  // Count the idle cycles and the words of the job being output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles <= 0;
      words <= 0;
    end else begin
      idle_cycles <= (job_out && !om_valid) ? idle_cycles + 1 : 0;
      if (rm_out_drop && ((out_store_state == ST_OUT) || (out_store_state == ST_FULL))) words <= 0;
      else if (om_valid && om_ready) words <= om_last ? 0 : words + 1;
    end
  end

  // A job being output delivers a word within a bounded time
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) idle_cycles < IDLE_LIMIT)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("no output word for %0d cycles while a job is being output", IDLE_LIMIT);
  end

  // The last word is word ceil(E/64) of its job
  a_last_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    om_valid && om_ready && !rm_out_drop |-> om_last == (words + 1 == int'(cfg_words)))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("last flag on word %0d of a job of %0d words", words + 1, cfg_words);
  end

  // Cover a load that overlaps an output
  c_both_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    (out_store_state == ST_OUT) && (load_state == ST_FULL));
  c_load_while_out :
  cover property (@(posedge clk) disable iff (!rst_n) wr_en && job_out);
endmodule

module lgz_enc_rm_pack_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic [4:0] fifo_count,
    input logic compact_valid,
    input logic [63:0] compact_mask,
    input logic [6:0] compact_count
);
  localparam int DEPTH = 16;
  int failures = 0;

  // The issue limit keeps the output queue from overflowing
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> fifo_count < 5'(DEPTH))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("output queue overflow");
  end

  // Compaction keeps every position and packs them from bit 0
  a_compact :
  assert property (@(posedge clk) disable iff (!rst_n)
    compact_valid |-> compact_mask == ((65'd1 << compact_count) - 65'd1))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("compaction left mask %h for %0d positions", compact_mask, compact_count);
  end
endmodule

module lgz_enc_rm_line_chk (
    input logic clk,
    input logic rst_n,
    input logic wr_en,
    input logic [6:0] wr_addr,
    input logic start,
    input logic [12:0] size,
    input logic running,
    input logic lin_issue,
    input logic [12:0] pos,
    input logic [12:0] line_bits,
    input logic wrap,
    input logic head_all,
    input logic [6:0] head_take,
    input logic lin_valid,
    input logic [6:0] lin_count
);
  localparam int WORDS = 96;
  int failures = 0;

  // The copy fits its two banks and is never written while it is read
  a_line_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> wr_addr < 7'(WORDS))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("linear copy word %0d written, the copy holds %0d", $sampled(wr_addr), WORDS);
  end

  a_line_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !running)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("linear copy written while it is read");
  end

  // A copy holds at least one bit and at most the words of the banks
  a_line_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> (size != 13'd0) && (size <= 13'(WORDS * 64)))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("linear copy of %0d bits", $sampled(size));
  end

  // Every read starts inside the copy
  a_line_read_inside :
  assert property (@(posedge clk) disable iff (!rst_n) lin_issue |-> pos < line_bits)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("linear copy read at bit %0d of %0d", $sampled(pos), $sampled(line_bits));
  end

  // Every group carries one bit at least, a word at most
  a_line_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    lin_valid |-> (lin_count != 7'd0) && (lin_count <= 7'd64))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("linear copy group of %0d bits", $sampled(lin_count));
  end

  // Cover a group that wraps and takes part of the head, and one that
  // takes the whole of a short copy
  c_wrap_part :
  cover property (@(posedge clk) disable iff (!rst_n)
    lin_issue && wrap && !head_all && (head_take != 7'd0));
  c_wrap_whole :
  cover property (@(posedge clk) disable iff (!rst_n) lin_issue && head_all);
endmodule

bind lgz_enc_rm lgz_enc_rm_chk u_enc_rm_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rm_job_valid (rm_job_valid),
    .rm_job_ready (rm_job_ready),
    .rm_job_bits  ({rm_job_k, rm_job_f, rm_job_e, rm_job_k0, rm_job_ncb}),
    .cw_valid     (cw_valid),
    .cw_tail_valid(cw_tail_valid),
    .rm_load_drop (rm_load_drop),
    .om_valid     (om_valid),
    .om_ready     (om_ready),
    .om_data      (om_data),
    .om_last      (om_last),
    .rm_out_drop  (rm_out_drop),
    .state0       (store_state[0]),
    .state1       (store_state[1]),
    .load_sel     (load_sel),
    .out_sel      (out_sel),
    .wr_en        (wr_en),
    .grp_valid    (grp_valid),
    .out_state    (out_state),
    .cfg_words    (cfg_words)
);

bind lgz_enc_rm_pack lgz_enc_rm_pack_chk u_pack_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .push         (push),
    .pop          (pop),
    .fifo_count   (fifo_count),
    .compact_valid(p2_valid),
    .compact_mask (late_mask[6]),
    .compact_count(p2_count)
);

bind lgz_enc_rm_line lgz_enc_rm_line_chk u_line_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_en    (wr_en),
    .wr_addr  (wr_addr),
    .start    (start),
    .size     (size),
    .running  (running),
    .lin_issue(lin_issue),
    .pos      (pos),
    .line_bits(line_bits),
    .wrap     (wrap),
    .head_all (head_all),
    .head_take(head_take),
    .lin_valid(lin_valid),
    .lin_count(lin_count)
);
