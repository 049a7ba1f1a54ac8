// Read stream client

module lgz_mem_rd_client (
    input  logic         clk,
    input  logic         rst_n,
    output logic         cmd_valid,
    input  logic         cmd_ready,
    output logic [ 19:0] cmd_pasid,
    output logic         cmd_priv,
    output logic [ 63:0] cmd_addr,
    output logic [ 31:0] cmd_len,
    input  logic         rd_valid,
    output logic         rd_ready,
    input  logic [511:0] rd_data,
    input  logic         rd_last,
    input  logic         done_valid,
    input  logic [  1:0] done_status,
    input  logic [ 31:0] done_bytes,
    input  logic [ 63:0] done_addr,
    output logic         cancel,
    output logic         cmd_block,
    input  logic         pr_wait,
    input  logic [  1:0] done_pr
);
  import lgz_bfm_pkg::*;

  string name = "read";
  int unsigned ready_percent = 100;
  int unsigned streams = 0;
  bit priv = 0;
  bit block = 0;
  int unsigned mismatches = 0;

  bit busy;
  int unsigned pasid_now;
  longint unsigned addr_now;
  int unsigned len_now;
  int unsigned beats_total;
  int unsigned beats_seen;
  bit done_seen;
  logic [1:0] status_seen;
  int unsigned bytes_seen;
  longint unsigned addr_seen;
  logic [1:0] pr_seen;
  bit waited;
  longint wait_cycles;

  initial begin
    cmd_valid = 0;
    cmd_pasid = '0;
    cmd_priv = 0;
    cmd_addr = '0;
    cmd_len = '0;
    cmd_block = 0;
    rd_ready = 0;
    cancel = 0;
  end

  function automatic void mismatch(string text);
    mismatches++;
    if (mismatches <= 10) $error("%s: %s", name, text);
  endfunction

  // Check every delivered beat against the memory image
  always @(negedge rst_n) busy = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_valid && rd_ready) begin
        if (!busy) begin
          mismatch("beat delivered with no stream open");
        end else begin
          for (int b = 0; b < 64; b++) begin
            longint unsigned pos;
            byte unsigned expected;
            pos = 64 * longint'(beats_seen) + b;
            expected = (pos < len_now) ? va_read8(pasid_now, addr_now + pos) : 8'h00;
            if (rd_data[8*b+:8] != expected) begin
              mismatch($sformatf(
                       "stream va %h len %0d: beat %0d byte %0d expected %02h seen %02h",
                       addr_now,
                       len_now,
                       beats_seen,
                       b,
                       expected,
                       rd_data[8*b+:8]
                       ));
            end
          end
          if (rd_last != (beats_seen == beats_total - 1)) begin
            mismatch($sformatf(
                     "stream va %h len %0d: beat %0d of %0d has rd_last %0d",
                     addr_now,
                     len_now,
                     beats_seen,
                     beats_total,
                     rd_last
                     ));
          end
          beats_seen++;
        end
      end
      if (done_valid) begin
        if (!busy) mismatch("done with no stream open");
        done_seen   = 1;
        status_seen = done_status;
        bytes_seen  = done_bytes;
        addr_seen   = done_addr;
      pr_seen     = done_pr;
      end
    end
  end

  // Hold back rd_ready at random
  always @(negedge clk) rd_ready <= $urandom_range(99, 0) < ready_percent;

  // Open a stream and wait for the handshake
  // Note the page waits of the open stream
  always @(posedge clk) begin
    if (rst_n && pr_wait) begin
      if (!busy) mismatch("pr_wait high with no stream open");
      waited = 1;
      wait_cycles++;
    end
  end

  task automatic wait_pr_wait();
    while (!pr_wait && !done_seen) @(posedge clk);
  endtask

  // Start a stream's bookkeeping and offer its command
  task automatic offer_command(int unsigned pasid, longint unsigned addr, int unsigned len);
    busy = 1;
    pasid_now = pasid;
    addr_now = addr;
    len_now = len;
    beats_total = (len + 63) / 64;
    beats_seen = 0;
    done_seen = 0;
    waited = 0;
    wait_cycles = 0;
    cmd_valid = 1;
    cmd_pasid = pasid[19:0];
    cmd_priv = priv;
    cmd_addr = addr;
    cmd_len = len;
    cmd_block = block;
  endtask

  task automatic open_stream(int unsigned pasid, longint unsigned addr, int unsigned len);
    @(negedge clk);
    offer_command(pasid, addr, len);
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 0;
  endtask

  task automatic wait_done();
    while (!done_seen) @(posedge clk);
    @(negedge clk);
    busy = 0;
    streams++;
  endtask

  // Read a stream and check its end
  task automatic read_stream(int unsigned pasid, longint unsigned addr, int unsigned len,
                             logic [1:0] status = 2'd0, longint unsigned fault_addr = 0,
                             logic [1:0] pr = 2'd0);
    open_stream(pasid, addr, len);
    wait_done();
    check_end(status, fault_addr, pr);
  endtask

  task automatic check_end(logic [1:0] status, longint unsigned fault_addr, logic [1:0] pr = 2'd0);
    if (pr_wait) mismatch("pr_wait still high after the stream ended");
    if (pr_seen != pr) begin
      mismatch($sformatf(
               "stream va %h len %0d: done_pr expected %0d seen %0d", addr_now, len_now, pr, pr_seen
               ));
    end
    if (status_seen != status) begin
      mismatch($sformatf(
               "stream va %h len %0d: status expected %0d seen %0d",
               addr_now,
               len_now,
               status,
               status_seen
               ));
    end else if (status == 2'd0) begin
      if (beats_seen != beats_total) begin
        mismatch($sformatf(
                 "stream va %h len %0d: %0d beats, expected %0d",
                 addr_now,
                 len_now,
                 beats_seen,
                 beats_total
                 ));
      end
      if (bytes_seen != len_now) begin
        mismatch($sformatf(
                 "stream va %h: done_bytes %0d, expected %0d", addr_now, bytes_seen, len_now));
      end
    end else if (status == 2'd1) begin
      if (addr_seen != fault_addr || bytes_seen != fault_addr - addr_now) begin
        mismatch($sformatf(
                 "stream va %h len %0d: fault at %h after %0d bytes, expected %h after %0d",
                 addr_now,
                 len_now,
                 addr_seen,
                 bytes_seen,
                 fault_addr,
                 fault_addr - addr_now
                 ));
      end
      if (beats_seen > beats_total) mismatch("too many beats before the fault");
    end
  endtask

  // Cancel a stream after some beats
  task automatic cancel_stream(int unsigned pasid, longint unsigned addr, int unsigned len,
                               int unsigned after_beats);
    open_stream(pasid, addr, len);
    while (beats_seen < after_beats && !done_seen) @(posedge clk);
    @(negedge clk);
    cancel = 1;
    wait_done();
    cancel = 0;
    if (status_seen != 2'd3 && !(status_seen == 2'd0 && beats_seen == beats_total)) begin
      mismatch($sformatf("cancelled stream va %h: status %0d", addr_now, status_seen));
    end
  endtask

  // Offer a command with cancel already high, as a client does that is
  // cancelled before the handshake, and expect a prompt CANCELLED end
  task automatic cancel_at_command(int unsigned pasid, longint unsigned addr, int unsigned len,
                                   int unsigned bound, bit pulse = 0);
    int unsigned cycles;
    bit taken;
    @(negedge clk);
    cancel = 1;
    offer_command(pasid, addr, len);
    cycles = 0;
    @(posedge clk);
    while (!cmd_ready && cycles < bound) begin
      @(posedge clk);
      cycles++;
    end
    taken = cmd_ready;
    @(negedge clk);
    cmd_valid = 0;
    // Lower cancel right after the handshake when asked
    if (pulse) cancel = 0;
    if (!taken) begin
      mismatch($sformatf("stream va %h: command not taken in %0d cycles while cancel is high",
                         addr, bound));
      cancel = 0;
      busy = 0;
      return;
    end
    cycles = 0;
    while (!done_seen && cycles < bound) begin
      @(posedge clk);
      cycles++;
    end
    @(negedge clk);
    cancel = 0;
    if (!done_seen) begin
      mismatch($sformatf("stream va %h taken with cancel high has not ended in %0d cycles", addr,
                         bound));
      wait_done();
    end else begin
      busy = 0;
      streams++;
    end
    if (status_seen != 2'd3 || bytes_seen != 0 || beats_seen != 0) begin
      mismatch($sformatf("stream va %h taken with cancel high: status %0d, %0d bytes, %0d beats",
                         addr, status_seen, bytes_seen, beats_seen));
    end
  endtask

endmodule
