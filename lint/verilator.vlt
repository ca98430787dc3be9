`verilator_config
// Lint waivers, each with its reason on the line above it.

// The time counter and the slot busy flags of kp_top are kept for units that
// do not use them yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kp_top.v" -match "*'time_now'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kp_top.v" -match "*'slot_busy'*"

// The running interval counts of kp_rate are read only by its bound checker,
// which compares live plus dead with elapsed in every cycle.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kp_rate.v" -match "*'*_running'*"

// The histogram counters' checker keeps its bins in associative arrays, which
// take no nonblocking assignment, so its clocked block assigns them blocking.
lint_off -rule BLKSEQ -file "*dv/checkers/kp_hist_rmw_checker.sv"
