`verilator_config
// Lint waivers, each with its reason on the line above it.

// The live flags, the time counter and the slot busy flags of kp_top feed the
// rate and coincidence units, which are not built yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kp_top.v" -match "*'ch_live'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kp_top.v" -match "*'time_now'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kp_top.v" -match "*'slot_busy'*"

// The histogram counters' checker keeps its bins in associative arrays, which
// take no nonblocking assignment, so its clocked block assigns them blocking.
lint_off -rule BLKSEQ -file "*dv/checkers/kp_hist_rmw_checker.sv"
