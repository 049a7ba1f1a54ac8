// Write stream client

module lgz_mem_wr_client (
    input  logic         clk,
    input  logic         rst_n,
    output logic         cmd_valid,
    input  logic         cmd_ready,
    output logic [ 19:0] cmd_pasid,
    output logic         cmd_priv,
    output logic [ 63:0] cmd_addr,
    output logic [ 31:0] cmd_len,
    output logic         wr_valid,
    input  logic         wr_ready,
    output logic [511:0] wr_data,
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

  string name = "write";
  int unsigned valid_percent = 100;
  int unsigned streams = 0;
  bit priv = 0;
  bit block = 0;
  int unsigned mismatches = 0;

  bit busy;
  int unsigned pasid_now;
  longint unsigned addr_now;
  int unsigned len_now;
  int unsigned beats_total;
  int unsigned beats_sent;
  byte unsigned data_now[];
  bit done_seen;
  longint done_time;
  logic [1:0] status_seen;
  int unsigned bytes_seen;
  longint unsigned addr_seen;
  logic [1:0] pr_seen;
  bit waited;
  longint wait_cycles;
  bit stop_sending;

  initial begin
    cmd_valid = 0;
    cmd_pasid = '0;
    cmd_priv = 0;
    cmd_addr = '0;
    cmd_len = '0;
    cmd_block = 0;
    wr_valid = 0;
    wr_data = '0;
    cancel = 0;
  end

  function automatic void mismatch(string text);
    mismatches++;
    if (mismatches <= 10) $error("%s: %s", name, text);
  endfunction

  always @(negedge rst_n) busy = 0;

  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      if (!busy) mismatch("done with no stream open");
      done_seen   = 1;
      done_time   = $time;
      status_seen = done_status;
      bytes_seen  = done_bytes;
      addr_seen   = done_addr;
      pr_seen     = done_pr;
    end
  end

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

  // Start a stream's bookkeeping and data, and offer its command
  task automatic offer_command(int unsigned pasid, longint unsigned addr, int unsigned len);
    busy = 1;
    pasid_now = pasid;
    addr_now = addr;
    len_now = len;
    beats_total = (len + 63) / 64;
    beats_sent = 0;
    done_seen = 0;
    waited = 0;
    wait_cycles = 0;
    stop_sending = 0;
    data_now = new[len];
    foreach (data_now[i]) data_now[i] = byte'($urandom_range(255, 0));
    cmd_valid = 1;
    cmd_pasid = pasid[19:0];
    cmd_priv  = priv;
    cmd_addr  = addr;
    cmd_len   = len;
    cmd_block = block;
  endtask

  task automatic open_stream(int unsigned pasid, longint unsigned addr, int unsigned len);
    @(negedge clk);
    offer_command(pasid, addr, len);
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 0;
  endtask

  // Send the stream's beats; bytes past the end carry noise
  task automatic send_beats();
    while (beats_sent < beats_total && !stop_sending) begin
      if ($urandom_range(99, 0) < valid_percent) begin
        wr_valid = 1;
        for (int b = 0; b < 64; b++) begin
          longint unsigned pos;
          pos = 64 * longint'(beats_sent) + b;
          wr_data[8*b+:8] = (pos < len_now) ? data_now[pos] : byte'($urandom_range(255, 0));
        end
        do @(posedge clk); while (!wr_ready && !stop_sending);
        if (wr_ready) beats_sent++;
        @(negedge clk);
        wr_valid = 0;
      end else begin
        @(negedge clk);
      end
    end
  endtask

  task automatic wait_done();
    while (!done_seen) @(posedge clk);
    @(negedge clk);
    busy = 0;
    streams++;
  endtask

  // Compare the first count bytes of the stream with memory
  task automatic check_landed(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      byte unsigned seen;
      seen = va_read8(pasid_now, addr_now + i);
      if (seen != data_now[i]) begin
        mismatch($sformatf(
                 "stream va %h len %0d: byte %0d expected %02h in memory, seen %02h",
                 addr_now,
                 len_now,
                 i,
                 data_now[i],
                 seen
                 ));
        break;
      end
    end
  endtask

  task automatic write_stream(int unsigned pasid, longint unsigned addr, int unsigned len,
                              logic [1:0] status = 2'd0, longint unsigned fault_addr = 0,
                              logic [1:0] pr = 2'd0);
    open_stream(pasid, addr, len);
    send_beats();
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
      if (bytes_seen != len_now) begin
        mismatch($sformatf(
                 "stream va %h: done_bytes %0d, expected %0d", addr_now, bytes_seen, len_now));
      end
      check_landed(len_now);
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
      check_landed(bytes_seen);
    end
  endtask

  // Cancel a stream after some beats
  task automatic cancel_stream(int unsigned pasid, longint unsigned addr, int unsigned len,
                               int unsigned after_beats);
    open_stream(pasid, addr, len);
    fork
      send_beats();
      begin
        while (beats_sent < after_beats && !done_seen) @(posedge clk);
        stop_sending = 1;
      end
    join
    @(negedge clk);
    cancel = 1;
    wait_done();
    cancel = 0;
    if (status_seen != 2'd3 && !(status_seen == 2'd0 && beats_sent == beats_total)) begin
      mismatch($sformatf("cancelled stream va %h: status %0d", addr_now, status_seen));
    end
  endtask

  // Offer a command with cancel already high, as a client does that is
  // cancelled before the handshake, then offer beats until the stream ends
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
    fork
      send_beats();
      begin
        while (!done_seen && cycles < bound) begin
          @(posedge clk);
          cycles++;
        end
        stop_sending = 1;
      end
    join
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
    if (status_seen != 2'd3 || bytes_seen != 0) begin
      mismatch($sformatf("stream va %h taken with cancel high: status %0d, %0d bytes", addr,
                         status_seen, bytes_seen));
    end
  endtask

endmodule
