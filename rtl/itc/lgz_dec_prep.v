// Start-value and CRC table preparation

module lgz_dec_prep (
    clk,
    rst_n,
    prep_valid,
    prep_ready,
    prep_buf,
    prep_desc,
    dec_start_valid,
    dec_start_ready,
    dec_start_buf,
    check,
    check_k,
    check_filler,
    check_f1,
    check_f2,
    check_cb_crc24b,
    job_load,
    load_wait,
    load_set,
    run_start,
    run_set,
    run_k,
    run_sub_len,
    run_lanes_log2,
    run_filler,
    run_f1,
    run_f2,
    run_cb_crc24b,
    qpp_busy,
    crc_busy
);
  `include "lgz_params.vh"
  `include "lgz_desc.vh"

  localparam PARAM_W = 3 * K_W + F_W + 1;

  input wire clk;
  input wire rst_n;
  input wire prep_valid;
  input wire prep_ready;
  input wire prep_buf;
  // Only the code fields of the descriptor are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DESC_W-1:0] prep_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire dec_start_valid;
  input wire dec_start_ready;
  input wire dec_start_buf;
  input wire check;
  input wire [K_W-1:0] check_k;
  input wire [F_W-1:0] check_filler;
  input wire [K_W-1:0] check_f1;
  input wire [K_W-1:0] check_f2;
  input wire check_cb_crc24b;
  input wire job_load;
  output wire load_wait;
  output reg load_set;
  output reg run_start;
  output reg run_set;
  output wire [K_W-1:0] run_k;
  output wire [SUB_W-1:0] run_sub_len;
  output wire [2:0] run_lanes_log2;
  output wire [F_W-1:0] run_filler;
  output wire [K_W-1:0] run_f1;
  output wire [K_W-1:0] run_f2;
  output wire run_cb_crc24b;
  input wire qpp_busy;
  input wire crc_busy;

  // Code fields per input buffer: {cb_crc24b, f2, f1, F, K}
  reg [PARAM_W-1:0] param[0:1];
  reg [1:0] need;
  reg [1:0] ready;
  reg first;
  reg pending;
  reg running;

  wire request;
  wire [PARAM_W-1:0] request_param;
  wire [PARAM_W-1:0] check_param;
  wire check_known;
  wire check_request;
  wire pick;
  wire stale;
  wire [PARAM_W-1:0] run_param;

  assign request = prep_valid && prep_ready;
  assign request_param = {
    prep_desc[DESC_CB_CRC24B],
    prep_desc[DESC_F2_LSB+:K_W],
    prep_desc[DESC_F1_LSB+:K_W],
    prep_desc[DESC_F_LSB+:F_W],
    prep_desc[DESC_K_LSB+:K_W]
  };
  assign check_param = {check_cb_crc24b, check_f2, check_f1, check_filler, check_k};

  // Prepare again when the starting job's buffer holds tables of other fields
  assign check_known = need[load_set] || ready[load_set] || (running && run_set == load_set);
  assign check_request = check && pending && !(check_known && param[load_set] == check_param);

  // Serve the loading job's buffer first, then the older request
  assign pick = (pending && need[load_set]) ? load_set : (need[first] ? first : !first);

  // Drop a run whose buffer has been announced again
  assign stale = running && !run_start && need[run_set];

  // Hold the loading job until its own tables are complete
  assign load_wait = pending && !ready[load_set];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      param[0] <= {PARAM_W{1'b0}};
      param[1] <= {PARAM_W{1'b0}};
      need <= 2'b00;
      ready <= 2'b00;
      first <= 1'b0;
      pending <= 1'b0;
      load_set <= 1'b0;
      running <= 1'b0;
      run_start <= 1'b0;
      run_set <= 1'b0;
    end else begin
      run_start <= 1'b0;

      // Track the job that the sequencer holds for loading
      if (dec_start_valid && dec_start_ready) begin
        pending  <= 1'b1;
        load_set <= dec_start_buf;
      end else if (job_load) begin
        pending <= 1'b0;
      end

      // Start one run of both engines
      if ((!running || stale) && (need != 2'b00)) begin
        running <= 1'b1;
        run_start <= 1'b1;
        run_set <= pick;
        need[pick] <= 1'b0;
      end else if (running && !run_start && !qpp_busy && !crc_busy) begin
        running <= 1'b0;
        ready[run_set] <= !need[run_set];
      end

      // Take a new job on a buffer, which replaces whatever that buffer held
      if (request) begin
        param[prep_buf] <= request_param;
        need[prep_buf]  <= 1'b1;
        ready[prep_buf] <= 1'b0;
        if (!need[!prep_buf]) first <= prep_buf;
      end
      if (check_request) begin
        param[load_set] <= check_param;
        need[load_set]  <= 1'b1;
        ready[load_set] <= 1'b0;
        if (!need[!load_set]) first <= load_set;
      end
    end
  end

  // Give the engines the fields of the buffer they run for
  assign run_param = param[run_set];
  assign run_k = run_param[K_W-1:0];
  assign run_filler = run_param[K_W+:F_W];
  assign run_f1 = run_param[K_W+F_W+:K_W];
  assign run_f2 = run_param[2*K_W+F_W+:K_W];
  assign run_cb_crc24b = run_param[PARAM_W-1];
  assign run_lanes_log2 = (run_k[4:0] == 5'd0) ? 3'd4 : (run_k[3:0] == 4'd0) ? 3'd3 : 3'd2;
  assign run_sub_len = (run_lanes_log2 == 3'd4) ? run_k[K_W-1:4] :
      (run_lanes_log2 == 3'd3) ? run_k[K_W-2:3] : run_k[K_W-3:2];

endmodule
