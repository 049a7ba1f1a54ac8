// Page request agent

package lgz_mem_pr_pkg;

typedef struct {
  logic [3:0] tag;
  int unsigned pasid;
  bit priv;
  longint unsigned vpn;
  bit is_write;
  longint cycle;
  int unsigned generation;
} request_t;

endpackage

module lgz_mem_pr_agent (
    input logic clk,
    input logic rst_n,

    input  logic        preq_valid,
    output logic        preq_ready,
    input  logic [ 3:0] preq_tag,
    input  logic [19:0] preq_pasid,
    input  logic        preq_priv,
    input  logic [51:0] preq_vpn,
    input  logic        preq_write,

    output logic       prsp_valid,
    input  logic       prsp_ready,
    output logic [3:0] prsp_tag,
    output logic [1:0] prsp_code
);
  import lgz_bfm_pkg::*;
  import lgz_mem_pr_pkg::*;

  // Usage
  //   Requests land in the requests queue with the cycle of their handshake.
  //   The host side of the testbench answers each one with respond(), which
  //   queues the response; responses leave in queue order, one per handshake.
  //   stray() sends a response for a tag without a request. A reset drops
  //   every request and queued response without an answer, and increments
  //   generation, so a host thread started before it can tell that its
  //   request is gone.

  typedef struct {
    logic [3:0] tag;
    logic [1:0] code;
    bit expect_stray;
  } response_t;

  int unsigned ready_percent = 100;
  int unsigned alloc = 1;
  int unsigned generation;
  longint cycle;

  request_t requests[$];
  response_t send_q[$];
  bit tag_out[16];
  int unsigned outstanding;
  int unsigned max_outstanding;
  int unsigned requests_seen;
  int unsigned responses_sent;
  int unsigned failed_sent;
  int unsigned strays_sent;
  int unsigned requests_by_tag[16];
  longint first_valid_cycle;
  bit valid_seen;

  // Tags of the streams that may send a request, and whether each writes
  function automatic bit tag_known(logic [3:0] tag);
    return tag inside {4'd0, 4'd1, 4'd2, 4'd3, 4'd4, 4'd5, 4'd8, 4'd9, 4'd10, 4'd11};
  endfunction

  function automatic bit tag_writes(logic [3:0] tag);
    return tag inside {4'd2, 4'd3, 4'd5, 4'd10, 4'd11};
  endfunction

  // Queue the answer of a request
  function automatic void respond(logic [3:0] tag, logic [1:0] code);
    response_t entry;
    entry.tag = tag;
    entry.code = code;
    entry.expect_stray = 0;
    send_q.push_back(entry);
  endfunction

  // Queue a response whose tag has no request
  function automatic void stray(logic [3:0] tag, logic [1:0] code);
    response_t entry;
    entry.tag = tag;
    entry.code = code;
    entry.expect_stray = 1;
    send_q.push_back(entry);
  endfunction

  function automatic bit idle();
    return outstanding == 0 && send_q.size() == 0 && !prsp_valid;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requests.delete();
      send_q.delete();
      foreach (tag_out[i]) tag_out[i] = 0;
      outstanding = 0;
      generation++;
      preq_ready <= 0;
      prsp_valid <= 0;
      prsp_tag   <= '0;
      prsp_code  <= '0;
    end else begin
      request_t request;
      cycle++;

      // Note when a request is first offered
      if (preq_valid && !valid_seen) begin
        valid_seen = 1;
        first_valid_cycle = cycle;
      end

      // Take a request
      if (preq_valid && preq_ready) begin
        valid_seen = 0;
        if (!tag_known(preq_tag)) begin
          report_error($sformatf("page request: tag %0d belongs to no stream", preq_tag));
        end
        if (tag_out[preq_tag]) begin
          report_error($sformatf("page request: tag %0d reused before its response", preq_tag));
        end
        if (preq_write != tag_writes(preq_tag)) begin
          report_error($sformatf("page request: tag %0d with write %0d", preq_tag, preq_write));
        end
        tag_out[preq_tag] = 1;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > alloc) begin
          report_error($sformatf("page request: %0d outstanding, PR_ALLOC %0d", outstanding, alloc
                       ));
        end
        request.tag = preq_tag;
        request.pasid = preq_pasid;
        request.priv = preq_priv;
        request.vpn = preq_vpn;
        request.is_write = preq_write;
        request.cycle = cycle;
        request.generation = generation;
        requests.push_back(request);
        requests_seen++;
        requests_by_tag[preq_tag]++;
      end

      // Retire a response
      if (prsp_valid && prsp_ready) begin
        response_t sent;
        sent = send_q.pop_front();
        if (sent.expect_stray) begin
          strays_sent++;
        end else begin
          responses_sent++;
          if (sent.code != 2'd0) failed_sent++;
          tag_out[sent.tag] = 0;
          outstanding--;
        end
      end

      // Offer the next response
      if (!(prsp_valid && !prsp_ready)) begin
        if (send_q.size() != 0) begin
          if (!send_q[0].expect_stray && !tag_out[send_q[0].tag]) begin
            report_error($sformatf("page response: tag %0d answered with no request out",
                                   send_q[0].tag));
          end
          prsp_valid <= 1;
          prsp_tag   <= send_q[0].tag;
          prsp_code  <= send_q[0].code;
        end else begin
          prsp_valid <= 0;
        end
      end

      preq_ready <= $urandom_range(99, 0) < ready_percent;
    end
  end

endmodule
