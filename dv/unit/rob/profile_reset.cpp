// Resets in mid-traffic, each followed by closes in its first cycle
#include "rob_tb.h"

const RobProfile kProfile = {
    .name = "rob_reset",
    .cycles = 60000,
    .start_percent = 8,
    .duration_min = 3,
    .duration_max = 80,
    .close_grid = 1,
    .tree_delay_min = -20,
    .tree_delay_max = 30,
    .shift_delay_max = 30,
    .late_delay_max = 100,
    .short_window_percent = 30,
    .slow_tree_percent = 1,
    .stall_percent = 40,
    .stall_min = 200,
    .stall_max = 1500,
    .ready_min_percent = 20,
    .resets_per_10k = 6,
    .clears_per_10k = 5,
    .min_records = 5000,
    .min_drops = 1,
    .min_burst = 4,
    .min_records_per_1k = 0,
};
