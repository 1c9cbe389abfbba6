`verilator_config
// Waivers for verilator -Wall; each one says why

// The include file defines fields that a build does not use
lint_off -rule UNUSED -file "*/isk_defs.vh"

// Activity signals are read by the performance tests through the hierarchy
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'lane_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'alu_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'bank_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'bank_conflict'*"

// No AUX unit reads a second source register
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'aux_srcb'*"

// Operand memory write ports get no read response
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'opm_rsp_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'opm_rsp_data'*"

// The key store port and AUX target exist only in build F
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'opm_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'aux_valid'*"

// Only the lane port of the modulus table carries m'
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'mod_mprime'*"

// Build V ties off the key message port and the key store controls, so nothing reads them
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'s_key_data'*"
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'s_key_last'*"
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'s_key_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'zeroize'*"
lint_off -rule UNUSEDSIGNAL -file "*/isk_core.v" -match "*'key_err_clear'*"
