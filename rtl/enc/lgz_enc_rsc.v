// Encoder RSC pair

module lgz_enc_rsc (
    clk,
    rst_n,
    job_valid,
    job_ready,
    job_buf,
    job_k,
    job_filler,
    job_f1,
    job_f2,
    job_e,
    job_k0,
    job_ncb,
    cancel,
    done,
    done_dropped,
    nat_re,
    nat_raddr,
    nat_rdata,
    bank_re,
    bank_raddr,
    bank_rdata,
    rm_job_valid,
    rm_job_ready,
    rm_job_k,
    rm_job_f,
    rm_job_e,
    rm_job_k0,
    rm_job_ncb,
    cw_valid,
    cw_index,
    cw_d0,
    cw_d1,
    cw_d2,
    cw_tail_valid,
    cw_tail,
    rm_load_drop
);
  `include "lgz_params.vh"
  `include "lgz_enc.vh"

  localparam BANK_ADDR_ALL_W = ENC_BANKS * ENC_STORE_AW;
  localparam BANK_DATA_ALL_W = ENC_BANKS * ENC_BANK_W;
  localparam LANE_SEL_W = 3;

  input wire clk;
  input wire rst_n;
  input wire job_valid;
  output wire job_ready;
  input wire job_buf;
  input wire [K_W-1:0] job_k;
  input wire [F_W-1:0] job_filler;
  input wire [K_W-1:0] job_f1;
  input wire [K_W-1:0] job_f2;
  input wire [E_W-1:0] job_e;
  input wire [ENC_K0_W-1:0] job_k0;
  input wire [ENC_NCB_W-1:0] job_ncb;
  input wire cancel;
  output reg done;
  output reg done_dropped;
  output wire nat_re;
  output reg [ENC_STORE_AW-1:0] nat_raddr;
  input wire [ENC_WORD_W-1:0] nat_rdata;
  output wire bank_re;
  output reg [BANK_ADDR_ALL_W-1:0] bank_raddr;
  input wire [BANK_DATA_ALL_W-1:0] bank_rdata;
  output wire rm_job_valid;
  input wire rm_job_ready;
  output wire [K_W-1:0] rm_job_k;
  output wire [F_W-1:0] rm_job_f;
  output wire [E_W-1:0] rm_job_e;
  output wire [ENC_K0_W-1:0] rm_job_k0;
  output wire [ENC_NCB_W-1:0] rm_job_ncb;
  output reg cw_valid;
  output reg [ENC_GROUP_W-1:0] cw_index;
  output reg [ENC_STEPS-1:0] cw_d0;
  output reg [ENC_STEPS-1:0] cw_d1;
  output reg [ENC_STEPS-1:0] cw_d2;
  output reg cw_tail_valid;
  output reg [ENC_TAIL_W-1:0] cw_tail;
  output reg rm_load_drop;

  reg [1:0] state;
  reg claimed;
  reg cur_buf;
  reg [K_W-1:0] cur_k;
  reg [F_W-1:0] cur_filler;
  reg [K_W-1:0] cur_f1;
  reg [K_W-1:0] cur_f2;
  reg [E_W-1:0] cur_e;
  reg [ENC_K0_W-1:0] cur_k0;
  reg [ENC_NCB_W-1:0] cur_ncb;
  wire claim;
  wire stop;

  // Address generator setup
  reg [ENC_SETUP_W-1:0] setup_step;
  reg [K_W-1:0] double_f1;
  reg [K_W-1:0] double_f2;
  reg [K_W-1:0] f2_times2;
  reg [K_W-1:0] f1_times8;
  reg [K_W-1:0] f2_times16;
  reg [K_W-1:0] f2_times64;
  reg [K_W-1:0] f2_times128;
  reg [K_W-1:0] sweep_pos;
  reg [K_W-1:0] sweep_step;
  reg [K_W-1:0] sweep_delta;
  wire [LANE_SEL_W-1:0] sweep_lane;

  // Per-lane interleaved position pi(8g+t) and its increment
  reg [K_W-1:0] lane_pos[0:ENC_STEPS-1];
  reg [K_W-1:0] lane_delta[0:ENC_STEPS-1];
  reg [LANE_SEL_W-1:0] lane_bank[0:ENC_STEPS-1];
  reg [LANE_SEL_W-1:0] bank_lane[0:ENC_BANKS-1];

  // Read pipeline
  reg [ENC_GROUP_W-1:0] issue_index;
  wire [ENC_GROUP_W-1:0] last_group;
  wire issue;
  reg read_valid;
  reg [ENC_GROUP_W-1:0] read_index;
  reg [2:0] read_nat_sel;
  reg [3*ENC_STEPS-1:0] read_lane_bit;
  reg data_valid;
  reg [ENC_GROUP_W-1:0] data_index;
  reg [2:0] data_nat_sel;
  reg [3*ENC_STEPS-1:0] data_lane_bit;
  reg step_valid;
  reg [ENC_GROUP_W-1:0] step_index;
  reg [ENC_STEPS-1:0] step_natural;
  reg [ENC_STEPS-1:0] step_interleaved;
  reg [ENC_STEPS-1:0] picked;
  wire [ENC_STORE_AW-1:0] base;

  // Constituent encoders
  reg [ENC_STATE_W-1:0] state_1;
  reg [ENC_STATE_W-1:0] state_2;
  wire [ENC_STATE_W+ENC_STEPS-1:0] advance_1;
  wire [ENC_STATE_W+ENC_STEPS-1:0] advance_2;
  wire [5:0] tail_1;
  wire [5:0] tail_2;

  integer lane;

  // Add modulo K, both operands below K
  function automatic [K_W-1:0] mod_add;
    input [K_W-1:0] a;
    input [K_W-1:0] b;
    input [K_W-1:0] k;
    reg [K_W:0] sum;
    reg [K_W:0] less;
    begin
      sum = {1'b0, a} + {1'b0, b};
      less = sum - {1'b0, k};
      mod_add = less[K_W] ? sum[K_W-1:0] : less[K_W-1:0];
    end
  endfunction

  // Eight trellis steps: next state in the top bits, parities below
  function automatic [ENC_STATE_W+ENC_STEPS-1:0] rsc_steps;
    input [ENC_STATE_W-1:0] start_state;
    input [ENC_STEPS-1:0] bits;
    integer step;
    reg r0;
    reg r1;
    reg r2;
    reg feedback;
    reg [ENC_STEPS-1:0] parity;
    begin
      r0 = start_state[2];
      r1 = start_state[1];
      r2 = start_state[0];
      for (step = 0; step < ENC_STEPS; step = step + 1) begin
        feedback = bits[step] ^ r1 ^ r2;
        parity[step] = feedback ^ r0 ^ r2;
        r2 = r1;
        r1 = r0;
        r0 = feedback;
      end
      rsc_steps = {r0, r1, r2, parity};
    end
  endfunction

  // Three terminating steps: x0 z0 x1 z1 x2 z2 from bit 0 up
  function automatic [5:0] rsc_tail;
    input [ENC_STATE_W-1:0] start_state;
    integer step;
    reg r0;
    reg r1;
    reg r2;
    begin
      r0 = start_state[2];
      r1 = start_state[1];
      r2 = start_state[0];
      rsc_tail = 6'd0;
      for (step = 0; step < 3; step = step + 1) begin
        rsc_tail[2*step] = r1 ^ r2;
        rsc_tail[2*step+1] = r0 ^ r2;
        r2 = r1;
        r1 = r0;
        r0 = 1'b0;
      end
    end
  endfunction

  assign job_ready = (state == ENC_RSC_IDLE);
  assign rm_job_valid = (state == ENC_RSC_SETUP) && !claimed;
  assign rm_job_k = cur_k;
  assign rm_job_f = cur_filler;
  assign rm_job_e = cur_e;
  assign rm_job_k0 = cur_k0;
  assign rm_job_ncb = cur_ncb;
  assign claim = rm_job_valid && rm_job_ready;

  // A cancel drops the job once it holds a store, so the claim is never left open
  assign stop = cancel && (state != ENC_RSC_IDLE) && (claimed || claim);

  assign last_group = cur_k[K_W-1:3] - 1'b1;
  assign issue = (state == ENC_RSC_RUN) && !stop;
  assign base = cur_buf ? ENC_WORDS[ENC_STORE_AW-1:0] : {ENC_STORE_AW{1'b0}};
  assign sweep_lane = setup_step[LANE_SEL_W-1:0];

  // Sequence the job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ENC_RSC_IDLE;
      claimed <= 1'b0;
      setup_step <= {ENC_SETUP_W{1'b0}};
      issue_index <= {ENC_GROUP_W{1'b0}};
      done <= 1'b0;
      done_dropped <= 1'b0;
      rm_load_drop <= 1'b0;
      cw_tail_valid <= 1'b0;
    end else begin
      done <= 1'b0;
      done_dropped <= 1'b0;
      rm_load_drop <= 1'b0;
      cw_tail_valid <= 1'b0;
      if (claim) claimed <= 1'b1;
      case (state)
        ENC_RSC_IDLE: begin
          if (job_valid) begin
            claimed <= 1'b0;
            setup_step <= {ENC_SETUP_W{1'b0}};
            issue_index <= {ENC_GROUP_W{1'b0}};
            state <= ENC_RSC_SETUP;
          end
        end
        ENC_RSC_SETUP: begin
          if (setup_step != ENC_SETUP_STEPS[ENC_SETUP_W-1:0]) setup_step <= setup_step + 1'b1;
          else if (claimed) state <= ENC_RSC_RUN;
        end
        ENC_RSC_RUN: begin
          if (issue) begin
            issue_index <= issue_index + 1'b1;
            if (issue_index == last_group) state <= ENC_RSC_TAIL;
          end
        end
        ENC_RSC_TAIL: begin
          if (!read_valid && !data_valid && !step_valid) begin
            cw_tail_valid <= 1'b1;
            done <= 1'b1;
            state <= ENC_RSC_IDLE;
          end
        end
        default: state <= ENC_RSC_IDLE;
      endcase
      if (stop) begin
        rm_load_drop <= 1'b1;
        cw_tail_valid <= 1'b0;
        done <= 1'b1;
        done_dropped <= 1'b1;
        state <= ENC_RSC_IDLE;
      end
    end
  end

  // Take the job's parameters
  always @(posedge clk) begin
    if (state == ENC_RSC_IDLE && job_valid) begin
      cur_buf <= job_buf;
      cur_k <= job_k;
      cur_filler <= job_filler;
      cur_f1 <= job_f1;
      cur_f2 <= job_f2;
      cur_e <= job_e;
      cur_k0 <= job_k0;
      cur_ncb <= job_ncb;
    end
  end

  // Double f1 and f2 seven times, then sweep the eight lanes
  always @(posedge clk) begin
    if (state == ENC_RSC_IDLE && job_valid) begin
      double_f1 <= job_f1;
      double_f2 <= job_f2;
    end
    if (state == ENC_RSC_SETUP && setup_step < 5'd7) begin
      double_f1 <= mod_add(double_f1, double_f1, cur_k);
      double_f2 <= mod_add(double_f2, double_f2, cur_k);
      if (setup_step == 5'd0) f2_times2 <= mod_add(double_f2, double_f2, cur_k);
      if (setup_step == 5'd2) f1_times8 <= mod_add(double_f1, double_f1, cur_k);
      if (setup_step == 5'd3) f2_times16 <= mod_add(double_f2, double_f2, cur_k);
      if (setup_step == 5'd5) f2_times64 <= mod_add(double_f2, double_f2, cur_k);
      if (setup_step == 5'd6) f2_times128 <= mod_add(double_f2, double_f2, cur_k);
    end
    if (state == ENC_RSC_SETUP && setup_step == 5'd7) begin
      sweep_pos   <= {K_W{1'b0}};
      sweep_step  <= mod_add(cur_f1, cur_f2, cur_k);
      sweep_delta <= mod_add(f1_times8, f2_times64, cur_k);
    end
    if (state == ENC_RSC_SETUP && setup_step[ENC_SETUP_W-1:LANE_SEL_W] == 2'd1) begin
      sweep_pos   <= mod_add(sweep_pos, sweep_step, cur_k);
      sweep_step  <= mod_add(sweep_step, f2_times2, cur_k);
      sweep_delta <= mod_add(sweep_delta, f2_times16, cur_k);
    end
  end

  // Step every lane by its increment on each issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lane = 0; lane < ENC_STEPS; lane = lane + 1) begin
        lane_pos[lane]   <= {K_W{1'b0}};
        lane_delta[lane] <= {K_W{1'b0}};
        lane_bank[lane]  <= lane[LANE_SEL_W-1:0];
        bank_lane[lane]  <= lane[LANE_SEL_W-1:0];
      end
    end else begin
      if (state == ENC_RSC_SETUP && setup_step[ENC_SETUP_W-1:LANE_SEL_W] == 2'd1) begin
        lane_pos[sweep_lane] <= sweep_pos;
        lane_delta[sweep_lane] <= sweep_delta;
        lane_bank[sweep_lane] <= sweep_pos[LANE_SEL_W-1:0];
        bank_lane[sweep_pos[LANE_SEL_W-1:0]] <= sweep_lane;
      end
      if (issue) begin
        for (lane = 0; lane < ENC_STEPS; lane = lane + 1) begin
          lane_pos[lane]   <= mod_add(lane_pos[lane], lane_delta[lane], cur_k);
          lane_delta[lane] <= mod_add(lane_delta[lane], f2_times128, cur_k);
        end
      end
    end
  end

  // Issue the natural row and one row per bank
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      data_valid <= 1'b0;
      step_valid <= 1'b0;
      cw_valid   <= 1'b0;
    end else begin
      read_valid <= issue;
      data_valid <= read_valid && !stop;
      step_valid <= data_valid && !stop;
      cw_valid   <= step_valid && !stop;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      read_index <= issue_index;
      read_nat_sel <= issue_index[2:0];
      nat_raddr <= {{(ENC_STORE_AW - ENC_GROUP_W + 3) {1'b0}}, issue_index[ENC_GROUP_W-1:3]} + base;
      for (lane = 0; lane < ENC_BANKS; lane = lane + 1) begin
        bank_raddr[lane*ENC_STORE_AW+:ENC_STORE_AW] <=
            {1'b0, lane_pos[bank_lane[lane]][K_W-1:6]} + base;
        read_lane_bit[3*lane+:3] <= lane_pos[lane][5:3];
      end
    end
    if (read_valid) begin
      data_index <= read_index;
      data_nat_sel <= read_nat_sel;
      data_lane_bit <= read_lane_bit;
    end
    if (data_valid) begin
      step_index <= data_index;
      step_natural <= nat_rdata[data_nat_sel*ENC_STEPS+:ENC_STEPS];
      step_interleaved <= picked;
    end
  end

  assign nat_re  = read_valid;
  assign bank_re = read_valid;

  // Route each bank's bit to the lane that reads it
  always @(*) begin
    for (lane = 0; lane < ENC_STEPS; lane = lane + 1) begin
      picked[lane] = bank_rdata[{lane_bank[lane], data_lane_bit[3*lane+:3]}];
    end
  end

  // Advance both encoders eight steps
  assign advance_1 = rsc_steps(state_1, step_natural);
  assign advance_2 = rsc_steps(state_2, step_interleaved);

  always @(posedge clk) begin
    if (state == ENC_RSC_IDLE) begin
      state_1 <= {ENC_STATE_W{1'b0}};
      state_2 <= {ENC_STATE_W{1'b0}};
    end else if (step_valid) begin
      state_1 <= advance_1[ENC_STATE_W+ENC_STEPS-1:ENC_STEPS];
      state_2 <= advance_2[ENC_STATE_W+ENC_STEPS-1:ENC_STEPS];
    end
    if (step_valid) begin
      cw_index <= step_index;
      cw_d0 <= step_natural;
      cw_d1 <= advance_1[ENC_STEPS-1:0];
      cw_d2 <= advance_2[ENC_STEPS-1:0];
    end
  end

  // Interlace the tail bits: stream s position K+t in bit 4s+t
  assign tail_1 = rsc_tail(state_1);
  assign tail_2 = rsc_tail(state_2);

  always @(posedge clk) begin
    if (state == ENC_RSC_TAIL) begin
      cw_tail <= {
        tail_2[5],
        tail_2[2],
        tail_1[5],
        tail_1[2],
        tail_2[4],
        tail_2[1],
        tail_1[4],
        tail_1[1],
        tail_2[3],
        tail_2[0],
        tail_1[3],
        tail_1[0]
      };
    end
  end

endmodule
