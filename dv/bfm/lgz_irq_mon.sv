// Interrupt message monitor

module lgz_irq_mon (
    input logic clk,
    input logic rst_n,

    input  logic        irq_valid,
    output logic        irq_ready,
    input  logic [10:0] irq_vector,
    input  logic [19:0] irq_pasid
);

  // Usage
  //   Call expect_irq(vector, pasid, record_time) when a record that asks for
  //   an interrupt gets its B response (record_time is that $time), or for the
  //   error interrupt with pasid 0. Messages are matched against expected
  //   ones in order and must come after their records; check_idle() flags
  //   leftovers on either side.
  int unsigned ready_percent = 70;
  int unsigned received;
  int unsigned errors;

  typedef struct {
    logic [10:0] vector;
    logic [19:0] pasid;
    longint record_time;
  } expected_t;

  expected_t expected[$];
  expected_t seen[$];

  function automatic void expect_irq(logic [10:0] vector, logic [19:0] pasid, longint record_time);
    expected.push_back('{vector: vector, pasid: pasid, record_time: record_time});
  endfunction

  function automatic void check_idle();
    foreach (seen[i]) begin
      errors++;
      $error("irq: vector %0d pasid %h at %0t with no completed record", seen[i].vector,
             seen[i].pasid, seen[i].record_time);
    end
    seen.delete();
    foreach (expected[i]) begin
      errors++;
      $error("irq: expected vector %0d pasid %h (record at %0t) never came", expected[i].vector,
             expected[i].pasid, expected[i].record_time);
    end
    expected.delete();
  endfunction

  function automatic void drop_expected();
    expected.delete();
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_ready <= 0;
      seen.delete();
    end else begin
      expected_t head;
      expected_t message;

      // Collect a message
      if (irq_valid && irq_ready) begin
        received++;
        seen.push_back('{vector: irq_vector, pasid: irq_pasid, record_time: $time});
      end

      // Match messages against records in order
      while (seen.size() != 0 && expected.size() != 0) begin
        message = seen.pop_front();
        head = expected.pop_front();
        if (head.vector != message.vector || head.pasid != message.pasid) begin
          errors++;
          $error("irq: got vector %0d pasid %h, expected vector %0d pasid %h", message.vector,
                 message.pasid, head.vector, head.pasid);
        end else if (head.record_time >= message.record_time) begin
          errors++;
          $error("irq: vector %0d pasid %h came at %0t, before its record's B response at %0t",
                 message.vector, message.pasid, message.record_time, head.record_time);
        end
      end
      irq_ready <= $urandom_range(99, 0) < ready_percent;
    end
  end

endmodule
