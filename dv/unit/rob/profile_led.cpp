// LED fires that close an event on every idle channel in one cycle, among
// physics events of which some are LED events too, with long stalls so that
// LED events are also dropped
#include "rob_tb.h"

const RobProfile kProfile = {
    .name = "rob_led",
    .cycles = 80000,
    .start_percent = 2,
    .duration_min = 3,
    .duration_max = 60,
    .close_grid = 1,
    .tree_delay_min = -30,
    .tree_delay_max = 20,
    .shift_delay_max = 30,
    .late_delay_max = 100,
    .short_window_percent = 30,
    .slow_tree_percent = 0,
    .stall_percent = 15,
    .stall_min = 100,
    .stall_max = 1200,
    .ready_min_percent = 30,
    .resets_per_10k = 1,
    .clears_per_10k = 2,
    .min_records = 5000,
    .min_drops = 1,
    .min_burst = 12,
    .min_records_per_1k = 0,
    .led_percent = 5,
    .led_fire_period = 500,
    .min_led_taps = 1500,
};
