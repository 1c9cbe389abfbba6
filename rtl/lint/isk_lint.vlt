`verilator_config
// Waivers for verilator -Wall; each one says why

// The include file defines fields the V build does not use
lint_off -rule UNUSED -file "*/isk_defs.vh"
