// QPP addressing and decoder memories

module lgz_qpp (
    clk,
    rst_n,
    inw_valid,
    inw_buf,
    inw_sel,
    inw_row,
    inw_data,
    tail_valid,
    tail_buf,
    tail_data,
    init_start,
    init_set,
    init_out_set,
    init_sub_len,
    init_lanes_log2,
    init_f1,
    init_f2,
    init_busy,
    job_load,
    cfg_sub_len,
    cfg_lanes_log2,
    cfg_in_buf,
    cfg_out_buf,
    cfg_out_llr,
    rd_valid,
    rd_code,
    rd_pair,
    rd_first_pair,
    rd_last_pair,
    rd_hi_first,
    rd_apr_zero,
    rd_copy,
    rd_conflict,
    siso_hi_start,
    siso_hi_code,
    siso_hi_first,
    siso_tail_llr,
    siso_in_valid,
    siso_in_sys_even,
    siso_in_sys_odd,
    siso_in_apr_even,
    siso_in_apr_odd,
    siso_in_par_even,
    siso_in_par_odd,
    wr_valid,
    wr_code,
    wr_pair,
    wr_replay_addr,
    wr_copy,
    wr_first,
    wr_last,
    siso_out_ext_even,
    siso_out_ext_odd,
    siso_out_app_even,
    siso_out_app_odd,
    siso_out_hard_even,
    siso_out_hard_odd,
    crc_valid,
    crc_first,
    crc_last,
    crc_row_even,
    crc_row_odd,
    crc_hard_even,
    crc_hard_odd,
    out_block,
    str_valid,
    str_buf,
    str_rows,
    str_data_even,
    str_data_odd
);
  `include "lgz_params.vh"
  `include "lgz_core.vh"
  `include "lgz_qpp.vh"

  localparam SYS_W = LANES * LLR_W;
  localparam PAR_W = 2 * LANES * LLR_W;
  localparam APR_W = LANES * EXT_W;
  localparam OUT_LANE_W = EXT_W + LLR_W + 1;
  localparam WR_EARLY_LAYERS = 2;

  input wire clk;
  input wire rst_n;

  input wire inw_valid;
  input wire inw_buf;
  input wire [1:0] inw_sel;
  input wire [ROW_W-1:0] inw_row;
  input wire [PAR_W-1:0] inw_data;
  input wire tail_valid;
  input wire tail_buf;
  input wire [12*LLR_W-1:0] tail_data;

  input wire init_start;
  input wire init_set;
  input wire init_out_set;
  input wire [SUB_W-1:0] init_sub_len;
  input wire [2:0] init_lanes_log2;
  input wire [K_W-1:0] init_f1;
  input wire [K_W-1:0] init_f2;
  output wire init_busy;

  input wire job_load;
  input wire [SUB_W-1:0] cfg_sub_len;
  input wire [2:0] cfg_lanes_log2;
  input wire cfg_in_buf;
  input wire cfg_out_buf;
  input wire cfg_out_llr;

  input wire rd_valid;
  input wire rd_code;
  input wire [ROW_W-1:0] rd_pair;
  input wire rd_first_pair;
  input wire rd_last_pair;
  input wire rd_hi_first;
  input wire rd_apr_zero;
  input wire rd_copy;
  output reg rd_conflict;

  output reg siso_hi_start;
  output reg siso_hi_code;
  output reg siso_hi_first;
  output wire [12*LLR_W-1:0] siso_tail_llr;
  output reg siso_in_valid;
  output reg [SYS_W-1:0] siso_in_sys_even;
  output reg [SYS_W-1:0] siso_in_sys_odd;
  output reg [APR_W-1:0] siso_in_apr_even;
  output reg [APR_W-1:0] siso_in_apr_odd;
  output reg [SYS_W-1:0] siso_in_par_even;
  output reg [SYS_W-1:0] siso_in_par_odd;

  input wire wr_valid;
  input wire wr_code;
  input wire [ROW_W-1:0] wr_pair;
  input wire [REPLAY_AW-1:0] wr_replay_addr;
  input wire wr_copy;
  input wire wr_first;
  input wire wr_last;
  input wire [APR_W-1:0] siso_out_ext_even;
  input wire [APR_W-1:0] siso_out_ext_odd;
  input wire [SYS_W-1:0] siso_out_app_even;
  input wire [SYS_W-1:0] siso_out_app_odd;
  input wire [LANES-1:0] siso_out_hard_even;
  input wire [LANES-1:0] siso_out_hard_odd;

  output reg crc_valid;
  output reg crc_first;
  output reg crc_last;
  output reg [ROW_W-1:0] crc_row_even;
  output reg [ROW_W-1:0] crc_row_odd;
  output reg [LANES-1:0] crc_hard_even;
  output reg [LANES-1:0] crc_hard_odd;

  input wire out_block;

  input wire str_valid;
  input wire str_buf;
  input wire [LANES*ROW_W-1:0] str_rows;
  output wire [SYS_W-1:0] str_data_even;
  output wire [SYS_W-1:0] str_data_odd;

  // Start values and generators
  wire [LANES*MR_W-1:0] init_pi_even;
  wire [LANES*MR_W-1:0] init_delta_even;
  wire [LANES*MR_W-1:0] init_pi_odd;
  wire [LANES*MR_W-1:0] init_delta_odd;
  wire [MR_W-1:0] init_delta_inc;
  wire [LANES*LANE_W-1:0] gen_keys_even;
  wire [LANES*LANE_W-1:0] gen_keys_odd;
  wire [ROW_W-1:0] gen_row_even;
  wire [ROW_W-1:0] gen_row_odd;

  // Read side
  wire [LANES*LANE_W-1:0] identity_keys;
  wire [LANES*LANE_W-1:0] rd_keys_even;
  wire [LANES*LANE_W-1:0] rd_keys_odd;
  wire [ROW_W-1:0] rd_row_even;
  wire [ROW_W-1:0] rd_row_odd;
  wire [SORT_SET_W-1:0] rd_set_even_q;
  wire [SORT_SET_W-1:0] rd_set_odd_q;
  reg [1:0] rd_check_q;
  wire rd_duplicate;
  wire rd_acq;
  reg skip_wait;
  reg [ROW_W-1:0] skip_pairs;
  reg [ROW_W-1:0] skip_left;
  wire gen_advance;
  reg rdx_valid;
  reg rdx_acq;
  reg rdx_code;
  reg rdx_first_pair;
  reg rdx_hi_first;
  reg rdx_apr_zero;
  reg rdx_copy;
  reg [ROW_W-1:0] rdx_pair;
  reg [ROW_W-1:0] rdx_row_even;
  reg [ROW_W-1:0] rdx_row_odd;
  reg [REPLAY_AW-1:0] replay_ptr;
  wire [SYS_W-1:0] buf_sys_even;
  wire [SYS_W-1:0] buf_sys_odd;
  wire [PAR_W-1:0] buf_par;
  wire [APR_W-1:0] ext_apr_even;
  wire [APR_W-1:0] ext_apr_odd;
  wire [SYS_W+APR_W-1:0] lane_read_even;
  wire [SYS_W+APR_W-1:0] lane_read_odd;
  reg [1:0] rd_valid_q;
  reg [1:0] rd_acq_q;
  reg [1:0] rd_start_q;
  reg [1:0] rd_code_q;
  reg [1:0] rd_hi_first_q;
  reg [SYS_W-1:0] lane_sys_even_q;
  reg [SYS_W-1:0] lane_sys_odd_q;
  reg [APR_W-1:0] lane_apr_even_q;
  reg [APR_W-1:0] lane_apr_odd_q;
  reg [PAR_W-1:0] lane_par_q;
  reg rd_apr_zero_q;

  // Write side
  wire [REPLAY_W-1:0] replay_rdata;
  wire [SORT_SET_W-1:0] wr_early_set_even;
  wire [SORT_SET_W-1:0] wr_early_set_odd;
  wire [LANES*LANE_W-1:0] wr_early_keys_even;
  wire [LANES*LANE_W-1:0] wr_early_keys_odd;
  reg [SORT_SET_W-1:0] wr_early_set_even_q;
  reg [SORT_SET_W-1:0] wr_early_set_odd_q;
  reg [LANES*LANE_W-1:0] wr_early_keys_even_q;
  reg [LANES*LANE_W-1:0] wr_early_keys_odd_q;
  reg [2*ROW_W-1:0] replay_rows_q;
  reg wr_valid_t;
  reg wr_code_t;
  reg wr_copy_t;
  reg wr_first_t;
  reg wr_last_t;
  reg [ROW_W-1:0] wr_pair_t;
  reg wr_valid_u;
  reg wr_code_u;
  reg wr_copy_u;
  reg wr_first_u;
  reg wr_last_u;
  reg [ROW_W-1:0] wr_pair_u;
  reg [ROW_W-1:0] wr_row_even_u;
  reg [ROW_W-1:0] wr_row_odd_u;
  reg wr_valid_q;
  reg wr_copy_q;
  reg wr_first_q;
  reg wr_last_q;
  wire [ROW_W-1:0] wr_row_even;
  wire [ROW_W-1:0] wr_row_odd;
  reg [1:0] wr_check_q;
  wire wr_duplicate;
  wire [SORT_SET_W-1:0] wr_set_even_q;
  wire [SORT_SET_W-1:0] wr_set_odd_q;
  reg [LANES*OUT_LANE_W-1:0] out_lane_even_q;
  reg [LANES*OUT_LANE_W-1:0] out_lane_odd_q;
  reg [2:0] wr_stage_valid;
  reg [1:0] wr_stage_first;
  reg [1:0] wr_stage_last;
  reg [2:0] wr_stage_copy;
  reg [ROW_W-1:0] wr_row_even_q[0:2];
  reg [ROW_W-1:0] wr_row_odd_q[0:2];
  wire [LANES*OUT_LANE_W-1:0] bank_out_even;
  wire [LANES*OUT_LANE_W-1:0] bank_out_odd;
  reg [LANES*OUT_LANE_W-1:0] bank_out_even_q;
  reg [LANES*OUT_LANE_W-1:0] bank_out_odd_q;
  reg [APR_W-1:0] bank_ext_even_q;
  reg [APR_W-1:0] bank_ext_odd_q;
  reg [SYS_W-1:0] bank_byte_even_q;
  reg [SYS_W-1:0] bank_byte_odd_q;

  // Output delay line
  reg [CRC_LAT-1:0] out_delay_valid;
  reg [ROW_W-1:0] out_delay_row_even[0:CRC_LAT-1];
  reg [ROW_W-1:0] out_delay_row_odd[0:CRC_LAT-1];
  reg [SYS_W-1:0] out_delay_data_even[0:CRC_LAT-1];
  reg [SYS_W-1:0] out_delay_data_odd[0:CRC_LAT-1];
  wire out_valid;

  integer lane;
  integer stage;

  lgz_qpp_init u_init (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (init_start),
      .start_set      (init_set),
      .out_set        (init_out_set),
      .cfg_sub_len    (init_sub_len),
      .cfg_lanes_log2 (init_lanes_log2),
      .cfg_f1         (init_f1),
      .cfg_f2         (init_f2),
      .busy           (init_busy),
      .lane_pi_even   (init_pi_even),
      .lane_delta_even(init_delta_even),
      .lane_pi_odd    (init_pi_odd),
      .lane_delta_odd (init_delta_odd),
      .delta_inc      (init_delta_inc)
  );

  // Take rd_first_pair without rd_valid as an acquisition read
  assign rd_acq = rd_first_pair && !rd_valid;

  // Skip the generators from lane i-1's start at (i-1) B to iB - Ab after a
  // load or restart. The first acquisition read of the job gives (B-Ab)/2.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_wait  <= 1'b0;
      skip_pairs <= {ROW_W{1'b0}};
      skip_left  <= {ROW_W{1'b0}};
    end else if (job_load) begin
      skip_wait <= 1'b1;
      skip_left <= {ROW_W{1'b0}};
    end else if (rd_acq && skip_wait) begin
      skip_wait  <= 1'b0;
      skip_pairs <= rd_pair;
      skip_left  <= rd_pair;
    end else if (rd_valid && rd_code && rd_last_pair) begin
      skip_left <= skip_pairs;
    end else if (skip_left != {ROW_W{1'b0}}) begin
      skip_left <= skip_left - 1'b1;
    end
  end

  assign gen_advance = (rd_code && ((rd_valid && !rd_last_pair) || rd_acq)) ||
      (skip_left != {ROW_W{1'b0}});

  lgz_qpp_gen u_gen (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_load       (job_load),
      .restart        (rd_valid && rd_code && rd_last_pair),
      .advance        (gen_advance),
      .cfg_sub_len    (cfg_sub_len),
      .cfg_lanes_log2 (cfg_lanes_log2),
      .init_pi_even   (init_pi_even),
      .init_delta_even(init_delta_even),
      .init_pi_odd    (init_pi_odd),
      .init_delta_odd (init_delta_odd),
      .init_delta_inc (init_delta_inc),
      .keys_even      (gen_keys_even),
      .keys_odd       (gen_keys_odd),
      .row_even       (gen_row_even),
      .row_odd        (gen_row_odd)
  );

  // Build the natural-order keys
  genvar key;
  generate
    for (key = 0; key < LANES; key = key + 1) begin : g_identity
      localparam [LANE_W-1:0] KEY_ID = key;
      assign identity_keys[key*LANE_W+:LANE_W] = KEY_ID;
    end
  endgenerate

  // Choose natural or interleaved addresses
  assign rd_keys_even = rd_code ? gen_keys_even : identity_keys;
  assign rd_keys_odd  = rd_code ? gen_keys_odd : identity_keys;
  assign rd_row_even  = rd_code ? gen_row_even : rd_pair;
  assign rd_row_odd   = rd_code ? gen_row_odd : rd_pair;

  lgz_qpp_master u_rd_master (
      .clk                (clk),
      .rst_n              (rst_n),
      .interleaved        (rd_code),
      .keys_even          (gen_keys_even),
      .keys_odd           (gen_keys_odd),
      .early_settings_even({SORT_SET_W{1'b0}}),
      .early_settings_odd ({SORT_SET_W{1'b0}}),
      .settings_even      (rd_set_even_q),
      .settings_odd       (rd_set_odd_q),
      .duplicate          (rd_duplicate)
  );

  // Register the token for the RAM read cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdx_valid <= 1'b0;
      rdx_acq   <= 1'b0;
    end else begin
      rdx_valid <= rd_valid;
      rdx_acq   <= rd_acq;
    end
  end

  always @(posedge clk) begin
    rdx_code <= rd_code;
    rdx_first_pair <= rd_first_pair;
    rdx_hi_first <= rd_hi_first;
    rdx_apr_zero <= rd_apr_zero;
    rdx_copy <= rd_copy;
    rdx_pair <= rd_pair;
    rdx_row_even <= rd_row_even;
    rdx_row_odd <= rd_row_odd;
  end

  // Flag a shared bank two cycles after each sort
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_conflict <= 1'b0;
      rd_check_q  <= 2'd0;
      wr_check_q  <= 2'd0;
      replay_ptr  <= {REPLAY_AW{1'b0}};
    end else begin
      rd_check_q  <= {rd_check_q[0], rd_valid && rd_code};
      wr_check_q  <= {wr_check_q[0], wr_valid_u && wr_code_u};
      rd_conflict <= (rd_check_q[1] && rd_duplicate) || (wr_check_q[1] && wr_duplicate);
      if (job_load) replay_ptr <= {REPLAY_AW{1'b0}};
      else if (rd_valid) replay_ptr <= replay_ptr + 1'b1;
    end
  end

  // Keep the banks and rows of every read at the running read count. A pair
  // is replayed at most 83 reads later, well inside the 128 entries.
  lgz_ram_1r1w #(
      .DEPTH (REPLAY_DEPTH),
      .WIDTH (REPLAY_W),
      .ADDR_W(REPLAY_AW)
  ) u_replay (
      .clk  (clk),
      .re   (wr_valid),
      .raddr(wr_replay_addr),
      .rdata(replay_rdata),
      .we   (rd_valid),
      .waddr(replay_ptr),
      .wdata({rd_keys_odd, rd_keys_even, rd_row_odd, rd_row_even})
  );

  lgz_qpp_inbuf u_inbuf (
      .clk        (clk),
      .rst_n      (rst_n),
      .inw_valid  (inw_valid),
      .inw_buf    (inw_buf),
      .inw_sel    (inw_sel),
      .inw_row    (inw_row),
      .inw_data   (inw_data),
      .tail_valid (tail_valid),
      .tail_buf   (tail_buf),
      .tail_data  (tail_data),
      .rd_valid   (rdx_valid || rdx_acq),
      .rd_buf     (cfg_in_buf),
      .rd_parity2 (rdx_code),
      .rd_row_even(rdx_row_even),
      .rd_row_odd (rdx_row_odd),
      .rd_row_par (rdx_pair),
      .rd_sys_even(buf_sys_even),
      .rd_sys_odd (buf_sys_odd),
      .rd_par     (buf_par),
      .tail_llr   (siso_tail_llr)
  );

  lgz_qpp_ext u_ext (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (job_load),
      .rd_valid    ((rdx_valid || rdx_acq) && !rdx_apr_zero),
      .rd_copy     (rdx_copy),
      .rd_row_even (rdx_row_even),
      .rd_row_odd  (rdx_row_odd),
      .rd_data_even(ext_apr_even),
      .rd_data_odd (ext_apr_odd),
      .wr_valid    (wr_stage_valid[2]),
      .wr_copy     (wr_stage_copy[2]),
      .wr_row_even (wr_row_even_q[2]),
      .wr_row_odd  (wr_row_odd_q[2]),
      .wr_data_even(bank_ext_even_q),
      .wr_data_odd (bank_ext_odd_q)
  );

  // Route bank data to the lanes
  lgz_qpp_perm #(
      .WIDTH  (LLR_W + EXT_W),
      .INVERSE(1)
  ) u_rd_perm_even (
      .settings(rd_set_even_q),
      .in_data (read_pack(buf_sys_even, ext_apr_even, rd_apr_zero_q)),
      .out_data(lane_read_even)
  );

  lgz_qpp_perm #(
      .WIDTH  (LLR_W + EXT_W),
      .INVERSE(1)
  ) u_rd_perm_odd (
      .settings(rd_set_odd_q),
      .in_data (read_pack(buf_sys_odd, ext_apr_odd, rd_apr_zero_q)),
      .out_data(lane_read_odd)
  );

  // Pack each bank's systematic and a-priori values side by side
  function automatic [LANES*(LLR_W+EXT_W)-1:0] read_pack;
    input [SYS_W-1:0] sys;
    input [APR_W-1:0] apr;
    input apr_zero;
    integer index;
    begin
      for (index = 0; index < LANES; index = index + 1) begin
        read_pack[index*(LLR_W+EXT_W)+:LLR_W+EXT_W] = {
          apr_zero ? {EXT_W{1'b0}} : apr[index*EXT_W+:EXT_W], sys[index*LLR_W+:LLR_W]
        };
      end
    end
  endfunction

  // Carry the read control to the lane inputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 2'd0;
      rd_acq_q <= 2'd0;
      rd_start_q <= 2'd0;
      rd_code_q <= 2'd0;
      rd_hi_first_q <= 2'd0;
      rd_apr_zero_q <= 1'b0;
      siso_in_valid <= 1'b0;
      siso_hi_start <= 1'b0;
      siso_hi_code <= 1'b0;
      siso_hi_first <= 1'b0;
    end else begin
      rd_valid_q <= {rd_valid_q[0], rdx_valid};
      rd_acq_q <= {rd_acq_q[0], rdx_acq};
      rd_start_q <= {rd_start_q[0], rdx_valid && rdx_first_pair};
      rd_code_q <= {rd_code_q[0], rdx_code};
      rd_hi_first_q <= {rd_hi_first_q[0], rdx_hi_first};
      if (rdx_valid || rdx_acq) rd_apr_zero_q <= rdx_apr_zero;
      siso_in_valid <= rd_valid_q[1];
      siso_hi_start <= rd_start_q[1] || rd_acq_q[1];
      if (rd_start_q[1] || rd_acq_q[1]) begin
        siso_hi_code  <= rd_code_q[1];
        siso_hi_first <= rd_hi_first_q[1];
      end
    end
  end

  // Give an acquisition read's lane the values of the lane below it. The
  // generators already did so for the interleaved systematic and a-priori
  // values. Rotate here rather than through the read sort, whose first stage
  // has no time to spare.
  wire rotate_all = rd_acq_q[1] && !rd_code_q[1];
  wire [PAR_W-1:0] lane_par_rotated;
  wire [SYS_W-1:0] lane_sys_even_rotated;
  wire [SYS_W-1:0] lane_sys_odd_rotated;
  wire [APR_W-1:0] lane_apr_even_rotated;
  wire [APR_W-1:0] lane_apr_odd_rotated;

  genvar from_lane;
  generate
    for (from_lane = 1; from_lane < LANES; from_lane = from_lane + 1) begin : g_rotate
      assign lane_par_rotated[from_lane*2*LLR_W+:2*LLR_W]  = lane_par_q[(from_lane-1)*2*LLR_W+:2*LLR_W];
      assign lane_sys_even_rotated[from_lane*LLR_W+:LLR_W] = lane_sys_even_q[(from_lane-1)*LLR_W+:LLR_W];
      assign lane_sys_odd_rotated[from_lane*LLR_W+:LLR_W]  = lane_sys_odd_q[(from_lane-1)*LLR_W+:LLR_W];
      assign lane_apr_even_rotated[from_lane*EXT_W+:EXT_W] = lane_apr_even_q[(from_lane-1)*EXT_W+:EXT_W];
      assign lane_apr_odd_rotated[from_lane*EXT_W+:EXT_W]  = lane_apr_odd_q[(from_lane-1)*EXT_W+:EXT_W];
    end
  endgenerate

  // Take lane 0's values from lane P-1
  wire [1:0] last_lane_sel = (cfg_lanes_log2 == 3'd2) ? 2'd0 : (cfg_lanes_log2 == 3'd3) ? 2'd1 : 2'd2;

  assign lane_par_rotated[0+:2*LLR_W] = (last_lane_sel == 2'd0) ? lane_par_q[3*2*LLR_W+:2*LLR_W] :
      (last_lane_sel == 2'd1) ? lane_par_q[7*2*LLR_W+:2*LLR_W] : lane_par_q[15*2*LLR_W+:2*LLR_W];
  assign lane_sys_even_rotated[0+:LLR_W] = (last_lane_sel == 2'd0) ? lane_sys_even_q[3*LLR_W+:LLR_W] :
      (last_lane_sel == 2'd1) ? lane_sys_even_q[7*LLR_W+:LLR_W] : lane_sys_even_q[15*LLR_W+:LLR_W];
  assign lane_sys_odd_rotated[0+:LLR_W] = (last_lane_sel == 2'd0) ? lane_sys_odd_q[3*LLR_W+:LLR_W] :
      (last_lane_sel == 2'd1) ? lane_sys_odd_q[7*LLR_W+:LLR_W] : lane_sys_odd_q[15*LLR_W+:LLR_W];
  assign lane_apr_even_rotated[0+:EXT_W] = (last_lane_sel == 2'd0) ? lane_apr_even_q[3*EXT_W+:EXT_W] :
      (last_lane_sel == 2'd1) ? lane_apr_even_q[7*EXT_W+:EXT_W] : lane_apr_even_q[15*EXT_W+:EXT_W];
  assign lane_apr_odd_rotated[0+:EXT_W] = (last_lane_sel == 2'd0) ? lane_apr_odd_q[3*EXT_W+:EXT_W] :
      (last_lane_sel == 2'd1) ? lane_apr_odd_q[7*EXT_W+:EXT_W] : lane_apr_odd_q[15*EXT_W+:EXT_W];

  // Split the lane data into the input fields
  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_sys_even_q[lane*LLR_W+:LLR_W] <= lane_read_even[lane*(LLR_W+EXT_W)+:LLR_W];
      lane_sys_odd_q[lane*LLR_W+:LLR_W]  <= lane_read_odd[lane*(LLR_W+EXT_W)+:LLR_W];
      lane_apr_even_q[lane*EXT_W+:EXT_W] <= lane_read_even[lane*(LLR_W+EXT_W)+LLR_W+:EXT_W];
      lane_apr_odd_q[lane*EXT_W+:EXT_W]  <= lane_read_odd[lane*(LLR_W+EXT_W)+LLR_W+:EXT_W];
    end
    lane_par_q <= buf_par;
    siso_in_sys_even <= rotate_all ? lane_sys_even_rotated : lane_sys_even_q;
    siso_in_sys_odd <= rotate_all ? lane_sys_odd_rotated : lane_sys_odd_q;
    siso_in_apr_even <= rotate_all ? lane_apr_even_rotated : lane_apr_even_q;
    siso_in_apr_odd <= rotate_all ? lane_apr_odd_rotated : lane_apr_odd_q;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      siso_in_par_even[lane*LLR_W+:LLR_W] <= rd_acq_q[1] ? lane_par_rotated[2*lane*LLR_W+:LLR_W] :
          lane_par_q[2*lane*LLR_W+:LLR_W];
      siso_in_par_odd[lane*LLR_W+:LLR_W] <= rd_acq_q[1] ? lane_par_rotated[(2*lane+1)*LLR_W+:LLR_W] :
          lane_par_q[(2*lane+1)*LLR_W+:LLR_W];
    end
  end

  // Sort the replayed banks through the first two layers in the replay read
  // cycle. Five layers after the replay register missed the clock, and the
  // read data has time to spare.
  lgz_qpp_sort #(
      .FIRST_LAYER(0),
      .LAST_LAYER (WR_EARLY_LAYERS)
  ) u_wr_early_even (
      .keys       (replay_rdata[2*ROW_W+:LANES*LANE_W]),
      .settings   (wr_early_set_even),
      .sorted_keys(wr_early_keys_even)
  );

  lgz_qpp_sort #(
      .FIRST_LAYER(0),
      .LAST_LAYER (WR_EARLY_LAYERS)
  ) u_wr_early_odd (
      .keys       (replay_rdata[2*ROW_W+LANES*LANE_W+:LANES*LANE_W]),
      .settings   (wr_early_set_odd),
      .sorted_keys(wr_early_keys_odd)
  );

  // Register the early settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_early_set_even_q <= {SORT_SET_W{1'b0}};
      wr_early_set_odd_q  <= {SORT_SET_W{1'b0}};
    end else begin
      wr_early_set_even_q <= wr_early_set_even;
      wr_early_set_odd_q  <= wr_early_set_odd;
    end
  end

  always @(posedge clk) begin
    replay_rows_q <= replay_rdata[0+:2*ROW_W];
    wr_early_keys_even_q <= wr_early_keys_even;
    wr_early_keys_odd_q <= wr_early_keys_odd;
  end

  // Replay the read-side banks for the write
  assign wr_row_even = wr_code_u ? replay_rows_q[0+:ROW_W] : wr_pair_u;
  assign wr_row_odd  = wr_code_u ? replay_rows_q[ROW_W+:ROW_W] : wr_pair_u;

  lgz_qpp_master #(
      .FIRST_LAYER(WR_EARLY_LAYERS)
  ) u_wr_master (
      .clk                (clk),
      .rst_n              (rst_n),
      .interleaved        (wr_code_u),
      .keys_even          (wr_early_keys_even_q),
      .keys_odd           (wr_early_keys_odd_q),
      .early_settings_even(wr_early_set_even_q),
      .early_settings_odd (wr_early_set_odd_q),
      .settings_even      (wr_set_even_q),
      .settings_odd       (wr_set_odd_q),
      .duplicate          (wr_duplicate)
  );

  // Register the token, then the settings and lane outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_t <= 1'b0;
      wr_valid_u <= 1'b0;
      wr_valid_q <= 1'b0;
      wr_stage_valid <= 3'd0;
      wr_code_t <= 1'b0;
      wr_code_u <= 1'b0;
    end else begin
      wr_valid_t <= wr_valid;
      wr_valid_u <= wr_valid_t;
      wr_valid_q <= wr_valid_u;
      wr_stage_valid <= {wr_stage_valid[1:0], wr_valid_q};
      wr_code_t <= wr_code;
      wr_code_u <= wr_code_t;
    end
  end

  always @(posedge clk) begin
    wr_copy_t <= wr_copy;
    wr_first_t <= wr_first;
    wr_last_t <= wr_last;
    wr_pair_t <= wr_pair;
    wr_copy_u <= wr_copy_t;
    wr_first_u <= wr_first_t;
    wr_last_u <= wr_last_t;
    wr_pair_u <= wr_pair_t;
    wr_row_even_u <= wr_row_even;
    wr_row_odd_u <= wr_row_odd;
    wr_copy_q <= wr_copy_u;
    wr_first_q <= wr_first_u;
    wr_last_q <= wr_last_u;
    wr_stage_first <= {wr_stage_first[0], wr_first_q};
    wr_stage_last <= {wr_stage_last[0], wr_last_q};
    wr_stage_copy <= {wr_stage_copy[1:0], wr_copy_q};
    wr_row_even_q[0] <= wr_row_even_u;
    wr_row_odd_q[0] <= wr_row_odd_u;
    wr_row_even_q[1] <= wr_row_even_q[0];
    wr_row_odd_q[1] <= wr_row_odd_q[0];
    wr_row_even_q[2] <= wr_row_even_q[1];
    wr_row_odd_q[2] <= wr_row_odd_q[1];
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      out_lane_even_q[lane*OUT_LANE_W+:OUT_LANE_W] <= {
        siso_out_hard_even[lane],
        siso_out_app_even[lane*LLR_W+:LLR_W],
        siso_out_ext_even[lane*EXT_W+:EXT_W]
      };
      out_lane_odd_q[lane*OUT_LANE_W+:OUT_LANE_W] <= {
        siso_out_hard_odd[lane],
        siso_out_app_odd[lane*LLR_W+:LLR_W],
        siso_out_ext_odd[lane*EXT_W+:EXT_W]
      };
    end
  end

  // Route lane outputs to their banks
  lgz_qpp_perm #(
      .WIDTH  (OUT_LANE_W),
      .INVERSE(0)
  ) u_wr_perm_even (
      .settings(wr_set_even_q),
      .in_data (out_lane_even_q),
      .out_data(bank_out_even)
  );

  lgz_qpp_perm #(
      .WIDTH  (OUT_LANE_W),
      .INVERSE(0)
  ) u_wr_perm_odd (
      .settings(wr_set_odd_q),
      .in_data (out_lane_odd_q),
      .out_data(bank_out_odd)
  );

  // Split the bank data and rotate the output bytes by the row
  always @(posedge clk) begin
    bank_out_even_q <= bank_out_even;
    bank_out_odd_q  <= bank_out_odd;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      bank_ext_even_q[lane*EXT_W+:EXT_W] <= bank_out_even_q[lane*OUT_LANE_W+:EXT_W];
      bank_ext_odd_q[lane*EXT_W+:EXT_W] <= bank_out_odd_q[lane*OUT_LANE_W+:EXT_W];
      crc_hard_even[lane] <= bank_out_even_q[lane*OUT_LANE_W+EXT_W+LLR_W];
      crc_hard_odd[lane] <= bank_out_odd_q[lane*OUT_LANE_W+EXT_W+LLR_W];
    end
    bank_byte_even_q <= rotate_bytes(out_bytes(bank_out_even_q), wr_row_even_q[1][LANE_W-1:0]);
    bank_byte_odd_q <= rotate_bytes(out_bytes(bank_out_odd_q), wr_row_odd_q[1][LANE_W-1:0]);
    crc_row_even <= wr_row_even_q[1];
    crc_row_odd <= wr_row_odd_q[1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_valid <= 1'b0;
      crc_first <= 1'b0;
      crc_last  <= 1'b0;
    end else begin
      crc_valid <= wr_stage_valid[1];
      crc_first <= wr_stage_valid[1] && wr_stage_first[1];
      crc_last  <= wr_stage_valid[1] && wr_stage_last[1];
    end
  end

  // Take the a-posteriori byte or the hard bit of each bank
  function automatic [SYS_W-1:0] out_bytes;
    input [LANES*OUT_LANE_W-1:0] bank_out;
    integer index;
    begin
      for (index = 0; index < LANES; index = index + 1) begin
        out_bytes[index*LLR_W+:LLR_W] = cfg_out_llr ?
            bank_out[index*OUT_LANE_W+EXT_W+:LLR_W] :
            {{(LLR_W - 1) {1'b0}}, bank_out[index*OUT_LANE_W+EXT_W+LLR_W]};
      end
    end
  endfunction

  // Put sub-block j's byte into bank (j + row) mod 16
  function automatic [SYS_W-1:0] rotate_bytes;
    input [SYS_W-1:0] data;
    input [LANE_W-1:0] shift;
    integer bank;
    reg [LANE_W-1:0] source;
    begin
      for (bank = 0; bank < LANES; bank = bank + 1) begin
        source = bank[LANE_W-1:0] - shift;
        rotate_bytes[bank*LLR_W+:LLR_W] = data[source*LLR_W+:LLR_W];
      end
    end
  endfunction

  // Delay the output writes until the stop verdict
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_delay_valid <= {CRC_LAT{1'b0}};
    end else begin
      out_delay_valid <= {out_delay_valid[CRC_LAT-2:0], wr_stage_valid[2]};
    end
  end

  always @(posedge clk) begin
    out_delay_row_even[0]  <= wr_row_even_q[2];
    out_delay_row_odd[0]   <= wr_row_odd_q[2];
    out_delay_data_even[0] <= bank_byte_even_q;
    out_delay_data_odd[0]  <= bank_byte_odd_q;
    for (stage = 1; stage < CRC_LAT; stage = stage + 1) begin
      out_delay_row_even[stage]  <= out_delay_row_even[stage-1];
      out_delay_row_odd[stage]   <= out_delay_row_odd[stage-1];
      out_delay_data_even[stage] <= out_delay_data_even[stage-1];
      out_delay_data_odd[stage]  <= out_delay_data_odd[stage-1];
    end
  end

  assign out_valid = out_delay_valid[CRC_LAT-1] && !out_block;

  lgz_qpp_outbuf u_outbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (out_valid),
      .wr_buf      (cfg_out_buf),
      .wr_row_even (out_delay_row_even[CRC_LAT-1]),
      .wr_row_odd  (out_delay_row_odd[CRC_LAT-1]),
      .wr_data_even(out_delay_data_even[CRC_LAT-1]),
      .wr_data_odd (out_delay_data_odd[CRC_LAT-1]),
      .rd_valid    (str_valid),
      .rd_buf      (str_buf),
      .rd_rows     (str_rows),
      .rd_data_even(str_data_even),
      .rd_data_odd (str_data_odd)
  );

endmodule
