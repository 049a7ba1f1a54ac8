`verilator_config
// Waivers, each with its reason
