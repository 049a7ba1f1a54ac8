// Configuration bus master model

module lgz_apb_bfm (
    input logic clk,
    input logic rst_n,

    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  // Usage
  //   write(addr, data, expect_error) and read(addr, data, expect_error) run
  //   one transfer each and flag a PSLVERR that differs from expect_error.
  //   The access phase lasts until pready, and a transfer still waiting after
  //   wait_limit cycles is flagged. Calls are serialized.
  int unsigned errors;
  int unsigned transfers;
  int unsigned wait_limit = 16;
  int unsigned wait_max;
  bit busy;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
  end

  always @(negedge rst_n) begin
    psel <= 0;
    penable <= 0;
  end

  task automatic transfer(bit is_write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strobe,
                          output logic [31:0] rdata, output logic error);
    int unsigned waits;
    while (busy) @(posedge clk);
    busy = 1;

    // Set up phase
    psel <= 1;
    penable <= 0;
    pwrite <= is_write;
    paddr <= addr;
    pwdata <= is_write ? wdata : 32'h0;
    pstrb <= is_write ? strobe : 4'h0;
    pprot <= 3'b000;
    @(posedge clk);

    // Access phase, held until pready
    penable <= 1;
    waits = 0;
    @(posedge clk);
    while (!pready && waits < wait_limit) begin
      waits++;
      @(posedge clk);
    end
    if (!pready) begin
      errors++;
      $error("apb: %s at %h not answered after %0d wait states", is_write ? "write" : "read", addr,
             waits);
    end
    if (waits > wait_max) wait_max = waits;
    rdata = prdata;
    error = pslverr;
    psel <= 0;
    penable <= 0;
    transfers++;
    busy = 0;
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data, bit expect_error = 0,
                       logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    logic error;
    transfer(1, addr, data, strobe, unused, error);
    if (error !== expect_error) begin
      errors++;
      $error("apb: write %h to %h gave pslverr %b, expected %b", data, addr, error, expect_error);
    end
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0);
    logic error;
    transfer(0, addr, 32'h0, 4'h0, data, error);
    if (error !== expect_error) begin
      errors++;
      $error("apb: read of %h gave pslverr %b, expected %b", addr, error, expect_error);
    end
  endtask

  // Read and compare under a mask
  task automatic expect_read(logic [11:0] addr, logic [31:0] expected,
                             logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      errors++;
      $error("apb: read of %h gave %h, expected %h under mask %h", addr, data, expected, mask);
    end
  endtask

endmodule
