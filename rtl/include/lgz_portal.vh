// Portal widths and constants

// Shared by the unit's modules: each uses only some of them
/* verilator lint_off UNUSEDPARAM */

// Permission table
localparam ROW_NUM = 256;
localparam SET_W = 6;
localparam WAY_NUM = 4;
localparam WAY_W = 2;
localparam OPC_MASK_W = 8;
localparam QUOTA_W = 10;

// Work queue and slot counts
localparam DEPTH_W = 10;
localparam [DEPTH_W-1:0] STORE_SLOTS = SLOT_NUM;

// Response channels
localparam [1:0] RESP_OKAY = 2'b00;
localparam [1:0] RESP_SLVERR = 2'b10;
localparam [2:0] PORTAL_SIZE = 3'd6;
localparam B_DEPTH = 4;
localparam B_ADDR_W = 2;
/* verilator lint_on UNUSEDPARAM */
