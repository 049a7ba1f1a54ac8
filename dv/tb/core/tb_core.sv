// Decoder core testbench

`timescale 1ns / 1ps

module tb_core;
  `include "lgz_params.vh"
  `include "lgz_desc.vh"
  `include "lgz_rec.vh"
  `include "lgz_core.vh"

  import "DPI-C" function void lgz_model_reset();
  import "DPI-C" function void lgz_model_decode_setup(
    input int k,
    input int f,
    input int f1,
    input int f2,
    input int half_iters,
    input int window,
    input int overlap,
    input int stop,
    input int cb_crc24b
  );
  import "DPI-C" function void lgz_model_set_llr(
    input int stream,
    input int pos,
    input int value
  );
  import "DPI-C" function int lgz_model_decode_run();
  import "DPI-C" function int lgz_model_lanes();
  import "DPI-C" function int lgz_model_llr(
    input int stream,
    input int pos
  );
  import "DPI-C" function int lgz_model_half_iters();
  import "DPI-C" function int lgz_model_ext(
    input int half_iter,
    input int pos
  );
  import "DPI-C" function int lgz_model_app(
    input int half_iter,
    input int pos
  );
  import "DPI-C" function int lgz_model_hard(
    input int half_iter,
    input int pos
  );
  import "DPI-C" function int lgz_model_crc_pass(input int half_iter);
  import "DPI-C" function int lgz_model_conflict();
  import "DPI-C" function int lgz_model_cycles();

  localparam SLOTS = JOB_NUM;
  localparam OUT_MAX = K_MAX;
  localparam WATCHDOG = 2_000_000;

  reg clk;
  reg rst_n;

  // Job interface
  reg dec_start_valid;
  wire dec_start_ready;
  reg [JOB_W-1:0] dec_start_job;
  reg dec_start_buf;
  reg [DESC_W-1:0] dec_start_desc;
  reg [PASID_W-1:0] dec_start_pasid;
  reg dec_start_priv;
  wire dec_buf_free;
  wire dec_buf_free_idx;
  wire dec_done_valid;
  wire [JOB_W-1:0] dec_done_job;
  wire [DMA_STATUS_W-1:0] dec_done_status;
  wire [3:0] dec_done_flags;
  wire [HI_W-1:0] dec_done_half_iters;
  wire [31:0] dec_done_cycles;
  wire [LEN_W-1:0] dec_done_bytes;
  wire [ADDR_W-1:0] dec_done_addr;
  reg dec_cancel;
  reg [JOB_W-1:0] dec_cancel_job;
  reg [CRC_W-1:0] dec_start_ctx;
  wire [CRC_W-1:0] dec_done_crc;
  wire [CRC_W-1:0] dec_done_shift;

  // Rate dematcher start, as the core observes it
  reg prep_valid;
  reg prep_ready;
  reg prep_buf;
  reg [DESC_W-1:0] prep_desc;

  // Input buffer port
  reg inw_valid;
  reg inw_buf;
  reg [1:0] inw_sel;
  reg [ROW_W-1:0] inw_row;
  reg [2*LANES*LLR_W-1:0] inw_data;
  reg tail_valid;
  reg tail_buf;
  reg [12*LLR_W-1:0] tail_data;

  // Output stream client
  wire owr_cmd_valid;
  reg owr_cmd_ready;
  wire [PASID_W-1:0] owr_cmd_pasid;
  wire owr_cmd_priv;
  wire [ADDR_W-1:0] owr_cmd_addr;
  wire [LEN_W-1:0] owr_cmd_len;
  wire owr_wr_valid;
  reg owr_wr_ready;
  wire [BEAT_W-1:0] owr_wr_data;
  reg owr_done_valid;
  reg [DMA_STATUS_W-1:0] owr_done_status;
  reg [LEN_W-1:0] owr_done_bytes;
  reg [ADDR_W-1:0] owr_done_addr;
  wire owr_cancel;

  lgz_dec dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .dec_start_valid    (dec_start_valid),
      .dec_start_ready    (dec_start_ready),
      .dec_start_job      (dec_start_job),
      .dec_start_buf      (dec_start_buf),
      .dec_start_desc     (dec_start_desc),
      .dec_start_pasid    (dec_start_pasid),
      .dec_start_priv     (dec_start_priv),
      .dec_buf_free       (dec_buf_free),
      .dec_buf_free_idx   (dec_buf_free_idx),
      .dec_done_valid     (dec_done_valid),
      .dec_done_job       (dec_done_job),
      .dec_done_status    (dec_done_status),
      .dec_done_flags     (dec_done_flags),
      .dec_done_half_iters(dec_done_half_iters),
      .dec_done_cycles    (dec_done_cycles),
      .dec_done_bytes     (dec_done_bytes),
      .dec_done_addr      (dec_done_addr),
      .dec_cancel         (dec_cancel),
      .dec_cancel_job     (dec_cancel_job),
      .dec_start_ctx      (dec_start_ctx),
      .dec_done_crc       (dec_done_crc),
      .dec_done_shift     (dec_done_shift),
      .prep_valid         (prep_valid),
      .prep_ready         (prep_ready),
      .prep_buf           (prep_buf),
      .prep_desc          (prep_desc),
      .inw_valid          (inw_valid),
      .inw_buf            (inw_buf),
      .inw_sel            (inw_sel),
      .inw_row            (inw_row),
      .inw_data           (inw_data),
      .tail_valid         (tail_valid),
      .tail_buf           (tail_buf),
      .tail_data          (tail_data),
      .owr_cmd_valid      (owr_cmd_valid),
      .owr_cmd_ready      (owr_cmd_ready),
      .owr_cmd_pasid      (owr_cmd_pasid),
      .owr_cmd_priv       (owr_cmd_priv),
      .owr_cmd_addr       (owr_cmd_addr),
      .owr_cmd_len        (owr_cmd_len),
      .owr_wr_valid       (owr_wr_valid),
      .owr_wr_ready       (owr_wr_ready),
      .owr_wr_data        (owr_wr_data),
      .owr_done_valid     (owr_done_valid),
      .owr_done_status    (owr_done_status),
      .owr_done_bytes     (owr_done_bytes),
      .owr_done_addr      (owr_done_addr),
      .owr_done_pr        (2'd0),
      .owr_pr_wait        (1'b0),
      .owr_cancel         (owr_cancel)
  );

  // Clock and watchdog
  initial clk = 1'b0;
  always #1.25 clk = !clk;

  longint cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  // Deterministic random numbers
  int unsigned rng_state;
  function automatic int unsigned rnd();
    rng_state = rng_state * 1664525 + 1013904223;
    return rng_state >> 8;
  endfunction

  int errors;

  // Expected results per job slot
  int exp_valid[SLOTS];
  int exp_k[SLOTS];
  int exp_f[SLOTS];
  int exp_llr[SLOTS];
  int exp_hi[SLOTS];
  int exp_flags[SLOTS];
  int exp_cycles[SLOTS];
  int exp_len[SLOTS];
  int exp_conflict[SLOTS];
  int exp_status[SLOTS];
  int unsigned exp_crc[SLOTS];
  int unsigned exp_shift[SLOTS];
  int unsigned start_ctx[SLOTS];
  int tb_role[SLOTS];
  byte exp_out[SLOTS][OUT_MAX];
  int done_count;
  int done_hi[SLOTS];
  int done_status_seen[SLOTS];
  int done_flags_seen[SLOTS];

  // Output memory of the client responder
  byte out_mem[OUT_MAX + 64];
  int out_len;
  int out_beats;
  int out_open;
  int out_got_beats;
  int out_done_delay;
  int backpressure;
  int out_cancelled;
  int fault_beat;
  int out_faulted;

  // Job under check in the lane monitor
  int mon_job;
  int mon_enable;
  int mon_k;
  int mon_sub;
  int mon_lanes;
  int mon_hi_model;

  // Transport block state. The testbench holds the context as the job unit
  // would: tb_running is the CRC24A of the earlier CBs' decoded payloads,
  // computed bit by bit from the model's hard bits, and insert_ctx is the
  // value that a built last CB's TB CRC is made to cancel.
  localparam [31:0] G24A = 32'h864CFB;
  localparam ROLE_NONE = 0;
  localparam ROLE_FIRST = 1;
  localparam ROLE_MIDDLE = 2;
  localparam ROLE_LAST = 3;
  localparam ROLE_WHOLE = 4;
  int unsigned tb_running;
  int unsigned insert_ctx;
  int junk_ctx;
  int tb_insert;
  int cur_tb;
  int cur_tb_first;
  int cur_tb_last;
  int cur_tb_ctx;

  // Context folded from the core's own returns, as the job unit folds it
  int unsigned fold_ctx;
  int fold_valid;
  int crc_checks;

  // Code block under construction
  bit cb_bits[K_MAX];
  bit cb_d[3][K_MAX+4];
  int cb_llr[3][K_MAX+4];
  int cb_perm[K_MAX];

  // Fill in the QPP coefficients of the sizes used here
  function automatic void qpp_coeffs(input int k, output int f1, output int f2);
    case (k)
      40: begin
        f1 = 3;
        f2 = 10;
      end
      48: begin
        f1 = 7;
        f2 = 12;
      end
      104: begin
        f1 = 7;
        f2 = 26;
      end
      512: begin
        f1 = 31;
        f2 = 64;
      end
      528: begin
        f1 = 17;
        f2 = 66;
      end
      1024: begin
        f1 = 31;
        f2 = 64;
      end
      1056: begin
        f1 = 17;
        f2 = 66;
      end
      6144: begin
        f1 = 263;
        f2 = 480;
      end
      default: begin
        f1 = -1;
        f2 = -1;
      end
    endcase
  endfunction

  // Compute CRC24B over bits [0, count)
  function automatic int crc24b(input int count);
    int unsigned crc;
    crc = 0;
    for (int n = 0; n < count; n++) begin
      bit top;
      top = crc[23] ^ cb_bits[n];
      crc = (crc << 1) & 32'hFFFFFF;
      if (top) crc = crc ^ 32'h800063;
    end
    return crc;
  endfunction

  // Advance a CRC by one message bit
  function automatic int unsigned crc_step(input int unsigned crc, input bit data,
                                           input int unsigned poly);
    bit top;
    top = crc[23] ^ data;
    crc = (crc << 1) & 32'hFFFFFF;
    if (top) crc = crc ^ poly;
    return crc;
  endfunction

  // Continue a CRC24A from a running value over cb_bits [first, last)
  function automatic int unsigned tb_crc24a(input int unsigned init, input int first,
                                            input int last);
    int unsigned crc;
    crc = init;
    for (int n = first; n < last; n++) crc = crc_step(crc, cb_bits[n], G24A);
    return crc;
  endfunction

  // Continue a CRC24A over the model's hard bits [first, last) of half-iteration h
  function automatic int unsigned hard_crc24a(input int unsigned init, input int h, input int first,
                                              input int last);
    int unsigned crc;
    crc = init;
    for (int n = first; n < last; n++) crc = crc_step(crc, lgz_model_hard(h, n) != 0, G24A);
    return crc;
  endfunction

  // Give x^len mod g24A by len multiplications by x
  function automatic int unsigned x_power(input int len);
    int unsigned power;
    power = 1;
    for (int n = 0; n < len; n++) power = crc_step(power, 1'b0, G24A);
    return power;
  endfunction

  // Multiply two residues mod g24A by shift and add
  function automatic int unsigned gf_mul24(input int unsigned a, input int unsigned b);
    int unsigned product;
    product = 0;
    for (int n = 23; n >= 0; n--) begin
      product = crc_step(product, 1'b0, G24A);
      if (b[n]) product = product ^ a;
    end
    return product;
  endfunction

  // Give the end of the payload positions
  function automatic int payload_end(input int k, input int cb_crc);
    return cb_crc ? k - 24 : k;
  endfunction

  // Check the TB CRC of half-iteration h of the model's last run from a context
  function automatic bit tb_check(input int h, input int k, input int f, input int cb_crc,
                                  input int unsigned ctx);
    return hard_crc24a(ctx, h, f, payload_end(k, cb_crc)) == 0;
  endfunction

  // Encode one constituent code into parity bits and tail
  task automatic rsc_encode(input int k, input int interleaved, output bit par[K_MAX+3],
                            output bit sys_tail[3]);
    bit r0, r1, r2, a, u;
    r0 = 0;
    r1 = 0;
    r2 = 0;
    for (int n = 0; n < k; n++) begin
      u = interleaved ? cb_bits[cb_perm[n]] : cb_bits[n];
      a = u ^ r1 ^ r2;
      par[n] = a ^ r0 ^ r2;
      r2 = r1;
      r1 = r0;
      r0 = a;
    end
    for (int t = 0; t < 3; t++) begin
      u = r1 ^ r2;
      sys_tail[t] = u;
      par[k+t] = r0 ^ r2;
      r2 = r1;
      r1 = r0;
      r0 = 1'b0;
    end
  endtask

  // Build a code block, its channel LLRs, and run the model
  task automatic make_block(input int k, input int f, input int f1, input int f2,
                            input int with_crc, input int amplitude, input int noise,
                            input int seed);
    bit par1[K_MAX+3];
    bit par2[K_MAX+3];
    bit tail1[3];
    bit tail2[3];
    int crc;
    rng_state = seed;
    for (int n = 0; n < k; n++) begin
      longint value;
      value = (longint'(f1) * n + longint'(f2) * n % k * n) % k;
      cb_perm[n] = int'(value);
    end
    for (int n = 0; n < k; n++) cb_bits[n] = (n < f) ? 1'b0 : rnd() % 2;
    if (tb_insert) begin
      int stop_at;
      int unsigned tb_crc;
      stop_at = with_crc ? k - 24 : k;
      tb_crc  = tb_crc24a(insert_ctx, f, stop_at - 24);
      for (int n = 0; n < 24; n++) cb_bits[stop_at-24+n] = tb_crc[23-n];
    end
    if (with_crc) begin
      crc = crc24b(k - 24);
      for (int n = 0; n < 24; n++) cb_bits[k-24+n] = crc[23-n];
    end
    rsc_encode(k, 0, par1, tail1);
    rsc_encode(k, 1, par2, tail2);
    for (int n = 0; n < k; n++) begin
      cb_d[0][n] = cb_bits[n];
      cb_d[1][n] = par1[n];
      cb_d[2][n] = par2[n];
    end
    cb_d[0][k]   = tail1[0];
    cb_d[1][k]   = par1[k];
    cb_d[2][k]   = tail1[1];
    cb_d[0][k+1] = par1[k+1];
    cb_d[1][k+1] = tail1[2];
    cb_d[2][k+1] = par1[k+2];
    cb_d[0][k+2] = tail2[0];
    cb_d[1][k+2] = par2[k];
    cb_d[2][k+2] = tail2[1];
    cb_d[0][k+3] = par2[k+1];
    cb_d[1][k+3] = tail2[2];
    cb_d[2][k+3] = par2[k+2];
    for (int s = 0; s < 3; s++) begin
      for (int n = 0; n < k + 4; n++) begin
        int value;
        value = (cb_d[s][n] ? -amplitude : amplitude) + int'(rnd() % (2 * noise + 1)) - noise;
        if (value > 127) value = 127;
        if (value < -127) value = -127;
        if (s == 0 && n < f) value = 127;
        if (s == 1 && n < f) value = 0;
        cb_llr[s][n] = value;
      end
    end
  endtask

  // Run the model on the block and record the expected results
  task automatic model_job(input int slot, input int k, input int f, input int f1, input int f2,
                           input int hi, input int win, input int overlap, input int stop,
                           input int cb_crc, input int llr_out);
    int done;
    int last;
    int pass;
    int tb_pass;
    int tb_expected_cycles;
    int unsigned ctx;
    int role;
    role = !cur_tb ? ROLE_NONE : (cur_tb_first && cur_tb_last) ? ROLE_WHOLE :
        cur_tb_first ? ROLE_FIRST : cur_tb_last ? ROLE_LAST : ROLE_MIDDLE;
    ctx = (role == ROLE_LAST) ? tb_running : 0;
    lgz_model_reset();
    lgz_model_decode_setup(k, f, f1, f2, hi, win, overlap, stop, cb_crc);
    for (int s = 0; s < 3; s++)
      for (int n = 0; n < k + 4; n++) lgz_model_set_llr(s, n, cb_llr[s][n]);
    if (stop == STOP_TB) begin
      lgz_model_decode_setup(k, f, f1, f2, hi, win, overlap, STOP_NONE, cb_crc);
      for (int s = 0; s < 3; s++)
      for (int n = 0; n < k + 4; n++) lgz_model_set_llr(s, n, cb_llr[s][n]);
    end
    done = lgz_model_decode_run();
    if (stop == STOP_TB) begin
      int lanes_now;
      int half;
      int half_border;
      done = hi;
      for (int h = 0; h < hi; h++) begin
        if (tb_check(h, k, f, cb_crc, ctx)) begin
          done = h + 1;
          break;
        end
      end
      lanes_now = lgz_model_lanes();
      half = k / lanes_now / 2;
      half_border = (win / 4 < half) ? win / 4 : half;
      tb_expected_cycles = overlap ? done * (half + half_border) + win / 2 + ACQ_LEN + PIPE :
          half_border + done * (half + win / 2 + ACQ_LEN + PIPE);
    end
    last = done - 1;
    pass = lgz_model_crc_pass(last);
    tb_pass = cur_tb && tb_check(last, k, f, cb_crc, ctx);
    exp_valid[slot] = 1;
    exp_k[slot] = k;
    exp_f[slot] = f;
    exp_llr[slot] = llr_out;
    exp_hi[slot] = done;
    exp_conflict[slot] = lgz_model_conflict();
    exp_flags[slot] = (pass ? 1 : 0) | ((cur_tb_last && tb_pass) ? 2 : 0) |
        ((stop == STOP_CB && !pass) || (stop == STOP_TB && !tb_pass) ? 4 : 0) |
        (exp_conflict[slot] ? 8 : 0);
    exp_cycles[slot] = (stop == STOP_TB) ? tb_expected_cycles : lgz_model_cycles();
    exp_status[slot] = DMA_OK;
    exp_crc[slot] = (payload_end(k, cb_crc) > f) ? hard_crc24a(0, last, f, payload_end(k, cb_crc)) :
        0;
    exp_shift[slot] = x_power((payload_end(k, cb_crc) > f) ? payload_end(k, cb_crc) - f : 0);
    tb_role[slot] = role;
    // Give the context to a last CB only, and a junk value to every other CB
    if (role == ROLE_LAST) start_ctx[slot] = ctx;
    else if (junk_ctx >= 0) start_ctx[slot] = junk_ctx;
    else start_ctx[slot] = (slot * 32'h9E3779B1 + k * 32'h85EBCA77) & 32'hFFFFFF;
    exp_len[slot] = llr_out ? k - f : (k - f + 7) / 8;
    for (int n = 0; n < exp_len[slot]; n++) exp_out[slot][n] = 0;
    for (int n = f; n < k; n++) begin
      if (llr_out) exp_out[slot][n-f] = byte'(lgz_model_app(last, n));
      else if (lgz_model_hard(last, n) != 0) exp_out[slot][(n-f)/8] |= byte'(1 << ((n - f) % 8));
    end
    if (role == ROLE_FIRST || role == ROLE_MIDDLE) begin
      if (role == ROLE_FIRST) tb_running = 0;
      tb_running = hard_crc24a(tb_running, last, f, payload_end(k, cb_crc));
    end
    mon_job = slot;
    mon_k = k;
    mon_lanes = lgz_model_lanes();
    mon_sub = k / mon_lanes;
    mon_hi_model = done;
    $display(
        "[%0d] model: job %0d K=%0d F=%0d H=%0d W=%0d overlap=%0d stop=%0d llr=%0d -> %0d half-iterations, cycles %0d, conflict %0d, context %06x, crc %06x, shift %06x",
        cycle, slot, k, f, hi, win, overlap, stop, llr_out, done, exp_cycles[slot],
        exp_conflict[slot], start_ctx[slot], exp_crc[slot], exp_shift[slot]);
  endtask

  // Write the model's decoder input into one input buffer
  task automatic load_buffer(input int buffer, input int k);
    int lanes;
    int sub;
    reg [2*LANES*LLR_W-1:0] row_data;
    reg [12*LLR_W-1:0] tail_values;
    lanes = (k % 32 == 0) ? 16 : (k % 16 == 0) ? 8 : 4;
    sub   = k / lanes;
    for (int sel = 0; sel < 4; sel++) begin
      if (sel == 1) continue;
      for (int row = 0; row < sub / 2; row++) begin
        row_data = '0;
        for (int j = 0; j < lanes; j++) begin
          case (sel)
            0: begin
              row_data[8*j+:8] = lgz_model_llr(0, j * sub + 2 * row);
              row_data[128+8*j+:8] = lgz_model_llr(0, j * sub + 2 * row + 1);
            end
            default: begin
              row_data[16*j+:8]   = lgz_model_llr(sel - 1, j * sub + 2 * row);
              row_data[16*j+8+:8] = lgz_model_llr(sel - 1, j * sub + 2 * row + 1);
            end
          endcase
        end
        inw_data  <= row_data;
        inw_valid <= 1'b1;
        inw_buf   <= buffer[0];
        inw_sel   <= sel[1:0];
        inw_row   <= row[ROW_W-1:0];
        @(posedge clk);
      end
    end
    inw_valid <= 1'b0;
    for (int s = 0; s < 3; s++)
      for (int t = 0; t < 4; t++) tail_values[8*(4*s+t)+:8] = lgz_model_llr(s, k + t);
    tail_data  <= tail_values;
    tail_valid <= 1'b1;
    tail_buf   <= buffer[0];
    @(posedge clk);
    tail_valid <= 1'b0;
  endtask

  // Build the descriptor of a job
  function automatic reg [DESC_W-1:0] job_desc(
      input int slot, input int k, input int f, input int f1, input int f2, input int hi,
      input int win, input int overlap, input int stop, input int cb_crc, input int llr_out);
    reg [DESC_W-1:0] desc;
    desc = '0;
    desc[DESC_OPCODE_LSB+:8] = OP_DECODE;
    desc[DESC_OVERLAP] = overlap[0];
    desc[DESC_OUT_LLR] = llr_out[0];
    desc[DESC_STOP_LSB+:2] = stop[1:0];
    desc[DESC_CB_CRC24B] = cb_crc[0];
    desc[DESC_TB] = cur_tb[0];
    desc[DESC_TB_FIRST] = cur_tb_first[0];
    desc[DESC_TB_LAST] = cur_tb_last[0];
    desc[DESC_TB_CTX_LSB+:4] = cur_tb_ctx[3:0];
    desc[DESC_K_LSB+:13] = k[12:0];
    desc[DESC_F_LSB+:6] = f[5:0];
    desc[DESC_HI_LSB+:5] = hi[4:0];
    desc[DESC_F1_LSB+:13] = f1[12:0];
    desc[DESC_F2_LSB+:13] = f2[12:0];
    desc[DESC_WIN_LSB+:7] = win[6:0];
    desc[DESC_OUT_ADDR_LSB+:64] = 64'h1000 * (slot + 1);
    return desc;
  endfunction

  // Show the start of a rate-dematcher job on one buffer, as the job unit gives it
  task automatic announce_fill(input reg [DESC_W-1:0] desc, input int buffer);
    int held;
    prep_valid <= 1'b1;
    prep_buf   <= buffer[0];
    prep_desc  <= desc;
    held = rnd() % 3;
    for (int n = 0; n < held; n++) begin
      prep_ready <= 1'b0;
      @(posedge clk);
    end
    prep_ready <= 1'b1;
    @(posedge clk);
    prep_valid <= 1'b0;
    prep_desc  <= ~desc;
  endtask

  // Hand a job to the core
  task automatic start_job(input int slot, input int buffer, input int k, input int f, input int f1,
                           input int f2, input int hi, input int win, input int overlap,
                           input int stop, input int cb_crc, input int llr_out);
    reg [DESC_W-1:0] desc;
    desc = job_desc(slot, k, f, f1, f2, hi, win, overlap, stop, cb_crc, llr_out);
    dec_start_valid <= 1'b1;
    dec_start_job   <= slot[JOB_W-1:0];
    dec_start_buf   <= buffer[0];
    dec_start_desc  <= desc;
    dec_start_pasid <= 20'h00100 + slot;
    dec_start_priv  <= 1'b0;
    dec_start_ctx   <= start_ctx[slot][CRC_W-1:0];
    @(posedge clk);
    while (!dec_start_ready) @(posedge clk);
    dec_start_valid <= 1'b0;
    $display("[%0d] start: job %0d in buffer %0d", cycle, slot, buffer);
  endtask

  // Answer the output stream with random backpressure
  always @(posedge clk) begin
    if (!rst_n) begin
      owr_cmd_ready <= 1'b0;
      owr_wr_ready <= 1'b0;
      owr_done_valid <= 1'b0;
      out_open <= 0;
      out_done_delay <= -1;
    end else begin
      owr_done_valid <= 1'b0;
      owr_cmd_ready  <= !out_open && (rnd() % 4 != 0);
      owr_wr_ready   <= (rnd() % 100) >= backpressure;
      if (owr_cmd_valid && owr_cmd_ready) begin
        out_open <= 1;
        out_len <= owr_cmd_len;
        out_beats <= (owr_cmd_len + 63) / 64;
        out_got_beats <= 0;
        out_cancelled <= 0;
        out_faulted <= 0;
        if (owr_cmd_pasid < 20'h00100 || owr_cmd_pasid >= 20'h00100 + SLOTS ||
            !exp_valid[owr_cmd_pasid-20'h00100] ||
            owr_cmd_addr != 64'h1000 * (owr_cmd_pasid - 20'h00100 + 1)) begin
          $error("output stream opened with PASID %0h address %0h, no started job has them",
                 owr_cmd_pasid, owr_cmd_addr);
          errors++;
        end
        for (int n = 0; n < OUT_MAX + 64; n++) out_mem[n] = 0;
      end
      if (out_open && owr_cancel && !out_cancelled) begin
        out_cancelled  <= 1;
        out_done_delay <= 3;
      end
      if (owr_wr_valid && owr_wr_ready) begin
        if (!out_open) begin
          $error("output beat outside a stream");
          errors++;
        end else if (out_got_beats >= out_beats) begin
          if (!out_cancelled) begin
            $error("output beat %0d past the %0d of the stream", out_got_beats, out_beats);
            errors++;
          end
        end else begin
          if (out_got_beats == fault_beat) out_faulted <= 1;
          if (out_got_beats < fault_beat || fault_beat < 0)
            for (int n = 0; n < 64; n++) out_mem[64*out_got_beats+n] = owr_wr_data[8*n+:8];
          out_got_beats <= out_got_beats + 1;
          if (out_got_beats + 1 == out_beats && !out_cancelled) out_done_delay <= rnd() % 16;
        end
      end
      if (out_done_delay == 0) begin
        owr_done_valid <= 1'b1;
        owr_done_status <= out_cancelled ? DMA_CANCELLED : out_faulted ? DMA_FAULT : DMA_OK;
        owr_done_bytes <= out_cancelled ? 0 : out_faulted ? 64 * fault_beat : out_len;
        owr_done_addr <= out_faulted ? owr_cmd_addr + 64 * fault_beat : 64'd0;
        out_open <= 0;
        out_done_delay <= -1;
      end else if (out_done_delay > 0) begin
        out_done_delay <= out_done_delay - 1;
      end
    end
  end

  // Keep every ready and valid output low in reset
  always @(posedge clk) begin
    if (!rst_n && (dec_start_ready || dec_done_valid || owr_cmd_valid || owr_wr_valid ||
                   dec_buf_free)) begin
      $error("a ready or valid output is high in reset");
      errors++;
    end
  end

  // Check each finished job against the model
  always @(posedge clk) begin
    if (rst_n && dec_done_valid) begin
      int slot;
      int mismatches;
      slot = dec_done_job;
      mismatches = 0;
      done_count++;
      done_hi[slot] = dec_done_half_iters;
      done_status_seen[slot] = dec_done_status;
      done_flags_seen[slot] = dec_done_flags;
      $display("[%0d] done: job %0d status %0d flags %b half-iterations %0d cycles %0d bytes %0d",
               cycle, slot, dec_done_status, dec_done_flags, dec_done_half_iters, dec_done_cycles,
               dec_done_bytes);
      if (!exp_valid[slot]) begin
        $error("done for job %0d that was never started", slot);
        errors++;
      end else if (exp_status[slot] == DMA_FAULT && dec_done_status == DMA_FAULT) begin
        if (dec_done_bytes != 64 * fault_beat || dec_done_addr != 64'h1000 * (slot + 1) + 64 * fault_beat) begin
          $error("job %0d: fault bytes %0d address %0h, expected %0d and %0h", slot, dec_done_bytes,
                 dec_done_addr, 64 * fault_beat, 64'h1000 * (slot + 1) + 64 * fault_beat);
          errors++;
        end
      end else if (exp_status[slot] != dec_done_status) begin
        $error("job %0d: status expected %0d, seen %0d", slot, exp_status[slot], dec_done_status);
        errors++;
      end else if (exp_status[slot] == DMA_OK) begin
        // Check the payload CRC and x^len, which are undefined data under a QPP conflict
        crc_checks++;
        if (dec_done_shift !== exp_shift[slot][CRC_W-1:0]) begin
          $error("job %0d: shift expected %06x, seen %06x", slot, exp_shift[slot], dec_done_shift);
          errors++;
        end
        if (!exp_conflict[slot] && dec_done_crc !== exp_crc[slot][CRC_W-1:0]) begin
          $error("job %0d: payload CRC24A expected %06x, seen %06x", slot, exp_crc[slot],
                 dec_done_crc);
          errors++;
        end

        // Fold the returns as the job unit does and compare the last CB's context
        case (tb_role[slot])
          ROLE_FIRST: begin
            fold_ctx   = dec_done_crc;
            fold_valid = 1;
          end
          ROLE_MIDDLE: begin
            if (fold_valid) fold_ctx = gf_mul24(fold_ctx, dec_done_shift) ^ dec_done_crc;
          end
          ROLE_LAST: begin
            if (fold_valid && fold_ctx != start_ctx[slot]) begin
              $error("job %0d: context folded from the core's returns %06x, the testbench's %06x",
                     slot, fold_ctx, start_ctx[slot]);
              errors++;
            end else if (fold_valid) begin
              $display("[%0d] job %0d: context %06x folded from the core's returns matches", cycle,
                       slot, fold_ctx);
            end
            fold_valid = 0;
          end
          default: begin
          end
        endcase

        if (exp_conflict[slot]) begin
          if (!dec_done_flags[FLAG_QPP_CONFLICT]) begin
            $error("job %0d: conflict flag expected", slot);
            errors++;
          end
        end else begin
          if (dec_done_half_iters != exp_hi[slot]) begin
            $error("job %0d: half-iterations expected %0d, seen %0d", slot, exp_hi[slot],
                   dec_done_half_iters);
            errors++;
          end
          if (dec_done_flags != exp_flags[slot][3:0]) begin
            $error("job %0d: flags expected %b, seen %b", slot, exp_flags[slot][3:0],
                   dec_done_flags);
            errors++;
          end
          if (dec_done_cycles != exp_cycles[slot]) begin
            $error("job %0d: engine cycles expected %0d, seen %0d", slot, exp_cycles[slot],
                   dec_done_cycles);
            errors++;
          end
          if (dec_done_bytes != exp_len[slot]) begin
            $error("job %0d: bytes expected %0d, seen %0d", slot, exp_len[slot], dec_done_bytes);
            errors++;
          end
          for (int n = 0; n < exp_len[slot]; n++) begin
            if (out_mem[n] != exp_out[slot][n]) begin
              if (mismatches < 8)
                $error(
                    "job %0d: output byte %0d expected %02x, seen %02x",
                    slot,
                    n,
                    exp_out[slot][n],
                    out_mem[n]
                );
              mismatches++;
            end
          end
          if (mismatches != 0) begin
            $error("job %0d: %0d output bytes differ", slot, mismatches);
            errors++;
          end
        end
      end
      exp_valid[slot] = 0;
    end
  end

  // Compare every extrinsic write with the model while it holds this job
  int mon_h;
  always @(posedge clk) begin
    if (!rst_n || dut.u_itc.job_load) begin
      mon_h = -1;
    end else if (mon_enable && dut.u_qpp.u_ext.wr_valid) begin
      if (dut.u_qpp.crc_first) mon_h = mon_h + 1;
      if (mon_h < mon_hi_model && dut.u_itc.d_job == mon_job) begin
        for (int j = 0; j < mon_lanes; j++) begin
          for (int parity = 0; parity < 2; parity++) begin
            int row;
            int pos;
            int seen;
            int expected;
            row = parity ? dut.u_qpp.u_ext.wr_row_odd : dut.u_qpp.u_ext.wr_row_even;
            pos = j * mon_sub + 2 * row + parity;
            seen = parity ? $signed(dut.u_qpp.u_ext.wr_data_odd[9*j+:9]) :
                $signed(dut.u_qpp.u_ext.wr_data_even[9*j+:9]);
            expected = lgz_model_ext(mon_h, pos);
            if (seen != expected) begin
              if (errors < 20)
                $error(
                    "job %0d half-iteration %0d: extrinsic of position %0d expected %0d, seen %0d",
                    mon_job,
                    mon_h,
                    pos,
                    expected,
                    seen
                );
              errors++;
            end
          end
        end
      end
    end
  end

  // Measure the gap between jobs
  longint last_write_cycle;
  longint gap_max;
  longint first_read_cycle[SLOTS];
  int gap_pending;
  always @(posedge clk) begin
    if (!rst_n) begin
      gap_pending <= 0;
    end else begin
      if (dut.u_qpp.u_ext.wr_valid) last_write_cycle <= cycle;
      if (dut.u_itc.job_load) gap_pending <= 1;
      if (gap_pending && (dut.u_qpp.rdx_valid || dut.u_qpp.rdx_acq)) begin
        gap_pending <= 0;
        first_read_cycle[dut.u_itc.d_job] <= cycle;
        if (last_write_cycle > 0 && cycle - last_write_cycle > gap_max)
          gap_max <= cycle - last_write_cycle;
      end
    end
  end

  // Measure each job's gap from the later of the previous job's last write
  // and its own start request, so that a wait for input is not counted
  longint start_request[SLOTS];
  longint load_last_write;
  longint job_gap[SLOTS];
  reg start_valid_q;
  always @(posedge clk) begin
    if (!rst_n) begin
      start_valid_q <= 1'b0;
    end else begin
      start_valid_q <= dec_start_valid;
      if (dec_start_valid && !start_valid_q) start_request[dec_start_job] <= cycle;
      if (dut.u_itc.job_load)
        load_last_write <= dut.u_qpp.u_ext.wr_valid ? cycle : last_write_cycle;
      if (gap_pending && (dut.u_qpp.rdx_valid || dut.u_qpp.rdx_acq)) begin
        job_gap[dut.u_itc.d_job] <= cycle - ((load_last_write > start_request[dut.u_itc.d_job]) ?
            load_last_write : start_request[dut.u_itc.d_job]);
      end
    end
  end

  // Check one job's gap against the budget
  task automatic check_gap(input int slot, input string what);
    $display("job gap: %s, %0d cycles (budget %0d)", what, job_gap[slot], JOB_GAP);
    if (job_gap[slot] > JOB_GAP || job_gap[slot] <= 0) begin
      $error("job gap of job %0d (%s) is %0d cycles, budget %0d", slot, what, job_gap[slot],
             JOB_GAP);
      errors++;
    end
  endtask

  // Track the input buffers that a started job still reads
  int buf_busy[2];
  always @(posedge clk) begin
    if (rst_n && dec_buf_free) buf_busy[dec_buf_free_idx] = 0;
  end

  // Queue one job on the next free input buffer. The fill starts with the
  // announcement that the job unit gives, and takes at least fill_cycles.
  int next_buffer;
  int fill_cycles;
  int announce;
  task automatic queue_job(input int slot, input int k, input int f, input int f1, input int f2,
                           input int hi, input int win, input int overlap, input int stop,
                           input int cb_crc, input int llr_out);
    longint fill_start;
    while (buf_busy[next_buffer]) @(posedge clk);
    fill_start = cycle;
    if (announce)
      announce_fill(job_desc(slot, k, f, f1, f2, hi, win, overlap, stop, cb_crc, llr_out),
                    next_buffer);
    model_job(slot, k, f, f1, f2, hi, win, overlap, stop, cb_crc, llr_out);
    load_buffer(next_buffer, k);
    while (cycle < fill_start + fill_cycles) @(posedge clk);
    buf_busy[next_buffer] = 1;
    start_job(slot, next_buffer, k, f, f1, f2, hi, win, overlap, stop, cb_crc, llr_out);
    next_buffer = 1 - next_buffer;
  endtask

  // Find a block whose CRC first passes in a half-iteration of the wanted code
  task automatic find_stop_block(input int k, input int f, input int hi, input int win,
                                 input int overlap, input int want_code, input int base_seed,
                                 output int found_seed);
    int f1;
    int f2;
    qpp_coeffs(k, f1, f2);
    found_seed = -1;
    for (int attempt = 0; attempt < 200 && found_seed < 0; attempt++) begin
      make_block(k, f, f1, f2, 1, 28 + attempt % 24, 70, base_seed + attempt);
      model_job(0, k, f, f1, f2, hi, win, overlap, 1, 1, 0);
      if (exp_hi[0] < hi && exp_hi[0] >= 2 && ((exp_hi[0] - 1) % 2) == want_code)
        found_seed = base_seed + attempt;
    end
    exp_valid[0] = 0;
    if (found_seed < 0) begin
      $error("no block found whose CRC passes first in code %0d", want_code);
      errors++;
    end else begin
      $display("block with seed %0d passes after %0d half-iterations", found_seed, exp_hi[0]);
    end
  endtask

  // Wait until every started job has finished
  task automatic wait_all(input int count);
    while (done_count < count) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // Run one job from block construction to done
  task automatic run_one(input int slot, input int k, input int f, input int hi, input int win,
                         input int overlap, input int stop, input int cb_crc, input int llr_out,
                         input int amplitude, input int noise, input int seed);
    int f1;
    int f2;
    qpp_coeffs(k, f1, f2);
    make_block(k, f, f1, f2, cb_crc, amplitude, noise, seed);
    queue_job(slot, k, f, f1, f2, hi, win, overlap, stop, cb_crc, llr_out);
  endtask

  string test_name;
  int seed;
  int started;

  initial begin
    errors = 0;
    done_count = 0;
    started = 0;
    cycle = 0;
    backpressure = 30;
    fault_beat = -1;
    tb_insert = 0;
    tb_running = 0;
    insert_ctx = 0;
    junk_ctx = -1;
    fold_ctx = 0;
    fold_valid = 0;
    crc_checks = 0;
    cur_tb = 0;
    cur_tb_first = 0;
    cur_tb_last = 0;
    cur_tb_ctx = 0;
    mon_enable = 1;
    gap_max = 0;
    last_write_cycle = 0;
    load_last_write = 0;
    fill_cycles = 0;
    announce = 1;
    for (int s = 0; s < SLOTS; s++) begin
      start_request[s] = 0;
      job_gap[s] = -1;
    end
    for (int s = 0; s < SLOTS; s++) exp_valid[s] = 0;
    buf_busy[0] = 0;
    buf_busy[1] = 0;
    next_buffer = 0;
    // Drop the reset just after time 0 so that its edge clears random start values
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    dec_start_valid = 1'b0;
    dec_start_job = '0;
    dec_start_buf = 1'b0;
    dec_start_desc = '0;
    dec_start_pasid = '0;
    dec_start_priv = 1'b0;
    dec_cancel = 1'b0;
    dec_cancel_job = '0;
    dec_start_ctx = '0;
    prep_valid = 1'b0;
    prep_ready = 1'b1;
    prep_buf = 1'b0;
    prep_desc = '0;
    inw_valid = 1'b0;
    inw_buf = 1'b0;
    inw_sel = 2'd0;
    inw_row = '0;
    inw_data = '0;
    tail_valid = 1'b0;
    tail_buf = 1'b0;
    tail_data = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "k40_hard";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("announce=%d", announce));
    $display("test %s", test_name);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    case (test_name)
      "k40_hard": begin
        run_one(0, 40, 5, 6, 16, 0, 0, 0, 0, 40, 60, seed);
        wait_all(1);
      end
      "k40_llr_overlap": begin
        run_one(0, 40, 13, 6, 16, 1, 0, 0, 1, 40, 60, seed);
        wait_all(1);
      end
      "k48_p8": begin
        run_one(0, 48, 3, 5, 20, 0, 0, 0, 1, 30, 60, seed);
        wait_all(1);
      end
      "k1056_w64": begin
        run_one(0, 1056, 21, 4, 64, 0, 0, 0, 0, 30, 70, seed);
        wait_all(1);
      end
      "k528_w32_overlap": begin
        run_one(0, 528, 9, 5, 32, 1, 0, 0, 1, 30, 70, seed);
        wait_all(1);
      end
      "k40_w64_overlap_long": begin
        run_one(0, 40, 0, 16, 64, 1, 0, 0, 1, 40, 60, seed);
        wait_all(1);
      end
      "k6144_w64_overlap": begin
        run_one(0, 6144, 40, 3, 64, 1, 0, 0, 0, 30, 70, seed);
        wait_all(1);
      end
      "k6144_hard": begin
        run_one(0, 6144, 11, 4, 32, 0, 0, 0, 0, 30, 70, seed);
        wait_all(1);
      end
      "k6144_llr_w16_overlap": begin
        run_one(0, 6144, 60, 3, 16, 1, 0, 0, 1, 30, 70, seed);
        wait_all(1);
      end
      "crc_stop_natural", "crc_stop_interleaved", "crc_stop_interleaved_overlap": begin
        int found;
        int overlap;
        int want;
        overlap = (test_name == "crc_stop_interleaved_overlap");
        want = (test_name == "crc_stop_natural") ? 0 : 1;
        find_stop_block(1056, 27, 12, 32, overlap, want, seed * 1000, found);
        if (found >= 0) begin
          int f1;
          int f2;
          qpp_coeffs(1056, f1, f2);
          make_block(1056, 27, f1, f2, 1, 28 + (found - seed * 1000) % 24, 70, found);
          queue_job(1, 1056, 27, f1, f2, 12, 32, overlap, 1, 1, 0);
          wait_all(1);
        end
      end
      "crc_never_passes": begin
        int f1;
        int f2;
        qpp_coeffs(104, f1, f2);
        make_block(104, 0, f1, f2, 0, 10, 90, seed);
        queue_job(2, 104, 0, f1, f2, 4, 16, 0, 1, 1, 1);
        wait_all(1);
      end
      "predecessors": begin
        byte first_out[OUT_MAX];
        int  f1;
        int  f2;
        int  len;
        int  jobs;
        jobs = 0;
        len  = 35;
        for (int overlap = 1; overlap >= 0; overlap--) begin
          for (int round = 0; round < 2; round++) begin
            qpp_coeffs(round == 0 ? 6144 : 1056, f1, f2);
            make_block(round == 0 ? 6144 : 1056, 7, f1, f2, 0, 30, 60, seed + 17 * round + 5);
            queue_job(jobs % SLOTS, round == 0 ? 6144 : 1056, 7, f1, f2, 3, round == 0 ? 64 : 16,
                      round, 0, 0, 1);
            qpp_coeffs(40, f1, f2);
            make_block(40, 5, f1, f2, 0, 30, 60, seed);
            queue_job((jobs + 1) % SLOTS, 40, 5, f1, f2, 6, 16, overlap, 0, 0, 1);
            jobs = jobs + 2;
            wait_all(jobs);
            if (round == 0) begin
              for (int n = 0; n < len; n++) first_out[n] = out_mem[n];
            end else begin
              for (int n = 0; n < len; n++) begin
                if (out_mem[n] != first_out[n]) begin
                  $error("K=40 output byte %0d differs after another predecessor: %02x then %02x",
                         n, first_out[n], out_mem[n]);
                  errors++;
                end
              end
              $display("K=40 output with overlap %0d identical after both predecessors", overlap);
            end
          end
        end
      end
      "bad_qpp": begin
        int f1;
        int f2;
        make_block(1056, 0, 18, 66, 0, 30, 60, seed);
        mon_enable = 0;
        dut.u_qpp.u_chk.allow_conflict = 1'b1;
        queue_job(3, 1056, 0, 18, 66, 4, 32, 0, 0, 0, 0);
        if (!exp_conflict[3]) begin
          $error("the model finds no conflict for f1=18 f2=66");
          errors++;
        end
        wait_all(1);
        mon_enable = 1;
        dut.u_qpp.u_chk.allow_conflict = 1'b0;
        qpp_coeffs(1056, f1, f2);
        make_block(1056, 8, f1, f2, 0, 30, 60, seed + 1);
        queue_job(4, 1056, 8, f1, f2, 4, 32, 0, 0, 0, 1);
        wait_all(2);
      end
      "back_to_back": begin
        int f1;
        int f2;
        int budget;
        qpp_coeffs(6144, f1, f2);
        backpressure = 10;
        for (int job = 0; job < 4; job++) begin
          make_block(6144, 0, f1, f2, 0, 30, 70, seed + job);
          queue_job(job, 6144, 0, f1, f2, 11, 32, 0, 0, 0, 0);
        end
        wait_all(4);
        budget = 32 / 4 + 11 * (192 + 32 / 2 + ACQ_LEN + PIPE) + JOB_GAP;
        for (int job = 1; job < 4; job++) begin
          $display("job %0d started reading %0d cycles after job %0d, budget %0d", job,
                   first_read_cycle[job] - first_read_cycle[job-1], job - 1, budget);
          if (first_read_cycle[job] - first_read_cycle[job-1] > budget) begin
            $error("job %0d: %0d cycles after the previous job, over the cost %0d", job,
                   first_read_cycle[job] - first_read_cycle[job-1], budget);
            errors++;
          end
        end
        if (gap_max > JOB_GAP) begin
          $error("job gap %0d cycles exceeds %0d", gap_max, JOB_GAP);
          errors++;
        end
      end
      "job_gap": begin
        int f1;
        int f2;
        int sizes[6];
        // Let every fill take no longer than the rate dematcher's own K=40
        // job (about 126 cycles in its unit test without backpressure)
        fill_cycles  = 100;
        backpressure = 10;
        qpp_coeffs(6144, f1, f2);
        make_block(6144, 0, f1, f2, 0, 30, 70, seed);
        queue_job(0, 6144, 0, f1, f2, 4, 32, 0, 0, 0, 0);
        qpp_coeffs(40, f1, f2);
        make_block(40, 5, f1, f2, 0, 30, 60, seed + 1);
        queue_job(1, 40, 5, f1, f2, 6, 16, 0, 0, 0, 0);
        wait_all(2);
        check_gap(1, "K=40 after K=6144");
        repeat (400) @(posedge clk);
        make_block(40, 0, f1, f2, 0, 30, 60, seed + 2);
        queue_job(2, 40, 0, f1, f2, 6, 16, 1, 0, 0, 1);
        wait_all(3);
        check_gap(2, "K=40 after an idle period");
        repeat (400) @(posedge clk);
        qpp_coeffs(6144, f1, f2);
        make_block(6144, 21, f1, f2, 0, 30, 70, seed + 3);
        queue_job(3, 6144, 21, f1, f2, 2, 64, 1, 0, 0, 0);
        wait_all(4);
        check_gap(3, "K=6144 after an idle period");
        sizes = '{40, 40, 40, 40, 40, 6144};
        for (int job = 0; job < 6; job++) begin
          qpp_coeffs(sizes[job], f1, f2);
          make_block(sizes[job], job, f1, f2, 0, 30, 60, seed + 10 + job);
          queue_job((4 + job) % SLOTS, sizes[job], job, f1, f2, 4, 16 + 16 * (job % 2), job % 2, 0,
                    0, job % 3 == 0);
        end
        wait_all(10);
        for (int job = 1; job < 6; job++)
        check_gap((4 + job) % SLOTS, (job == 5) ? "K=6144 after a run of K=40" : "run of K=40");
      end
      "prep_discard": begin
        int f1;
        int f2;
        int buffer;
        int f1_long;
        int f2_long;
        // Drop a fill on buffer 0 in mid-preparation, as after an input fault
        qpp_coeffs(6144, f1, f2);
        announce_fill(job_desc(0, 6144, 0, f1, f2, 4, 32, 0, 0, 0, 0), 0);
        repeat (40) @(posedge clk);
        qpp_coeffs(40, f1, f2);
        make_block(40, 5, f1, f2, 0, 30, 60, seed);
        fill_cycles = 100;
        queue_job(1, 40, 5, f1, f2, 4, 16, 0, 0, 0, 1);
        fill_cycles = 0;
        wait_all(1);
        check_gap(1, "K=40 after a dropped K=6144 fill on its buffer");

        // Drop a fill on buffer 1 after its preparation has finished
        qpp_coeffs(1056, f1, f2);
        announce_fill(job_desc(2, 1056, 9, f1, f2, 4, 32, 0, 0, 1, 0), 1);
        repeat (300) @(posedge clk);
        qpp_coeffs(48, f1, f2);
        make_block(48, 3, f1, f2, 0, 30, 60, seed + 1);
        queue_job(3, 48, 3, f1, f2, 5, 20, 1, 0, 0, 1);
        wait_all(2);

        // Start a job whose fields differ from the announced ones
        qpp_coeffs(528, f1, f2);
        announce_fill(job_desc(4, 528, 0, f1, f2, 4, 32, 0, 0, 0, 0), next_buffer);
        announce = 0;
        qpp_coeffs(1056, f1, f2);
        make_block(1056, 21, f1, f2, 0, 30, 70, seed + 2);
        queue_job(4, 1056, 21, f1, f2, 4, 32, 0, 0, 0, 0);
        announce = 1;
        wait_all(3);

        // Announce both buffers together and prepare both before either job starts
        buffer = next_buffer;
        qpp_coeffs(6144, f1_long, f2_long);
        qpp_coeffs(40, f1, f2);
        announce_fill(job_desc(5, 6144, 17, f1_long, f2_long, 3, 32, 0, 0, 0, 0), buffer);
        announce_fill(job_desc(6, 40, 0, f1, f2, 6, 16, 1, 0, 0, 1), 1 - buffer);
        make_block(6144, 17, f1_long, f2_long, 0, 30, 70, seed + 3);
        model_job(5, 6144, 17, f1_long, f2_long, 3, 32, 0, 0, 0, 0);
        load_buffer(buffer, 6144);
        make_block(40, 0, f1, f2, 0, 30, 60, seed + 4);
        model_job(6, 40, 0, f1, f2, 6, 16, 1, 0, 0, 1);
        load_buffer(1 - buffer, 40);
        buf_busy[0] = 1;
        buf_busy[1] = 1;
        repeat (300) @(posedge clk);
        start_job(5, buffer, 6144, 17, f1_long, f2_long, 3, 32, 0, 0, 0, 0);
        start_job(6, 1 - buffer, 40, 0, f1, f2, 6, 16, 1, 0, 0, 1);
        wait_all(5);
      end
      "mixed_sizes": begin
        int f1;
        int f2;
        int sizes[6];
        sizes = '{40, 6144, 48, 1056, 528, 40};
        for (int job = 0; job < 6; job++) begin
          qpp_coeffs(sizes[job], f1, f2);
          make_block(sizes[job], 5 + 6 * job, f1, f2, 0, 30, 60, seed + job);
          queue_job(job, sizes[job], 5 + 6 * job, f1, f2, 2 + job, 16 + 8 * (job % 4), job % 2, 0,
                    0, job % 3 == 0);
        end
        wait_all(6);
      end
      "cancel": begin
        int f1;
        int f2;
        qpp_coeffs(6144, f1, f2);
        make_block(6144, 0, f1, f2, 0, 30, 60, seed);
        queue_job(5, 6144, 0, f1, f2, 8, 32, 0, 0, 0, 0);
        exp_status[5] = DMA_CANCELLED;
        repeat (700) @(posedge clk);
        dec_cancel <= 1'b1;
        dec_cancel_job <= 3'd5;
        repeat (3) @(posedge clk);
        dec_cancel <= 1'b0;
        wait_all(1);
        if (done_hi[5] >= 8) begin
          $error("cancelled job ran all %0d half-iterations", done_hi[5]);
          errors++;
        end
        qpp_coeffs(1056, f1, f2);
        make_block(1056, 8, f1, f2, 0, 30, 60, seed + 1);
        queue_job(6, 1056, 8, f1, f2, 4, 32, 0, 0, 0, 1);
        wait_all(2);
      end
      "tb_single_cb": begin
        int f1;
        int f2;
        int found;
        qpp_coeffs(1056, f1, f2);
        cur_tb = 1;
        cur_tb_first = 1;
        cur_tb_last = 1;
        cur_tb_ctx = 5;
        tb_insert = 1;
        found = 0;
        tb_running = 0;
        insert_ctx = 0;
        for (int attempt = 0; attempt < 100 && !found; attempt++) begin
          make_block(1056, 14, f1, f2, 0, 28 + attempt % 24, 70, seed * 100 + attempt);
          model_job(0, 1056, 14, f1, f2, 12, 32, 1, STOP_TB, 0, 0);
          if (exp_hi[0] < 12 && exp_hi[0] >= 2 && exp_flags[0][1]) found = 1;
        end
        exp_valid[0] = 0;
        if (!found) begin
          $error("no block found whose TB CRC passes early");
          errors++;
        end else begin
          queue_job(0, 1056, 14, f1, f2, 12, 32, 1, STOP_TB, 0, 0);
          wait_all(1);
        end
      end
      "tb_three_cbs": begin
        int f1;
        int f2;
        int sizes[3];
        sizes = '{1056, 6144, 1024};
        cur_tb = 1;
        cur_tb_ctx = 9;
        tb_running = 0;
        for (int cb = 0; cb < 3; cb++) begin
          qpp_coeffs(sizes[cb], f1, f2);
          cur_tb_first = (cb == 0);
          cur_tb_last = (cb == 2);
          tb_insert = (cb == 2);
          insert_ctx = tb_running;
          make_block(sizes[cb], cb == 0 ? 20 : 0, f1, f2, 1, 45, 60, seed + cb);
          queue_job(cb, sizes[cb], cb == 0 ? 20 : 0, f1, f2, 10, 32, cb % 2,
                    cb == 2 ? STOP_TB : STOP_CB, 1, 1);
        end
        wait_all(3);
        if (!(done_flags_seen[2] & 2)) begin
          $error("the last CB of the TB did not pass its TB CRC");
          errors++;
        end
      end
      "tb_context_value": begin
        int f1;
        int f2;
        int found;
        int found_seed;
        int found_amplitude;
        int unsigned right;
        int unsigned wrong;
        qpp_coeffs(1056, f1, f2);
        right = (32'h5A17C3 ^ (seed * 32'h01000193)) & 32'hFFFFFF;
        wrong = right ^ 32'h000400;
        cur_tb = 1;
        cur_tb_first = 0;
        cur_tb_last = 1;
        cur_tb_ctx = 3;
        tb_insert = 1;
        insert_ctx = right;
        found = 0;
        found_seed = 0;
        found_amplitude = 0;
        for (int attempt = 0; attempt < 100 && !found; attempt++) begin
          tb_running = right;
          make_block(1056, 14, f1, f2, 0, 28 + attempt % 24, 70, seed * 100 + attempt);
          model_job(0, 1056, 14, f1, f2, 12, 32, 0, STOP_TB, 0, 0);
          if (exp_hi[0] < 12 && exp_hi[0] >= 2 && exp_flags[0][1]) begin
            found = 1;
            found_seed = seed * 100 + attempt;
            found_amplitude = 28 + attempt % 24;
          end
        end
        exp_valid[0] = 0;
        if (!found) begin
          $error("no last CB found whose TB check passes early with context %06x", right);
          errors++;
        end else begin
          // Give the context that the CB's TB CRC was built for
          $display("[%0d] last CB with the right context %06x", cycle, right);
          tb_running = right;
          make_block(1056, 14, f1, f2, 0, found_amplitude, 70, found_seed);
          queue_job(0, 1056, 14, f1, f2, 12, 32, 0, STOP_TB, 0, 0);
          wait_all(1);
          if (done_hi[0] >= 12 || !(done_flags_seen[0] & 2)) begin
            $error("the last CB did not stop on its TB check with the right context");
            errors++;
          end

          // Give a context one bit off
          $display("[%0d] the same last CB with the wrong context %06x", cycle, wrong);
          tb_running = wrong;
          make_block(1056, 14, f1, f2, 0, found_amplitude, 70, found_seed);
          queue_job(1, 1056, 14, f1, f2, 12, 32, 0, STOP_TB, 0, 0);
          if (exp_hi[1] != 12 || exp_flags[1][1] || !exp_flags[1][2]) begin
            $error("the wrong context passes the TB check in the testbench's own computation");
            errors++;
          end
          wait_all(2);
          if (done_hi[1] != 12 || (done_flags_seen[1] & 2) || !(done_flags_seen[1] & 4)) begin
            $error("the last CB passed its TB check with a wrong context");
            errors++;
          end

          // Carry the right value on the port of a CB that is a whole TB,
          // which must be checked from a zero context
          $display("[%0d] the same CB as a whole TB, with %06x on the context port", cycle, right);
          cur_tb_first = 1;
          junk_ctx = int'(right);
          make_block(1056, 14, f1, f2, 0, found_amplitude, 70, found_seed);
          queue_job(2, 1056, 14, f1, f2, 12, 32, 0, STOP_TB, 0, 0);
          junk_ctx = -1;
          if (exp_hi[2] != 12 || exp_flags[2][1]) begin
            $error("a zero context passes the TB check in the testbench's own computation");
            errors++;
          end
          wait_all(3);
          if (done_hi[2] != 12 || (done_flags_seen[2] & 2)) begin
            $error("a CB that is a whole TB used the value on the context port");
            errors++;
          end
        end
      end
      "crc_shift_sizes": begin
        int f1;
        int f2;
        int sizes[6];
        int fillers[6];
        int crcs[6];
        // The last K=40 job has no payload position left before its CRC24B
        sizes = '{40, 1056, 6144, 40, 6144, 40};
        fillers = '{0, 21, 63, 9, 0, 20};
        crcs = '{0, 1, 0, 1, 1, 1};
        // Mark every job a middle CB, so that each one's port carries a value to ignore
        cur_tb = 1;
        cur_tb_first = 0;
        cur_tb_last = 0;
        cur_tb_ctx = 12;
        for (int job = 0; job < 6; job++) begin
          qpp_coeffs(sizes[job], f1, f2);
          make_block(sizes[job], fillers[job], f1, f2, crcs[job], 30, 60, seed + job);
          queue_job(job, sizes[job], fillers[job], f1, f2, 3 + job % 2, 16 + 16 * (job % 3),
                    job % 2, crcs[job] ? STOP_CB : STOP_NONE, crcs[job], job % 2);
        end
        wait_all(6);
        if (crc_checks != 6) begin
          $error("payload CRC and shift checked on %0d of 6 jobs", crc_checks);
          errors++;
        end
      end
      "cancel_stream": begin
        int f1;
        int f2;
        qpp_coeffs(6144, f1, f2);
        make_block(6144, 0, f1, f2, 0, 30, 60, seed);
        backpressure = 90;
        queue_job(3, 6144, 0, f1, f2, 2, 16, 1, 0, 0, 1);
        exp_status[3] = DMA_CANCELLED;
        while (!(owr_wr_valid && owr_wr_ready)) @(posedge clk);
        repeat (20) @(posedge clk);
        $display("[%0d] cancel while the output streams", cycle);
        dec_cancel <= 1'b1;
        dec_cancel_job <= 3'd3;
        wait_all(1);
        dec_cancel <= 1'b0;
        backpressure = 30;
        qpp_coeffs(528, f1, f2);
        make_block(528, 8, f1, f2, 0, 30, 60, seed + 1);
        queue_job(4, 528, 8, f1, f2, 4, 32, 0, 0, 0, 1);
        wait_all(2);
      end
      "stream_fault": begin
        int f1;
        int f2;
        qpp_coeffs(6144, f1, f2);
        make_block(6144, 16, f1, f2, 0, 30, 60, seed);
        fault_beat = 37;
        queue_job(1, 6144, 16, f1, f2, 2, 32, 1, 0, 0, 1);
        exp_status[1] = DMA_FAULT;
        wait_all(1);
        fault_beat = -1;
        tb_insert = 0;
        cur_tb = 0;
        cur_tb_first = 0;
        cur_tb_last = 0;
        cur_tb_ctx = 0;
        qpp_coeffs(40, f1, f2);
        make_block(40, 0, f1, f2, 0, 30, 60, seed + 1);
        queue_job(2, 40, 0, f1, f2, 4, 16, 0, 0, 0, 0);
        wait_all(2);
      end
      "reset_mid_job": begin
        int f1;
        int f2;
        qpp_coeffs(6144, f1, f2);
        make_block(6144, 0, f1, f2, 0, 30, 60, seed);
        queue_job(0, 6144, 0, f1, f2, 6, 32, 0, 0, 0, 0);
        qpp_coeffs(1056, f1, f2);
        make_block(1056, 19, f1, f2, 0, 30, 60, seed + 1);
        while (buf_busy[next_buffer]) @(posedge clk);
        model_job(1, 1056, 19, f1, f2, 4, 32, 1, 0, 0, 1);
        load_buffer(next_buffer, 1056);
        repeat (300) @(posedge clk);
        $display("[%0d] reset in mid-decode", cycle);
        rst_n <= 1'b0;
        repeat (4) @(posedge clk);
        exp_valid[0] = 0;
        done_count   = 0;
        buf_busy[0]  = 0;
        buf_busy[1]  = 0;
        rst_n <= 1'b1;
        start_job(1, next_buffer, 1056, 19, f1, f2, 4, 32, 1, 0, 0, 1);
        wait_all(1);
      end
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    if (gap_max > 0) $display("largest job gap %0d cycles", gap_max);
    $display("payload CRC and shift checked on %0d jobs", crc_checks);
    if (crc_checks == 0) begin
      $error("no job ended OK, so no payload CRC or shift was checked");
      errors++;
    end
    errors += dut.u_qpp.u_chk.failures + dut.u_crc.u_chk.failures + dut.u_itc_chk.failures;
    if (errors == 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
    else
      $display("TEST FAILED with %0d errors, %0d checker failures", errors, lgz_check_pkg::failures);
    $finish;
  end

endmodule
