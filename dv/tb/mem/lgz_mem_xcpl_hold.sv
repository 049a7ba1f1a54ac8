// Translation completion hold

module lgz_mem_xcpl_hold (
    input logic clk,
    input logic rst_n,

    // Requests seen on their way to the agent
    input logic        xreq_valid,
    input logic        xreq_ready,
    input logic [ 2:0] xreq_tag,
    input logic [51:0] xreq_vpn,

    // Completions from the agent
    input  logic        agent_valid,
    output logic        agent_ready,
    input  logic [ 2:0] agent_tag,
    input  logic        agent_ok,
    input  logic [51:0] agent_ppn,
    input  logic        agent_size2m,
    input  logic        agent_read,
    input  logic        agent_write,

    // Completions to the block
    output logic        xcpl_valid,
    input  logic        xcpl_ready,
    output logic [ 2:0] xcpl_tag,
    output logic        xcpl_ok,
    output logic [51:0] xcpl_ppn,
    output logic        xcpl_size2m,
    output logic        xcpl_read,
    output logic        xcpl_write
);

  // Usage
  //   catch_page() takes the next completion for a page off the wire, as if it
  //   were slow in the fabric, and keeps it until release_held(). The agent sees
  //   its handshake at once, so the completion holds the page as it was when
  //   the agent answered. Other completions pass unchanged meanwhile.
  logic [51:0] request_vpn[8];
  longint unsigned catch_vpn;
  int unsigned arm_serial;
  int unsigned release_serial;
  int unsigned taken_serial;
  int unsigned sent_serial;
  int unsigned delivered;
  logic catching;
  logic caught;
  logic releasing;
  logic [2:0] held_tag;
  logic held_ok;
  logic [51:0] held_ppn;
  logic held_size2m;
  logic held_read;
  logic held_write;
  logic take_now;

  function automatic void catch_page(longint unsigned vpn);
    catch_vpn = vpn;
    arm_serial++;
  endfunction

  function automatic void release_held();
    release_serial++;
  endfunction

  always @(posedge clk) begin
    if (xreq_valid && xreq_ready) request_vpn[xreq_tag] <= xreq_vpn;
  end

  // Take the caught completion off the wire
  assign catching = (arm_serial != taken_serial) && !caught;
  assign releasing = caught && (release_serial != sent_serial);
  assign take_now = catching && agent_valid && (request_vpn[agent_tag] == catch_vpn[51:0]);

  // Send the held completion while the agent's next one waits
  always_comb begin
    if (releasing) begin
      xcpl_valid  = 1'b1;
      xcpl_tag    = held_tag;
      xcpl_ok     = held_ok;
      xcpl_ppn    = held_ppn;
      xcpl_size2m = held_size2m;
      xcpl_read   = held_read;
      xcpl_write  = held_write;
      agent_ready = 1'b0;
    end else begin
      xcpl_valid  = agent_valid && !take_now;
      xcpl_tag    = agent_tag;
      xcpl_ok     = agent_ok;
      xcpl_ppn    = agent_ppn;
      xcpl_size2m = agent_size2m;
      xcpl_read   = agent_read;
      xcpl_write  = agent_write;
      agent_ready = take_now || xcpl_ready;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      caught <= 1'b0;
      taken_serial <= arm_serial;
      sent_serial <= release_serial;
    end else if (take_now) begin
      caught <= 1'b1;
      taken_serial <= arm_serial;
      held_tag <= agent_tag;
      held_ok <= agent_ok;
      held_ppn <= agent_ppn;
      held_size2m <= agent_size2m;
      held_read <= agent_read;
      held_write <= agent_write;
    end else if (releasing && xcpl_ready) begin
      caught <= 1'b0;
      sent_serial <= release_serial;
      delivered <= delivered + 1;
    end
  end

endmodule
