// Register map

// Offsets
localparam [11:0] REG_ID = 12'h000;
localparam [11:0] REG_CAPS = 12'h004;
localparam [11:0] REG_STATUS = 12'h008;
localparam [11:0] REG_VERSION = 12'h00C;
localparam [11:0] REG_CMD = 12'h010;
localparam [11:0] REG_CMD_STATUS = 12'h014;
localparam [11:0] REG_SALT_PERIOD = 12'h018;
localparam [11:0] REG_ERR_VECTOR = 12'h01C;
localparam [11:0] REG_PTAB_ROW = 12'h020;
localparam [11:0] REG_PTAB_PASID = 12'h024;
localparam [11:0] REG_PTAB_CTRL = 12'h028;
localparam [11:0] REG_PTAB_QUOTA = 12'h02C;
localparam [11:0] REG_PTAB_CMD = 12'h030;
localparam [11:0] REG_PR_ALLOC = 12'h034;
localparam [11:0] REG_PR_POOL = 12'h038;
localparam [11:0] REG_WQ_BASE = 12'h100;
localparam [11:0] REG_WQ_STRIDE = 12'h010;
localparam [11:0] REG_WQ_CFG = 12'h000;
localparam [11:0] REG_WQ_LIMIT = 12'h004;
localparam [11:0] REG_WQ_QUANTUM = 12'h008;
localparam [11:0] REG_WQ_DEPTH = 12'h00C;
localparam [11:0] REG_STAT_ACCEPTED = 12'h200;
localparam [11:0] REG_STAT_RETRIED = 12'h204;
localparam [11:0] REG_STAT_MALFORMED = 12'h208;
localparam [11:0] REG_STAT_DROPPED = 12'h20C;
localparam [11:0] REG_STAT_COMPLETED = 12'h210;
localparam [11:0] REG_STAT_DESC_ERROR = 12'h214;
localparam [11:0] REG_STAT_FAULT = 12'h218;
localparam [11:0] REG_STAT_ABORTED = 12'h21C;
localparam [11:0] REG_STAT_HALF_ITERS = 12'h220;
localparam [11:0] REG_STAT_PR_SENT = 12'h224;
localparam [11:0] REG_STAT_PR_FAILED = 12'h228;
localparam [11:0] REG_STAT_DEC_JOBS = 12'h240;
localparam [11:0] REG_STAT_DEC_BUSY = 12'h244;
localparam [11:0] REG_STAT_DEC_STRIDE = 12'h008;
localparam [11:0] REG_ERRLOG_COUNT = 12'h300;
localparam [11:0] REG_ERRLOG_HEAD = 12'h304;
localparam [11:0] REG_ERRLOG_PASID = 12'h308;
localparam [11:0] REG_ERRLOG_POP = 12'h30C;

// Constant values
localparam [31:0] ID_VALUE = 32'h4C47_5A01;
localparam [15:0] VERSION_MAJOR = 16'd1;
localparam [15:0] VERSION_MINOR = 16'd2;
localparam CAPS_WQ_LSB = 0;
localparam CAPS_DEC_LSB = 8;
localparam CAPS_DEC_W = 4;
localparam CAPS_ENCODER = 16;
localparam CAPS_PR_LSB = 20;
localparam CAPS_PR_W = 4;

// STATUS
localparam STATUS_INITIALIZED = 0;
localparam STATUS_CMD_BUSY = 1;

// CMD
localparam CMD_OP_LSB = 0;
localparam CMD_OP_W = 2;
localparam CMD_TARGET = 2;
localparam CMD_INDEX_LSB = 8;
localparam CMD_INDEX_W = 8;
localparam [1:0] CMD_OP_NONE = 2'd0;
localparam [1:0] CMD_OP_ABORT = 2'd1;
localparam [1:0] CMD_OP_DRAIN = 2'd2;
localparam [1:0] CMD_OP_RELEASE = 2'd3;

// CMD_STATUS
localparam CMD_STATUS_BUSY = 0;
localparam CMD_STATUS_DONE = 1;

// SALT_PERIOD and ERR_VECTOR
localparam SALT_PERIOD_W = 16;
localparam ERR_VECTOR_LSB = 0;
localparam ERR_VECTOR_ENABLE = 31;

// PTAB staging
localparam PTAB_ROW_W = 8;
localparam PTAB_PASID_VALID = 31;
localparam PTAB_CTRL_ENABLE = 0;
localparam PTAB_CTRL_PRIV = 1;
localparam PTAB_CTRL_OPC_LSB = 8;
localparam PTAB_CTRL_WQMASK_LSB = 16;
localparam PTAB_QUOTA_LSB = 0;
localparam PTAB_QUOTA_W = 10;
localparam PTAB_COUNT_LSB = 16;
localparam [1:0] PTAB_CMD_WRITE = 2'd1;
localparam [1:0] PTAB_CMD_READ = 2'd2;
localparam PTAB_CMD_REFUSED = 8;

// Work-queue registers
localparam WQ_CFG_ENABLE = 0;
localparam WQ_CFG_ENGINE = 1;
localparam WQ_CFG_PR_ENABLE = 2;
localparam WQ_CFG_WEIGHT_LSB = 8;
localparam WQ_WEIGHT_W = 8;
localparam WQ_LIMIT_W = 10;
localparam WQ_QUANTUM_W = 24;
localparam WQ_DEPTH_W = 10;

// Page request allocation and pools
localparam PR_ALLOC_RESET = 1;
localparam PR_POOL_DEC_LSB = 0;
localparam PR_POOL_ENC_LSB = 8;
localparam PR_POOL_MAX = 14;
localparam PR_POOL_RESET = 7;

// Error log
localparam ERRLOG_DEPTH = 16;
localparam ERRLOG_COUNT_W = 5;
localparam ERRLOG_OVERFLOW = 31;
localparam ERRLOG_CODE_LSB = 0;
localparam ERRLOG_REASON_LSB = 8;
localparam ERRLOG_WQ_LSB = 12;
localparam LOG_CODE_W = 8;
localparam LOG_REASON_W = 4;
