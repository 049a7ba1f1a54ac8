// Encoder testbench

module tb_enc;
  `include "lgz_params.vh"
  `include "lgz_rec.vh"

  import "DPI-C" function void lgz_model_reset();
  import "DPI-C" function void lgz_model_mem_write8(
    int pasid,
    longint addr,
    int value
  );
  import "DPI-C" function int lgz_model_mem_read8(
    int pasid,
    longint addr
  );
  import "DPI-C" function void lgz_model_set_desc_word(
    int index,
    int value
  );
  import "DPI-C" function int lgz_model_run(
    int pasid,
    int wq
  );
  import "DPI-C" function int lgz_model_rec_word(int index);
  import "DPI-C" function int lgz_model_k_size(int index);
  import "DPI-C" function int lgz_model_qpp_f1(int k);
  import "DPI-C" function int lgz_model_qpp_f2(int k);

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int K_SIZES = 188;
  localparam int PASID = 77;
  localparam longint IN_BASE = 64'h0000_0010_0000_0000;
  localparam longint OUT_BASE = 64'h0000_0020_0000_0000;
  localparam longint JOB_STRIDE = 64'h1_0000;

  // Fault kinds injected by the stream models
  localparam int INJECT_NONE = 0;
  localparam int INJECT_IN_FAULT = 1;
  localparam int INJECT_IN_BUS = 2;
  localparam int INJECT_OUT_FAULT = 3;
  localparam int INJECT_OUT_BUS = 4;

  typedef struct {
    int n;
    int k;
    int f;
    bit crc_attach;
    bit crc24b;
    int e;
    int k0;
    int ncb;
    longint in_addr;
    longint out_addr;
    int in_len;
    int out_len;
    int inject;
    int inject_beat;
    int cycles;
    bit check_data;
    logic [DESC_W-1:0] desc;
  } job_t;

  logic clk;
  logic rst_n;
  int cycle;
  int errors = 0;
  int busy_pct = 0;
  int lat_min = 20;
  int lat_max = 40;
  string test_name;

  logic enc_start_valid;
  logic enc_start_ready;
  logic [JOB_W-1:0] enc_start_job;
  logic [DESC_W-1:0] enc_start_desc;
  logic [PASID_W-1:0] enc_start_pasid;
  logic enc_start_priv;
  logic enc_done_valid;
  logic [JOB_W-1:0] enc_done_job;
  logic [DMA_STATUS_W-1:0] enc_done_status;
  logic [7:0] enc_done_stream;
  logic [31:0] enc_done_cycles;
  logic [LEN_W-1:0] enc_done_bytes;
  logic [ADDR_W-1:0] enc_done_addr;
  logic enc_cancel;
  logic [JOB_W-1:0] enc_cancel_job;

  logic erd_cmd_valid;
  logic erd_cmd_ready;
  logic [PASID_W-1:0] erd_cmd_pasid;
  logic erd_cmd_priv;
  logic [ADDR_W-1:0] erd_cmd_addr;
  logic [LEN_W-1:0] erd_cmd_len;
  logic erd_rd_valid;
  logic erd_rd_ready;
  logic [BEAT_W-1:0] erd_rd_data;
  logic erd_rd_last;
  logic erd_done_valid;
  logic [DMA_STATUS_W-1:0] erd_done_status;
  logic [LEN_W-1:0] erd_done_bytes;
  logic [ADDR_W-1:0] erd_done_addr;
  logic erd_cancel;

  logic ewr_cmd_valid;
  logic ewr_cmd_ready;
  logic [PASID_W-1:0] ewr_cmd_pasid;
  logic ewr_cmd_priv;
  logic [ADDR_W-1:0] ewr_cmd_addr;
  logic [LEN_W-1:0] ewr_cmd_len;
  logic ewr_wr_valid;
  logic ewr_wr_ready;
  logic [BEAT_W-1:0] ewr_wr_data;
  logic ewr_done_valid;
  logic [DMA_STATUS_W-1:0] ewr_done_status;
  logic [LEN_W-1:0] ewr_done_bytes;
  logic [ADDR_W-1:0] ewr_done_addr;
  logic ewr_cancel;

  // Jobs by number, and the order the encoder holds them in
  job_t jobs[int];
  int held[$];
  int job_of_id[JOB_NUM];
  bit id_busy[JOB_NUM];
  int rd_order[$];
  int wr_order[$];
  int cancelled_at[int];
  int done_at[int];
  int reported = 0;
  int cancel_stage[5] = '{default: 0};
  int out_ok = 0;

  logic start_taken;
  int start_n;
  logic erd_cmd_fire;
  logic ewr_cmd_fire;
  logic [ADDR_W-1:0] erd_cmd_addr_q;
  logic [LEN_W-1:0] erd_cmd_len_q;
  logic [PASID_W-1:0] erd_cmd_pasid_q;
  logic erd_cmd_priv_q;
  logic [ADDR_W-1:0] ewr_cmd_addr_q;
  logic [LEN_W-1:0] ewr_cmd_len_q;
  logic [PASID_W-1:0] ewr_cmd_pasid_q;
  logic ewr_cmd_priv_q;
  logic rd_taken;
  logic wr_taken;
  logic [BEAT_W-1:0] wr_beat;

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
        $display("watchdog: %0d jobs reported, %0d held", reported, held.size());
        $display(
            "watchdog: input %0d (fill %0d), RSC %0d, output %0d, buffers %b, live %b ended %b",
            dut.in_state, dut.u_in.state, dut.u_rsc.state, dut.out_state, dut.buf_busy,
            dut.ctx_live, dut.ctx_ended);
        $fatal(1, "watchdog: no result after %0d cycles", cycle);
      end
    end
  end

  lgz_enc dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .enc_start_valid(enc_start_valid),
      .enc_start_ready(enc_start_ready),
      .enc_start_job  (enc_start_job),
      .enc_start_desc (enc_start_desc),
      .enc_start_pasid(enc_start_pasid),
      .enc_start_priv (enc_start_priv),
      .enc_done_valid (enc_done_valid),
      .enc_done_job   (enc_done_job),
      .enc_done_status(enc_done_status),
      .enc_done_stream(enc_done_stream),
      .enc_done_cycles(enc_done_cycles),
      .enc_done_bytes (enc_done_bytes),
      .enc_done_addr  (enc_done_addr),
      .enc_cancel     (enc_cancel),
      .enc_cancel_job (enc_cancel_job),
      .erd_cmd_valid  (erd_cmd_valid),
      .erd_cmd_ready  (erd_cmd_ready),
      .erd_cmd_pasid  (erd_cmd_pasid),
      .erd_cmd_priv   (erd_cmd_priv),
      .erd_cmd_addr   (erd_cmd_addr),
      .erd_cmd_len    (erd_cmd_len),
      .erd_rd_valid   (erd_rd_valid),
      .erd_rd_ready   (erd_rd_ready),
      .erd_rd_data    (erd_rd_data),
      .erd_rd_last    (erd_rd_last),
      .erd_done_valid (erd_done_valid),
      .erd_done_status(erd_done_status),
      .erd_done_bytes (erd_done_bytes),
      .erd_done_addr  (erd_done_addr),
      .erd_done_pr    (2'd0),
      .erd_pr_wait    (1'b0),
      .erd_cancel     (erd_cancel),
      .ewr_cmd_valid  (ewr_cmd_valid),
      .ewr_cmd_ready  (ewr_cmd_ready),
      .ewr_cmd_pasid  (ewr_cmd_pasid),
      .ewr_cmd_priv   (ewr_cmd_priv),
      .ewr_cmd_addr   (ewr_cmd_addr),
      .ewr_cmd_len    (ewr_cmd_len),
      .ewr_wr_valid   (ewr_wr_valid),
      .ewr_wr_ready   (ewr_wr_ready),
      .ewr_wr_data    (ewr_wr_data),
      .ewr_done_valid (ewr_done_valid),
      .ewr_done_status(ewr_done_status),
      .ewr_done_bytes (ewr_done_bytes),
      .ewr_done_addr  (ewr_done_addr),
      .ewr_done_pr    (2'd0),
      .ewr_pr_wait    (1'b0),
      .ewr_cancel     (ewr_cancel)
  );

  function automatic bit coin();
    return ($urandom_range(99) < busy_pct);
  endfunction

  function automatic int latency();
    return $urandom_range(lat_max, lat_min);
  endfunction

  // Size the circular buffer as the specification does
  function automatic int kpi_of(int k);
    return 32 * ((k + 4 + 31) / 32);
  endfunction

  // Build a job, fill its payload and run it through the model
  function automatic job_t make_job(int n, int k, int f, int crc_mode, int e, int k0, int ncb,
                                    int inject, int f1 = -1, int f2 = -1);
    job_t j;
    int payload;
    int status;
    int words[16];
    j.n = n;
    j.k = k;
    j.f = f;
    j.crc_attach = (crc_mode != 0);
    j.crc24b = (crc_mode == 2);
    j.e = e;
    j.ncb = ncb;
    j.k0 = k0;
    j.in_addr = IN_BASE + n * JOB_STRIDE + $urandom_range(63);
    j.out_addr = OUT_BASE + n * JOB_STRIDE + $urandom_range(63);
    payload = k - f - (j.crc_attach ? 24 : 0);
    j.in_len = (payload + 7) / 8;
    j.out_len = (e + 7) / 8;
    j.inject = inject;
    j.inject_beat = $urandom_range((j.in_len + 63) / 64 - 1);
    for (int i = 0; i < j.in_len; i++)
    lgz_model_mem_write8(PASID, j.in_addr + i, $urandom_range(255));
    words = '{default: 0};
    words[0] = 32'h02 | (int'(j.crc24b) << 20) | (int'(j.crc_attach) << 21);
    // H and W are not read by an encode job; valid values keep the model's checks quiet
    words[1] = k | (f << 16) | (8 << 24);
    // Coefficients that are not a QPP leave the output undefined
    j.check_data = (f1 < 0);
    if (f1 < 0) f1 = lgz_model_qpp_f1(k);
    if (f2 < 0) f2 = lgz_model_qpp_f2(k);
    words[2]  = f1 | (f2 << 16);
    words[3]  = e | (32 << 24);
    words[4]  = k0 | (ncb << 16);
    words[6]  = n;
    words[8]  = j.in_addr[31:0];
    words[9]  = j.in_addr[63:32];
    words[12] = j.out_addr[31:0];
    words[13] = j.out_addr[63:32];
    words[14] = 32'h3000_0000 + n * 64;
    for (int i = 0; i < 16; i++) begin
      lgz_model_set_desc_word(i, words[i]);
      j.desc[32*i+:32] = words[i];
    end
    status = lgz_model_run(PASID, 0);
    if (status != 0) begin
      $error("job %0d: the model refused K=%0d F=%0d E=%0d k0=%0d Ncb=%0d (status %0d word0 %h)",
             n, k, f, e, k0, ncb, status, lgz_model_rec_word(0));
      errors++;
    end
    if (lgz_model_rec_word(1) != j.out_len) begin
      $error("job %0d: model bytes %0d, expected %0d", n, lgz_model_rec_word(1), j.out_len);
      errors++;
    end
    j.cycles = lgz_model_rec_word(4);
    return j;
  endfunction

  // Any valid encode job
  function automatic job_t random_job(int n, int inject);
    int k = lgz_model_k_size($urandom_range(K_SIZES - 1));
    int crc_mode = $urandom_range(2);
    int f_max = crc_mode != 0 ? ((k - 25 < 63) ? k - 25 : 63) : 63;
    int f = ($urandom_range(2) == 0) ? 0 : $urandom_range(f_max);
    int kpi = kpi_of(k);
    int ncb_min = kpi + 64;
    int ncb = $urandom_range(3 * kpi, ncb_min > 3 * kpi ? 3 * kpi : ncb_min);
    int e;
    case ($urandom_range(
        3
    ))
      0: e = $urandom_range(k - 1 > 1 ? k - 1 : 1, 1);
      1: e = $urandom_range(3 * k, k);
      2: e = $urandom_range(4 * ncb, ncb + 1);
      default: e = $urandom_range(200, 1);
    endcase
    return make_job(n, k, f, crc_mode, e, $urandom_range(ncb - 1), ncb, inject);
  endfunction

  // Hand out job numbers in turn over the whole range. This draws no
  // random number, so the tests keep their stimulus.
  int next_id = 0;
  function automatic int free_id();
    for (int i = 0; i < JOB_NUM; i++) begin
      int id = (next_id + i) % JOB_NUM;
      if (!id_busy[id]) begin
        next_id = (id + 1) % JOB_NUM;
        return id;
      end
    end
    return -1;
  endfunction

  // Start a job under a free job number, as the job unit would
  task automatic start(job_t j, bit at_once = 0);
    int id = -1;
    if (at_once) begin
      id = free_id();
    end else begin
      do begin
        @(negedge clk);
        id = free_id();
      end while (id < 0 || !rst_n);
      while (coin()) @(negedge clk);
    end
    id_busy[id] = 1;
    job_of_id[id] = j.n;
    jobs[j.n] = j;
    enc_start_valid <= 1'b1;
    enc_start_job   <= id[JOB_W-1:0];
    enc_start_desc  <= j.desc;
    enc_start_pasid <= PASID;
    enc_start_priv  <= j.n[0];
    start_n = j.n;
    do @(negedge clk); while (!start_taken);
    enc_start_valid <= 1'b0;
  endtask

  // Record the handshakes at the clock edge
  always @(posedge clk) begin
    start_taken <= enc_start_valid && enc_start_ready;
    if (enc_start_valid && enc_start_ready) begin
      held.push_back(start_n);
      rd_order.push_back(start_n);
    end
    erd_cmd_fire <= erd_cmd_valid && erd_cmd_ready;
    erd_cmd_addr_q <= erd_cmd_addr;
    erd_cmd_len_q <= erd_cmd_len;
    erd_cmd_pasid_q <= erd_cmd_pasid;
    erd_cmd_priv_q <= erd_cmd_priv;
    ewr_cmd_fire <= ewr_cmd_valid && ewr_cmd_ready;
    ewr_cmd_addr_q <= ewr_cmd_addr;
    ewr_cmd_len_q <= ewr_cmd_len;
    ewr_cmd_pasid_q <= ewr_cmd_pasid;
    ewr_cmd_priv_q <= ewr_cmd_priv;
  end

  // Input stream: data from the model's memory after a latency
  initial begin
    erd_cmd_ready = 1'b0;
    erd_rd_valid = 1'b0;
    erd_rd_data = '0;
    erd_rd_last = 1'b0;
    erd_done_valid = 1'b0;
    erd_done_status = DMA_OK;
    erd_done_bytes = '0;
    erd_done_addr = '0;
    forever begin
      job_t j;
      int   beats;
      int   beat;
      int   status;
      bit   cut;
      @(negedge clk);
      erd_cmd_ready <= !coin();
      if (!erd_cmd_fire || !rst_n) continue;
      erd_cmd_ready <= 1'b0;
      if (rd_order.size() == 0) begin
        $error("input stream opened with no job waiting");
        errors++;
        continue;
      end
      j = jobs[rd_order.pop_front()];
      wr_order.push_back(j.n);
      if (erd_cmd_addr_q !== j.in_addr || erd_cmd_len_q !== j.in_len || erd_cmd_pasid_q !== PASID ||
          erd_cmd_priv_q !== j.n[0]) begin
        $error("job %0d: input command addr %h len %0d, expected %h %0d", j.n, erd_cmd_addr_q,
               erd_cmd_len_q, j.in_addr, j.in_len);
        errors++;
      end
      beats  = (j.in_len + 63) / 64;
      status = DMA_OK;
      repeat (latency()) begin
        @(negedge clk);
        if (erd_cancel || !rst_n) break;
      end
      beat = 0;
      cut  = 0;
      while (beat < beats) begin
        automatic logic [BEAT_W-1:0] data = '0;
        if (!rst_n) break;
        if (erd_cancel) begin
          status = DMA_CANCELLED;
          break;
        end
        if ((j.inject == INJECT_IN_FAULT || j.inject == INJECT_IN_BUS) && beat == j.inject_beat) begin
          status = (j.inject == INJECT_IN_FAULT) ? DMA_FAULT : DMA_BUS_ERROR;
          break;
        end
        if (coin()) begin
          erd_rd_valid <= 1'b0;
          @(negedge clk);
          continue;
        end
        for (int i = 0; i < 64; i++) begin
          if (beat * 64 + i < j.in_len)
            data[8*i+:8] = lgz_model_mem_read8(PASID, j.in_addr + beat * 64 + i);
        end
        erd_rd_valid <= 1'b1;
        erd_rd_data  <= data;
        erd_rd_last  <= (beat == beats - 1);
        do begin
          @(negedge clk);
          if (erd_cancel || !rst_n) cut = 1;
        end while (!rd_taken && !cut);
        if (cut) begin
          status = DMA_CANCELLED;
          break;
        end
        beat++;
      end
      erd_rd_valid <= 1'b0;
      erd_rd_last  <= 1'b0;
      if (!rst_n) continue;
      repeat ($urandom_range(4)) @(negedge clk);
      erd_done_valid  <= 1'b1;
      erd_done_status <= status[DMA_STATUS_W-1:0];
      erd_done_bytes  <= (status == DMA_OK) ? j.in_len : (status == DMA_FAULT) ? beat * 64 : 0;
      erd_done_addr   <= (status == DMA_FAULT) ? j.in_addr + beat * 64 + 7 : 0;
      if (status != DMA_OK)
        $display("[%0d] job %0d input stream ends with status %0d", cycle, j.n, status);
      @(negedge clk);
      erd_done_valid <= 1'b0;
    end
  end

  always @(posedge clk) rd_taken <= erd_rd_valid && erd_rd_ready && !erd_cancel;

  // Output stream: collect the bytes, end with its B responses after a latency
  initial begin
    ewr_cmd_ready = 1'b0;
    ewr_wr_ready = 1'b0;
    ewr_done_valid = 1'b0;
    ewr_done_status = DMA_OK;
    ewr_done_bytes = '0;
    ewr_done_addr = '0;
    forever begin
      job_t j;
      int beats;
      int beat;
      int status;
      int mismatches;
      byte unsigned seen[];
      @(negedge clk);
      ewr_cmd_ready <= !coin();
      if (!ewr_cmd_fire || !rst_n) continue;
      ewr_cmd_ready <= 1'b0;
      while (wr_order.size() > 0 && !(ewr_cmd_addr_q === jobs[wr_order[0]].out_addr)) begin
        void'(wr_order.pop_front());
      end
      if (wr_order.size() == 0) begin
        $error("output stream opened for an unknown job at %h", ewr_cmd_addr_q);
        errors++;
        continue;
      end
      j = jobs[wr_order.pop_front()];
      if (ewr_cmd_len_q !== j.out_len || ewr_cmd_pasid_q !== PASID || ewr_cmd_priv_q !== j.n[0]) begin
        $error("job %0d: output command len %0d, expected %0d", j.n, ewr_cmd_len_q, j.out_len);
        errors++;
      end
      beats  = (j.out_len + 63) / 64;
      seen   = new[j.out_len];
      status = DMA_OK;
      beat   = 0;
      while (beat < beats && rst_n) begin
        if (ewr_cancel) begin
          status = DMA_CANCELLED;
          break;
        end
        ewr_wr_ready <= !coin();
        @(negedge clk);
        if (wr_taken) begin
          for (int i = 0; i < 64; i++)
          if (beat * 64 + i < j.out_len) seen[beat*64+i] = wr_beat[8*i+:8];
          beat++;
        end
      end
      ewr_wr_ready <= 1'b0;
      if (!rst_n) continue;
      if (j.inject == INJECT_OUT_FAULT) status = DMA_FAULT;
      if (j.inject == INJECT_OUT_BUS) status = DMA_BUS_ERROR;
      repeat (latency()) @(negedge clk);
      mismatches = 0;
      if (status == DMA_OK && j.check_data) begin
        for (int i = 0; i < j.out_len; i++) begin
          automatic int expected = lgz_model_mem_read8(PASID, j.out_addr + i);
          if (seen[i] != expected[7:0]) begin
            if (mismatches < 5)
              $error("job %0d: output byte %0d is %h, model %h", j.n, i, seen[i], expected[7:0]);
            mismatches++;
          end
        end
        errors += mismatches;
        out_ok++;
      end
      ewr_done_valid  <= 1'b1;
      ewr_done_status <= status[DMA_STATUS_W-1:0];
      ewr_done_bytes  <= (status == DMA_OK) ? j.out_len : (status == DMA_FAULT) ? 128 : 0;
      ewr_done_addr   <= (status == DMA_FAULT) ? j.out_addr + 128 : 0;
      $display(
          "[%0d] job %0d output stream ends with status %0d, %0d bytes checked, %0d mismatches",
          cycle, j.n, status, (status == DMA_OK && j.check_data) ? j.out_len : 0, mismatches);
      @(negedge clk);
      ewr_done_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    wr_taken <= ewr_wr_valid && ewr_wr_ready && !ewr_cancel;
    wr_beat  <= ewr_wr_data;
  end

  // Check every report against the job it should belong to
  always @(posedge clk) begin
    if (rst_n && enc_done_valid) begin
      int n;
      job_t j;
      int exp_status;
      int exp_stream;
      longint exp_bytes;
      longint exp_addr;
      int exp_cycles;
      bit either;
      if (held.size() == 0) begin
        $error("report for job %0d with no job held", enc_done_job);
        errors++;
      end else begin
        n = held.pop_front();
        j = jobs[n];
        either = 0;
        exp_stream = 0;
        exp_bytes = j.out_len;
        exp_addr = 0;
        exp_cycles = j.cycles;
        exp_status = DMA_OK;
        case (j.inject)
          INJECT_IN_FAULT, INJECT_OUT_FAULT: begin
            exp_status = DMA_FAULT;
            exp_stream = (j.inject == INJECT_IN_FAULT) ? STREAM_INPUT : STREAM_OUTPUT;
            exp_bytes = (j.inject == INJECT_IN_FAULT) ? j.inject_beat * 64 : 128;
            exp_addr = (j.inject == INJECT_IN_FAULT) ? j.in_addr + j.inject_beat * 64 + 7 :
                j.out_addr + 128;
            exp_cycles = 0;
          end
          INJECT_IN_BUS, INJECT_OUT_BUS: begin
            exp_status = DMA_BUS_ERROR;
            exp_stream = (j.inject == INJECT_IN_BUS) ? STREAM_INPUT : STREAM_OUTPUT;
            exp_bytes  = 0;
            exp_cycles = 0;
          end
          default: ;
        endcase
        if (cancelled_at.exists(n)) begin
          // A cancel raised in the cycle of the report may come too late
          either = (cycle - cancelled_at[n] <= 2);
          if (!either || enc_done_status == DMA_CANCELLED) begin
            exp_status = DMA_CANCELLED;
            exp_stream = 0;
            exp_bytes  = 0;
            exp_addr   = 0;
            exp_cycles = 0;
          end
        end
        if (enc_done_job !== job_of_id_q(
                n
            ) || enc_done_status !== exp_status[1:0] || enc_done_stream !== exp_stream[7:0] ||
                enc_done_bytes !== exp_bytes[31:0] || enc_done_addr !== exp_addr ||
                enc_done_cycles !== exp_cycles) begin
          $error(
              "job %0d: report id %0d status %0d stream %0d bytes %0d addr %h cycles %0d, expected id %0d status %0d stream %0d bytes %0d addr %h cycles %0d",
              n, enc_done_job, enc_done_status, enc_done_stream, enc_done_bytes, enc_done_addr,
              enc_done_cycles, job_of_id_q(n), exp_status, exp_stream, exp_bytes, exp_addr,
              exp_cycles);
          errors++;
        end
        done_at[n] = cycle;
        reported++;
        id_busy[enc_done_job] = 0;
      end
    end
  end

  function automatic int job_of_id_q(int n);
    for (int i = 0; i < JOB_NUM; i++) if (id_busy[i] && job_of_id[i] == n) return i;
    return -1;
  endfunction

  // Where the encoder holds a job: input, filled buffer, RSC pair, output, done
  function automatic int stage_of(int id);
    if (dut.in_state != 0 && dut.in_job == id) return 0;
    if (dut.u_rsc.state != 0 && dut.rsc_job == id) return 2;
    if ((dut.out_state == 1 || dut.out_state == 2 || dut.out_state == 3) && dut.out_job == id)
      return 3;
    if (dut.ctx_ended[id]) return 4;
    return 1;
  endfunction

  // Whether a stage holds a job, and which
  function automatic bit stage_busy(int stage);
    case (stage)
      0: return dut.in_state != 0 && id_busy[dut.in_job] && !dut.ctx_ended[dut.in_job];
      1: return dut.full_valid && id_busy[dut.full_job];
      2: return dut.u_rsc.state != 0 && id_busy[dut.rsc_job];
      default: return dut.out_state == 2 && id_busy[dut.out_job];
    endcase
  endfunction

  function automatic int stage_job(int stage);
    case (stage)
      0: return dut.in_job;
      1: return dut.full_job;
      2: return dut.rsc_job;
      default: return dut.out_job;
    endcase
  endfunction

  // Cancel one held job at a time, as the job unit does, until it is reported
  task automatic cancel_job(int n, int delay);
    int id;
    repeat (delay) @(negedge clk);
    id = job_of_id_q(n);
    if (id < 0 || done_at.exists(n)) return;
    enc_cancel <= 1'b1;
    enc_cancel_job <= id[JOB_W-1:0];
    cancelled_at[n] = cycle;
    cancel_stage[stage_of(id)]++;
    $display("[%0d] cancel job %0d (id %0d) in stage %0d", cycle, n, id, stage_of(id));
    while (!done_at.exists(n)) @(negedge clk);
    enc_cancel <= 1'b0;
  endtask

  task automatic wait_all(int count);
    while (reported < count) @(negedge clk);
  endtask

  // Time of a job alone, from the RSC pair's take to the last output word
  int rsc_take_at = 0;
  int last_word_at = 0;
  always @(posedge clk) begin
    if (rst_n && dut.rsc_take) rsc_take_at <= cycle;
    if (rst_n && dut.om_take && dut.om_last) last_word_at <= cycle;
  end

  // Run each job alone and compare its reported cycles with its time. The
  // set-up, pipeline and stream latencies of both stages and the rounding
  // of each stretch of a walk from the store are not charged, so the report
  // may fall short by COST_SLACK cycles and 1/32 of the time.
  localparam int COST_SLACK = 64;
  task automatic run_alone(job_t list[$]);
    int worst = -(1 << 30);
    foreach (list[i]) begin
      int base = reported;
      int measured;
      int charged;
      start(list[i]);
      wait_all(base + 1);
      measured = last_word_at - rsc_take_at + 1;
      charged = enc_done_cycles;
      $display("cost: job %0d K=%0d F=%0d E=%0d Ncb=%0d k0=%0d: %0d cycles measured, %0d reported",
               list[i].n, list[i].k, list[i].f, list[i].e, list[i].ncb, list[i].k0, measured,
               charged);
      if (measured - charged - measured / 32 > worst) worst = measured - charged - measured / 32;
      if (measured > charged + COST_SLACK + measured / 32) begin
        $error("cost: job %0d took %0d cycles, %0d more than its reported %0d", list[i].n,
               measured, measured - charged, charged);
        errors++;
      end
    end
    $display(
        "cost: %0d jobs, the largest shortfall of a report beyond 1/32 of the time is %0d cycles (limit %0d)",
        list.size(), worst, COST_SLACK);
  endtask

  // Run a list of jobs back to back
  task automatic run_list(job_t list[$]);
    int base = reported;
    foreach (list[i]) start(list[i]);
    wait_all(base + list.size());
  endtask

  // Reset in the middle of traffic, then check that jobs run again
  task automatic reset_pulse();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    held.delete();
    rd_order.delete();
    wr_order.delete();
    for (int i = 0; i < JOB_NUM; i++) id_busy[i] = 0;
    enc_start_valid <= 1'b0;
    enc_cancel <= 1'b0;
    rst_n = 1'b1;
  endtask

  initial begin
    job_t list  [$];
    int   count;
    int   n;
    lgz_model_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("busy=%d", busy_pct)) busy_pct = 0;
    if (!$value$plusargs("jobs=%d", count)) count = 24;
    $display("test %s, busy %0d%%, stream latency %0d to %0d", test_name, busy_pct, lat_min,
             lat_max);
    // Give reset a falling edge, so a random start state is cleared at once
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    enc_start_valid = 1'b0;
    enc_start_job = '0;
    enc_start_desc = '0;
    enc_start_pasid = '0;
    enc_start_priv = 1'b0;
    enc_cancel = 1'b0;
    enc_cancel_job = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    n = 0;

    case (test_name)
      // Smallest block with every CRC mode, then E below K and beyond Ncb
      "k40": begin
        list.push_back(make_job(n++, 40, 0, 0, 132, 0, 132, INJECT_NONE));
        list.push_back(make_job(n++, 40, 8, 1, 100, 5, 132, INJECT_NONE));
        list.push_back(make_job(n++, 40, 15, 2, 30, 50, 132, INJECT_NONE));
        list.push_back(make_job(n++, 40, 3, 0, 1000, 131, 132, INJECT_NONE));
        list.push_back(make_job(n++, 40, 0, 2, 1, 0, 70, INJECT_NONE));
        run_list(list);
      end
      // Largest block with filler and every CRC mode
      "k6144": begin
        list.push_back(make_job(n++, 6144, 63, 0, 18444, 0, 18528, INJECT_NONE));
        list.push_back(make_job(n++, 6144, 40, 1, 5000, 7000, 18528, INJECT_NONE));
        list.push_back(make_job(n++, 6144, 17, 2, 40000, 18527, 18528, INJECT_NONE));
        list.push_back(make_job(n++, 6144, 0, 1, 12000, 300, 12500, INJECT_NONE));
        list.push_back(make_job(n++, 40, 15, 2, 140, 1, 132, INJECT_NONE));
        list.push_back(make_job(n++, 6144, 63, 2, 18444, 9264, 18528, INJECT_NONE));
        run_list(list);
      end
      // Faults and bus errors on both streams, between good jobs
      "fault": begin
        for (int i = 0; i < count; i++) begin
          automatic int inject = (i % 3 == 1) ? 1 + $urandom_range(3) : INJECT_NONE;
          list.push_back(random_job(n++, inject));
        end
        run_list(list);
      end
      // Cancels at random points of a job's life
      "cancel": begin
        int base;
        int aimed = 0;
        for (int i = 0; i < count; i++) list.push_back(random_job(n++, INJECT_NONE));
        base = reported;
        fork
          run_list(list);
          begin
            while (reported < base + list.size()) begin
              int aim;
              int waited;
              repeat ($urandom_range(300)) @(negedge clk);
              // Aim at each stage once, then at a chosen stage half of the
              // time, since some stages are brief
              aim = (aimed < 4) ? aimed : $urandom_range(7);
              aimed++;
              waited = 0;
              if (aim < 4) begin
                while (waited < 3000 && reported < base + list.size() &&
                       !(held.size() > 0 && stage_busy(
                    aim
                ))) begin
                  @(negedge clk);
                  waited++;
                end
                if (held.size() > 0 && stage_busy(aim)) cancel_job(job_of_id[stage_job(aim)], 0);
              end else if (held.size() > 0) begin
                cancel_job(held[$urandom_range(held.size()-1)], 0);
              end
            end
          end
        join
        $display(
            "cancels: %0d in the input stage, %0d waiting for the RSC pair, %0d in the RSC pair, %0d in the output stage, %0d after their output",
            cancel_stage[0], cancel_stage[1], cancel_stage[2], cancel_stage[3], cancel_stage[4]);
        for (int stage = 0; stage < 4; stage++) begin
          if (cancel_stage[stage] == 0) begin
            $error("no cancel reached stage %0d", stage);
            errors++;
          end
        end
      end
      // Coefficients that map two lanes to one bank, between good jobs
      "badqpp": begin
        list.push_back(make_job(n++, 6144, 0, 1, 18444, 0, 18528, INJECT_NONE, 2, 3));
        list.push_back(make_job(n++, 40, 0, 0, 132, 0, 132, INJECT_NONE));
        list.push_back(make_job(n++, 1024, 5, 2, 3000, 77, 3168, INJECT_NONE, 31, 65));
        list.push_back(make_job(n++, 1024, 5, 2, 3000, 77, 3168, INJECT_NONE));
        list.push_back(make_job(n++, 6144, 63, 0, 5000, 100, 18528, INJECT_NONE, 6143, 6143));
        list.push_back(make_job(n++, 6144, 63, 0, 5000, 100, 18528, INJECT_NONE));
        run_list(list);
      end
      // Reset in mid-traffic, then a clean run
      "reset": begin
        int base;
        for (int i = 0; i < 6; i++) list.push_back(random_job(n++, INJECT_NONE));
        fork
          begin
            foreach (list[i]) start(list[i]);
          end
          begin
            repeat ($urandom_range(3000, 500)) @(negedge clk);
          end
        join_any
        disable fork;
        reset_pulse();
        $display("[%0d] reset in mid-traffic", cycle);
        list.delete();
        for (int i = 0; i < 6; i++) list.push_back(random_job(n++, INJECT_NONE));
        base = reported;
        // Offer the first job in the first cycle after reset
        start(list[0], 1);
        for (int i = 1; i < 6; i++) start(list[i]);
        wait_all(base + 6);
      end
      // Reported cycles against the time of each job alone: small matrices
      // with E beyond the non-NULL positions, then normal jobs
      "cost": begin
        list.push_back(make_job(n++, 40, 39, 0, 5000, 3, 17, INJECT_NONE));
        list.push_back(make_job(n++, 40, 0, 0, 5000, 9, 17, INJECT_NONE));
        list.push_back(make_job(n++, 40, 39, 0, 17, 16, 17, INJECT_NONE));
        list.push_back(make_job(n++, 40, 30, 0, 2000, 0, 12, INJECT_NONE));
        list.push_back(make_job(n++, 40, 0, 0, 131071, 0, 192, INJECT_NONE));
        list.push_back(make_job(n++, 528, 20, 1, 60000, 1000, 1632, INJECT_NONE));
        list.push_back(make_job(n++, 1008, 0, 2, 131071, 0, 3072, INJECT_NONE));
        list.push_back(make_job(n++, 1008, 7, 0, 1495, 700, 1500, INJECT_NONE));
        list.push_back(make_job(n++, 1984, 0, 1, 131071, 1, 6048, INJECT_NONE));
        list.push_back(make_job(n++, 1984, 40, 0, 131071, 4031, 6048, INJECT_NONE));
        list.push_back(make_job(n++, 40, 0, 0, 100, 0, 132, INJECT_NONE));
        list.push_back(make_job(n++, 40, 8, 1, 132, 131, 132, INJECT_NONE));
        list.push_back(make_job(n++, 1024, 5, 2, 3000, 77, 3168, INJECT_NONE));
        list.push_back(make_job(n++, 2016, 0, 0, 131071, 0, 6144, INJECT_NONE));
        list.push_back(make_job(n++, 6144, 0, 1, 18444, 386, 18528, INJECT_NONE));
        list.push_back(make_job(n++, 6144, 63, 0, 131071, 18527, 18528, INJECT_NONE));
        for (int i = 0; i < 8; i++) list.push_back(random_job(n++, INJECT_NONE));
        run_alone(list);
      end
      // Back-to-back K=6144 rate 1/3 jobs, measured in the steady state
      "throughput": begin
        int first;
        int last;
        for (int i = 0; i < 20; i++) begin
          list.push_back(make_job(n++, 6144, 0, 1, 18444, $urandom_range(18527), 18528, INJECT_NONE
                         ));
        end
        first = cycle;
        run_list(list);
        last = done_at[list[19].n];
        $display(
            "throughput: 20 jobs in %0d cycles, %0d cycles per job from the 5th to the 20th report (limit 900)",
            last - first, (last - done_at[list[4].n]) / 15);
        if ((last - done_at[list[4].n]) > 15 * 900) begin
          $error("throughput: %0d cycles per job in the steady state, above 900",
                 (last - done_at[list[4].n]) / 15);
          errors++;
        end
      end
      default: begin
        for (int i = 0; i < count; i++) list.push_back(random_job(n++, INJECT_NONE));
        run_list(list);
      end
    endcase

    repeat (20) @(negedge clk);
    if (held.size() != 0) begin
      $error("%0d jobs never reported", held.size());
      errors++;
    end
    errors += dut.u_enc_chk.failures + dut.u_rsc.u_enc_rsc_chk.failures;
    $display("%0d jobs reported, %0d outputs checked against the model", reported, out_ok);
    if (errors == 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
    else
      $display("TEST FAILED with %0d errors, %0d checker failures", errors, lgz_check_pkg::failures);
    $finish;
  end

endmodule
