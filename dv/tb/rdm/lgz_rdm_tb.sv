// Rate dematcher testbench

module lgz_rdm_tb;
  `include "lgz_params.vh"
  `include "lgz_desc.vh"
  `include "lgz_rec.vh"

  import "DPI-C" function void lgz_model_reset();
  import "DPI-C" function void lgz_model_mem_write8(
    input int pasid,
    input longint addr,
    input int value
  );
  import "DPI-C" function int lgz_model_mem_read8(
    input int pasid,
    input longint addr
  );
  import "DPI-C" function void lgz_model_set_desc_word(
    input int index,
    input int value
  );
  import "DPI-C" function int lgz_model_validate();
  import "DPI-C" function int lgz_model_run(
    input int pasid,
    input int wq
  );
  import "DPI-C" function int lgz_model_llr(
    input int stream,
    input int pos
  );
  import "DPI-C" function int lgz_model_lanes();

  localparam int WATCHDOG = 400000;
  localparam longint IN_BASE = 64'h0000_0001_0000_0000;
  localparam longint HARQ_BASE = 64'h0000_0002_0000_0000;
  localparam longint OUT_BASE = 64'h0000_0003_0000_0000;
  localparam longint REC_BASE = 64'h0000_0004_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Drive the reset low before the first clock edge, so random start values clear at once
  initial begin
    #1 rst_n = 1'b0;
    #1 forever #1 clk = !clk;
  end

  // Job interface
  logic rdm_start_valid = 1'b0;
  logic rdm_start_ready;
  logic [JOB_W-1:0] rdm_start_job = '0;
  logic rdm_start_buf = 1'b0;
  logic [DESC_W-1:0] rdm_start_desc = '0;
  logic [PASID_W-1:0] rdm_start_pasid = '0;
  logic rdm_start_priv = 1'b0;
  logic rdm_done_valid;
  logic [JOB_W-1:0] rdm_done_job;
  logic [DMA_STATUS_W-1:0] rdm_done_status;
  logic [7:0] rdm_done_stream;
  logic [LEN_W-1:0] rdm_done_bytes;
  logic [ADDR_W-1:0] rdm_done_addr;
  logic rdm_cancel = 1'b0;
  logic [JOB_W-1:0] rdm_cancel_job = '0;
  logic [PR_OUT_W-1:0] rdm_done_pr;
  logic rdm_pr_wait;
  logic init_done;
  logic inw_valid;
  logic inw_buf;
  logic [1:0] inw_sel;
  logic [ROW_W-1:0] inw_row;
  logic [255:0] inw_data;
  logic tail_valid;
  logic tail_buf;
  logic [95:0] tail_data;

  // Stream ports
  logic rin_cmd_valid, rin_cmd_ready;
  logic [PASID_W-1:0] rin_cmd_pasid;
  logic rin_cmd_priv;
  logic [ADDR_W-1:0] rin_cmd_addr;
  logic [LEN_W-1:0] rin_cmd_len;
  logic rin_cmd_block;
  logic rin_rd_valid, rin_rd_ready, rin_rd_last;
  logic [BEAT_W-1:0] rin_rd_data;
  logic rin_done_valid;
  logic [DMA_STATUS_W-1:0] rin_done_status;
  logic [LEN_W-1:0] rin_done_bytes;
  logic [ADDR_W-1:0] rin_done_addr;
  logic [PR_OUT_W-1:0] rin_done_pr;
  logic rin_pr_wait = 1'b0;
  logic rin_cancel;
  logic hrd_cmd_valid, hrd_cmd_ready;
  logic [PASID_W-1:0] hrd_cmd_pasid;
  logic hrd_cmd_priv;
  logic [ADDR_W-1:0] hrd_cmd_addr;
  logic [LEN_W-1:0] hrd_cmd_len;
  logic hrd_cmd_block;
  logic hrd_rd_valid, hrd_rd_ready, hrd_rd_last;
  logic [BEAT_W-1:0] hrd_rd_data;
  logic hrd_done_valid;
  logic [DMA_STATUS_W-1:0] hrd_done_status;
  logic [LEN_W-1:0] hrd_done_bytes;
  logic [ADDR_W-1:0] hrd_done_addr;
  logic [PR_OUT_W-1:0] hrd_done_pr;
  logic hrd_pr_wait = 1'b0;
  logic hrd_cancel;
  logic hwr_cmd_valid, hwr_cmd_ready;
  logic [PASID_W-1:0] hwr_cmd_pasid;
  logic hwr_cmd_priv;
  logic [ADDR_W-1:0] hwr_cmd_addr;
  logic [LEN_W-1:0] hwr_cmd_len;
  logic hwr_cmd_block;
  logic hwr_wr_valid, hwr_wr_ready;
  logic [BEAT_W-1:0] hwr_wr_data;
  logic hwr_done_valid;
  logic [DMA_STATUS_W-1:0] hwr_done_status;
  logic [LEN_W-1:0] hwr_done_bytes;
  logic [ADDR_W-1:0] hwr_done_addr;
  logic [PR_OUT_W-1:0] hwr_done_pr;
  logic hwr_pr_wait = 1'b0;
  logic hwr_cancel;

  lgz_rdm u_dut (.*);

  // Test settings
  int busy_pct;
  int rin_fault_beat;
  int hrd_fault_beat;
  int hwr_fault_beat;
  int rin_fault_pr;
  int hrd_fault_pr;
  int hwr_fault_pr;
  bit pr_wait_random = 1'b0;
  int hwr_done_wait;
  int hrd_done_wait;
  int hrd_last_wait;
  bit hrd_last_page;
  bit hrd_done_with_rin;
  int errors;
  longint cycle;
  string test_name;

  // Host copy of the HARQ images, keyed by PASID and address
  byte harq_image[longint];
  byte hwr_image[longint];

  function automatic longint image_key(int pasid, longint addr);
    return (longint'(pasid) << 40) + addr;
  endfunction
  int hwr_bytes_seen;
  int hwr_streams;

  // Captured input-buffer rows
  logic [255:0] row_data[2][4][ROWS];
  bit row_written[2][4][ROWS];
  logic [95:0] tail_seen[2];
  bit tail_written[2];

  // Count cycles
  always @(posedge clk) cycle <= cycle + 1;

  // Note when folding starts
  longint fold_cycle;
  longint job_first;
  longint release_cycle;
  always @(posedge clk) begin
    if (u_dut.fold_start) fold_cycle <= cycle;
  end

  initial begin
    cycle = 0;
    #(WATCHDOG * 2);
    $fatal(1, "watchdog: no end after %0d cycles in test %s", WATCHDOG, test_name);
  end

  function automatic bit coin();
    return ($urandom_range(99) < busy_pct);
  endfunction

  // Job description
  typedef struct {
    int k;
    int f;
    int e;
    int rv;
    int k0;
    int ncb;
    bit harq_in;
    bit harq_out;
    int pasid;
    bit priv;
    int buffer;
    int job;
    longint in_addr;
    longint harq_addr;
    bit block;
  } job_t;

  job_t current;

  // Check a stream command against the running job
  task automatic check_command(string name, logic [PASID_W-1:0] pasid, logic priv,
                               logic [ADDR_W-1:0] addr, logic [LEN_W-1:0] len,
                               longint expected_addr, int expected_len);
    if ((pasid != PASID_W'(current.pasid)) || (priv != current.priv) ||
        (addr != expected_addr) || (len != LEN_W'(expected_len))) begin
      $error(
          "%s stream opened with PASID %0h priv %0d address %0h length %0d, expected %0h %0d %0h %0d",
          name, pasid, priv, addr, len, current.pasid, current.priv, expected_addr, expected_len);
      errors++;
    end
  endtask

  // Check that a stream command carries the job's block_on_fault bit
  task automatic check_block(string name, logic block);
    if (block != current.block) begin
      $error("%s stream opened with block_on_fault %0d, expected %0d", name, block, current.block);
      errors++;
    end
  endtask

  // Sample the handshakes at the rising edge
  logic start_fire = 1'b0;
  logic rin_cmd_fire = 1'b0;
  logic rin_beat_fire = 1'b0;
  logic hrd_cmd_fire = 1'b0;
  logic hrd_beat_fire = 1'b0;
  logic hwr_cmd_fire = 1'b0;
  logic hwr_beat_fire = 1'b0;
  logic [BEAT_W-1:0] hwr_beat_data;

  always @(posedge clk) begin
    start_fire <= rst_n && rdm_start_valid && rdm_start_ready;
    rin_cmd_fire <= rst_n && rin_cmd_valid && rin_cmd_ready;
    rin_beat_fire <= rst_n && rin_rd_valid && rin_rd_ready;
    hrd_cmd_fire <= rst_n && hrd_cmd_valid && hrd_cmd_ready;
    hrd_beat_fire <= rst_n && hrd_rd_valid && hrd_rd_ready;
    hwr_cmd_fire <= rst_n && hwr_cmd_valid && hwr_cmd_ready;
    hwr_beat_fire <= rst_n && hwr_wr_valid && hwr_wr_ready;
    hwr_beat_data <= hwr_wr_data;
  end

  // Note the first offer of each HARQ stream and the first input-buffer write after a start
  longint hrd_offer_cycle = -1;
  longint hwr_offer_cycle = -1;
  longint inw_first_cycle = -1;
  longint hwr_done_cycle = -1;
  longint done_cycle = -1;
  int done_count = 0;
  int done_failed = 0;
  always @(posedge clk) begin
    if (rdm_start_valid && rdm_start_ready) begin
      hrd_offer_cycle <= -1;
      hwr_offer_cycle <= -1;
      inw_first_cycle <= -1;
    end else begin
      if (hrd_cmd_valid && hrd_offer_cycle < 0) hrd_offer_cycle <= cycle;
      if (hwr_cmd_valid && hwr_offer_cycle < 0) hwr_offer_cycle <= cycle;
      if (inw_valid && inw_first_cycle < 0) inw_first_cycle <= cycle;
    end
    if (hwr_done_valid) hwr_done_cycle <= cycle;
    if (rdm_done_valid) begin
      done_cycle <= cycle;
      done_count <= done_count + 1;
      if (rdm_done_status != DMA_OK) done_failed <= done_failed + 1;
    end
  end

  // Flag a HARQ write command or beat before both reads of the job ended with OK
  logic job_rin_ok = 1'b0;
  logic job_hrd_ok = 1'b0;
  int   write_early = 0;
  always @(posedge clk) begin
    if (!rst_n || (rdm_start_valid && rdm_start_ready)) begin
      job_rin_ok <= 1'b0;
      job_hrd_ok <= 1'b0;
    end else begin
      if ((hwr_cmd_valid || hwr_wr_valid) && (!job_rin_ok || (current.harq_in && !job_hrd_ok)))
      begin
        if (write_early < 5) begin
          $error("HARQ write %s offered before the input and HARQ read ended with OK",
                 hwr_cmd_valid ? "command" : "beat");
        end
        write_early <= write_early + 1;
      end
      if (rin_done_valid && (rin_done_status == DMA_OK)) job_rin_ok <= 1'b1;
      if (hrd_done_valid && (hrd_done_status == DMA_OK)) job_hrd_ok <= 1'b1;
    end
  end

  // Last stream ends and cancels
  longint rin_done_cycle = -1;
  logic [DMA_STATUS_W-1:0] rin_done_seen = DMA_OK;
  longint hrd_done_cycle = -1;
  longint rin_cancel_cycle = -1;

  // Input LLR stream
  initial begin
    rin_cmd_ready = 1'b0;
    rin_rd_valid = 1'b0;
    rin_rd_last = 1'b0;
    rin_rd_data = '0;
    rin_done_valid = 1'b0;
    rin_done_status = DMA_OK;
    rin_done_bytes = '0;
    rin_done_addr = '0;
    rin_done_pr = '0;
    forever begin
      longint addr;
      int len;
      int pasid;
      int beats;
      int beat;
      bit cut;
      logic [BEAT_W-1:0] beat_data;
      @(negedge clk);
      rin_cmd_ready <= !coin();
      if (!rin_cmd_fire) continue;
      check_command("input", rin_cmd_pasid, rin_cmd_priv, rin_cmd_addr, rin_cmd_len,
                    current.in_addr, current.e);
      check_block("input", rin_cmd_block);
      addr  = rin_cmd_addr;
      len   = rin_cmd_len;
      pasid = rin_cmd_pasid;
      rin_cmd_ready <= 1'b0;
      beats = (len + 63) / 64;
      cut   = 1'b0;
      beat  = 0;
      while (beat < beats) begin
        if (!rst_n || rin_cancel || ((rin_fault_beat >= 0) && (beat == rin_fault_beat))) begin
          cut = 1'b1;
          break;
        end
        if (coin()) begin
          rin_rd_valid <= 1'b0;
          @(negedge clk);
          continue;
        end
        for (int i = 0; i < 64; i++) begin
          int value = 0;
          if (beat * 64 + i < len) value = lgz_model_mem_read8(pasid, addr + beat * 64 + i);
          beat_data[i*8+:8] = value[7:0];
        end
        rin_rd_data  <= beat_data;
        rin_rd_valid <= 1'b1;
        rin_rd_last  <= (beat == beats - 1);
        do @(negedge clk); while (!rin_beat_fire && rst_n);
        beat++;
      end
      rin_rd_valid <= 1'b0;
      rin_rd_last  <= 1'b0;
      if (!rst_n) continue;
      repeat ($urandom_range(3)) @(negedge clk);
      rin_done_valid <= 1'b1;
      if (cut && !rin_cancel) begin
        rin_done_status <= DMA_FAULT;
        rin_done_bytes  <= beat * 64;
        rin_done_addr   <= addr + beat * 64;
        rin_done_pr     <= PR_OUT_W'(rin_fault_pr);
        $display("[%0d] input stream ends with FAULT after %0d beats", cycle, beat);
      end else begin
        rin_done_status <= cut ? DMA_CANCELLED : DMA_OK;
        rin_done_bytes  <= cut ? beat * 64 : len;
        rin_done_addr   <= '0;
        rin_done_pr     <= '0;
      end
      @(negedge clk);
      rin_done_valid <= 1'b0;
      rin_done_pr    <= '0;
    end
  end

  // HARQ read stream
  initial begin
    hrd_cmd_ready = 1'b0;
    hrd_rd_valid = 1'b0;
    hrd_rd_last = 1'b0;
    hrd_rd_data = '0;
    hrd_done_valid = 1'b0;
    hrd_done_status = DMA_OK;
    hrd_done_bytes = '0;
    hrd_done_addr = '0;
    hrd_done_pr = '0;
    forever begin
      longint addr;
      int len;
      int beats;
      int beat;
      bit cut;
      bit last_held;
      longint base;
      logic [BEAT_W-1:0] beat_data;
      @(negedge clk);
      hrd_cmd_ready <= !coin();
      if (!hrd_cmd_fire) continue;
      check_command("HARQ read", hrd_cmd_pasid, hrd_cmd_priv, hrd_cmd_addr, hrd_cmd_len,
                    current.harq_addr, 3 * current.k + 12);
      check_block("HARQ read", hrd_cmd_block);
      base = hrd_cmd_addr;
      addr = image_key(hrd_cmd_pasid, hrd_cmd_addr);
      len  = hrd_cmd_len;
      hrd_cmd_ready <= 1'b0;
      beats = (len + 63) / 64;
      beat = 0;
      cut = 1'b0;
      last_held = 1'b0;
      repeat ($urandom_range(6)) @(negedge clk);
      while (beat < beats) begin
        // Hold back the last beat when a test asks, before it arrives or faults
        if ((beat == beats - 1) && (hrd_last_wait > 0) && !last_held && rst_n && !hrd_cancel) begin
          last_held = 1'b1;
          hrd_rd_valid <= 1'b0;
          hrd_page_held = hrd_last_page;
          for (int n = 0; (n < hrd_last_wait) && rst_n && !hrd_cancel; n++) @(negedge clk);
          hrd_page_held = 1'b0;
          continue;
        end
        if (!rst_n || hrd_cancel || ((hrd_fault_beat >= 0) && (beat == hrd_fault_beat))) begin
          cut = 1'b1;
          break;
        end
        if (coin()) begin
          hrd_rd_valid <= 1'b0;
          @(negedge clk);
          continue;
        end
        for (int i = 0; i < 64; i++) begin
          beat_data[i*8+:8] = (beat * 64 + i < len) ? harq_image[addr+beat*64+i] : 8'd0;
        end
        hrd_rd_data  <= beat_data;
        hrd_rd_valid <= 1'b1;
        hrd_rd_last  <= (beat == beats - 1);
        do @(negedge clk); while (!hrd_beat_fire && rst_n);
        beat++;
      end
      hrd_rd_valid <= 1'b0;
      hrd_rd_last  <= 1'b0;
      if (!rst_n) continue;

      // Delay the done when a test asks, ending early on a cancel
      if (!cut) begin
        for (int n = 0; (n < hrd_done_wait) && rst_n; n++) begin
          @(negedge clk);
          if (hrd_cancel) begin
            cut = 1'b1;
            break;
          end
        end
        if (!rst_n) continue;
      end
      if (cut && !hrd_cancel && hrd_done_with_rin) wait (rin_done_valid || !rst_n);
      if (!rst_n) continue;
      hrd_done_valid <= 1'b1;
      if (cut && !hrd_cancel) begin
        hrd_done_status <= DMA_FAULT;
        hrd_done_addr   <= base + beat * 64;
        hrd_done_pr     <= PR_OUT_W'(hrd_fault_pr);
        $display("[%0d] HARQ read stream ends with FAULT after %0d beats", cycle, beat);
      end else begin
        hrd_done_status <= cut ? DMA_CANCELLED : DMA_OK;
        hrd_done_addr   <= '0;
        hrd_done_pr     <= '0;
      end
      hrd_done_bytes <= cut ? beat * 64 : len;
      @(negedge clk);
      hrd_done_valid <= 1'b0;
      hrd_done_pr    <= '0;
    end
  end

  // HARQ write stream
  initial begin
    hwr_cmd_ready = 1'b0;
    hwr_wr_ready = 1'b0;
    hwr_done_valid = 1'b0;
    hwr_done_status = DMA_OK;
    hwr_done_bytes = '0;
    hwr_done_addr = '0;
    hwr_done_pr = '0;
    hwr_streams = 0;
    forever begin
      longint addr;
      longint key;
      int len;
      int beats;
      int beat;
      bit cut;
      @(negedge clk);
      hwr_cmd_ready <= !coin();
      if (!hwr_cmd_fire) continue;
      check_command("HARQ write", hwr_cmd_pasid, hwr_cmd_priv, hwr_cmd_addr, hwr_cmd_len,
                    current.harq_addr, 3 * current.k + 12);
      check_block("HARQ write", hwr_cmd_block);
      addr = hwr_cmd_addr;
      key  = image_key(hwr_cmd_pasid, hwr_cmd_addr);
      len  = hwr_cmd_len;
      hwr_cmd_ready <= 1'b0;
      hwr_streams++;
      beats = (len + 63) / 64;
      beat  = 0;
      cut   = 1'b0;
      while (beat < beats) begin
        hwr_wr_ready <= !coin();
        @(negedge clk);
        if (!rst_n || hwr_cancel) begin
          cut = 1'b1;
          break;
        end
        if (hwr_beat_fire) begin
          if ((hwr_fault_beat < 0) || (beat < hwr_fault_beat)) begin
            for (int i = 0; i < 64; i++) begin
              if (beat * 64 + i < len) hwr_image[key+beat*64+i] = hwr_beat_data[i*8+:8];
            end
          end
          beat++;
        end
      end
      hwr_wr_ready <= 1'b0;
      if (!rst_n) continue;
      hwr_bytes_seen = cut ? beat * 64 : len;
      repeat ((hwr_done_wait > 0) ? hwr_done_wait : $urandom_range(20)) @(negedge clk);
      // Make the written image visible to later reads once its responses are in
      if (!cut && (hwr_fault_beat < 0)) begin
        for (int i = 0; i < len; i++) begin
          if (hwr_image.exists(key + i)) harq_image[key+i] = hwr_image[key+i];
        end
      end
      hwr_done_valid <= 1'b1;
      if (!cut && (hwr_fault_beat >= 0)) begin
        hwr_done_status <= DMA_FAULT;
        hwr_done_bytes  <= hwr_fault_beat * 64;
        hwr_done_addr   <= addr + hwr_fault_beat * 64;
        hwr_done_pr     <= PR_OUT_W'(hwr_fault_pr);
        $display("[%0d] HARQ write stream ends with FAULT after %0d beats", cycle, hwr_fault_beat);
      end else begin
        hwr_done_status <= cut ? DMA_CANCELLED : DMA_OK;
        hwr_done_bytes  <= hwr_bytes_seen;
        hwr_done_addr   <= '0;
        hwr_done_pr     <= '0;
      end
      @(negedge clk);
      hwr_done_valid <= 1'b0;
      hwr_done_pr    <= '0;
    end
  end

  // Capture the input-buffer writes
  always @(posedge clk) begin
    if (inw_valid) begin
      row_data[inw_buf][inw_sel][inw_row] <= inw_data;
      row_written[inw_buf][inw_sel][inw_row] <= 1'b1;
    end
    if (tail_valid) begin
      tail_seen[tail_buf] <= tail_data;
      tail_written[tail_buf] <= 1'b1;
    end
  end

  function automatic int rows_of(int k);
    return (k + 4 + 31) / 32;
  endfunction

  // Start position of a redundancy version per TS 36.212 section 5.1.4.1.2
  function automatic int k0_of(int k, int ncb, int rv);
    int r = rows_of(k);
    return r * (2 * ((ncb + 8 * r - 1) / (8 * r)) * rv + 2);
  endfunction

  function automatic int qpp_f1(int k);
    case (k)
      40: return 3;
      104: return 7;
      528: return 17;
      1024: return 31;
      default: return 263;
    endcase
  endfunction

  function automatic int qpp_f2(int k);
    case (k)
      40: return 10;
      104: return 26;
      528: return 66;
      1024: return 64;
      default: return 480;
    endcase
  endfunction

  function automatic job_t new_job(int k, int f, int e, int rv, int ncb, bit harq_in, bit harq_out,
                                   int job);
    job_t j;
    j.k = k;
    j.f = f;
    j.e = e;
    j.rv = rv;
    j.ncb = (ncb > 0) ? ncb : 3 * 32 * rows_of(k);
    j.k0 = k0_of(k, j.ncb, rv) % j.ncb;
    j.harq_in = harq_in;
    j.harq_out = harq_out;
    j.pasid = 16'h100 + job;
    j.priv = $urandom_range(1);
    j.buffer = job % 2;
    j.job = job % JOB_NUM;
    j.in_addr = IN_BASE + 64'(job) * 64'h20000 + 64'($urandom_range(63));
    j.harq_addr = HARQ_BASE + 64'(job) * 64'h8000 + 64'($urandom_range(63));
    j.block = 1'b0;
    return j;
  endfunction

  function automatic logic [511:0] desc_of(job_t j);
    logic [ 31:0] w [16];
    logic [511:0] d;
    foreach (w[i]) w[i] = '0;
    w[0] = 32'(OP_DECODE) | (32'(j.harq_in) << DESC_HARQ_IN) | (32'(j.harq_out) << DESC_HARQ_OUT) |
        (32'(j.block) << DESC_BLOCK_ON_FAULT);
    w[1]  = 32'(j.k) | (32'(j.f) << 16) | (32'd2 << 24);
    w[2]  = 32'(qpp_f1(j.k)) | (32'(qpp_f2(j.k)) << 16);
    w[3]  = 32'(j.e) | (32'd32 << 24);
    w[4]  = 32'(j.k0) | (32'(j.ncb) << 16);
    w[6]  = 32'(j.job);
    w[8]  = j.in_addr[31:0];
    w[9]  = j.in_addr[63:32];
    w[10] = j.harq_addr[31:0];
    w[11] = j.harq_addr[63:32];
    w[12] = 32'(OUT_BASE[31:0]) + 32'(j.job) * 32'h4000;
    w[13] = OUT_BASE[63:32];
    w[14] = 32'(REC_BASE[31:0]) + 32'(j.job) * 32'h40;
    w[15] = REC_BASE[63:32];
    foreach (w[i]) d[i*32+:32] = w[i];
    return d;
  endfunction

  // Write the job's inputs to host memory
  task automatic load_job(job_t j);
    int len = 3 * j.k + 12;
    for (int i = 0; i < j.e; i++) begin
      lgz_model_mem_write8(j.pasid, j.in_addr + i, $urandom_range(255));
    end
    for (int i = 0; i < len; i++) begin
      byte value = byte'($urandom_range(255));
      harq_image[image_key(j.pasid, j.harq_addr+i)] = value;
      lgz_model_mem_write8(j.pasid, j.harq_addr + i, value);
      hwr_image.delete(image_key(j.pasid, j.harq_addr + i));
    end
  endtask

  // Run the model for the job
  task automatic model_job(job_t j);
    logic [511:0] d = desc_of(j);
    int code;
    // Give the model the job without block_on_fault, which needs a work queue with page
    // requests and changes nothing that the dematcher computes
    d[DESC_BLOCK_ON_FAULT] = 1'b0;
    for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, int'(d[i*32+:32]));
    code = lgz_model_validate();
    if (code != 0) $fatal(1, "test %s: the model refuses the descriptor (0x%0h)", test_name, code);
    code = lgz_model_run(j.pasid, 0);
    $display("[%0d] model ran K=%0d F=%0d E=%0d k0=%0d Ncb=%0d harq %0d/%0d, status %0d", cycle,
             j.k, j.f, j.e, j.k0, j.ncb, j.harq_in, j.harq_out, code);
  endtask

  // Start the job and wait for its end
  task automatic run_job(job_t j, output int status, output int cycles, input int cancel_at = -1);
    longint first;
    for (int s = 0; s < 4; s++) begin
      for (int r = 0; r < ROWS; r++) row_written[j.buffer][s][r] = 1'b0;
    end
    tail_written[j.buffer] = 1'b0;
    @(negedge clk);
    rdm_start_valid <= 1'b1;
    rdm_start_job   <= JOB_W'(j.job);
    rdm_start_buf   <= j.buffer[0];
    rdm_start_desc  <= desc_of(j);
    rdm_start_pasid <= PASID_W'(j.pasid);
    rdm_start_priv  <= j.priv;
    current = j;
    do @(negedge clk); while (!start_fire);
    first = cycle;
    job_first = first;
    fold_cycle <= -1;
    rdm_start_valid <= 1'b0;
    while (!rdm_done_valid) begin
      if ((cancel_at >= 0) && (cycle - first == cancel_at)) begin
        rdm_cancel <= 1'b1;
        rdm_cancel_job <= JOB_W'(j.job);
        $display("[%0d] cancel job %0d", cycle, j.job);
      end
      @(negedge clk);
    end
    rdm_cancel <= 1'b0;
    cycles = int'(cycle - first);
    status = rdm_done_status;
    if (rdm_done_job != JOB_W'(j.job)) begin
      $error("job %0d: done names job %0d", j.job, rdm_done_job);
      errors++;
    end
    $display("[%0d] job %0d done, status %0d stream %0d, %0d cycles (front end %0d)", cycle, j.job,
             rdm_done_status, rdm_done_stream, cycles,
             (fold_cycle >= first) ? fold_cycle - first : cycles);
  endtask

  // Start a job without waiting for its end
  task automatic start_job(job_t j);
    @(negedge clk);
    rdm_start_valid <= 1'b1;
    rdm_start_job   <= JOB_W'(j.job);
    rdm_start_buf   <= j.buffer[0];
    rdm_start_desc  <= desc_of(j);
    rdm_start_pasid <= PASID_W'(j.pasid);
    rdm_start_priv  <= j.priv;
    current = j;
    do @(negedge clk); while (!start_fire);
    rdm_start_valid <= 1'b0;
    $display("[%0d] job %0d started", cycle, j.job);
  endtask

  // Pulse the reset and check that the unit is quiet meanwhile
  task automatic reset_pulse(int length);
    $display("[%0d] reset for %0d cycles", cycle, length);
    rst_n <= 1'b0;
    repeat (length) begin
      @(negedge clk);
      if ({rdm_start_ready, rdm_done_valid, inw_valid, tail_valid, rin_cmd_valid, rin_rd_ready,
           hrd_cmd_valid, hrd_rd_ready, hwr_cmd_valid, hwr_wr_valid, init_done} != '0) begin
        $error("a ready, valid or init_done output is high in reset");
        errors++;
      end
    end
    rst_n <= 1'b1;
    release_cycle = cycle;
  endtask

  // Check the report of a job that ended early
  task automatic check_end(string name, int status, int stream, longint bytes, longint addr);
    $display("[%0d] %s: done status %0d stream %0d bytes %0d address %0h", cycle, name,
             rdm_done_status, rdm_done_stream, rdm_done_bytes, rdm_done_addr);
    if ((rdm_done_status != DMA_STATUS_W'(status)) || (rdm_done_stream != 8'(stream)) ||
        (rdm_done_bytes != LEN_W'(bytes)) || (rdm_done_addr != ADDR_W'(addr))) begin
      $error("%s: done status %0d stream %0d bytes %0d address %0h, expected %0d %0d %0d %0h",
             name, rdm_done_status, rdm_done_stream, rdm_done_bytes, rdm_done_addr, status, stream,
             bytes, addr);
      errors++;
    end
  endtask

  // Check the page request outcome of the last done
  task automatic check_pr(string name, int pr);
    $display("[%0d] %s: done page request outcome %0d", cycle, name, rdm_done_pr);
    if (rdm_done_pr != PR_OUT_W'(pr)) begin
      $error("%s: done page request outcome %0d, expected %0d", name, rdm_done_pr, pr);
      errors++;
    end
  endtask

  // Check that a HARQ read failure held behind the input waited for the input's OK end
  task automatic check_held(string name, longint first, int streams_before);
    if ((rin_done_cycle < first) || (rin_done_seen != DMA_OK) || (rin_cancel_cycle >= first)) begin
      $error(
          "%s: the input stream did not run to an OK end (done at %0d status %0d, cancel at %0d)",
          name, rin_done_cycle, rin_done_seen, rin_cancel_cycle);
      errors++;
    end
    if (hwr_streams != streams_before) begin
      $error("%s: a HARQ write stream was opened after the HARQ read failed", name);
      errors++;
    end
  endtask

  // Check that the job's HARQ write was first offered after its HARQ read ended
  task automatic check_write_after_read(string name);
    $display("[%0d] %s: HARQ read ended %0d, HARQ write first offered %0d", cycle, name,
             hrd_done_cycle, hwr_offer_cycle);
    if ((hwr_offer_cycle >= 0) && (hwr_offer_cycle <= hrd_done_cycle)) begin
      $error("%s: HARQ write offered in cycle %0d, before the HARQ read ended in cycle %0d", name,
             hwr_offer_cycle, hrd_done_cycle);
      errors++;
    end
  endtask

  // Compare every decoder input with the model
  task automatic check_job(job_t j);
    int lanes = (j.k % 32 == 0) ? 16 : (j.k % 16 == 0) ? 8 : 4;
    int sub = j.k / lanes;
    int bad = 0;
    if (lgz_model_lanes() != lanes) begin
      $error("K=%0d: model uses %0d lanes, testbench %0d", j.k, lgz_model_lanes(), lanes);
      errors++;
    end
    for (int s = 0; s < 3; s++) begin
      for (int pos = 0; pos < j.k; pos++) begin
        int  lane = pos / sub;
        int  r = pos % sub;
        int  sel = (s == 0) ? 0 : s + 1;
        int  byte_index = (s == 0) ? lane + 16 * (r % 2) : 2 * lane + r % 2;
        int  row = r / 2;
        byte expected = byte'(lgz_model_llr(s, pos));
        byte seen;
        if (!row_written[j.buffer][sel][row]) begin
          if (bad < 10) $error("K=%0d: row %0d of select %0d never written", j.k, row, sel);
          bad++;
          continue;
        end
        seen = row_data[j.buffer][sel][row][byte_index*8+:8];
        if (seen !== expected) begin
          if (bad < 10) begin
            $error(
                "K=%0d E=%0d k0=%0d: stream %0d position %0d (select %0d row %0d byte %0d) expected %0d seen %0d",
                j.k, j.e, j.k0, s, pos, sel, row, byte_index, expected, seen);
          end
          bad++;
        end
      end
      for (int t = 0; t < 4; t++) begin
        byte expected = byte'(lgz_model_llr(s, j.k + t));
        byte seen = tail_seen[j.buffer][(4*s+t)*8+:8];
        if (!tail_written[j.buffer] || seen !== expected) begin
          if (bad < 10)
            $error(
                "K=%0d: tail %0d of stream %0d expected %0d seen %0d", j.k, t, s, expected, seen
            );
          bad++;
        end
      end
    end
    if (j.harq_out) begin
      for (int i = 0; i < 3 * j.k + 12; i++) begin
        byte expected = byte'(lgz_model_mem_read8(j.pasid, j.harq_addr + i));
        longint key = image_key(j.pasid, j.harq_addr + i);
        if (!hwr_image.exists(key) || hwr_image[key] !== expected) begin
          if (bad < 10) begin
            $error("K=%0d: HARQ byte %0d expected %0d seen %0d", j.k, i, expected,
                   hwr_image.exists(key) ? hwr_image[key] : 0);
          end
          bad++;
        end
      end
    end
    $display("[%0d] checked K=%0d: %0d values, %0d HARQ bytes, %0d mismatches", cycle, j.k,
             3 * (j.k + 4), j.harq_out ? 3 * j.k + 12 : 0, bad);
    errors += bad;
  endtask

  // Tell whether an address lies in a byte range, which wraps past the top of the address
  // space when its last byte is below its first
  function automatic bit in_range(bit [63:0] addr, bit [63:0] first, bit [63:0] last);
    if (first <= last) return (addr >= first) && (addr <= last);
    return (addr >= first) || (addr <= last);
  endfunction

  // Two ranges overlap when either one holds the other's first byte
  function automatic bit ranges_overlap(bit [63:0] first_a, bit [63:0] last_a, bit [63:0] first_b,
                                        bit [63:0] last_b);
    return in_range(first_a, first_b, last_b) || in_range(first_b, first_a, last_a);
  endfunction

  // Start a job that leaves its HARQ write responses due for a while
  task automatic start_tail_job(job_t j, int hold);
    load_job(j);
    model_job(j);
    hwr_done_wait = hold;
    start_job(j);
    while (!rdm_start_ready) @(negedge clk);
    check_job(j);
    hwr_done_wait = 0;
  endtask

  // Run a job behind the write tail of the job before it, on an image that the tail does not
  // write, and check that its HARQ streams and folding do not wait for the tail
  task automatic run_behind_tail(string name, job_t first, job_t j);
    longint tail_end;
    $display("[%0d] %s", cycle, name);
    start_tail_job(first, 400);
    load_job(j);
    model_job(j);
    for (int s = 0; s < 4; s++) begin
      for (int r = 0; r < ROWS; r++) row_written[j.buffer][s][r] = 1'b0;
    end
    tail_written[j.buffer] = 1'b0;
    start_job(j);
    job_first = cycle;
    while (!rdm_done_valid) @(negedge clk);
    if (rdm_done_job != JOB_W'(first.job) || rdm_done_status != DMA_OK) begin
      $error("%s: first done names job %0d status %0d, expected job %0d OK", name, rdm_done_job,
             rdm_done_status, first.job);
      errors++;
    end
    tail_end = hwr_done_cycle;
    @(negedge clk);
    while (!rdm_done_valid) @(negedge clk);
    if (rdm_done_job != JOB_W'(j.job) || rdm_done_status != DMA_OK) begin
      $error("%s: second done names job %0d status %0d, expected job %0d OK", name, rdm_done_job,
             rdm_done_status, j.job);
      errors++;
    end
    check_job(j);
    $display("[%0d] %s: start %0d, tail write ended %0d, HARQ read offered %0d", cycle, name,
             job_first, tail_end, hrd_offer_cycle);

    // The HARQ read is offered in the cycle after the setup
    if (j.harq_in && (hrd_offer_cycle != job_first + 1)) begin
      $error("%s: HARQ read offered in cycle %0d, expected %0d, before the tail ended at %0d",
             name, hrd_offer_cycle, job_first + 1, tail_end);
      errors++;
    end
    if (!j.harq_in && ((inw_first_cycle < 0) || (inw_first_cycle >= tail_end))) begin
      $error("%s: folding began in cycle %0d, not before the tail ended at %0d", name,
             inw_first_cycle, tail_end);
      errors++;
    end
  endtask

  // Run one job end to end against the model
  task automatic full_job(job_t j, output int cycles);
    int status;
    load_job(j);
    model_job(j);
    run_job(j, status, cycles);
    if (status != DMA_OK) begin
      $error("job %0d: status %0d, expected OK", j.job, status);
      errors++;
    end
    check_job(j);
  endtask

  initial begin
    job_t j;
    int   cycles;
    int   status;
    int   rate_e;
    if (!$value$plusargs("test=%s", test_name)) test_name = "k40";
    if (!$value$plusargs("busy=%d", busy_pct)) busy_pct = (test_name == "budget") ? 0 : 30;
    rin_fault_beat = -1;
    hrd_fault_beat = -1;
    hwr_fault_beat = -1;
    rin_fault_pr = 0;
    hrd_fault_pr = 0;
    hwr_fault_pr = 0;
    hwr_done_wait = 0;
    hrd_done_wait = 0;
    hrd_last_wait = 0;
    hrd_last_page = 1'b0;
    hrd_done_with_rin = 1'b0;
    errors = 0;
    lgz_model_reset();
    $display("test %s, busy %0d%%", test_name, busy_pct);

    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    $display("[%0d] buffer initialized", cycle);

    case (test_name)
      "k40": begin
        j = new_job(40, 8, 132, 0, 0, 0, 0, 1);
        full_job(j, cycles);
        j = new_job(40, 0, 150, 2, 0, 0, 0, 2);
        full_job(j, cycles);
      end
      "k6144": begin
        j = new_job(6144, 32, 18444, 0, 0, 0, 0, 1);
        full_job(j, cycles);
      end
      "k1024_rv": begin
        for (int rv = 0; rv < 4; rv++) begin
          j = new_job(1024, 16, 2000 + 500 * rv, rv, 0, 0, 0, rv);
          full_job(j, cycles);
        end
      end
      "lanes": begin
        j = new_job(104, 8, 400, 1, 0, 1, 1, 1);
        full_job(j, cycles);
        j = new_job(528, 24, 1700, 3, 0, 1, 1, 2);
        full_job(j, cycles);
      end
      "harq": begin
        j = new_job(1024, 16, 3000, 0, 0, 1, 0, 1);
        full_job(j, cycles);
        j = new_job(1024, 16, 3000, 1, 0, 0, 1, 2);
        full_job(j, cycles);
        j = new_job(6144, 40, 9000, 2, 0, 1, 1, 3);
        full_job(j, cycles);
      end
      "short_e": begin
        j = new_job(1024, 16, 700, 0, 0, 0, 1, 1);
        full_job(j, cycles);
        j = new_job(6144, 0, 5000, 3, 0, 1, 1, 2);
        full_job(j, cycles);
      end
      "short_circle": begin
        j = new_job(40, 0, 2000, 0, 2, 0, 1, 1);
        j.k0 = 0;
        full_job(j, cycles);
        j = new_job(40, 8, 2000, 0, 40, 1, 1, 2);
        j.k0 = 7;
        full_job(j, cycles);
      end
      "ncb": begin
        j = new_job(1024, 16, 4000, 1, 2100, 0, 1, 1);
        full_job(j, cycles);
        j = new_job(6144, 24, 15000, 3, 9000, 1, 1, 2);
        full_job(j, cycles);
      end
      "rate_change": begin
        j = new_job(6144, 0, 18444, 0, 0, 0, 1, 1);
        full_job(j, cycles);
        rate_e = 1024 * 10 / 9;
        j = new_job(1024, 16, rate_e, 0, 0, 0, 1, 2);
        full_job(j, cycles);
      end
      "cancel": begin
        j = new_job(6144, 0, 18444, 0, 0, 1, 1, 1);
        load_job(j);
        run_job(j, status, cycles, 300);
        if (status != DMA_CANCELLED) begin
          $error("cancelled job: status %0d, expected CANCELLED", status);
          errors++;
        end
        j = new_job(1024, 8, 1000, 2, 0, 0, 1, 2);
        full_job(j, cycles);
        j = new_job(6144, 16, 18444, 0, 0, 1, 1, 3);
        load_job(j);
        run_job(j, status, cycles, 1000);
        if (status != DMA_CANCELLED) begin
          $error("job cancelled while folding: status %0d, expected CANCELLED", status);
          errors++;
        end
        j = new_job(1024, 0, 1300, 3, 0, 1, 1, 4);
        full_job(j, cycles);
      end
      "harq_fault": begin
        j = new_job(6144, 0, 18444, 0, 0, 1, 1, 1);
        load_job(j);
        hrd_fault_beat = 100;
        run_job(j, status, cycles);
        hrd_fault_beat = -1;
        if (status != DMA_FAULT || u_dut.rdm_done_stream != STREAM_HARQ_RD) begin
          $error("faulted job: status %0d stream %0d, expected FAULT on the HARQ read", status,
                 u_dut.rdm_done_stream);
          errors++;
        end
        j = new_job(104, 8, 300, 2, 0, 1, 1, 2);
        full_job(j, cycles);
        j = new_job(6144, 0, 18444, 0, 0, 1, 1, 3);
        load_job(j);
        hwr_fault_beat = 50;
        run_job(j, status, cycles);
        hwr_fault_beat = -1;
        if (status != DMA_FAULT || u_dut.rdm_done_stream != STREAM_HARQ_WR ||
            u_dut.rdm_done_bytes != 50 * 64) begin
          $error(
              "faulted job: status %0d stream %0d bytes %0d, expected FAULT on the HARQ write after 3200 bytes",
              status, u_dut.rdm_done_stream, u_dut.rdm_done_bytes);
          errors++;
        end
        j = new_job(1024, 8, 1500, 1, 0, 1, 1, 4);
        full_job(j, cycles);
      end
      "fault": begin
        j = new_job(6144, 0, 18444, 0, 0, 1, 1, 1);
        load_job(j);
        rin_fault_beat = 120;
        run_job(j, status, cycles);
        rin_fault_beat = -1;
        hrd_fault_beat = -1;
        if (status != DMA_FAULT || u_dut.rdm_done_stream != STREAM_INPUT) begin
          $error("faulted job: status %0d stream %0d, expected FAULT on the input", status,
                 u_dut.rdm_done_stream);
          errors++;
        end
        j = new_job(1024, 8, 900, 1, 0, 0, 1, 2);
        full_job(j, cycles);
      end
      "odd_start": begin
        j = new_job(1024, 16, 3000, 0, 2101, 1, 1, 1);
        j.k0 = 32 * rows_of(1024) + 33;
        full_job(j, cycles);
        j = new_job(6144, 8, 20000, 0, 18527, 0, 1, 2);
        j.k0 = 32 * rows_of(6144) + 1;
        full_job(j, cycles);
      end
      "random": begin
        int sizes[5] = '{40, 104, 528, 1024, 6144};
        for (int n = 0; n < 10; n++) begin
          int k = sizes[$urandom_range(4)];
          int kpi = 32 * rows_of(k);
          int f = $urandom_range((k > 63) ? 63 : k - 1);
          int ncb = $urandom_range(3 * kpi, kpi / 2);
          int e = $urandom_range(3 * ncb, 1);
          int rv = $urandom_range(3);
          bit harq_in = $urandom_range(1);
          bit harq_out = $urandom_range(1);
          j = new_job(k, f, e, rv, ncb, harq_in, harq_out, n + 1);
          j.k0 = $urandom_range(ncb - 1);
          full_job(j, cycles);
        end
      end
      "reset": begin
        j = new_job(6144, 0, 18444, 0, 0, 1, 1, 1);
        load_job(j);
        start_job(j);
        repeat (300) @(negedge clk);
        reset_pulse(3);
        j = new_job(1024, 16, 2500, 1, 0, 1, 1, 2);
        full_job(j, cycles);
        if ((job_first - release_cycle < 193) || (job_first - release_cycle > 203)) begin
          $error(
              "the first start after reset was taken %0d cycles after the release, expected the 193-cycle sweep first",
              job_first - release_cycle);
          errors++;
        end
        j = new_job(6144, 8, 12000, 2, 0, 1, 1, 3);
        load_job(j);
        start_job(j);
        repeat (900) @(negedge clk);
        reset_pulse(5);
        j = new_job(40, 8, 300, 3, 0, 1, 1, 4);
        full_job(j, cycles);
      end
      "write_tail": begin
        job_t first;
        longint handed;
        // Hold the first job's HARQ write responses, and retransmit on its image meanwhile
        hwr_done_wait = 400;
        first = new_job(1024, 16, 2000, 0, 0, 0, 1, 1);
        load_job(first);
        model_job(first);
        start_job(first);
        handed = -1;
        while (!rdm_done_valid) begin
          if (rdm_start_ready && handed < 0) handed = cycle;
          @(negedge clk);
          if (handed >= 0) break;
        end
        if (handed < 0) begin
          $error("the unit took no new job before the first job's HARQ write responses");
          errors++;
        end else begin
          $display("[%0d] ready for the next job while the HARQ write responses are due", cycle);
        end
        check_job(first);
        j = new_job(1024, 16, 2600, 2, 0, 1, 1, 2);
        j.pasid = first.pasid;
        load_job(j);
        model_job(j);
        for (int s = 0; s < 4; s++) begin
          for (int r = 0; r < ROWS; r++) row_written[j.buffer][s][r] = 1'b0;
        end
        tail_written[j.buffer] = 1'b0;
        hwr_done_wait = 0;
        start_job(j);
        while (!rdm_done_valid) @(negedge clk);
        if (rdm_done_job != JOB_W'(first.job) || rdm_done_status != DMA_OK) begin
          $error("first done names job %0d status %0d, expected job %0d OK", rdm_done_job,
                 rdm_done_status, first.job);
          errors++;
        end
        $display("[%0d] job %0d done after the next job started", cycle, rdm_done_job);
        @(negedge clk);
        while (!rdm_done_valid) @(negedge clk);
        if (rdm_done_job != JOB_W'(j.job) || rdm_done_status != DMA_OK) begin
          $error("second done names job %0d status %0d, expected job %0d OK", rdm_done_job,
                 rdm_done_status, j.job);
          errors++;
        end
        $display("[%0d] job %0d done", cycle, rdm_done_job);
        check_job(j);

        // Cancel a job while its HARQ write responses are due, with the next job running
        hwr_done_wait = 300;
        first = new_job(528, 0, 1700, 0, 0, 0, 1, 3);
        load_job(first);
        model_job(first);
        start_job(first);
        while (!rdm_start_ready) @(negedge clk);
        j = new_job(104, 8, 400, 1, 0, 0, 0, 4);
        load_job(j);
        model_job(j);
        hwr_done_wait = 0;
        for (int s = 0; s < 4; s++) begin
          for (int r = 0; r < ROWS; r++) row_written[j.buffer][s][r] = 1'b0;
        end
        tail_written[j.buffer] = 1'b0;
        start_job(j);
        rdm_cancel <= 1'b1;
        rdm_cancel_job <= JOB_W'(first.job);
        while (!rdm_done_valid) @(negedge clk);
        rdm_cancel <= 1'b0;
        if (rdm_done_job != JOB_W'(first.job) || rdm_done_status != DMA_CANCELLED) begin
          $error("cancelled job: done names job %0d status %0d, expected job %0d CANCELLED",
                 rdm_done_job, rdm_done_status, first.job);
          errors++;
        end
        @(negedge clk);
        while (!rdm_done_valid) @(negedge clk);
        if (rdm_done_job != JOB_W'(j.job) || rdm_done_status != DMA_OK) begin
          $error("job after the cancel: done names job %0d status %0d, expected job %0d OK",
                 rdm_done_job, rdm_done_status, j.job);
          errors++;
        end
        check_job(j);
      end
      "harq_held": begin
        longint first;
        int streams;

        // Fail the HARQ read at its first beat while the input is still arriving
        j = new_job(6144, 0, 18444, 0, 0, 1, 1, 1);
        load_job(j);
        hrd_fault_beat = 0;
        streams = hwr_streams;
        first = cycle;
        run_job(j, status, cycles);
        check_end("HARQ read failed under the input", DMA_FAULT, STREAM_HARQ_RD, 0, j.harq_addr);
        check_held("HARQ read failed under the input", first, streams);
        j = new_job(1024, 16, 2500, 1, 0, 1, 1, 2);
        hrd_fault_beat = -1;
        full_job(j, cycles);

        // End the failed HARQ read in the same cycle as the input
        j = new_job(1024, 8, 3000, 2, 0, 1, 1, 3);
        load_job(j);
        hrd_fault_beat = 0;
        hrd_done_with_rin = 1'b1;
        streams = hwr_streams;
        first = cycle;
        run_job(j, status, cycles);
        hrd_done_with_rin = 1'b0;
        if (hrd_done_cycle != rin_done_cycle) begin
          $error("the HARQ read ended at %0d and the input at %0d, expected the same cycle",
                 hrd_done_cycle, rin_done_cycle);
          errors++;
        end
        check_end("HARQ read failed with the input end", DMA_FAULT, STREAM_HARQ_RD, 0, j.harq_addr);
        check_held("HARQ read failed with the input end", first, streams);
        j = new_job(528, 24, 1700, 3, 0, 1, 1, 4);
        hrd_fault_beat = -1;
        full_job(j, cycles);

        // Fail the input after a HARQ read failure is held, so the input is reported
        j = new_job(6144, 8, 18444, 0, 0, 1, 1, 5);
        load_job(j);
        hrd_fault_beat = 0;
        rin_fault_beat = 100;
        run_job(j, status, cycles);
        check_end("input failed behind a held HARQ read failure", DMA_FAULT, STREAM_INPUT, 100 * 64,
                  j.in_addr + 100 * 64);
        rin_fault_beat = -1;
        j = new_job(104, 8, 400, 1, 0, 1, 1, 6);
        hrd_fault_beat = -1;
        full_job(j, cycles);

        // Cancel the job while a HARQ read failure is held
        j = new_job(6144, 16, 18444, 0, 0, 1, 1, 7);
        load_job(j);
        hrd_fault_beat = 0;
        run_job(j, status, cycles, 200);
        if (hrd_done_cycle < job_first || hrd_done_cycle > job_first + 200) begin
          $error("the HARQ read failure did not come before the cancel (done at %0d, start %0d)",
                 hrd_done_cycle, job_first);
          errors++;
        end
        check_end("cancel behind a held HARQ read failure", DMA_CANCELLED, 0, 0, 0);
        j = new_job(1024, 0, 1300, 2, 0, 1, 1, 8);
        hrd_fault_beat = -1;
        full_job(j, cycles);
      end
      "harq_write_early": begin
        // Hold the HARQ read done back, so that the HARQ write must wait for it, and fail the write
        j = new_job(1024, 16, 2000, 0, 0, 1, 1, 1);
        load_job(j);
        hrd_done_wait  = 300;
        hwr_fault_beat = 10;
        hwr_done_wait  = 4;
        run_job(j, status, cycles);
        check_write_after_read("HARQ write failed behind a late HARQ read done");
        check_end("HARQ write failed behind a late HARQ read done", DMA_FAULT, STREAM_HARQ_WR,
                  10 * 64, j.harq_addr + 10 * 64);
        hrd_done_wait = 0;
        hwr_fault_beat = -1;
        hwr_done_wait = 0;
        j = new_job(1024, 8, 2600, 2, 0, 1, 1, 2);
        full_job(j, cycles);

        // The same with a K=40 image of three beats, failing at the first
        j = new_job(40, 8, 300, 0, 0, 1, 1, 3);
        load_job(j);
        hrd_done_wait  = 1000;
        hwr_fault_beat = 0;
        hwr_done_wait  = 2;
        run_job(j, status, cycles);
        check_write_after_read("K=40 HARQ write failed behind a late HARQ read done");
        check_end("K=40 HARQ write failed behind a late HARQ read done", DMA_FAULT, STREAM_HARQ_WR,
                  0, j.harq_addr);
        hrd_done_wait = 0;
        hwr_fault_beat = -1;
        hwr_done_wait = 0;
        j = new_job(40, 0, 150, 2, 0, 1, 1, 4);
        full_job(j, cycles);
      end
      "tail_wait": begin
        // Hold back the last HARQ read beat, which holds the tails of K=1024 alone
        hrd_last_wait = 150;
        j = new_job(1024, 16, 3000, 0, 0, 1, 1, 1);
        full_job(j, cycles);

        // K=40 has its last four tail bytes alone in the last beat
        j = new_job(40, 8, 132, 0, 0, 1, 0, 2);
        full_job(j, cycles);
        j = new_job(40, 0, 400, 2, 0, 1, 1, 3);
        full_job(j, cycles);
        j = new_job(6144, 24, 18444, 1, 0, 1, 1, 4);
        full_job(j, cycles);
        hrd_last_wait = 0;
      end
      "no_wait": begin
        job_t first;
        // Jobs behind a write tail on another image, of the same PASID and of another, take
        // their HARQ streams and fold at once, since the job unit orders jobs on one image
        first = new_job(1024, 16, 2000, 0, 0, 0, 1, 9);
        j = new_job(1024, 16, 2600, 2, 0, 1, 1, 10);
        j.pasid = first.pasid;
        j.harq_addr = first.harq_addr + 3084;
        run_behind_tail("write tail on the next image of the PASID", first, j);
        first = new_job(528, 8, 1700, 0, 0, 0, 1, 11);
        j = new_job(528, 8, 1700, 1, 0, 1, 1, 12);
        j.harq_addr = first.harq_addr;
        run_behind_tail("write tail of another PASID on the same address", first, j);
        first = new_job(1024, 16, 2000, 0, 0, 1, 1, 13);
        j = new_job(1024, 16, 2000, 2, 0, 1, 0, 14);
        run_behind_tail("HARQ read behind the write tail", first, j);
        first = new_job(528, 16, 2000, 0, 0, 0, 1, 15);
        j = new_job(104, 8, 400, 1, 0, 0, 1, 0);
        run_behind_tail("harq_out alone behind the write tail", first, j);
      end
      "pr": begin
        job_t first;
        // Give every stream command the descriptor's block_on_fault bit
        pr_wait_random = 1'b1;
        j = new_job(1024, 16, 3000, 0, 0, 1, 1, 1);
        j.block = 1'b1;
        full_job(j, cycles);
        j = new_job(528, 8, 1700, 1, 0, 1, 1, 2);
        full_job(j, cycles);

        // Report the page request outcome of the failing stream
        j = new_job(6144, 0, 18444, 0, 0, 1, 1, 3);
        j.block = 1'b1;
        load_job(j);
        rin_fault_beat = 40;
        rin_fault_pr = PR_OUT_INVALID;
        run_job(j, status, cycles);
        check_end("input fault after a page request", DMA_FAULT, STREAM_INPUT, 40 * 64,
                  j.in_addr + 40 * 64);
        check_pr("input fault after a page request", PR_OUT_INVALID);
        rin_fault_beat = -1;
        j = new_job(1024, 16, 3000, 1, 0, 1, 1, 4);
        j.block = 1'b1;
        load_job(j);
        hrd_fault_beat = 10;
        hrd_fault_pr = PR_OUT_FAILURE;
        run_job(j, status, cycles);
        check_end("HARQ read fault after a page request", DMA_FAULT, STREAM_HARQ_RD, 10 * 64,
                  j.harq_addr + 10 * 64);
        check_pr("HARQ read fault after a page request", PR_OUT_FAILURE);
        hrd_fault_beat = -1;

        // A HARQ read failure held behind the input keeps its outcome
        j = new_job(6144, 0, 18444, 2, 0, 1, 1, 5);
        j.block = 1'b1;
        load_job(j);
        hrd_fault_beat = 0;
        hrd_fault_pr = PR_OUT_DENIED;
        run_job(j, status, cycles);
        check_end("held HARQ read fault after a page request", DMA_FAULT, STREAM_HARQ_RD, 0,
                  j.harq_addr);
        check_pr("held HARQ read fault after a page request", PR_OUT_DENIED);
        hrd_fault_beat = -1;

        // A HARQ write that fails behind a late HARQ read done, and one without a HARQ read
        j = new_job(1024, 16, 2000, 0, 0, 1, 1, 6);
        j.block = 1'b1;
        load_job(j);
        hrd_done_wait = 300;
        hwr_fault_beat = 10;
        hwr_fault_pr = PR_OUT_DENIED;
        hwr_done_wait = 4;
        run_job(j, status, cycles);
        check_end("HARQ write fault behind a late HARQ read done", DMA_FAULT, STREAM_HARQ_WR,
                  10 * 64, j.harq_addr + 10 * 64);
        check_pr("HARQ write fault behind a late HARQ read done", PR_OUT_DENIED);
        hrd_done_wait = 0;
        hwr_done_wait = 0;
        j = new_job(1024, 16, 2000, 0, 0, 0, 1, 7);
        j.block = 1'b1;
        load_job(j);
        hwr_fault_beat = 20;
        hwr_fault_pr = PR_OUT_FAILURE;
        run_job(j, status, cycles);
        check_end("HARQ write fault in the tail", DMA_FAULT, STREAM_HARQ_WR, 20 * 64,
                  j.harq_addr + 20 * 64);
        check_pr("HARQ write fault in the tail", PR_OUT_FAILURE);
        hwr_fault_beat = -1;

        // A fault without a page request reports outcome 0
        j = new_job(1024, 8, 900, 1, 0, 0, 1, 8);
        load_job(j);
        rin_fault_beat = 3;
        rin_fault_pr = PR_OUT_NONE;
        run_job(j, status, cycles);
        check_pr("input fault without a page request", PR_OUT_NONE);
        rin_fault_beat = -1;
        j = new_job(104, 8, 400, 2, 0, 1, 1, 9);
        full_job(j, cycles);
        pr_wait_random = 1'b0;
        $display("pr: rdm_pr_wait compared in %0d cycles, %0d with a wait", pr_wait_checks,
                 pr_wait_high);
        if (pr_wait_high == 0) begin
          $error("pr: no stream ever waited for a page");
          errors++;
        end
      end
      "random_share": begin
        // Jobs on two images of two PASIDs back to back. The testbench starts a job on an image
        // only after every earlier job on an overlapping image of its PASID is done, as the job
        // unit does.
        int pasids[2] = '{16'h140, 16'h141};
        longint images[2] = '{HARQ_BASE + 64'h10_0000, HARQ_BASE + 64'h10_0c00};
        int jobs_started = 0;
        int jobs_held = 0;
        job_t started[$];
        for (int p = 0; p < 2; p++) begin
          for (int m = 0; m < 2; m++) begin
            for (int i = 0; i < 3 * 6144 + 12; i++) begin
              byte value = byte'($urandom_range(255));
              harq_image[image_key(pasids[p], images[m]+i)] = value;
              lgz_model_mem_write8(pasids[p], images[m] + i, value);
            end
          end
        end
        for (int n = 0; n < 20; n++) begin
          int sizes[3] = '{40, 528, 1024};
          int k = sizes[$urandom_range(2)];
          int rv = $urandom_range(3);
          bit depends;
          j = new_job(k, (k > 40) ? 16 : 0, 3 * k + $urandom_range(600), rv, 0, $urandom_range(1),
                      $urandom_range(1), n % 12);
          j.pasid = pasids[$urandom_range(1)];
          j.harq_addr = images[$urandom_range(1)] + 64'($urandom_range(2) * 1000);
          j.block = $urandom_range(1);
          if (n % 5 == 2) j.harq_in = 1'b1;

          // Wait for the earlier jobs when the new one shares bytes of an image with them
          depends = 1'b0;
          foreach (started[m]) begin
            if ((started[m].harq_in || started[m].harq_out) && (j.harq_in || j.harq_out) &&
                (started[m].pasid == j.pasid) &&
                ranges_overlap(started[m].harq_addr, started[m].harq_addr + 3 * started[m].k + 11,
                               j.harq_addr, j.harq_addr + 3 * j.k + 11))
              depends = 1'b1;
          end
          if (depends) begin
            jobs_held++;
            while (done_count < jobs_started) @(negedge clk);
          end
          if (done_count == jobs_started) started.delete();
          for (int i = 0; i < j.e; i++) begin
            lgz_model_mem_write8(j.pasid, j.in_addr + i, $urandom_range(255));
          end
          model_job(j);
          for (int b = 0; b < 4; b++) begin
            for (int r = 0; r < ROWS; r++) row_written[j.buffer][b][r] = 1'b0;
          end
          tail_written[j.buffer] = 1'b0;
          hwr_done_wait = $urandom_range(1) ? 0 : $urandom_range(300);
          start_job(j);
          started.push_back(j);
          jobs_started++;
          @(negedge clk);
          while (!rdm_start_ready) @(negedge clk);
          check_job(j);
        end
        while (done_count < jobs_started) @(negedge clk);
        hwr_done_wait = 0;
        $display("[%0d] %0d jobs done, %0d failed, %0d held for an earlier job on their image",
                 cycle, done_count, done_failed, jobs_held);
        if (done_failed != 0 || jobs_held < 4) begin
          $error("shared images: %0d jobs failed, %0d held", done_failed, jobs_held);
          errors++;
        end
      end
      "harq_order": begin
        int streams;

        // Hold the last beat of a K=1024 image for 3000 cycles
        hrd_last_wait = 3000;
        j = new_job(1024, 16, 3000, 0, 0, 1, 1, 1);
        full_job(j, cycles);
        check_write_after_read("late last HARQ read beat");

        // The same while the HARQ read waits for a page
        hrd_last_page = 1'b1;
        j = new_job(1024, 16, 2600, 2, 0, 1, 1, 2);
        j.block = 1'b1;
        full_job(j, cycles);
        check_write_after_read("HARQ read waiting for a page");
        hrd_last_page = 1'b0;

        // Fail the late last beat, after which no HARQ write may open
        hrd_last_wait = 600;
        hrd_fault_beat = 48;
        j = new_job(1024, 16, 3000, 1, 0, 1, 1, 3);
        load_job(j);
        streams = hwr_streams;
        run_job(j, status, cycles);
        check_end("late HARQ read fault", DMA_FAULT, STREAM_HARQ_RD, 48 * 64,
                  j.harq_addr + 48 * 64);
        if (hwr_streams != streams || hwr_offer_cycle >= 0) begin
          $error("late HARQ read fault: a HARQ write was offered in cycle %0d", hwr_offer_cycle);
          errors++;
        end
        hrd_fault_beat = -1;
        j = new_job(528, 8, 1700, 3, 0, 1, 1, 4);
        full_job(j, cycles);

        // Hold the last beat of the largest image
        hrd_last_wait = 3000;
        j = new_job(6144, 24, 18444, 1, 0, 1, 1, 5);
        full_job(j, cycles);
        check_write_after_read("late last HARQ read beat at K=6144");
        hrd_last_wait = 0;
      end
      "budget": begin
        j = new_job(6144, 0, 18444, 0, 0, 1, 1, 1);
        full_job(j, cycles);
        $display("budget: K=6144 E=18444 RV0 with HARQ in and out takes %0d cycles (limit 1300)",
                 cycles);
        $display("budget: front end %0d cycles, folding to done %0d cycles",
                 fold_cycle - job_first, cycles - (fold_cycle - job_first));
        if (cycles > 1300) begin
          $error("budget: %0d cycles is above the limit of 1300", cycles);
          errors++;
        end
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (10) @(negedge clk);
    errors += write_early + u_dut.u_rdm_chk.failures + u_dut.u_dibuf.u_dibuf_chk.failures;
    if (errors == 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
    else
      $display("TEST FAILED with %0d errors, %0d checker failures", errors, lgz_check_pkg::failures);
    $finish;
  end

  // Let the streams wait for pages at random, and compare the unit's report with their OR
  bit hrd_page_held = 1'b0;
  int pr_wait_checks = 0;
  int pr_wait_high = 0;
  always @(negedge clk) begin
    if (pr_wait_random) begin
      if ($urandom_range(19) == 0) rin_pr_wait <= !rin_pr_wait;
      if ($urandom_range(19) == 0) hrd_pr_wait <= !hrd_pr_wait;
      if ($urandom_range(19) == 0) hwr_pr_wait <= !hwr_pr_wait;
    end else begin
      rin_pr_wait <= 1'b0;
      hrd_pr_wait <= hrd_page_held;
      hwr_pr_wait <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      pr_wait_checks <= pr_wait_checks + 1;
      if (rdm_pr_wait) pr_wait_high <= pr_wait_high + 1;
      if (rdm_pr_wait !== (rin_pr_wait || hrd_pr_wait || hwr_pr_wait)) begin
        $error("rdm_pr_wait is %0d with stream waits %b", rdm_pr_wait,
               {rin_pr_wait, hrd_pr_wait, hwr_pr_wait});
        errors++;
      end
    end
  end

  // Watch the stream ends and cancels
  always @(posedge clk) begin
    if (rin_done_valid) begin
      rin_done_cycle <= cycle;
      rin_done_seen  <= rin_done_status;
    end
    if (hrd_done_valid) hrd_done_cycle <= cycle;
    if (rin_cancel) rin_cancel_cycle <= cycle;
  end

endmodule
