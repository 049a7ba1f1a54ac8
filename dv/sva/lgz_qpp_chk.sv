// QPP unit checker

module lgz_qpp_chk (
    clk,
    rst_n,
    rd_valid,
    rd_acq,
    rd_code,
    gen_skip,
    ram_read,
    rd_keys_even,
    rd_keys_odd,
    wr_check,
    wr_keys_even,
    wr_keys_odd,
    cfg_lanes_log2,
    cfg_in_buf,
    inw_valid,
    inw_buf,
    out_write,
    out_buf,
    str_valid,
    str_buf
);
  `include "lgz_params.vh"

  // Failed checks, read by the testbench at the end
  int failures = 0;

  input wire clk;
  input wire rst_n;
  input wire rd_valid;
  input wire rd_acq;
  input wire rd_code;
  input wire gen_skip;
  input wire ram_read;
  input wire [LANES*LANE_W-1:0] rd_keys_even;
  input wire [LANES*LANE_W-1:0] rd_keys_odd;
  input wire wr_check;
  input wire [LANES*LANE_W-1:0] wr_keys_even;
  input wire [LANES*LANE_W-1:0] wr_keys_odd;
  input wire [2:0] cfg_lanes_log2;
  input wire cfg_in_buf;
  input wire inw_valid;
  input wire inw_buf;
  input wire out_write;
  input wire out_buf;
  input wire str_valid;
  input wire str_buf;

  logic out_write_q;
  logic out_buf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_write_q <= 1'b0;
      out_buf_q   <= 1'b0;
    end else begin
      out_write_q <= out_write;
      out_buf_q   <= out_buf;
    end
  end

  // Set by a test that runs coefficients that are not a QPP
  bit allow_conflict = 1'b0;

  // Tell whether the active lanes' banks are pairwise distinct
  function automatic bit banks_distinct(input [LANES*LANE_W-1:0] keys, input [2:0] lanes_log2);
    bit [LANES-1:0] seen;
    seen = '0;
    banks_distinct = 1'b1;
    for (int lane = 0; lane < (1 << lanes_log2); lane++) begin
      if (seen[keys[lane*LANE_W+:LANE_W]]) banks_distinct = 1'b0;
      seen[keys[lane*LANE_W+:LANE_W]] = 1'b1;
    end
  endfunction

  read_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || allow_conflict)
    rd_valid || rd_acq |-> banks_distinct(
      rd_keys_even, cfg_lanes_log2
  ) && banks_distinct(
      rd_keys_odd, cfg_lanes_log2
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("read banks collide in one cycle (code %0d, acquisition %0d, keys %h %h)", rd_code,
           rd_acq, rd_keys_even, rd_keys_odd);
  end

  write_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || allow_conflict)
    wr_check |-> banks_distinct(
      wr_keys_even, cfg_lanes_log2
  ) && banks_distinct(
      wr_keys_odd, cfg_lanes_log2
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("write banks collide in one cycle");
  end

  input_port_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(inw_valid && ram_read && inw_buf == cfg_in_buf))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("input buffer written and read in one cycle");
  end

  // Check the gate cycle and the cycle the write port register lands in
  output_port_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(str_valid && ((out_write && out_buf == str_buf) || (out_write_q && out_buf_q == str_buf))))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("output buffer written and streamed in one cycle");
  end

  generator_skip_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    gen_skip |-> !(rd_code && (rd_valid || rd_acq)))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("generators still skip to iB - Ab at an interleaved read");
  end

  acquisition_not_pair :
  assert property (@(posedge clk) disable iff (!rst_n) rd_acq |-> !rd_valid)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("acquisition read flagged together with a pair read");
  end

  cover_interleaved_read :
  cover property (@(posedge clk) rd_valid && rd_code);

  cover_interleaved_acquisition :
  cover property (@(posedge clk) rd_acq && rd_code);

endmodule

bind lgz_qpp lgz_qpp_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .rd_valid      (rd_valid),
    .rd_acq        (rd_acq),
    .rd_code       (rd_code),
    .gen_skip      (skip_left != 0),
    .ram_read      (rdx_valid || rdx_acq),
    .rd_keys_even  (rd_keys_even),
    .rd_keys_odd   (rd_keys_odd),
    .wr_check      (wr_valid_u && wr_code_u),
    .wr_keys_even  (wr_early_keys_even_q),
    .wr_keys_odd   (wr_early_keys_odd_q),
    .cfg_lanes_log2(cfg_lanes_log2),
    .cfg_in_buf    (cfg_in_buf),
    .inw_valid     (inw_valid),
    .inw_buf       (inw_buf),
    .out_write     (out_valid),
    .out_buf       (cfg_out_buf),
    .str_valid     (str_valid),
    .str_buf       (str_buf)
);
