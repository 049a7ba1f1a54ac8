// Descriptor fields (bit positions in the 512-bit descriptor)

// Shared constants: a module uses only some of them
/* verilator lint_off UNUSEDPARAM */
localparam DESC_OPCODE_LSB = 0;
localparam DESC_OPCODE_W = 8;
localparam DESC_OVERLAP = 8;
localparam DESC_OUT_LLR = 9;
localparam DESC_HARQ_IN = 10;
localparam DESC_HARQ_OUT = 11;
localparam DESC_IRQ = 12;
localparam DESC_BLOCK_ON_FAULT = 13;
localparam DESC_STOP_LSB = 16;
localparam DESC_STOP_W = 2;
localparam DESC_TB_FIRST = 18;
localparam DESC_TB_LAST = 19;
localparam DESC_CB_CRC24B = 20;
localparam DESC_CRC_ATTACH = 21;
localparam DESC_TB = 22;
localparam DESC_TB_CTX_LSB = 24;
localparam DESC_TB_CTX_W = 4;
localparam DESC_K_LSB = 32;
localparam DESC_F_LSB = 48;
localparam DESC_HI_LSB = 56;
localparam DESC_F1_LSB = 64;
localparam DESC_F2_LSB = 80;
localparam DESC_E_LSB = 96;
localparam DESC_WIN_LSB = 120;
localparam DESC_K0_LSB = 128;
localparam DESC_NCB_LSB = 144;
localparam DESC_VECTOR_LSB = 160;
localparam DESC_TAG_LSB = 192;
localparam DESC_TAG_W = 32;
localparam DESC_IN_ADDR_LSB = 256;
localparam DESC_HARQ_ADDR_LSB = 320;
localparam DESC_OUT_ADDR_LSB = 384;
localparam DESC_REC_ADDR_LSB = 448;

// Reserved bits of words 0 to 7, set where a bit must be zero
localparam [255:0] DESC_RSVD_MASK = {
  32'hFFFF_FFFF,
  32'h0000_0000,
  32'hFFFF_F800,
  32'h8000_8000,
  32'h80FE_0000,
  32'hE000_E000,
  32'hE0C0_E000,
  32'hF080_C000
};

// Opcodes
localparam OP_DECODE = 8'h01;
localparam OP_ENCODE = 8'h02;

// Stop rules
localparam STOP_NONE = 2'd0;
localparam STOP_CB = 2'd1;
localparam STOP_TB = 2'd2;
/* verilator lint_on UNUSEDPARAM */
