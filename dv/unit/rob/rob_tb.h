// Traffic profile of one reorder-buffer test
#pragma once

#include <cstdint>

struct RobProfile {
  const char* name;
  uint64_t cycles;
  // Event start chance per idle channel and cycle, in percent
  unsigned start_percent;
  // Trigger to close, in cycles
  unsigned duration_min;
  unsigned duration_max;
  // Closes are moved to a multiple of this many cycles, to make bursts
  unsigned close_grid;
  // Result delays after close; tree_done may come before close
  int tree_delay_min;
  int tree_delay_max;
  int shift_delay_max;
  int late_delay_max;
  // Percent of events whose shift verdict and late fields are 0 or 2 cycles
  // after close
  unsigned short_window_percent;
  // Percent of events whose forest finishes past the 255-cycle saturation
  unsigned slow_tree_percent;
  // Retire back-pressure: a phase holds ready low for a run of this length
  unsigned stall_percent;
  unsigned stall_min;
  unsigned stall_max;
  // Outside stalls, ready is high this often at least, in percent
  unsigned ready_min_percent;
  // Resets in mid-traffic per 10,000 cycles
  unsigned resets_per_10k;
  // Latency clears per 10,000 cycles
  unsigned clears_per_10k;
  // Coverage the run must reach
  unsigned min_records;
  unsigned min_drops;
  unsigned min_burst;
  // Records per thousand cycles of traffic the run must reach
  unsigned min_records_per_1k;
  // Percent of events that are LED events, and the period of LED fires, at
  // which every idle channel starts an LED event closing in the same cycle
  unsigned led_percent;
  unsigned led_fire_period;
  // LED events the admission tap must show
  unsigned min_led_taps;
};

extern const RobProfile kProfile;
