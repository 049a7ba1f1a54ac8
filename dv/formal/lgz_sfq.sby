[tasks]
bmc aig cut word full
cover full
faults aig whole full
faults_cut aig cut word full
rotation word small rot
rotation_cover small
faults_rotation word small rot

[options]
bmc: mode bmc
bmc: depth 19
faults: mode bmc
faults: depth 16
faults: vcd off
faults_cut: mode bmc
faults_cut: vcd off
faults_cut: depth 18
cover: mode cover
cover: depth 34
cover: skip 31
rotation: mode bmc
rotation: depth 34
rotation_cover: mode cover
rotation_cover: depth 34
rotation_cover: skip 28
faults_rotation: mode bmc
faults_rotation: depth 26
faults_rotation: vcd off

[engines]
bmc: abc dc2; bmc3
faults_cut: abc dc2; bmc3
faults: abc bmc3
rotation: abc dc2; bmc3
faults_rotation: abc dc2; bmc3
cover: smtbmc yices
rotation_cover: smtbmc yices

[script]
cover: read_slang -D SFQ_COVER --top lgz_sfq_prop lgz_fifo.v lgz_ram_sp.v lgz_ram_1r1w.v lgz_sfq_hash.v lgz_sfq_cost.v lgz_sfq_free.v lgz_sfq.v lgz_sfq_prop.sv
aig: read_slang --top lgz_sfq_prop lgz_fifo.v lgz_ram_sp.v lgz_ram_1r1w.v lgz_sfq_hash.v lgz_sfq_cost.v lgz_sfq_free.v lgz_sfq.v lgz_sfq_prop.sv
rot: read_slang -D SFQ_ROTATION -G BUCKET_NUM=8 -G SLOT_NUM=4 --top lgz_sfq_prop lgz_fifo.v lgz_ram_sp.v lgz_ram_1r1w.v lgz_sfq_hash.v lgz_sfq_cost.v lgz_sfq_free.v lgz_sfq.v lgz_sfq_prop.sv
rotation_cover: read_slang -D SFQ_ROTATION -D SFQ_COVER -G BUCKET_NUM=8 -G SLOT_NUM=4 --top lgz_sfq_prop lgz_fifo.v lgz_ram_sp.v lgz_ram_1r1w.v lgz_sfq_hash.v lgz_sfq_cost.v lgz_sfq_free.v lgz_sfq.v lgz_sfq_prop.sv
prep -top lgz_sfq_prop
# Free the bucket hash, the job cost and the deficit test, so every bucket
# sequence, cost and turn end is checked
cut: cutpoint w:u_sfq.enq_bucket w:u_sfq.arrival_cost w:u_sfq.deficit_we
flatten
opt_clean
cover: memory_map
cover: setundef -zero -init
rotation_cover: memory_map
rotation_cover: setundef -zero -init
whole: memory_map
whole: async2sync
whole: techmap
whole: opt_clean
whole: setundef -anyseq
# Make undefined values free before the optimizer may choose them, and again
# for those that the gate mapping adds
word: setundef -anyseq
word: peepopt
word: opt -full -keepdc
word: wreduce -keepdc
word: memory_map
word: opt -full -keepdc
word: async2sync
word: techmap
word: opt -keepdc
word: setundef -anyseq
word: opt -fast -keepdc
word: opt_clean

[files]
../../rtl/common/lgz_fifo.v
../../rtl/common/lgz_ram_sp.v
../../rtl/common/lgz_ram_1r1w.v
../../rtl/sfq/lgz_sfq_hash.v
../../rtl/sfq/lgz_sfq_cost.v
../../rtl/sfq/lgz_sfq_free.v
../../rtl/sfq/lgz_sfq.v
../../rtl/include/lgz_desc.vh
../../rtl/include/lgz_enc_cost.vh
../../rtl/include/lgz_dec_cost.vh
lgz_sfq_prop.sv

[file lgz_params.vh]
// Block parameters at proof size: 2 work queues, 2 rows, 8 slots (4 in the
// rotation tasks) and descriptors cut after the last field that the
// scheduler reads

// Shared constants: a module uses only some of them
/* verilator lint_off UNUSEDPARAM */
// Identifiers
localparam PASID_W = 20;
localparam HANDLE_W = 1;
localparam WQ_NUM = 2;
localparam WQ_W = 1;
localparam JOB_NUM = 8;
localparam JOB_W = 3;
full: localparam SLOT_NUM = 8;
full: localparam SLOT_W = 3;
small: localparam SLOT_NUM = 4;
small: localparam SLOT_W = 2;
localparam VECTOR_W = 11;

// Host buses
localparam DESC_W = 160;
localparam REC_W = 256;
localparam BEAT_W = 512;
localparam STRB_W = 64;
localparam ADDR_W = 64;
localparam PORTAL_ADDR_W = 16;
localparam PORTAL_ID_W = 8;
localparam PORTAL_AWUSER_W = 22;
localparam MEM_ID_W = 4;
localparam MEM_USER_W = 21;
localparam APB_ADDR_W = 12;
localparam VPN_W = 52;
localparam XTAG_W = 3;
localparam ITAG_W = 8;
localparam LEN_W = 32;

