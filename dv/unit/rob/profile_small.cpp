// A reorder buffer of 8 entries for 8 slots, the size of the formal proof,
// so that drops and full-buffer corners come often
#include "rob_tb.h"

const RobProfile kProfile = {
    .name = "rob_small",
    .cycles = 100000,
    .start_percent = 8,
    .duration_min = 3,
    .duration_max = 80,
    .close_grid = 1,
    .tree_delay_min = -30,
    .tree_delay_max = 40,
    .shift_delay_max = 60,
    .late_delay_max = 200,
    .short_window_percent = 30,
    .slow_tree_percent = 1,
    .stall_percent = 30,
    .stall_min = 50,
    .stall_max = 800,
    .ready_min_percent = 20,
    .resets_per_10k = 2,
    .clears_per_10k = 3,
    .min_records = 3000,
    .min_drops = 200,
    .min_burst = 3,
    .min_records_per_1k = 0,
};
