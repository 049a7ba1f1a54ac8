// Common checkers

// Valid/ready stability
module lgz_hs_chk #(
  parameter int WIDTH = 1
) (
  input logic clk,
  input logic rst_n,
  input logic valid,
  input logic ready,
  input logic [WIDTH-1:0] data
);
  a_hold: assert property (@(posedge clk) disable iff (!rst_n)
    valid && !ready |=> valid && $stable(data))
    else begin
      lgz_check_pkg::fail();
      $error("handshake dropped or changed before ready");
    end
  a_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(valid))
    else begin
      lgz_check_pkg::fail();
      $error("valid is unknown");
    end
endmodule

module lgz_fifo_chk #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4,
  parameter int ADDR_W = 2
) (
  input logic clk,
  input logic rst_n,
  input logic in_valid,
  input logic in_ready,
  input logic out_valid,
  input logic out_ready,
  input logic [WIDTH-1:0] out_data,
  input logic [ADDR_W:0] count
);
  a_bound: assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
    else begin
      lgz_check_pkg::fail();
      $error("fifo count above depth");
    end
  a_full: assert property (@(posedge clk) disable iff (!rst_n)
    (count == DEPTH) |-> !in_ready)
    else begin
      lgz_check_pkg::fail();
      $error("fifo takes data when full");
    end
  a_empty: assert property (@(posedge clk) disable iff (!rst_n)
    (count == 0) |-> !out_valid)
    else begin
      lgz_check_pkg::fail();
      $error("fifo offers data when empty");
    end
  a_out_hold: assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(out_data))
    else begin
      lgz_check_pkg::fail();
      $error("fifo head changed before it was taken");
    end
  a_count: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> count == $past(count) + ($past(in_valid && in_ready) ? 1 : 0)
                                   - ($past(out_valid && out_ready) ? 1 : 0))
    else begin
      lgz_check_pkg::fail();
      $error("fifo count does not follow its handshakes");
    end
endmodule

module lgz_rr_arb_chk #(
  parameter int N = 4
) (
  input logic clk,
  input logic rst_n,
  input logic [N-1:0] req,
  input logic [N-1:0] grant
);
  a_onehot: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
    else begin
      lgz_check_pkg::fail();
      $error("arbiter grants more than one");
    end
  a_subset: assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
    else begin
      lgz_check_pkg::fail();
      $error("arbiter grants without a request");
    end
  a_live: assert property (@(posedge clk) disable iff (!rst_n) (|req) |-> (|grant))
    else begin
      lgz_check_pkg::fail();
      $error("arbiter idles with a request");
    end
endmodule

module lgz_ram_sp_chk #(
  parameter int DEPTH = 192,
  parameter int ADDR_W = 8
) (
  input logic clk,
  input logic ce,
  input logic [ADDR_W-1:0] addr
);
  // Skip the first edge
  logic armed;
  lgz_first_edge u_first_edge (
      .clk  (clk),
      .armed(armed)
  );

  a_range: assert property (@(posedge clk) armed && ce |-> !$isunknown(addr) && addr < DEPTH)
    else begin
      lgz_check_pkg::fail();
      $error("single-port RAM address out of range");
    end
endmodule

module lgz_ram_1r1w_chk #(
  parameter int DEPTH = 192,
  parameter int ADDR_W = 8
) (
  input logic clk,
  input logic re,
  input logic [ADDR_W-1:0] raddr,
  input logic we,
  input logic [ADDR_W-1:0] waddr
);
  // Skip the first edge
  logic armed;
  lgz_first_edge u_first_edge (
      .clk  (clk),
      .armed(armed)
  );

  a_rrange: assert property (@(posedge clk) armed && re |-> !$isunknown(raddr) && raddr < DEPTH)
    else begin
      lgz_check_pkg::fail();
      $error("RAM read address out of range");
    end
  a_wrange: assert property (@(posedge clk) armed && we |-> !$isunknown(waddr) && waddr < DEPTH)
    else begin
      lgz_check_pkg::fail();
      $error("RAM write address out of range");
    end
