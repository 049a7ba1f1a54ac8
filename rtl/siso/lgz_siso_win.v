// SISO window schedule

module lgz_siso_win (
    clk,
    rst_n,
    in_acq,
    hi_start,
    hi_code,
    hi_first,
    cfg_sub_len,
    cfg_win,
    in_valid,
    alpha_valid,
    alpha_load_acq,
    alpha_load_pair,
    alpha_store,
    alpha_code,
    alpha_first,
    ring_we,
    ring_waddr,
    cap_we,
    cap_waddr,
    cap_re,
    cap_raddr,
    acq_tap,
    acq_border,
    acq_re,
    acq_raddr,
    acq_valid,
    acq_ahead_mode,
    acq_ahead_border,
    acq_ahead_code,
    acq_ahead_parity,
    acq_ahead_first,
    acq_first,
    acq_we,
    acq_store_end,
    acq_waddr,
    ring_re,
    ring_raddr,
    beta_valid,
    beta_load,
    beta_store_border,
    beta_code,
    beta_parity,
    beta_ahead_load_end,
    beta_ahead_code,
    out_valid
);
  `include "lgz_params.vh"
  `include "lgz_siso.vh"

  input wire clk;
  input wire rst_n;
  input wire in_acq;
  input wire hi_start;
  input wire hi_code;
  input wire hi_first;
  // B and W are even, so bit 0 of each is never read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SUB_W-1:0] cfg_sub_len;
  input wire [WIN_W-1:0] cfg_win;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire in_valid;
  output reg alpha_valid;
  output reg alpha_load_acq;
  output reg alpha_load_pair;
  output reg alpha_store;
  output reg alpha_code;
  output reg alpha_first;
  output wire ring_we;
  output reg [SISO_RING_AW-1:0] ring_waddr;
  output reg cap_we;
  output reg [SISO_CAP_AW-1:0] cap_waddr;
  output wire cap_re;
  output wire [SISO_CAP_AW-1:0] cap_raddr;
  output wire [1:0] acq_tap;
  output wire acq_border;
  output wire acq_re;
  output wire [SISO_ACQ_AW-1:0] acq_raddr;
  output reg acq_valid;
  output wire [1:0] acq_ahead_mode;
  output wire acq_ahead_border;
  output wire acq_ahead_code;
  output wire acq_ahead_parity;
  output wire acq_ahead_first;
  output reg acq_first;
  output wire acq_we;
  output wire acq_store_end;
  output wire [SISO_ACQ_AW-1:0] acq_waddr;
  output wire ring_re;
  output wire [SISO_RING_AW-1:0] ring_raddr;
  output wire beta_valid;
  output wire beta_load;
  output wire beta_store_border;
  output wire beta_code;
  output wire beta_parity;
  output wire beta_ahead_load_end;
  output wire beta_ahead_code;
  output wire out_valid;

  // Window event: {capture base, base, half_len, w, acq_pairs, from_end, last, first, parity, code}
  localparam EVENT_CODE = 0;
  localparam EVENT_PARITY = 1;
  localparam EVENT_FIRST = 2;
  localparam EVENT_LAST = 3;
  localparam EVENT_FROM_END = 4;
  localparam EVENT_ACQ_LSB = 5;
  localparam EVENT_WIN_LSB = EVENT_ACQ_LSB + ACQ_PAIR_W;
  localparam EVENT_LEN_LSB = EVENT_WIN_LSB + WIN_IDX_W;
  localparam EVENT_BASE_LSB = EVENT_LEN_LSB + HALF_WIN_W;
  localparam EVENT_CAP_LSB = EVENT_BASE_LSB + SISO_RING_AW;
  localparam EVENT_W = EVENT_CAP_LSB + SISO_CAP_AW;

  // Beta control: {acq_waddr, store_end, store_acq, store_border, load_end, load, first, parity, code, valid}
  localparam CTRL_VALID = 0;
  localparam CTRL_CODE = 1;
  localparam CTRL_PARITY = 2;
  localparam CTRL_FIRST = 3;
  localparam CTRL_LOAD = 4;
  localparam CTRL_LOAD_END = 5;
  localparam CTRL_BORDER = 6;
  localparam CTRL_STORE_ACQ = 7;
  localparam CTRL_STORE_END = 8;
  localparam CTRL_WADDR_LSB = 9;
  localparam CTRL_W = CTRL_WADDR_LSB + SISO_ACQ_AW;

  wire [HALF_SUB_W-1:0] half_sub = cfg_sub_len[SUB_W-1:1];
  wire [HALF_WIN_W-1:0] half_win = cfg_win[WIN_W-1:1];

  // Form Ab/2 = min(floor(W/4), B/2)
  wire [HALF_WIN_W-1:0] quarter_win = {1'b0, cfg_win[WIN_W-1:2]};
  wire [HALF_WIN_W-1:0] half_border = ({2'b00, quarter_win} < half_sub) ? quarter_win :
      half_sub[HALF_WIN_W-1:0];

  // Register the values formed from the configuration. The configuration is
  // held from the first acquisition pair, at least one cycle before pair 0,
  // so every use sees the value of the running job.
  reg [HALF_SUB_W-1:0] half_sub_q;
  reg [HALF_WIN_W-1:0] half_win_q;
  reg [HALF_WIN_W-1:0] half_border_q;
  reg [HALF_WIN_W-1:0] border_top_q;
  reg [HALF_SUB_W-1:0] alpha_store_pair_q;
  reg [HALF_WIN_W-1:0] tap_index_q;
  reg [HALF_WIN_W-1:0] border_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_sub_q         <= {HALF_SUB_W{1'b0}};
      half_win_q         <= {HALF_WIN_W{1'b0}};
      half_border_q      <= {HALF_WIN_W{1'b0}};
      border_top_q       <= {HALF_WIN_W{1'b0}};
      alpha_store_pair_q <= {HALF_SUB_W{1'b0}};
      tap_index_q        <= {HALF_WIN_W{1'b0}};
      border_index_q     <= {HALF_WIN_W{1'b0}};
    end else begin
      half_sub_q         <= half_sub;
      half_win_q         <= half_win;
      half_border_q      <= half_border;
      border_top_q       <= half_border - 1'b1;
      alpha_store_pair_q <= half_sub - {2'b00, half_border};
      tap_index_q        <= half_win + 6'd3;
      border_index_q     <= half_win + 6'd5 - half_border;
    end
  end

  // Track the arriving pair's window
  reg [WIN_IDX_W-1:0] arrival_win;
  reg [PAIR_IDX_W-1:0] arrival_pair;
  reg [HALF_SUB_W-1:0] arrival_remain;
  reg [HALF_SUB_W-1:0] arrival_count;
  reg arrival_code;
  reg arrival_first;
  reg arrival_parity;
  reg [SISO_CAP_AW-1:0] arrival_cap_base;
  reg [1:0] code_parity;
  reg [SISO_RING_AW-1:0] ring_ptr;
  reg [SISO_CAP_AW-1:0] cap_ptr;

  // Form pair 0 from the configuration alone
  wire start_win_last = (half_sub_q <= {2'b00, half_win_q});
  wire [HALF_WIN_W-1:0] start_half_len = start_win_last ? half_sub_q[HALF_WIN_W-1:0] : half_win_q;
  wire start_win_end = (start_half_len == 6'd1);
  wire [HALF_SUB_W-1:0] start_after = half_sub_q - {2'b00, half_win_q};
  wire start_from_end = (start_after <= ACQ_PAIRS);
  wire [ACQ_PAIR_W-1:0] start_acq = (start_after > ACQ_PAIRS) ? ACQ_PAIRS[ACQ_PAIR_W-1:0] :
      start_after[ACQ_PAIR_W-1:0];
  wire start_capture = (half_border_q != 0);
  wire start_store = (alpha_store_pair_q == 0);
  wire start_parity = !hi_first && !code_parity[hi_code];
  wire [WIN_IDX_W-1:0] start_next_win = {{(WIN_IDX_W - 1) {1'b0}}, start_win_end};
  wire [PAIR_IDX_W-1:0] start_next_pair = {{(PAIR_IDX_W - 1) {1'b0}}, !start_win_end};
  wire [HALF_SUB_W-1:0] start_next_remain = start_win_end ? start_after : half_sub_q;

  // Form the later pairs from the arrival registers
  wire arrival_win_last = (arrival_remain <= {2'b00, half_win_q});
  wire [HALF_WIN_W-1:0] arrival_half_len = arrival_win_last ? arrival_remain[HALF_WIN_W-1:0] :
      half_win_q;
  wire arrival_win_end = ({1'b0, arrival_pair} == arrival_half_len - 1'b1);
  wire [HALF_SUB_W-1:0] arrival_after = arrival_remain - {2'b00, half_win_q};
  wire arrival_from_end = (arrival_after <= ACQ_PAIRS);
  wire [ACQ_PAIR_W-1:0] arrival_acq = (arrival_after > ACQ_PAIRS) ? ACQ_PAIRS[ACQ_PAIR_W-1:0] :
      arrival_after[ACQ_PAIR_W-1:0];
  wire arrival_capture = (arrival_count < {2'b00, half_border_q});
  wire arrival_store = (arrival_count == alpha_store_pair_q);
  wire [WIN_IDX_W-1:0] arrival_next_win = arrival_win_end ? arrival_win + 1'b1 : arrival_win;
  wire [PAIR_IDX_W-1:0] arrival_next_pair = arrival_win_end ? {PAIR_IDX_W{1'b0}} :
      arrival_pair + 1'b1;
  wire [HALF_SUB_W-1:0] arrival_next_remain = arrival_win_end ? arrival_after : arrival_remain;

  // Select with hi_start only at the last multiplexer
  wire pair_code = hi_start ? hi_code : arrival_code;
  wire pair_first = hi_start ? hi_first : arrival_first;
  wire pair_parity = hi_start ? start_parity : arrival_parity;
  wire pair_open = hi_start || (arrival_pair == 0);
  wire pair_capture = in_valid && (hi_start ? start_capture : arrival_capture);
  wire pair_store = hi_start ? start_store : arrival_store;
  wire [SISO_CAP_AW-1:0] pair_cap_base = hi_start ? cap_ptr : arrival_cap_base;
  wire [HALF_SUB_W-1:0] pair_next_count = hi_start ? {{(HALF_SUB_W - 1) {1'b0}}, 1'b1} :
      arrival_count + 1'b1;
  wire [WIN_IDX_W-1:0] pair_next_win = hi_start ? start_next_win : arrival_next_win;
  wire [PAIR_IDX_W-1:0] pair_next_pair = hi_start ? start_next_pair : arrival_next_pair;
  wire [HALF_SUB_W-1:0] pair_next_remain = hi_start ? start_next_remain : arrival_next_remain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_win      <= {WIN_IDX_W{1'b0}};
      arrival_pair     <= {PAIR_IDX_W{1'b0}};
      arrival_remain   <= {HALF_SUB_W{1'b0}};
      arrival_count    <= {HALF_SUB_W{1'b0}};
      arrival_code     <= 1'b0;
      arrival_first    <= 1'b0;
      arrival_parity   <= 1'b0;
      arrival_cap_base <= {SISO_CAP_AW{1'b0}};
      code_parity      <= 2'b00;
      ring_ptr         <= {SISO_RING_AW{1'b0}};
      cap_ptr          <= {SISO_CAP_AW{1'b0}};
    end else begin
      if (in_valid && hi_start) code_parity[hi_code] <= start_parity;
      if (in_valid) begin
        arrival_code     <= pair_code;
        arrival_first    <= pair_first;
        arrival_parity   <= pair_parity;
        arrival_cap_base <= pair_cap_base;
        arrival_count    <= pair_next_count;
        arrival_pair     <= pair_next_pair;
        arrival_win      <= pair_next_win;
        arrival_remain   <= pair_next_remain;
        ring_ptr         <= ring_ptr + 1'b1;
      end
      if (pair_capture) cap_ptr <= cap_ptr + 1'b1;
    end
  end

  // Capture the next lane's pair in the cycle after it arrives
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_we    <= 1'b0;
      cap_waddr <= {SISO_CAP_AW{1'b0}};
    end else begin
      cap_we    <= pair_capture;
      cap_waddr <= cap_ptr;
    end
  end

  // Delay alpha control by two cycles. The acquisition pairs take the alpha
  // unit in the Ab/2 cycles before the lane's own pairs.
  reg acq_arrival_d;
  reg arrival_valid_d;
  reg arrival_acq_d;
  reg arrival_load_acq_d;
  reg arrival_load_pair_d;
  reg arrival_store_d;
  reg arrival_code_d;
  reg arrival_first_d;
  reg [SISO_RING_AW-1:0] arrival_ptr_d;
  reg alpha_acq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_arrival_d <= 1'b0;
      arrival_valid_d <= 1'b0;
      arrival_acq_d <= 1'b0;
      arrival_load_acq_d <= 1'b0;
      arrival_load_pair_d <= 1'b0;
      arrival_store_d <= 1'b0;
      arrival_code_d <= 1'b0;
      arrival_first_d <= 1'b0;
      arrival_ptr_d <= {SISO_RING_AW{1'b0}};
      alpha_valid <= 1'b0;
      alpha_acq <= 1'b0;
      alpha_load_acq <= 1'b0;
      alpha_load_pair <= 1'b0;
      alpha_store <= 1'b0;
      alpha_code <= 1'b0;
      alpha_first <= 1'b0;
      ring_waddr <= {SISO_RING_AW{1'b0}};
    end else begin
      acq_arrival_d <= in_acq;
      arrival_valid_d <= in_valid || in_acq;
      arrival_acq_d <= in_acq;
      arrival_load_acq_d <= in_acq && !acq_arrival_d;
      arrival_load_pair_d <= in_valid && hi_start;
      arrival_store_d <= in_valid && pair_store;
      arrival_code_d <= in_acq ? hi_code : pair_code;
      arrival_first_d <= in_acq ? hi_first : pair_first;
      arrival_ptr_d <= ring_ptr;
      alpha_valid <= arrival_valid_d;
      alpha_acq <= arrival_acq_d;
      alpha_load_acq <= arrival_load_acq_d;
      alpha_load_pair <= arrival_load_pair_d;
      alpha_store <= arrival_store_d;
      alpha_code <= arrival_code_d;
      alpha_first <= arrival_first_d;
      ring_waddr <= arrival_ptr_d;
    end
  end

  assign ring_we = alpha_valid && !alpha_acq;

  // Delay window events to the acquisition start
  reg [SISO_EVENT_DEPTH-1:0] event_valid;
  reg [EVENT_W-1:0] event_data[0:SISO_EVENT_DEPTH-1];
  wire [EVENT_W-1:0] start_event = {
    cap_ptr,
    ring_ptr,
    start_half_len,
    {WIN_IDX_W{1'b0}},
    start_acq,
    start_from_end,
    start_win_last,
    hi_first,
    start_parity,
    hi_code
  };
  wire [EVENT_W-1:0] arrival_event = {
    arrival_cap_base,
    ring_ptr,
    arrival_half_len,
    arrival_win,
    arrival_acq,
    arrival_from_end,
    arrival_win_last,
    arrival_first,
    arrival_parity,
    arrival_code
  };
  wire [EVENT_W-1:0] event_new = hi_start ? start_event : arrival_event;
  wire [SISO_EVENT_DEPTH-2:0] event_keep;
  integer e;
  genvar k;

  // Drop an event at the tap, so that a later change of W cannot tap it again
  generate
    for (k = 0; k < SISO_EVENT_DEPTH - 1; k = k + 1) begin : g_keep
      assign event_keep[k] = ({26'd0, tap_index_q} > k);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid <= {SISO_EVENT_DEPTH{1'b0}};
    end else begin
      event_valid <= {event_valid[SISO_EVENT_DEPTH-2:0] & event_keep, in_valid && pair_open};
    end
  end

  always @(posedge clk) begin
    event_data[0] <= event_new;
    for (e = 1; e < SISO_EVENT_DEPTH; e = e + 1) begin
      event_data[e] <= event_data[e-1];
    end
  end

  // Select the tap W/2 + 3, which leaves no event for a window over 64 steps,
  // and the border tap W/2 + 5 - Ab/2 of the last window
  reg tap_valid;
  reg [EVENT_W-1:0] tap_data;
  reg border_tap_valid;
  reg [EVENT_W-1:0] border_tap_data;
  integer tap;

  always @(*) begin
    tap_valid = 1'b0;
    tap_data = event_data[0];
    border_tap_valid = 1'b0;
    border_tap_data = event_data[0];
    for (tap = 0; tap < SISO_EVENT_DEPTH; tap = tap + 1) begin
      if ({26'd0, tap_index_q} == tap) begin
        tap_valid = event_valid[tap];
        tap_data  = event_data[tap];
      end
      if ({26'd0, border_index_q} == tap) begin
        border_tap_valid = event_valid[tap] && event_data[tap][EVENT_LAST];
        border_tap_data  = event_data[tap];
      end
    end
  end

  // Read the captured pairs of the border acquisition in reverse, from
  // W/2 + 7 - Ab/2 cycles after the last window opens
  reg border_arm;
  reg [EVENT_W-1:0] border_arm_event;
  reg border_read_busy;
  reg [HALF_WIN_W-1:0] border_read_left;
  reg [EVENT_W-1:0] border_read_event;

  wire border_read_valid = border_arm || border_read_busy;
  wire [EVENT_W-1:0] border_read_data = border_arm ? border_arm_event : border_read_event;
  wire [HALF_WIN_W-1:0] border_read_pair = border_arm ? border_top_q : border_read_left;

  assign cap_re = border_read_valid;
  assign cap_raddr = border_read_data[EVENT_CAP_LSB+:SISO_CAP_AW] + border_read_pair[SISO_CAP_AW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      border_arm <= 1'b0;
      border_arm_event <= {EVENT_W{1'b0}};
      border_read_busy <= 1'b0;
      border_read_left <= {HALF_WIN_W{1'b0}};
      border_read_event <= {EVENT_W{1'b0}};
    end else begin
      border_arm <= border_tap_valid;
      border_arm_event <= border_tap_data;
      if (border_arm) border_read_event <= border_arm_event;
      if (border_read_valid) begin
        border_read_busy <= (border_read_pair != 0);
        border_read_left <= border_read_pair - 1'b1;
      end
    end
  end

  // Border acquisition, one captured pair per cycle after its read
  reg border_pre;
  reg border_pre_first;
  reg [EVENT_W-1:0] border_pre_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      border_pre <= 1'b0;
      border_pre_first <= 1'b0;
      border_pre_event <= {EVENT_W{1'b0}};
    end else begin
      border_pre <= border_read_valid;
      border_pre_first <= border_arm;
      border_pre_event <= border_read_data;
    end
  end

  // Acquisition sequence, one pair per cycle for ACQ_PAIRS cycles
  reg acq_busy;
  reg [1:0] acq_step;
  reg [EVENT_W-1:0] acq_event;

  wire acq_fire = tap_valid && !tap_data[EVENT_LAST];
  wire window_valid = acq_fire || acq_busy;
  wire pre_valid = window_valid || border_pre;
  wire [1:0] pre_step = acq_fire ? 2'd0 : acq_step;
  wire [EVENT_W-1:0] pre_event = border_pre ? border_pre_event : acq_fire ? tap_data : acq_event;
  wire [ACQ_PAIR_W-1:0] pre_pairs = pre_event[EVENT_ACQ_LSB+:ACQ_PAIR_W];
  wire [ACQ_PAIR_W-1:0] load_steps = ACQ_PAIRS[ACQ_PAIR_W-1:0] - pre_pairs;
  wire [1:0] window_mode = ({1'b0, pre_step} < load_steps) ? ACQ_LOAD_END :
      (pre_step != 2'd0) ? ACQ_RUN : pre_event[EVENT_FROM_END] ? ACQ_FROM_END : ACQ_FROM_STORE;
  wire [1:0] pre_mode = !border_pre ? window_mode : border_pre_first ? ACQ_FROM_END : ACQ_RUN;
  wire [WIN_IDX_W-1:0] tap_next_win = tap_data[EVENT_WIN_LSB+:WIN_IDX_W] + 1'b1;

  assign acq_tap = pre_step;
  assign acq_border = border_pre;
  assign acq_ahead_mode = pre_mode;
  assign acq_ahead_border = border_pre;
  assign acq_ahead_code = pre_event[EVENT_CODE];
  assign acq_ahead_parity = pre_event[EVENT_PARITY];
  assign acq_ahead_first = pre_event[EVENT_FIRST];
  assign acq_re = acq_fire;
  assign acq_raddr = (tap_data[EVENT_CODE] ? SISO_ACQ_CODE_BASE[SISO_ACQ_AW-1:0] : {SISO_ACQ_AW{1'b0}})
      + {1'b0, tap_next_win};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_busy  <= 1'b0;
      acq_step  <= 2'd0;
      acq_event <= {EVENT_W{1'b0}};
      acq_valid <= 1'b0;
      acq_first <= 1'b0;
    end else begin
      if (acq_fire) begin
        acq_busy  <= 1'b1;
        acq_step  <= 2'd1;
        acq_event <= tap_data;
      end else if (acq_busy) begin
        acq_step <= acq_step + 1'b1;
        if (acq_step == 2'd3) acq_busy <= 1'b0;
      end
      acq_valid <= pre_valid;
      acq_first <= pre_event[EVENT_FIRST];
    end
  end

  // Hold the window event until two cycles before its first beta
  reg [SISO_BETA_LEAD-1:0] lead_valid;
  reg [EVENT_W-1:0] lead_data[0:SISO_BETA_LEAD-1];
  integer b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_valid <= {SISO_BETA_LEAD{1'b0}};
    end else begin
      lead_valid <= {lead_valid[SISO_BETA_LEAD-2:0], tap_valid};
    end
  end

  always @(posedge clk) begin
    lead_data[0] <= tap_data;
    for (b = 1; b < SISO_BETA_LEAD; b = b + 1) begin
      lead_data[b] <= lead_data[b-1];
    end
  end

  // Beta sequence, the window's pairs in reverse
  wire beta_fire = lead_valid[SISO_BETA_LEAD-1];
  wire [EVENT_W-1:0] fire_event = lead_data[SISO_BETA_LEAD-1];
  reg beta_busy;
  reg [PAIR_IDX_W-1:0] beta_pair;
  reg [EVENT_W-1:0] beta_event;

  wire [EVENT_W-1:0] read_event = beta_fire ? fire_event : beta_event;
  wire [HALF_WIN_W-1:0] read_half_len = read_event[EVENT_LEN_LSB+:HALF_WIN_W];
  wire [PAIR_IDX_W-1:0] read_pair = beta_fire ? read_half_len[PAIR_IDX_W-1:0] - 1'b1 : beta_pair;
  wire [WIN_IDX_W-1:0] read_win = read_event[EVENT_WIN_LSB+:WIN_IDX_W];
  wire [SISO_RING_AW-1:0] read_addr = read_event[EVENT_BASE_LSB+:SISO_RING_AW] + {2'b00, read_pair};
  wire read_valid = beta_fire || beta_busy;
  wire read_load = ({1'b0, read_pair} == read_half_len - 1'b1);

  assign ring_re = read_valid;
  assign ring_raddr = read_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beta_busy  <= 1'b0;
      beta_pair  <= {PAIR_IDX_W{1'b0}};
      beta_event <= {EVENT_W{1'b0}};
    end else begin
      if (beta_fire) beta_event <= fire_event;
      if (read_valid) begin
        beta_busy <= (read_pair != 0);
        beta_pair <= read_pair - 1'b1;
      end
    end
  end

  // Carry beta control from the ring read to the beta cycle. Beta runs one
  // cycle after the specified first beta cycle, so that acquisition can finish,
  // and the LLR pipeline has one stage fewer to keep the output time.
  wire [CTRL_W-1:0] read_ctrl;
  reg [CTRL_W-1:0] beta_ctrl[0:2];
  wire [SISO_ACQ_AW-1:0] read_waddr = (read_event[EVENT_CODE] ? SISO_ACQ_CODE_BASE[SISO_ACQ_AW-1:0] : {SISO_ACQ_AW{1'b0}})
      + {1'b0, read_win};

  // Keep beta at node Ab, whose pair is the first of the window when Ab = B,
  // and the end vector at node B for a last window of ACQ_LEN steps or fewer
  assign read_ctrl[CTRL_VALID] = read_valid;
  assign read_ctrl[CTRL_CODE] = read_event[EVENT_CODE];
  assign read_ctrl[CTRL_PARITY] = read_event[EVENT_PARITY];
  assign read_ctrl[CTRL_FIRST] = read_event[EVENT_FIRST];
  assign read_ctrl[CTRL_LOAD] = read_load;
  assign read_ctrl[CTRL_LOAD_END] = read_event[EVENT_LAST];
  assign read_ctrl[CTRL_BORDER] = read_valid && (read_win == 0) &&
      ({1'b0, read_pair} == border_top_q);
  assign read_ctrl[CTRL_STORE_ACQ] = read_valid && (read_win != 0) && (read_pair == ACQ_PAIRS);
  assign read_ctrl[CTRL_STORE_END] = read_valid && read_load && read_event[EVENT_LAST] &&
      (read_win != 0) && (read_half_len <= ACQ_PAIRS);
  assign read_ctrl[CTRL_WADDR_LSB+:SISO_ACQ_AW] = read_waddr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beta_ctrl[0] <= {CTRL_W{1'b0}};
      beta_ctrl[1] <= {CTRL_W{1'b0}};
      beta_ctrl[2] <= {CTRL_W{1'b0}};
    end else begin
      beta_ctrl[0] <= read_ctrl;
      beta_ctrl[1] <= beta_ctrl[0];
      beta_ctrl[2] <= beta_ctrl[1];
    end
  end

  assign beta_valid = beta_ctrl[1][CTRL_VALID];
  assign beta_code = beta_ctrl[1][CTRL_CODE];
  assign beta_parity = beta_ctrl[1][CTRL_PARITY];
  assign beta_ahead_load_end = beta_ctrl[0][CTRL_LOAD_END] && beta_ctrl[0][CTRL_LOAD];
  assign beta_ahead_code = beta_ctrl[0][CTRL_CODE];
  assign beta_load = beta_ctrl[1][CTRL_LOAD];
  assign beta_store_border = beta_ctrl[1][CTRL_BORDER];
  assign acq_we = beta_ctrl[2][CTRL_STORE_ACQ] || beta_ctrl[2][CTRL_STORE_END];
  assign acq_store_end = beta_ctrl[2][CTRL_STORE_END];
  assign acq_waddr = beta_ctrl[2][CTRL_WADDR_LSB+:SISO_ACQ_AW];

  // Raise out_valid after the LLR pipeline
  reg [SISO_LLR_STAGES-1:0] out_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_line <= {SISO_LLR_STAGES{1'b0}};
    end else begin
      out_line <= {out_line[SISO_LLR_STAGES-2:0], beta_valid};
    end
  end

  assign out_valid = out_line[SISO_LLR_STAGES-1];

endmodule
