// Host portal master model

module lgz_portal_bfm (
    input logic clk,
    input logic rst_n,

    output logic         s_awvalid,
    input  logic         s_awready,
    output logic [  7:0] s_awid,
    output logic [ 15:0] s_awaddr,
    output logic [  7:0] s_awlen,
    output logic [  2:0] s_awsize,
    output logic [  1:0] s_awburst,
    output logic [ 21:0] s_awuser,
    output logic         s_wvalid,
    input  logic         s_wready,
    output logic [511:0] s_wdata,
    output logic [ 63:0] s_wstrb,
    output logic         s_wlast,
    input  logic         s_bvalid,
    output logic         s_bready,
    input  logic [  7:0] s_bid,
    input  logic [  1:0] s_bresp,
    input  logic         s_buser,
    output logic         s_arvalid,
    input  logic         s_arready,
    output logic [  7:0] s_arid,
    output logic [ 15:0] s_araddr,
    output logic [  7:0] s_arlen,
    output logic [  2:0] s_arsize,
    output logic [  1:0] s_arburst,
    input  logic         s_rvalid,
    output logic         s_rready,
    input  logic [  7:0] s_rid,
    input  logic [511:0] s_rdata,
    input  logic [  1:0] s_rresp,
    input  logic         s_rlast
);

  // Usage
  //   post(id, pasid, priv, deferrable, wq, descriptor) queues a 64-byte
  //   portal write for software thread (pasid, wq). A thread has one write on
  //   the bus at a time, as ENQCMD does. A retried deferrable write is sent
  //   again after a random delay; a refused non-deferrable write is dropped.
  //   Each finished write lands in `results` by id, and accepted ids are
  //   appended to `accepted_ids` in acceptance order. write_raw() and
  //   read_raw() send one arbitrary transfer and wait for its response.
  //   A reset abandons every write on the bus; their ids go to `lost_ids`, and
  //   flush() does the same for writes still queued.
  //   arm_release_write() and arm_release_read() hold one write and one read
  //   that go out in the cycle reset rises, which needs rst_n to rise between
  //   clock edges. wait_result() and wait_read() return their answers.
  //   With log_answers set, every B response is also appended to `answers`
  //   in the order of the responses, retries included.
  //   Only the process at the end drives the outputs; tasks and functions
  //   leave requests for it.
  int unsigned retry_delay_min = 1;
  int unsigned retry_delay_max = 60;
  int unsigned issue_percent = 70;
  int unsigned bready_percent = 80;

  localparam int RESULT_PENDING = 0;
  localparam int RESULT_ACCEPTED = 1;
  localparam int RESULT_DROPPED = 2;
  localparam int RESULT_RETRIED = 3;
  localparam int RESULT_LOST = 4;

  typedef struct {
    int unsigned id;
    logic [15:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [21:0] user;
    logic [63:0] strb;
    logic [511:0] data;
    bit raw;
    logic [7:0] awid;
    longint not_before;
    int unsigned tries;
  } write_t;

  typedef struct {
    int status;
    logic [1:0] bresp;
    logic buser;
    logic [7:0] bid;
    int unsigned tries;
    longint time_done;
  } result_t;

  typedef struct {
    int unsigned serial;
    logic [15:0] addr;
    logic [7:0] len;
    logic [7:0] id;
    longint time_posted;
  } read_t;

  write_t threads[string][$];
  bit thread_busy[string];
  write_t inflight[$];
  string inflight_thread[$];
  result_t results[int unsigned];
  int unsigned accepted_ids[$];
  int unsigned dropped_ids[$];
  int unsigned lost_ids[$];
  int unsigned retries = 0;
  bit log_answers = 0;
  lgz_bfm_pkg::portal_answer_t answers[$];

  // B responses counted by the interface rules, raw writes included
  int unsigned answered_malformed = 0;
  int unsigned answered_refused = 0;
  int unsigned answered_dropped = 0;
  int unsigned raw_serial = 32'h8000_0000;
  bit aw_done = 0;
  bit w_done = 0;
  int unsigned w_beat = 0;
  write_t current;
  string current_thread;
  bit sending = 0;
  logic [7:0] next_awid = 0;
  longint cycle = 0;
  longint last_edge = -1;

  // Reads: one request at a time, beats collected for the caller
  read_t read_q[$];
  bit read_busy = 0;
  bit read_active = 0;
  bit read_ar_done = 0;
  read_t read_current;
  int unsigned read_serial = 0;
  int unsigned read_finished = 0;
  logic [1:0] read_resp[$];
  logic [511:0] read_data[$];
  logic read_last[$];
  logic [7:0] read_rid[$];

  // Accesses held for the cycle reset rises
  bit release_write_armed = 0;
  string release_write_thread;
  bit release_read_armed = 0;
  read_t release_read;

  function automatic void queue_write(string thread, write_t write);
    write.not_before = 0;
    write.tries = 0;
    threads[thread].push_back(write);
    if (!thread_busy.exists(thread)) thread_busy[thread] = 0;
    results[write.id] = '{
        status: RESULT_PENDING,
        bresp: 0,
        buser: 0,
        bid: 0,
        tries: 0,
        time_done: 0
    };
  endfunction

  // Queue a well-formed descriptor write
  function automatic void post(int unsigned id, int unsigned pasid, bit priv, bit deferrable,
                               int unsigned wq, logic [511:0] descriptor, int unsigned offset = 0);
    write_t write;
    write.id   = id;
    write.addr = {1'b0, wq[2:0], offset[11:6], 6'd0};
    write.len  = 0;
    write.size = 3'd6;
    write.user = {deferrable, priv, pasid[19:0]};
    write.strb = '1;
    write.data = descriptor;
    write.raw  = 0;
    queue_write($sformatf("%05h/%0d", pasid, wq), write);
  endfunction

  function automatic write_t raw_write(logic [15:0] addr, logic [7:0] len, logic [2:0] size,
                                       logic [63:0] strb, logic [21:0] user, logic [511:0] data);
    write_t write;
    write.id = raw_serial++;
    write.addr = addr;
    write.len = len;
    write.size = size;
    write.user = user;
    write.strb = strb;
    write.data = data;
    write.raw = 1;
    return write;
  endfunction

  // Send one arbitrary write and wait for its response
  task automatic write_raw(logic [15:0] addr, logic [7:0] len, logic [2:0] size, logic [63:0] strb,
                           logic [21:0] user, logic [511:0] data, output logic [1:0] bresp,
                           output logic buser);
    write_t write;
    write = raw_write(addr, len, size, strb, user, data);
    queue_write($sformatf("raw%0d", write.id), write);
    while (results[write.id].status == RESULT_PENDING) @(posedge clk);
    bresp = results[write.id].bresp;
    buser = results[write.id].buser;
  endtask

  // Wait until a posted write has its final answer
  task automatic wait_result(int unsigned id, output int status);
    while (results[id].status == RESULT_PENDING) @(posedge clk);
    status = results[id].status;
  endtask

  function automatic int unsigned backlog();
    int unsigned count;
    foreach (threads[name]) count += threads[name].size();
    return count;
  endfunction

  // Copy out the beats of the read that just finished
  task automatic take_read(int unsigned serial, output logic [1:0] resp[$],
                           output logic [511:0] data[$], output logic last[$],
                           output logic [7:0] rid[$]);
    wait (read_finished == serial);
    resp = read_resp;
    data = read_data;
    last = read_last;
    rid  = read_rid;
  endtask

  // Send one read burst and collect its beats
  task automatic read_raw(logic [15:0] addr, logic [7:0] len, logic [7:0] id,
                          output logic [1:0] resp[$], output logic [511:0] data[$],
                          output logic last[$], output logic [7:0] rid[$]);
    read_t request;
    while (read_busy) @(posedge clk);
    read_busy = 1;
    request.serial = ++read_serial;
    request.addr = addr;
    request.len = len;
    request.id = id;
    request.time_posted = $time;
    read_q.push_back(request);
    take_read(request.serial, resp, data, last, rid);
    read_busy = 0;
  endtask

  // Hold a raw write for the cycle reset rises and return its id
  function automatic int unsigned arm_release_write(logic [7:0] awid, logic [15:0] addr,
                                                    logic [7:0] len, logic [2:0] size,
                                                    logic [63:0] strb, logic [21:0] user,
                                                    logic [511:0] data);
    write_t write;
    write = raw_write(addr, len, size, strb, user, data);
    write.awid = awid;
    release_write_thread = $sformatf("raw%0d", write.id);
    queue_write(release_write_thread, write);
    release_write_armed = 1;
    return write.id;
  endfunction

  // Hold a read for the cycle reset rises and return its serial
  function automatic int unsigned arm_release_read(logic [15:0] addr, logic [7:0] len,
                                                   logic [7:0] id);
    read_busy = 1;
    release_read.serial = ++read_serial;
    release_read.addr = addr;
    release_read.len = len;
    release_read.id = id;
    release_read.time_posted = $time;
    release_read_armed = 1;
    return release_read.serial;
  endfunction

  // Wait for a held read and return its beats
  task automatic wait_read(int unsigned serial, output logic [1:0] resp[$],
                           output logic [511:0] data[$], output logic last[$],
                           output logic [7:0] rid[$]);
    take_read(serial, resp, data, last, rid);
    read_busy = 0;
  endtask

  function automatic bit read_done(int unsigned serial);
    return read_finished == serial;
  endfunction

  // Abandon every queued write
  function automatic void flush();
    foreach (threads[name]) begin
      for (int i = 0; i < threads[name].size(); i++) begin
        if (results[threads[name][i].id].status == RESULT_PENDING) begin
          results[threads[name][i].id].status = RESULT_LOST;
          lost_ids.push_back(threads[name][i].id);
        end
      end
      threads[name].delete();
      thread_busy[name] = 0;
    end
  endfunction

  // Tell whether a write is malformed by the portal rules
  function automatic bit is_malformed(write_t write);
    return write.len != 0 || write.size != 3'd6 || write.addr[5:0] != 0 || write.addr[15] ||
        write.strb != '1;
  endfunction

  // Count a response and check its BRESP and BUSER against the write's form
  function automatic void note_response(write_t write, logic [1:0] bresp, logic buser);
    if (is_malformed(write)) begin
      answered_malformed++;
      if (bresp != 2'b10 || buser != 1'b0) begin
        lgz_check_pkg::fail();
        $error("portal: malformed write id %0d got BRESP %0d BUSER %0d, expected SLVERR and 0",
               write.id, bresp, buser);
      end
    end else begin
      if (write.raw && bresp != 2'b00) begin
        lgz_check_pkg::fail();
        $error("portal: well-formed raw write id %0d got BRESP %0d", write.id, bresp);
      end
      if (!buser) answered_refused++;
    end
    if (!write.user[21] && !buser) answered_dropped++;
  endfunction

  // Pick a thread whose head may go now
  function automatic string pick_thread();
    string ready[$];
    foreach (threads[name]) begin
      if (threads[name].size() != 0 && !thread_busy[name] && threads[name][0].not_before <= cycle)
        ready.push_back(name);
    end
    if (ready.size() == 0) return "";
    return ready[$urandom_range(ready.size()-1, 0)];
  endfunction

  // Put a write on the bus
  function automatic void start_write(string name, bit fixed_id);
    current = threads[name][0];
    if (!fixed_id) current.awid = next_awid++;
    current_thread = name;
    thread_busy[name] = 1;
    sending = 1;
    aw_done = 0;
    w_done = 0;
    w_beat = 0;
    s_awvalid <= 1;
    s_awid <= current.awid;
    s_awaddr <= current.addr;
    s_awlen <= current.len;
    s_awsize <= current.size;
    s_awburst <= 2'b01;
    s_awuser <= current.user;
    s_wvalid <= 1;
    s_wdata <= current.data;
    s_wstrb <= current.strb;
    s_wlast <= current.len == 0;
  endfunction

  // Put a read on the bus
  function automatic void start_read(read_t request);
    read_current = request;
    read_active = 1;
    read_ar_done = 0;
    read_resp.delete();
    read_data.delete();
    read_last.delete();
    read_rid.delete();
    s_arvalid <= 1;
    s_arid <= request.id;
    s_araddr <= request.addr;
    s_arlen <= request.len;
    s_arsize <= 3'd6;
    s_arburst <= 2'b01;
  endfunction

  // Drive every output. Reset is sampled at both of its edges, so that held
  // accesses go out in the same step as the release.
  always @(posedge clk or negedge rst_n or posedge rst_n) begin
    if (!rst_n) begin
      foreach (inflight[i]) begin
        results[inflight[i].id].status = RESULT_LOST;
        lost_ids.push_back(inflight[i].id);
        thread_busy[inflight_thread[i]] = 0;
        void'(threads[inflight_thread[i]].pop_front());
      end
      if (sending) begin
        results[current.id].status = RESULT_LOST;
        lost_ids.push_back(current.id);
        thread_busy[current_thread] = 0;
        void'(threads[current_thread].pop_front());
      end
      inflight.delete();
      inflight_thread.delete();
      sending = 0;
      aw_done = 0;
      w_done = 0;
      if (read_active) begin
        read_active = 0;
        read_finished = read_current.serial;
      end
      s_awvalid <= 0;
      s_wvalid <= 0;
      s_bready <= 0;
      s_arvalid <= 0;
      s_rready <= 0;
      s_awid <= '0;
      s_awaddr <= '0;
      s_awlen <= '0;
      s_awsize <= '0;
      s_awburst <= '0;
      s_awuser <= '0;
      s_wdata <= '0;
      s_wstrb <= '0;
      s_wlast <= 0;
      s_arid <= '0;
      s_araddr <= '0;
      s_arlen <= '0;
      s_arsize <= '0;
      s_arburst <= '0;
    end else if (!clk) begin

      // Present the held accesses as reset rises
      if (release_write_armed) begin
        release_write_armed = 0;
        start_write(release_write_thread, 1);
      end
      if (release_read_armed) begin
        release_read_armed = 0;
        start_read(release_read);
      end
      if (bready_percent >= 100) s_bready <= 1;
    end else if ($time != last_edge) begin
      write_t done;
      string  name;
      string  thread;

      last_edge = $time;
      cycle++;

      // Finish the address and data of the current write
      if (s_awvalid && s_awready) aw_done = 1;
      if (s_wvalid && s_wready) begin
        w_beat++;
        if (w_beat > current.len) w_done = 1;
      end
      if (sending && aw_done && w_done) begin
        inflight.push_back(current);
        inflight_thread.push_back(current_thread);
        sending = 0;
      end

      // Take a write response
      if (s_bvalid && s_bready) begin
        if (inflight.size() == 0) begin
          lgz_check_pkg::fail();
          $error("portal: B response id %h with no write outstanding", s_bid);
        end else begin
          done = inflight.pop_front();
          thread = inflight_thread.pop_front();
          thread_busy[thread] = 0;
          done.tries++;
          if (s_bid != done.awid) begin
            lgz_check_pkg::fail();
            $error("portal: B response id %h, expected %h for write id %0d", s_bid, done.awid,
                   done.id);
          end
          note_response(done, s_bresp, s_buser);
          if (log_answers)
            answers.push_back('{
                id: done.id,
                addr: done.addr,
                user: done.user,
                bresp: s_bresp,
                buser: s_buser,
                cycle: cycle
            });
          results[done.id].bresp = s_bresp;
          results[done.id].buser = s_buser;
          results[done.id].bid = s_bid;
          results[done.id].tries = done.tries;
          results[done.id].time_done = $time;
          if (done.raw || s_buser) begin
            results[done.id].status = s_buser ? RESULT_ACCEPTED : RESULT_RETRIED;
            if (s_buser && !done.raw) accepted_ids.push_back(done.id);
            void'(threads[thread].pop_front());
          end else if (s_bresp != 2'b00) begin
            lgz_check_pkg::fail();
            $error("portal: well-formed write id %0d got BRESP %0d", done.id, s_bresp);
            results[done.id].status = RESULT_RETRIED;
            void'(threads[thread].pop_front());
          end else if (done.user[21]) begin
            retries++;
            threads[thread][0].tries = done.tries;
            threads[thread][0].not_before = cycle +
                longint'($urandom_range(retry_delay_max, retry_delay_min));
          end else begin
            results[done.id].status = RESULT_DROPPED;
            dropped_ids.push_back(done.id);
            void'(threads[thread].pop_front());
          end
        end
      end

      // Start the next write
      if (!sending && $urandom_range(99, 0) < issue_percent) begin
        name = pick_thread();
        if (name != "") begin
          start_write(name, 0);
        end else begin
          s_awvalid <= 0;
          s_wvalid  <= 0;
        end
      end else if (sending) begin
        if (aw_done) s_awvalid <= 0;
        if (w_done) s_wvalid <= 0;
        else begin
          s_wlast <= w_beat == current.len;
          s_wdata <= {current.data[31:0] ^ w_beat, current.data[511:32]};
        end
      end else begin
        s_awvalid <= 0;
        s_wvalid  <= 0;
      end

      s_bready <= $urandom_range(99, 0) < bready_percent;

      // Run the read address and collect its beats
      if (read_active) begin
        if (s_arvalid && s_arready) begin
          read_ar_done = 1;
          s_arvalid <= 0;
          s_rready <= 1;
        end
        if (s_rvalid && s_rready) begin
          read_resp.push_back(s_rresp);
          read_data.push_back(s_rdata);
          read_last.push_back(s_rlast);
          read_rid.push_back(s_rid);
          if (s_rlast || read_resp.size() > 256) begin
            read_active = 0;
            read_finished = read_current.serial;
            s_rready <= 0;
          end
        end
      end

      // Start a read posted before this edge
      if (!read_active && read_q.size() != 0 && read_q[0].time_posted < $time) begin
        start_read(read_q.pop_front());
      end
    end
  end

endmodule