endmodule

bind lgz_fifo lgz_fifo_chk #(
  .WIDTH (WIDTH),
  .DEPTH (DEPTH),
  .ADDR_W(ADDR_W)
) u_fifo_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .in_ready (in_ready),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_data (out_data),
  .count    (count)
);

bind lgz_fifo lgz_hs_chk #(
  .WIDTH(WIDTH)
) u_in_hs_chk (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(out_valid),
  .ready(out_ready),
  .data (out_data)
);

bind lgz_rr_arb lgz_rr_arb_chk #(
  .N(N)
) u_arb_chk (
  .clk  (clk),
  .rst_n(rst_n),
  .req  (req),
  .grant(grant)
);

bind lgz_ram_sp lgz_ram_sp_chk #(
  .DEPTH (DEPTH),
  .ADDR_W(ADDR_W)
) u_ram_chk (
  .clk (clk),
  .ce  (ce),
  .addr(addr)
);

bind lgz_ram_1r1w lgz_ram_1r1w_chk #(
  .DEPTH (DEPTH),
  .ADDR_W(ADDR_W)
) u_ram_chk (
  .clk  (clk),
  .re   (re),
  .raddr(raddr),
  .we   (we),
  .waddr(waddr)
);

// FIFO word order against a model of the queue
module lgz_fifo_order_chk #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4,
  parameter int ADDR_W = 2
) (
  input logic clk,
  input logic rst_n,
  input logic in_valid,
  input logic in_ready,
  input logic [WIDTH-1:0] in_data,
  input logic out_valid,
  input logic out_ready,
  input logic [WIDTH-1:0] out_data,
  input logic [ADDR_W:0] count
);
  logic [WIDTH-1:0] words[DEPTH];
  int head;
  int level;
  logic [WIDTH-1:0] expected;

  // Follow every accepted word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= 0;
      level <= 0;
    end else begin
      if (in_valid && in_ready) words[(head + level) % DEPTH] <= in_data;
      if (out_valid && out_ready && level != 0) head <= (head + 1) % DEPTH;
      level <= level + ((in_valid && in_ready) ? 1 : 0) - ((out_valid && out_ready && level != 0) ? 1 : 0);
    end
  end

  always_comb expected = words[head];

  a_order: assert property (@(posedge clk) disable iff (!rst_n)
    (int'(count) == level) && (!out_valid || (out_data == expected)))
    else begin
      lgz_check_pkg::fail();
      $error("fifo head %h, expected %h with %0d words queued", out_data, expected, level);
    end
endmodule

bind lgz_fifo lgz_fifo_order_chk #(
  .WIDTH (WIDTH),
  .DEPTH (DEPTH),
  .ADDR_W(ADDR_W)
) u_fifo_order_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .in_ready (in_ready),
  .in_data  (in_data),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_data (out_data),
  .count    (count)
);

// Round-robin waiting bound: a held request sees fewer than N grants of others
module lgz_rr_arb_fair_chk #(
  parameter int N = 4
) (
  input logic clk,
  input logic rst_n,
  input logic [N-1:0] req,
  input logic [N-1:0] grant,
  input logic accept
);
  int passed_over[N];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) passed_over[i] <= 0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (accept && grant[i])) passed_over[i] <= 0;
        else if (accept && (|grant)) passed_over[i] <= passed_over[i] + 1;
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_req
    a_fair: assert property (@(posedge clk) disable iff (!rst_n) passed_over[i] < N)
      else begin
        lgz_check_pkg::fail();
        $error("request %0d passed over %0d times", i, passed_over[i]);
      end
  end
endmodule

bind lgz_rr_arb lgz_rr_arb_fair_chk #(
  .N(N)
) u_arb_fair_chk (
  .clk   (clk),
  .rst_n (rst_n),
  .req   (req),
  .grant (grant),
  .accept(accept)
);
