// Closes on a grid, so six and more channels close in one cycle, with the
// results mostly in before admission and post-gate windows of 0 and 2
#include "rob_tb.h"

const RobProfile kProfile = {
    .name = "rob_burst",
    .cycles = 60000,
    .start_percent = 30,
    .duration_min = 3,
    .duration_max = 40,
    .close_grid = 16,
    .tree_delay_min = -40,
    .tree_delay_max = 6,
    .shift_delay_max = 4,
    .late_delay_max = 20,
    .short_window_percent = 60,
    .slow_tree_percent = 0,
    .stall_percent = 10,
    .stall_min = 50,
    .stall_max = 400,
    .ready_min_percent = 20,
    .resets_per_10k = 0,
    .clears_per_10k = 2,
    .min_records = 10000,
    .min_drops = 0,
    .min_burst = 12,
    .min_records_per_1k = 0,
    .led_percent = 10,
    .led_fire_period = 0,
    .min_led_taps = 100,
};
