// Closes faster than the retire stream can take them and ready always high,
// to measure the sustained retire rate; 65,536 records wrap the sequence
#include "rob_tb.h"

const RobProfile kProfile = {
    .name = "rob_rate",
    .cycles = 150000,
    .start_percent = 40,
    .duration_min = 3,
    .duration_max = 12,
    .close_grid = 1,
    .tree_delay_min = -10,
    .tree_delay_max = 20,
    .shift_delay_max = 20,
    .late_delay_max = 40,
    .short_window_percent = 30,
    .slow_tree_percent = 0,
    .stall_percent = 0,
    .stall_min = 0,
    .stall_max = 0,
    .ready_min_percent = 100,
    .resets_per_10k = 0,
    .clears_per_10k = 0,
    .min_records = 70000,
    .min_drops = 1000,
    .min_burst = 6,
    .min_records_per_1k = 499,
};
