// Reference model in the simulator

module lgz_model_tb;

  import "DPI-C" function void lgz_model_reset();
  import "DPI-C" function void lgz_model_mem_write8(
    int pasid,
    longint addr,
    int value
  );
  import "DPI-C" function int lgz_model_mem_read8(
    int pasid,
    longint addr
  );
  import "DPI-C" function void lgz_model_deny_page(
    int pasid,
    longint vpn
  );
  import "DPI-C" function void lgz_model_set_desc_word(
    int index,
    int value
  );
  import "DPI-C" function int lgz_model_validate();
  import "DPI-C" function int lgz_model_validate_for(int pasid);
  import "DPI-C" function int lgz_model_cost();
  import "DPI-C" function int lgz_model_run(
    int pasid,
    int wq
  );
  import "DPI-C" function int lgz_model_rec_word(int index);
  import "DPI-C" function int lgz_model_out_bytes();
  import "DPI-C" function int lgz_model_qpp_f1(int k);
  import "DPI-C" function int lgz_model_qpp_f2(int k);

  localparam longint IN_ADDR = 64'h1_0000_0000;
  localparam longint HARQ_ADDR = 64'h1_0010_0000;
  localparam longint OUT_ADDR = 64'h1_0020_0000;
  localparam longint REC_ADDR = 64'h1_0030_0000;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk;
  int cycles;
  int errors = 0;
  int words[16];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stop a hung run
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no result after %0d cycles", cycles);
    end
  end

  task automatic expect_eq(string what, int expected, int seen);
    if (expected !== seen) begin
      errors++;
      $error("%s: expected 0x%08h, seen 0x%08h", what, expected, seen);
    end
  endtask

  // Build a decode descriptor with the usual defaults
  task automatic desc_default(int k);
    int rows = (k + 4 + 31) / 32;
    foreach (words[i]) words[i] = 0;
    words[0]  = 32'h0000_0001;
    words[1]  = k | (8 << 24);
    words[2]  = lgz_model_qpp_f1(k) | (lgz_model_qpp_f2(k) << 16);
    words[3]  = (3 * k + 12) | (32 << 24);
    words[4]  = (96 * rows) << 16;
    words[6]  = 32'hA5A5_0000 | k;
    words[8]  = IN_ADDR[31:0];
    words[9]  = IN_ADDR[63:32];
    words[10] = HARQ_ADDR[31:0];
    words[11] = HARQ_ADDR[63:32];
    words[12] = OUT_ADDR[31:0];
    words[13] = OUT_ADDR[63:32];
    words[14] = REC_ADDR[31:0];
    words[15] = REC_ADDR[63:32];
  endtask

  task automatic desc_load();
    foreach (words[i]) lgz_model_set_desc_word(i, words[i]);
  endtask

  // Decode an all-zero block that passes CRC24B in one half-iteration
  task automatic test_zero_block();
    $display("zero block: K=6144, stop on CRC24B");
    lgz_model_reset();
    desc_default(6144);
    words[0] |= (1 << 16) | (1 << 18) | (1 << 19) | (1 << 20) | (1 << 22);
    words[1] = 6144 | (11 << 24);
    desc_load();
    for (int i = 0; i < 3 * 6144 + 12; i++) lgz_model_mem_write8(3, IN_ADDR + longint'(i), 100);
    // Charge the Ab/2 = 8 acquisition reads at lane borders for W=32
    expect_eq("cost", 8 + 11 * (192 + 36) + 24, lgz_model_cost());
    expect_eq("status", 0, lgz_model_run(3, 5));
    expect_eq("record word 0", 32'h8103_0000, lgz_model_rec_word(0));
    expect_eq("record bytes", 768, lgz_model_rec_word(1));
    expect_eq("record cycles", 8 + 192 + 36, lgz_model_rec_word(4));
    expect_eq("record tag", 32'hA5A5_1800, lgz_model_rec_word(5));
    expect_eq("record pasid and wq", 3 | (5 << 24), lgz_model_rec_word(6));
    expect_eq("record byte 3 in memory", 32'h81, lgz_model_mem_read8(3, REC_ADDR + 3));
    expect_eq("first output byte", 0, lgz_model_mem_read8(3, OUT_ADDR));
  endtask

  // Check a few validation codes
  task automatic test_validation();
    $display("validation: K, Ncb, W codes");
    lgz_model_reset();
    desc_default(6144);
    words[1] = 6100 | (8 << 24);
    desc_load();
    expect_eq("K 6100", 32'h102, lgz_model_validate());
    desc_default(40);
    words[4] = 1 << 16;
    desc_load();
    expect_eq("K=40 Ncb 1", 32'h106, lgz_model_validate());
    desc_default(40);
    words[3] = 132 | (15 << 24);
    desc_load();
    expect_eq("W 15", 32'h109, lgz_model_validate());
    expect_eq("DESC_ERROR status", 1, lgz_model_run(1, 0));
    expect_eq("DESC_ERROR word 0", 32'h8000_0901, lgz_model_rec_word(0));

    // Open context 3 for PASID 9, then check a middle CB for two owners
    desc_default(40);
    words[0] |= (1 << 18) | (1 << 22) | (3 << 24);
    desc_load();
    expect_eq("first CB of a TB", 0, lgz_model_run(9, 0));
    words[0] &= ~(1 << 18);
    desc_load();
    expect_eq("middle CB as its owner", 0, lgz_model_validate_for(9));
    expect_eq("middle CB as another PASID", 32'h10C, lgz_model_validate_for(1));
  endtask

  // Encode a payload with the model's encoder, then decode it
  task automatic test_round_trip(int k, int f);
    int e = 3 * k + 12;
    int payload = k - f;
    int out_len = (payload + 7) / 8;
    byte unsigned data[];
    $display("round trip: K=%0d F=%0d", k, f);
    lgz_model_reset();
    data = new[out_len];
    foreach (data[i]) data[i] = 8'($urandom());
    if (payload % 8 != 0) data[out_len-1] &= (1 << (payload % 8)) - 1;
    foreach (data[i]) lgz_model_mem_write8(2, IN_ADDR + longint'(i), int'(data[i]));

    desc_default(k);
    words[0] = 32'h0000_0002;
    words[1] |= f << 16;
    desc_load();
    expect_eq("encode status", 0, lgz_model_run(2, 0));
    for (int i = 0; i < e; i++) begin
      int bit_value = (lgz_model_mem_read8(2, OUT_ADDR + longint'(i) / 8) >> (i % 8)) & 1;
      lgz_model_mem_write8(2, IN_ADDR + 64'h10_0000 + longint'(i), (bit_value != 0) ? -50 : 50);
    end

    desc_default(k);
    words[1] |= f << 16;
    words[8] = IN_ADDR[31:0] + 32'h10_0000;
    desc_load();
    expect_eq("decode status", 0, lgz_model_run(2, 0));
    expect_eq("output bytes", out_len, lgz_model_out_bytes());
    foreach (data[i])
      expect_eq($sformatf("K=%0d output byte %0d", k, i), int'(data[i]), lgz_model_mem_read8(
                2, OUT_ADDR + longint'(i)));
  endtask

  // Deny the second input page
  task automatic test_fault();
    $display("fault: denied second input page");
    lgz_model_reset();
    desc_default(1024);
    words[8] = 32'h0000_0F00;
    words[9] = 0;
    desc_load();
    lgz_model_deny_page(4, 1);
    expect_eq("FAULT status", 2, lgz_model_run(4, 1));
    expect_eq("FAULT word 0", 32'h8000_0102, lgz_model_rec_word(0));
    expect_eq("FAULT bytes", 256, lgz_model_rec_word(1));
    expect_eq("FAULT address", 32'h1000, lgz_model_rec_word(2));
  endtask

  initial begin
    test_zero_block();
    test_validation();
    test_round_trip(40, 0);
    test_round_trip(1056, 13);
    test_round_trip(6144, 0);
    test_fault();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", errors);
    $finish;
  end

endmodule
