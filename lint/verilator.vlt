`verilator_config
// Lint waivers, each with its reason on the line above it. None so far.
