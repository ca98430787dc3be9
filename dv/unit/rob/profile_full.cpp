// Long retire stalls fill the buffer, so admission drops
#include "rob_tb.h"

const RobProfile kProfile = {
    .name = "rob_full",
    .cycles = 80000,
    .start_percent = 10,
    .duration_min = 3,
    .duration_max = 60,
    .close_grid = 1,
    .tree_delay_min = -20,
    .tree_delay_max = 30,
    .shift_delay_max = 30,
    .late_delay_max = 100,
    .short_window_percent = 30,
    .slow_tree_percent = 0,
    .stall_percent = 70,
    .stall_min = 500,
    .stall_max = 3000,
    .ready_min_percent = 20,
    .resets_per_10k = 0,
    .clears_per_10k = 0,
    .min_records = 4000,
    .min_drops = 1000,
    .min_burst = 4,
    .min_records_per_1k = 0,
};