// Portal user bits
localparam AWUSER_PRIV = 20;
localparam AWUSER_DEFER = 21;

// Code parameters
localparam K_W = 13;
localparam K_MAX = 6144;
localparam F_W = 6;
localparam E_W = 17;
localparam NCB_W = 15;
localparam HI_W = 5;
localparam WIN_W = 7;
localparam LANES = 16;
localparam LANE_W = 4;
localparam SUB_MAX = 384;
localparam SUB_W = 9;
localparam ROWS = 192;
localparam ROW_W = 8;

// Soft values
localparam LLR_W = 8;
localparam EXT_W = 9;
localparam SM_W = 11;
localparam LLR_MAX = 127;
localparam EXT_MAX = 255;

// Decoder schedule
localparam ACQ_LEN = 8;
localparam RD_LAT = 3;
localparam SISO_OUT_DELAY = 6;
localparam WR_LAT = 3;
localparam PIPE = RD_LAT + SISO_OUT_DELAY + WR_LAT;
localparam INIT_PENALTY = 256;
localparam CRC_LAT = 8;
localparam JOB_GAP = 24;

// DMA streams
localparam DMA_STATUS_W = 2;
localparam DMA_OK = 2'd0;
localparam DMA_FAULT = 2'd1;
localparam DMA_BUS_ERROR = 2'd2;
localparam DMA_CANCELLED = 2'd3;
localparam DMA_CLIENTS = 7;
localparam CLIENT_RDM_IN = 0;
localparam CLIENT_HARQ_RD = 1;
localparam CLIENT_HARQ_WR = 2;
localparam CLIENT_OUT_WR = 3;
localparam CLIENT_ENC_RD = 4;
localparam CLIENT_ENC_WR = 5;
localparam CLIENT_REC_WR = 6;
/* verilator lint_on UNUSEDPARAM */

[file lgz_sfq.vh]
// Scheduler widths at proof size

// Shared by the unit's modules: each uses only some of them
/* verilator lint_off UNUSEDPARAM */

// Flow records, one per (row, work queue)
localparam FLOW_NUM = 4;
localparam FLOW_W = 2;
localparam FLOW_COUNT_W = 4;

// Cost and deficit
localparam COST_W = 16;
localparam QUANTUM_W = 24;
localparam DEFICIT_W = 25;
localparam WEIGHT_W = 8;

// Salt LFSR, x^16 + x^14 + x^13 + x^11 + 1
localparam SALT_W = 16;
localparam [SALT_W-1:0] SALT_SEED = 16'hACE1;
localparam PERIOD_W = 16;

// One job per flow between dispatch and retirement in the proofs, so they
// reach the limit within their depth, and the block's limit in the covers,
// so the parked job's dispatch stays within their depth
bmc: localparam BUCKET_HOLD_MAX = 1;
bmc: localparam HOLD_W = 1;
faults: localparam BUCKET_HOLD_MAX = 1;
faults: localparam HOLD_W = 1;
faults_cut: localparam BUCKET_HOLD_MAX = 1;
faults_cut: localparam HOLD_W = 1;
rotation: localparam BUCKET_HOLD_MAX = 1;
rotation: localparam HOLD_W = 1;
faults_rotation: localparam BUCKET_HOLD_MAX = 1;
faults_rotation: localparam HOLD_W = 1;
cover: localparam BUCKET_HOLD_MAX = 8;
cover: localparam HOLD_W = 4;
rotation_cover: localparam BUCKET_HOLD_MAX = 8;
rotation_cover: localparam HOLD_W = 4;

// A bucket counts the held jobs of its flows, at most one for each of the
// four flows in the proofs, and in the covers at most the harness's taken
// jobs and the output register. The retirement queue holds at most as many.
bmc: localparam BUCKET_HELD_W = 3;
bmc: localparam RET_NUM = 4;
bmc: localparam RET_W = 2;
faults: localparam BUCKET_HELD_W = 3;
faults: localparam RET_NUM = 4;
faults: localparam RET_W = 2;
faults_cut: localparam BUCKET_HELD_W = 3;
faults_cut: localparam RET_NUM = 4;
faults_cut: localparam RET_W = 2;
rotation: localparam BUCKET_HELD_W = 3;
rotation: localparam RET_NUM = 4;
rotation: localparam RET_W = 2;
faults_rotation: localparam BUCKET_HELD_W = 3;
faults_rotation: localparam RET_NUM = 4;
faults_rotation: localparam RET_W = 2;
cover: localparam BUCKET_HELD_W = 4;
cover: localparam RET_NUM = 8;
cover: localparam RET_W = 3;
rotation_cover: localparam BUCKET_HELD_W = 4;
rotation_cover: localparam RET_NUM = 8;
rotation_cover: localparam RET_W = 3;

// Descriptor store entry
localparam STORE_W = DESC_W + PASID_W + 1;
localparam META_W = HANDLE_W + COST_W;
/* verilator lint_on UNUSEDPARAM */
