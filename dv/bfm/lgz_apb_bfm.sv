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
  //   wait_limit cycles is flagged. Calls are serialized and handed to the
  //   process at the end, which alone drives the bus.
  int unsigned errors = 0;
  int unsigned transfers = 0;
  int unsigned wait_limit = 16;
  int unsigned wait_max = 0;
  int unsigned last_waits = 0;
  bit busy = 0;

  // Drive a new random PWDATA on a read in each phase. A read's PWDATA is of no
  // meaning, so APB lets it change between the phases.
  bit read_wdata_change = 0;

  typedef struct {
    bit is_write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0] strobe;
  } request_t;

  request_t requests[$];
  int unsigned posted = 0;
  int unsigned finished = 0;
  logic [31:0] answer_data;
  logic answer_error;

  // Leave a transfer for the bus process and wait for its answer
  task automatic transfer(bit is_write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strobe,
                          output logic [31:0] rdata, output logic error);
    int unsigned ticket;
    while (busy) @(posedge clk);
    busy = 1;
    requests.push_back('{is_write: is_write, addr: addr, wdata: wdata, strobe: strobe});
    ticket = ++posted;
    wait (finished == ticket);
    rdata = answer_data;
    error = answer_error;
    busy  = 0;
  endtask

  // Run one transfer on the bus, leaving the select up. A reset drops the
  // transfer and answers with an error.
  task automatic run(request_t request);
    int unsigned waits;

    // Set up phase
    psel <= 1;
    penable <= 0;
    pwrite <= request.is_write;
    paddr <= request.addr;
    pwdata <= request.is_write ? request.wdata : read_wdata_change ? $urandom : 32'h0;
    pstrb <= request.is_write ? request.strobe : 4'h0;
    pprot <= 3'b000;
    @(posedge clk);

    // Access phase, held until pready
    penable <= 1;
    if (!request.is_write && read_wdata_change) pwdata <= ~pwdata;
    waits = 0;
    @(posedge clk);
    while (rst_n && !pready && waits < wait_limit) begin
      waits++;
      @(posedge clk);
    end
    if (!rst_n) begin
      answer_data  = '0;
      answer_error = 1;
    end else begin
      if (!pready) begin
        errors++;
        $error("apb: %s at %h not answered after %0d wait states",
               request.is_write ? "write" : "read", request.addr, waits);
      end
      if (waits > wait_max) wait_max = waits;
      last_waits = waits;
      answer_data  = prdata;
      answer_error = pslverr;
    end
    transfers++;
  endtask

  // Drive the bus: the only process that writes its outputs
  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    forever begin
      wait (posted != finished);
      run(requests.pop_front());
      finished++;

      // Give the caller this step to post its next transfer, and end the
      // select only when it did not. Ending it first and selecting again in
      // the same step lost the new select in the coverage build.
      #0;
      if (posted == finished) begin
        psel <= 0;
        penable <= 0;
      end
    end
  end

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
