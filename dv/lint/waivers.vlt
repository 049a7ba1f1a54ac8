`verilator_config
// Waivers, each with its reason

// Every module includes the localparam files and uses only some of their
// constants. A file pattern does not reach included files, so the rule is
// off for the whole build.
lint_off -rule UNUSEDPARAM

// The synchronizer's second stage is the block's asynchronous reset by design
lint_off -rule SYNCASYNCNET -file "*/common/lgz_rst_sync.v"
