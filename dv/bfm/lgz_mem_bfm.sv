// Host memory slave model

module lgz_mem_bfm #(
    parameter int ID_W   = 4,
    parameter int USER_W = 21
) (
    input logic clk,
    input logic rst_n,

    input  logic              m_awvalid,
    output logic              m_awready,
    input  logic [  ID_W-1:0] m_awid,
    input  logic [      63:0] m_awaddr,
    input  logic [       7:0] m_awlen,
    input  logic [       2:0] m_awsize,
    input  logic [       1:0] m_awburst,
    input  logic [USER_W-1:0] m_awuser,
    input  logic              m_wvalid,
    output logic              m_wready,
    input  logic [     511:0] m_wdata,
    input  logic [      63:0] m_wstrb,
    input  logic              m_wlast,
    output logic              m_bvalid,
    input  logic              m_bready,
    output logic [  ID_W-1:0] m_bid,
    output logic [       1:0] m_bresp,
    input  logic              m_arvalid,
    output logic              m_arready,
    input  logic [  ID_W-1:0] m_arid,
    input  logic [      63:0] m_araddr,
    input  logic [       7:0] m_arlen,
    input  logic [       2:0] m_arsize,
    input  logic [       1:0] m_arburst,
    input  logic [USER_W-1:0] m_aruser,
    output logic              m_rvalid,
    input  logic              m_rready,
    output logic [  ID_W-1:0] m_rid,
    output logic [     511:0] m_rdata,
    output logic [       1:0] m_rresp,
    output logic              m_rlast
);
  import lgz_bfm_pkg::*;

  // Usage
  //   The memory and the page tables live in lgz_bfm_pkg; map buffers with
  //   lgz_bfm_pkg::alloc_buffer() and fill them with va_write8(). Every access
  //   must fall in a page that a translation from the agent still covers.
  //   Knobs below may be changed at any time by hierarchical assignment; the
  //   write latency counts from the last W beat to the B response.
  //   Completed write bursts are pushed to lgz_bfm_pkg::write_events.
  //   Error responses come from lgz_bfm_pkg::inject_error(pa, resp).
  //   With write_at_b set (or +MEM_WRITE_AT_B), written data reaches memory
  //   only when its B response is sent, and a read returns memory as it was
  //   when its AR was accepted. With order_check set (also by +MEM_WRITE_AT_B),
  //   a read that overlaps a write still waiting for its B response is an
  //   error.
  //   hold_b() gives writes that start in a physical range a B latency of
  //   their own. With log_lines set, the cycle of every read request and of
  //   every B response is kept per 64-byte line.
  //   hold_read() gives the next reads that overlap a physical range a latency
  //   of their own, and an error response if one is given. With lines_only
  //   set, the error response goes to the beats inside the range alone.
  //   With +MEM_LATENCY_FIELD=N the command-line latencies are a fixed
  //   function of the burst's address, its direction and N, so a change in
  //   the order of requests draws no new latencies.
  int unsigned latency_min = 4;
  int unsigned latency_max = 40;
  int unsigned write_latency_min = 4;
  int unsigned write_latency_max = 40;
  int unsigned ready_percent = 80;
  int unsigned data_percent = 85;
  bit interleave = 1;
  bit write_at_b = 0;
  bit order_check = 0;
  int unsigned behind_window = 256;
  bit log_lines = 0;

  localparam int ID_NUM = 1 << ID_W;

  typedef struct {
    int unsigned serial;
    int unsigned pasid;
    longint unsigned addr;
    int unsigned beats;
    int unsigned sent;
    bit [1:0] resp;
    longint ready_time;
    longint unsigned error_first;
    longint unsigned error_last;
    bit [1:0] error_resp;
  } burst_t;

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned pasid;
    int unsigned serial;
  } aw_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0] strb;
    logic last;
  } w_t;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
    int unsigned latency_min;
    int unsigned latency_max;
  } b_range_t;

  // Physical ranges with their own B latency
  b_range_t b_ranges[$];

  // Physical ranges whose next reads get their own latency and response
  typedef struct {
    longint unsigned first;
    longint unsigned last;
    int unsigned latency;
    bit [1:0] resp;
    int unsigned uses;
    bit lines_only;
  } read_rule_t;
  read_rule_t read_rules[$];
  int unsigned read_rules_applied;

  // Cycles of read requests and B responses by line
  longint line_read_times[longint unsigned][$];
  longint line_b_times[longint unsigned][$];

  // Beats held until their B response, and read data taken at AR, by serial
  w_t held_w[int unsigned][$];
  logic [511:0] read_image[int unsigned][$];

  // Reads issued while an overlapping write waited for B, and reads within behind_window
  // cycles after its B
  int unsigned order_violations;
  int unsigned reads_behind_b;
  longint line_b_cycle[longint unsigned];

  burst_t read_q[ID_NUM][$];
  burst_t resp_q[ID_NUM][$];
  aw_t aw_q[$];
  w_t w_q[$];
  bit r_hold;
  bit b_hold;
  logic [ID_W-1:0] r_current;
  logic [ID_W-1:0] b_current;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned max_reads;
  int unsigned max_writes;
  longint cycle;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // Take latencies from the command line over the knobs, for runs that model a distant host
  int unsigned plus_read_min;
  int unsigned plus_read_max;
  int unsigned plus_write_min;
  int unsigned plus_write_max;
  bit plus_read;
  bit plus_write;
  bit by_address;
  int unsigned latency_field;
  initial begin
    by_address = $value$plusargs("MEM_LATENCY_FIELD=%d", latency_field);
    plus_read = $value$plusargs("MEM_READ_LATENCY_MIN=%d", plus_read_min) &&
        $value$plusargs("MEM_READ_LATENCY_MAX=%d", plus_read_max);
    plus_write = $value$plusargs("MEM_WRITE_LATENCY_MIN=%d", plus_write_min) &&
        $value$plusargs("MEM_WRITE_LATENCY_MAX=%d", plus_write_max);
    if ($test$plusargs("MEM_WRITE_AT_B")) begin
      write_at_b  = 1;
      order_check = 1;
    end
  end

  // Mix a burst address into a latency of the given range
  function automatic longint address_latency(longint unsigned addr, bit write,
                                             int unsigned low, int unsigned high);
    longint unsigned mix;
    mix = addr ^ (64'(write) << 63) ^ (64'(latency_field) * 64'h9E37_79B9_7F4A_7C15);
    mix = (mix ^ (mix >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mix = (mix ^ (mix >> 27)) * 64'h94D0_49BB_1331_11EB;
    mix = mix ^ (mix >> 31);
    return longint'(low + mix % (high - low + 1));
  endfunction

  function automatic longint delay(longint unsigned addr);
    if (plus_read && by_address) return address_latency(addr, 0, plus_read_min, plus_read_max);
    if (plus_read) return longint'($urandom_range(plus_read_max, plus_read_min));
    return longint'($urandom_range(latency_max, latency_min));
  endfunction

  function automatic void hold_b(longint unsigned first, longint unsigned last,
                                 int unsigned latency_min, int unsigned latency_max);
    b_ranges.push_back('{first: first, last: last, latency_min: latency_min,
                         latency_max: latency_max});
  endfunction

  function automatic void hold_read(longint unsigned first, longint unsigned last,
                                    int unsigned latency, bit [1:0] resp = 2'b00,
                                    int unsigned uses = 1, bit lines_only = 0);
    read_rules.push_back('{first: first, last: last, latency: latency, resp: resp, uses: uses,
                           lines_only: lines_only});
  endfunction

  // Apply the first live read rule that a burst overlaps
  function automatic void apply_read_rule(ref burst_t burst);
    longint unsigned last;
    last = burst.addr + 64 * burst.beats - 1;
    foreach (read_rules[i]) begin
      if (read_rules[i].uses == 0) continue;
      if (burst.addr > read_rules[i].last || last < read_rules[i].first) continue;
      burst.ready_time = cycle + read_rules[i].latency;
      if (read_rules[i].lines_only) begin
        burst.error_first = read_rules[i].first;
        burst.error_last  = read_rules[i].last;
        burst.error_resp  = read_rules[i].resp;
      end else if (read_rules[i].resp != 2'b00) burst.resp = read_rules[i].resp;
      read_rules[i].uses--;
      read_rules_applied++;
      return;
    end
  endfunction

  function automatic longint write_delay(longint unsigned addr);
    foreach (b_ranges[i]) begin
      if (addr >= b_ranges[i].first && addr <= b_ranges[i].last)
        return longint'($urandom_range(b_ranges[i].latency_max, b_ranges[i].latency_min));
    end
    if (plus_write && by_address)
      return address_latency(addr, 1, plus_write_min, plus_write_max);
    if (plus_write) return longint'($urandom_range(plus_write_max, plus_write_min));
    return longint'($urandom_range(write_latency_max, write_latency_min));
  endfunction

  function automatic int unsigned reads_outstanding();
    int unsigned count;
    foreach (read_q[id]) count += read_q[id].size();
    return count;
  endfunction

  function automatic int unsigned writes_outstanding();
    int unsigned count;
    foreach (resp_q[id]) count += resp_q[id].size();
    return count + aw_q.size();
  endfunction

  // Check the form of one request
  function automatic void check_request(string kind, logic [63:0] addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst);
    if (addr[5:0] != 0)
      report_error($sformatf("memory: %s address %h not 64-byte aligned", kind, addr));
    if (size != 3'd6) report_error($sformatf("memory: %s size %0d, expected 6", kind, size));
    if (burst != 2'b01)
      report_error($sformatf("memory: %s burst type %0d, expected INCR", kind, burst));
    if (len > 8'd63) report_error($sformatf("memory: %s length %0d beats", kind, len + 1));
    if ((addr & 64'hFFF) + (64'(len) + 1) * 64 > 64'd4096) begin
      report_error($sformatf("memory: %s at %h of %0d beats crosses 4 KB", kind, addr, len + 1));
    end
  endfunction

  // Check a read against the writes that have no B response yet
  function automatic void check_read_order(longint unsigned addr, int unsigned beats);
    longint unsigned last;
    last = addr + 64 * beats - 1;
    foreach (aw_q[i]) begin
      if (aw_q[i].addr <= last && aw_q[i].addr + 64 * aw_q[i].beats - 1 >= addr) begin
        order_violations++;
        report_error($sformatf("memory: read at %h (%0d beats) overlaps the write at %h before its data",
                               addr, beats, aw_q[i].addr));
      end
    end
    foreach (resp_q[id]) begin
      for (int i = 0; i < resp_q[id].size(); i++) begin
        if (resp_q[id][i].addr <= last && resp_q[id][i].addr + 64 * resp_q[id][i].beats - 1 >= addr)
        begin
          order_violations++;
          report_error($sformatf(
                       "memory: read at %h (%0d beats) overlaps the write at %h before its B response",
                       addr,
                       beats,
                       resp_q[id][i].addr
                       ));
        end
      end
    end
    for (int unsigned beat = 0; beat < beats; beat++) begin
      if (line_b_cycle.exists((addr >> 6) + beat) && cycle - line_b_cycle[(addr>>6)+beat] <= behind_window)
      begin
        reads_behind_b++;
        break;
      end
    end
  endfunction

  // Pick a random ID whose head is due
  function automatic int pick(ref burst_t queue[ID_NUM][$]);
    int candidates[$];
    for (int id = 0; id < ID_NUM; id++) begin
      if (queue[id].size() != 0 && queue[id][0].ready_time <= cycle) candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (read_q[id]) read_q[id].delete();
      foreach (resp_q[id]) resp_q[id].delete();
      aw_q.delete();
      w_q.delete();
      held_w.delete();
      read_image.delete();
      r_hold = 0;
      b_hold = 0;
      reset_block_side();
      m_arready <= 0;
      m_awready <= 0;
      m_wready <= 0;
      m_rvalid <= 0;
      m_bvalid <= 0;
      m_rid <= '0;
      m_bid <= '0;
      m_rdata <= '0;
      m_rresp <= '0;
      m_bresp <= '0;
      m_rlast <= 0;
    end else begin
      burst_t burst;
      aw_t aw;
      int chosen;

      cycle++;

      // Take a read request
      if (m_arvalid && m_arready) begin
        check_request("read", m_araddr, m_arlen, m_arsize, m_arburst);
        burst.pasid = m_aruser[19:0];
        burst.addr = m_araddr & ~64'h3F;
        burst.beats = m_arlen + 1;
        burst.sent = 0;
        burst.resp = response_for(burst.addr);
        burst.ready_time = cycle + delay(burst.addr);
        burst.error_resp = 2'b00;
        if (read_rules.size() != 0) apply_read_rule(burst);
        burst.serial = access_issue(burst.pasid, burst.addr, burst.beats, 0, $time);
        if (order_check) check_read_order(burst.addr, burst.beats);
        if (log_lines) begin
          for (int unsigned beat = 0; beat < burst.beats; beat++)
            line_read_times[(burst.addr>>6)+beat].push_back(cycle);
        end
        if (write_at_b) begin
          for (int beat = 0; beat < burst.beats; beat++)
            read_image[burst.serial].push_back(phys_read_line(burst.addr + 64 * beat));
        end
        read_q[m_arid].push_back(burst);
        if (reads_outstanding() > max_reads) max_reads = reads_outstanding();
      end

      // Take a write request and write data
      if (m_awvalid && m_awready) begin
        check_request("write", m_awaddr, m_awlen, m_awsize, m_awburst);
        aw.id = m_awid;
        aw.addr = m_awaddr & ~64'h3F;
        aw.beats = m_awlen + 1;
        aw.pasid = m_awuser[19:0];
        aw.serial = access_issue(aw.pasid, aw.addr, aw.beats, 1, $time);
        aw_q.push_back(aw);
        if (writes_outstanding() > max_writes) max_writes = writes_outstanding();
      end
      if (m_wvalid && m_wready) w_q.push_back('{data: m_wdata, strb: m_wstrb, last: m_wlast});

      // Retire a read beat
      if (m_rvalid && m_rready) begin
        r_hold = 0;
        read_q[r_current][0].sent++;
        if (read_q[r_current][0].sent == read_q[r_current][0].beats) begin
          read_image.delete(read_q[r_current][0].serial);
          access_retire(read_q[r_current][0].serial);
          void'(read_q[r_current].pop_front());
          reads_done++;
        end
      end

      // Retire a write response
      if (m_bvalid && m_bready) begin
        b_hold = 0;
        burst  = resp_q[b_current].pop_front();
        if (held_w.exists(burst.serial)) begin
          for (int beat = 0; beat < held_w[burst.serial].size(); beat++) begin
            phys_write_line(burst.addr + 64 * beat, held_w[burst.serial][beat].data,
                            held_w[burst.serial][beat].strb);
          end
          held_w.delete(burst.serial);
        end
        if (order_check) begin
          for (int unsigned beat = 0; beat < burst.beats; beat++)
            line_b_cycle[(burst.addr>>6)+beat] = cycle;
        end
        if (log_lines) begin
          for (int unsigned beat = 0; beat < burst.beats; beat++)
            line_b_times[(burst.addr>>6)+beat].push_back(cycle);
        end
        access_retire(burst.serial);
        write_events.push_back('{pasid: burst.pasid, addr: burst.addr, beats: burst.beats,
                               resp: burst.resp, time_done: $time});
        writes_done++;
      end

      // Commit whole write bursts
      while (aw_q.size() != 0 && w_q.size() >= aw_q[0].beats) begin
        aw = aw_q.pop_front();
        burst.serial = aw.serial;
        burst.pasid = aw.pasid;
        burst.addr = aw.addr;
        burst.beats = aw.beats;
        burst.sent = 0;
        burst.resp = response_for(aw.addr);
        burst.ready_time = cycle + write_delay(aw.addr);
        for (int beat = 0; beat < aw.beats; beat++) begin
          w_t w;
          w = w_q.pop_front();
          if (w.last != (beat == aw.beats - 1)) begin
            report_error(
                $sformatf(
                "memory: write at %h beat %0d of %0d has wlast %0d", aw.addr, beat, aw.beats, w.last
                ));
          end
          if (burst.resp == 2'b00 && write_at_b) held_w[aw.serial].push_back(w);
          else if (burst.resp == 2'b00) phys_write_line(aw.addr + 64 * beat, w.data, w.strb);
        end
        resp_q[aw.id].push_back(burst);
      end

      // Offer the next read beat
      if (!r_hold) begin
        longint unsigned beat_addr;
        bit [1:0] beat_resp;
        chosen = -1;
        if (chance(data_percent)) begin
          if (!interleave && read_q[r_current].size() != 0 && read_q[r_current][0].sent != 0)
            chosen = r_current;
          else chosen = pick(read_q);
        end
        if (chosen >= 0) begin
          burst = read_q[chosen][0];
          r_current = chosen[ID_W-1:0];
          r_hold = 1;
          beat_addr = burst.addr + 64 * burst.sent;
          beat_resp = burst.resp;
          if (burst.error_resp != 2'b00 && beat_addr <= burst.error_last &&
              beat_addr + 63 >= burst.error_first)
            beat_resp = burst.error_resp;
          m_rvalid <= 1;
          m_rid <= chosen[ID_W-1:0];
          m_rresp <= beat_resp;
          if (beat_resp != 2'b00) m_rdata <= '0;
          else if (write_at_b) m_rdata <= read_image[burst.serial][burst.sent];
          else m_rdata <= phys_read_line(burst.addr + 64 * burst.sent);
          m_rlast <= burst.sent == burst.beats - 1;
        end else begin
          m_rvalid <= 0;
          m_rlast  <= 0;
        end
      end

      // Offer the next write response
      if (!b_hold) begin
        chosen = chance(data_percent) ? pick(resp_q) : -1;
        if (chosen >= 0) begin
          b_current = chosen[ID_W-1:0];
          b_hold = 1;
          m_bvalid <= 1;
          m_bid <= chosen[ID_W-1:0];
          m_bresp <= resp_q[chosen][0].resp;
        end else begin
          m_bvalid <= 0;
        end
      end

      m_arready <= chance(ready_percent);
      m_awready <= chance(ready_percent);
      m_wready  <= chance(ready_percent);
    end
  end

endmodule
