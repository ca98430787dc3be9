`verilator_config
// Lint waivers, each with its reason on the line above it.

// The running interval counts of kp_rate are read only by its bound checker,
// which compares live plus dead with elapsed in every cycle.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kp_rate.v" -match "*'*_running'*"

// The histogram counters' checker keeps its bins in associative arrays, which
// take no nonblocking assignment, so its clocked block assigns them blocking.
lint_off -rule BLKSEQ -file "*dv/checkers/kp_hist_rmw_checker.sv"
