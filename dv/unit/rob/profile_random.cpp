// Mixed traffic: every result order and delay, stalls of every length
#include "rob_tb.h"

const RobProfile kProfile = {
    .name = "rob_random",
    .cycles = 100000,
    .start_percent = 4,
    .duration_min = 3,
    .duration_max = 120,
    .close_grid = 1,
    .tree_delay_min = -30,
    .tree_delay_max = 40,
    .shift_delay_max = 60,
    .late_delay_max = 300,
    .short_window_percent = 20,
    .slow_tree_percent = 1,
    .stall_percent = 20,
    .stall_min = 100,
    .stall_max = 1500,
    .ready_min_percent = 20,
    .resets_per_10k = 0,
    .clears_per_10k = 3,
    .min_records = 10000,
    .min_drops = 1,
    .min_burst = 3,
    .min_records_per_1k = 0,
};
