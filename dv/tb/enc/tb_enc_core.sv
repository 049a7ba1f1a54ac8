// Encoder input stage and RSC pair testbench

module tb_enc_core;
  `include "lgz_params.vh"
  `include "lgz_enc.vh"

  import "DPI-C" function int lgz_model_k_size(int index);
  import "DPI-C" function int lgz_model_qpp_f1(int k);
  import "DPI-C" function int lgz_model_qpp_f2(int k);
  import "DPI-C" function void tb_enc_clear();
  import "DPI-C" function void tb_enc_set_bit(
    int pos,
    int value
  );
  import "DPI-C" function int tb_enc_crc(
    int which,
    int first,
    int count
  );
  import "DPI-C" function int tb_enc_encode(int k);
  import "DPI-C" function int tb_enc_stream(
    int stream,
    int pos
  );

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int K_SIZES = 188;

  typedef struct {
    int n;
    int k;
    int f;
    bit crc_attach;
    bit crc24b;
    int f1;
    int f2;
    bit buf_index;
    int payload;
    byte unsigned bytes[];
    bit d0[];
    bit d1[];
    bit d2[];
  } job_t;

  logic clk;
  logic rst_n;
  int cycle;
  int errors = 0;
  int busy_pct = 0;
  int jobs_checked = 0;
  string test_name;

  // Input stage
  logic in_start;
  logic in_start_buf;
  logic [K_W-1:0] in_start_k;
  logic [F_W-1:0] in_start_filler;
  logic in_start_crc_attach;
  logic in_start_crc24b;
  logic in_done;
  logic beat_valid;
  logic beat_ready;
  logic [BEAT_W-1:0] beat_data;

  // Store links
  logic nat_re;
  logic [ENC_STORE_AW-1:0] nat_raddr;
  logic [ENC_WORD_W-1:0] nat_rdata;
  logic bank_re;
  logic [ENC_BANKS*ENC_STORE_AW-1:0] bank_raddr;
  logic [ENC_BANKS*ENC_BANK_W-1:0] bank_rdata;

  // RSC pair
  logic rsc_valid;
  logic rsc_ready;
  logic rsc_buf;
  logic [K_W-1:0] rsc_k;
  logic [F_W-1:0] rsc_filler;
  logic [K_W-1:0] rsc_f1;
  logic [K_W-1:0] rsc_f2;
  logic rsc_cancel;
  logic rsc_done;
  logic rsc_dropped;
  logic rm_job_valid;
  logic rm_job_ready;
  logic [K_W-1:0] rm_job_k;
  logic [F_W-1:0] rm_job_f;
  logic [E_W-1:0] rm_job_e;
  logic [ENC_K0_W-1:0] rm_job_k0;
  logic [ENC_NCB_W-1:0] rm_job_ncb;
  logic cw_valid;
  logic [ENC_GROUP_W-1:0] cw_index;
  logic [7:0] cw_d0;
  logic [7:0] cw_d1;
  logic [7:0] cw_d2;
  logic cw_tail_valid;
  logic [11:0] cw_tail;
  logic rm_load_drop;

  logic beat_ready_q;
  bit in_done_seen;
  mailbox #(job_t) filled = new();
  semaphore buffers = new(2);
  int jobs_total;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stop a hung run
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("watchdog: input stage state %0d, RSC state %0d", u_in.state, u_rsc.state);
        $fatal(1, "watchdog: no result after %0d cycles", cycle);
      end
    end
  end

  lgz_enc_in u_in (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (in_start),
      .start_buf       (in_start_buf),
      .start_k         (in_start_k),
      .start_filler    (in_start_filler),
      .start_crc_attach(in_start_crc_attach),
      .start_crc24b    (in_start_crc24b),
      .drop            (1'b0),
      .done            (in_done),
      .in_valid        (beat_valid),
      .in_ready        (beat_ready),
      .in_data         (beat_data),
      .nat_re          (nat_re),
      .nat_raddr       (nat_raddr),
      .nat_rdata       (nat_rdata),
      .bank_re         (bank_re),
      .bank_raddr      (bank_raddr),
      .bank_rdata      (bank_rdata)
  );

  lgz_enc_rsc u_rsc (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (rsc_valid),
      .job_ready    (rsc_ready),
      .job_buf      (rsc_buf),
      .job_k        (rsc_k),
      .job_filler   (rsc_filler),
      .job_f1       (rsc_f1),
      .job_f2       (rsc_f2),
      .job_e        (17'd100),
      .job_k0       (15'd0),
      .job_ncb      (15'd200),
      .cancel       (rsc_cancel),
      .done         (rsc_done),
      .done_dropped (rsc_dropped),
      .nat_re       (nat_re),
      .nat_raddr    (nat_raddr),
      .nat_rdata    (nat_rdata),
      .bank_re      (bank_re),
      .bank_raddr   (bank_raddr),
      .bank_rdata   (bank_rdata),
      .rm_job_valid (rm_job_valid),
      .rm_job_ready (rm_job_ready),
      .rm_job_k     (rm_job_k),
      .rm_job_f     (rm_job_f),
      .rm_job_e     (rm_job_e),
      .rm_job_k0    (rm_job_k0),
      .rm_job_ncb   (rm_job_ncb),
      .cw_valid     (cw_valid),
      .cw_index     (cw_index),
      .cw_d0        (cw_d0),
      .cw_d1        (cw_d1),
      .cw_d2        (cw_d2),
      .cw_tail_valid(cw_tail_valid),
      .cw_tail      (cw_tail),
      .rm_load_drop (rm_load_drop)
  );

  function automatic bit coin();
    return ($urandom_range(99) < busy_pct);
  endfunction

  // Build a job and its expected streams from the model
  function automatic job_t make_job(int n, int k, int f, bit crc_attach, bit crc24b);
    job_t j;
    int   crc;
    j.n = n;
    j.k = k;
    j.f = f;
    j.crc_attach = crc_attach;
    j.crc24b = crc24b;
    j.f1 = lgz_model_qpp_f1(k);
    j.f2 = lgz_model_qpp_f2(k);
    j.buf_index = n[0];
    j.payload = k - f - (crc_attach ? 24 : 0);
    j.bytes = new[(j.payload + 7) / 8];
    foreach (j.bytes[i]) j.bytes[i] = $urandom_range(255);
    tb_enc_clear();
    for (int b = 0; b < j.payload; b++) tb_enc_set_bit(f + b, j.bytes[b/8][b%8]);
    if (crc_attach) begin
      crc = tb_enc_crc(crc24b, f, j.payload);
      for (int t = 0; t < 24; t++) tb_enc_set_bit(k - 24 + t, crc[23-t]);
    end
    void'(tb_enc_encode(k));
    j.d0 = new[k + 4];
    j.d1 = new[k + 4];
    j.d2 = new[k + 4];
    for (int p = 0; p < k + 4; p++) begin
      j.d0[p] = tb_enc_stream(0, p);
      j.d1[p] = tb_enc_stream(1, p);
      j.d2[p] = tb_enc_stream(2, p);
    end
    return j;
  endfunction

  // Pick a random job: any LTE size, filler and CRC mode
  function automatic job_t random_job(int n);
    int k = lgz_model_k_size($urandom_range(K_SIZES - 1));
    bit crc_attach = $urandom_range(1);
    int f_max = crc_attach ? ((k - 25 < 63) ? k - 25 : 63) : 63;
    int f = ($urandom_range(3) == 0) ? 0 : $urandom_range(f_max);
    return make_job(n, k, f, crc_attach, $urandom_range(1));
  endfunction

  // Feed one job's payload beats, with the unused bits of the last byte set
  task automatic fill(job_t j);
    int beats = (j.bytes.size() + 63) / 64;
    buffers.get(1);
    @(negedge clk);
    in_start <= 1'b1;
    in_start_buf <= j.buf_index;
    in_start_k <= j.k[K_W-1:0];
    in_start_filler <= j.f[F_W-1:0];
    in_start_crc_attach <= j.crc_attach;
    in_start_crc24b <= j.crc24b;
    @(negedge clk);
    in_start <= 1'b0;
    // Keep valid high from beat to beat, so it is never cleared and set in one step
    for (int beat = 0; beat < beats; beat++) begin
      logic [BEAT_W-1:0] data = '0;
      while (coin()) begin
        beat_valid <= 1'b0;
        @(negedge clk);
      end
      for (int i = 0; i < 64; i++) begin
        if (beat * 64 + i < j.bytes.size()) data[i*8+:8] = j.bytes[beat*64+i];
      end
      if (beat == beats - 1 && j.payload % 8 != 0) begin
        for (int b = j.payload % 8; b < 8; b++) begin
          data[((j.bytes.size()-1)%64)*8+b] = $urandom_range(1);
        end
      end
      beat_data  <= data;
      beat_valid <= 1'b1;
      do @(negedge clk); while (!beat_ready_q);
    end
    beat_valid <= 1'b0;
    while (!in_done_seen) @(negedge clk);
    in_done_seen = 1'b0;
    filled.put(j);
  endtask

  // Sample the handshake at the clock edge
  always @(posedge clk) begin
    beat_ready_q <= beat_valid && beat_ready;
    if (in_done) in_done_seen = 1'b1;
  end

  // Run one job through the RSC pair and check every group and the tail
  task automatic encode(job_t j);
    int group = 0;
    int groups = j.k / 8;
    bit tail_seen = 0;
    int mismatches = 0;
    @(negedge clk);
    while (!rsc_ready) @(negedge clk);
    rsc_valid <= 1'b1;
    rsc_buf <= j.buf_index;
    rsc_k <= j.k[K_W-1:0];
    rsc_filler <= j.f[F_W-1:0];
    rsc_f1 <= j.f1[K_W-1:0];
    rsc_f2 <= j.f2[K_W-1:0];
    @(negedge clk);
    rsc_valid <= 1'b0;
    forever begin
      @(posedge clk);
      #0.1;
      if (cw_valid) begin
        if (cw_index != group[ENC_GROUP_W-1:0] || group >= groups) begin
          $error("job %0d: group %0d arrived, expected %0d of %0d", j.n, cw_index, group, groups);
          errors++;
        end else begin
          for (int t = 0; t < 8; t++) begin
            int p = 8 * group + t;
            if (cw_d0[t] !== j.d0[p] || cw_d1[t] !== j.d1[p] || cw_d2[t] !== j.d2[p]) begin
              if (mismatches < 5)
                $error(
                    "job %0d K=%0d: position %0d d0/d1/d2 %b%b%b, model %b%b%b",
                    j.n,
                    j.k,
                    p,
                    cw_d0[t],
                    cw_d1[t],
                    cw_d2[t],
                    j.d0[p],
                    j.d1[p],
                    j.d2[p]
                );
              mismatches++;
            end
          end
        end
        group++;
      end
      if (cw_tail_valid) begin
        if (group != groups) begin
          $error("job %0d: tail after %0d of %0d groups", j.n, group, groups);
          errors++;
        end
        for (int t = 0; t < 4; t++) begin
          if (cw_tail[t] !== j.d0[j.k+t] || cw_tail[4+t] !== j.d1[j.k+t] ||
              cw_tail[8+t] !== j.d2[j.k+t]) begin
            $error("job %0d: tail position K+%0d differs from the model", j.n, t);
            mismatches++;
          end
        end
        tail_seen = 1;
      end
      if (rsc_done) break;
    end
    if (!tail_seen) begin
      $error("job %0d: done without a tail", j.n);
      errors++;
    end
    errors += mismatches;
    jobs_checked++;
    $display("[%0d] job %0d K=%0d F=%0d crc %0d/%0d: %0d groups checked, %0d mismatches", cycle,
             j.n, j.k, j.f, j.crc_attach, j.crc24b, group, mismatches);
    buffers.put(1);
  endtask

  // Claim the rate matcher's store with random delay
  always @(negedge clk) rm_job_ready <= !coin();

  // The groups of a job come one per cycle at most, after the claim
  a_claim_first :
  assert property (@(posedge clk) disable iff (!rst_n) cw_valid |-> !rm_job_valid)
  else begin
    errors++;
    $error("a group arrived before the job claimed a store");
  end

  task automatic run_jobs(job_t list[$]);
    jobs_total = list.size();
    fork
      begin
        foreach (list[i]) fill(list[i]);
      end
      begin
        for (int i = 0; i < jobs_total; i++) begin
          job_t j;
          filled.get(j);
          encode(j);
        end
      end
    join
  endtask

  initial begin
    job_t list  [$];
    int   count;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("busy=%d", busy_pct)) busy_pct = 0;
    if (!$value$plusargs("jobs=%d", count)) count = 30;
    $display("test %s, busy %0d%%", test_name, busy_pct);
    // Give reset a falling edge, so a random start state is cleared at once
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    in_start = 1'b0;
    beat_valid = 1'b0;
    beat_data = '0;
    rsc_valid = 1'b0;
    rsc_cancel = 1'b0;
    rsc_buf = 1'b0;
    rsc_k = '0;
    rsc_filler = '0;
    rsc_f1 = '0;
    rsc_f2 = '0;
    in_start_buf = 1'b0;
    in_start_k = '0;
    in_start_filler = '0;
    in_start_crc_attach = 1'b0;
    in_start_crc24b = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "k40": begin
        list.push_back(make_job(0, 40, 0, 0, 0));
        list.push_back(make_job(1, 40, 15, 1, 0));
        list.push_back(make_job(2, 40, 7, 1, 1));
        list.push_back(make_job(3, 40, 39, 0, 0));
      end
      "k6144": begin
        list.push_back(make_job(0, 6144, 0, 0, 0));
        list.push_back(make_job(1, 6144, 63, 1, 1));
        list.push_back(make_job(2, 6144, 17, 1, 0));
        list.push_back(make_job(3, 6144, 40, 0, 0));
      end
      "crc": begin
        // The parity starts at every multiple of 8 within a word
        static int sizes [10] = '{88, 96, 104, 112, 120, 64, 72, 80, 528, 6144};
        static int n = 0;
        foreach (sizes[i]) begin
          for (int mode = 0; mode < 3; mode++) begin
            static int f;
            f = (sizes[i] > 200) ? 1 + 5 * i : i;
            list.push_back(make_job(n, sizes[i], f, mode != 0, mode == 2));
            n++;
          end
        end
      end
      default: begin
        for (int n = 0; n < count; n++) list.push_back(random_job(n));
      end
    endcase
    run_jobs(list);

    repeat (10) @(negedge clk);
    if (jobs_checked != list.size()) begin
      $error("%0d of %0d jobs checked", jobs_checked, list.size());
      errors++;
    end
    errors += u_rsc.u_enc_rsc_chk.failures;
    if (errors == 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
    else
      $display("TEST FAILED with %0d errors, %0d checker failures", errors, lgz_check_pkg::failures);
    $finish;
  end

endmodule
