// Completion record fields and codes

// Shared constants: a module uses only some of them
/* verilator lint_off UNUSEDPARAM */
localparam REC_STATUS_LSB = 0;
localparam REC_FIELD_LSB = 8;
localparam REC_FLAGS_LSB = 16;
localparam REC_PR_LSB = 20;
localparam REC_PR_W = 2;
localparam REC_HI_LSB = 24;
localparam REC_DONE = 31;
localparam REC_BYTES_LSB = 32;
localparam REC_FAULT_ADDR_LSB = 64;
localparam REC_CYCLES_LSB = 128;
localparam REC_TAG_LSB = 160;
localparam REC_PASID_LSB = 192;
localparam REC_WQ_LSB = 216;

// Status
localparam ST_OK = 8'd0;
localparam ST_DESC_ERROR = 8'd1;
localparam ST_FAULT = 8'd2;
localparam ST_BUS_ERROR = 8'd3;
localparam ST_ABORTED = 8'd4;

// Flags
localparam FLAG_CB_CRC_PASS = 0;
localparam FLAG_TB_CRC_PASS = 1;
localparam FLAG_STOP_FAIL = 2;
localparam FLAG_QPP_CONFLICT = 3;

// Failing field of a descriptor error
localparam FIELD_OPCODE = 8'd1;
localparam FIELD_K = 8'd2;
localparam FIELD_F = 8'd3;
localparam FIELD_E = 8'd4;
localparam FIELD_NCB = 8'd5;
localparam FIELD_NCB_EMPTY = 8'd6;
localparam FIELD_K0 = 8'd7;
localparam FIELD_HALF_ITERS = 8'd8;
localparam FIELD_WINDOW = 8'd9;
localparam FIELD_RESERVED = 8'd10;
localparam FIELD_STOP = 8'd11;
localparam FIELD_TB_CTX = 8'd12;
localparam FIELD_QPP = 8'd13;
localparam FIELD_PR = 8'd14;

// Stream of a fault or bus error
localparam STREAM_INPUT = 8'd1;
localparam STREAM_HARQ_RD = 8'd2;
localparam STREAM_HARQ_WR = 8'd3;
localparam STREAM_OUTPUT = 8'd4;

// Portal check results, in check order
localparam CHK_OK = 4'd0;
localparam CHK_MALFORMED = 4'd1;
localparam CHK_PASID = 4'd2;
localparam CHK_PRIV = 4'd3;
localparam CHK_OPCODE = 4'd4;
localparam CHK_WQ_MASK = 4'd5;
localparam CHK_WQ_DISABLED = 4'd6;
localparam CHK_WQ_FULL = 4'd7;
localparam CHK_NO_SLOT = 4'd8;
localparam CHK_QUOTA = 4'd9;
localparam CHK_BLOCKED = 4'd10;

// Error log codes
localparam LOG_PORTAL_RETRY = 8'd1;
localparam LOG_PORTAL_DROP = 8'd2;
localparam LOG_REC_FAULT = 8'd3;
localparam LOG_REC_BUS_ERROR = 8'd4;
localparam LOG_PR_STRAY = 8'd5;
/* verilator lint_on UNUSEDPARAM */
