// Reference of the LED pulser, its tracking rules and the gain update
#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <utility>
#include <vector>

#include "../../../include/kp_regs.h"

namespace led {

constexpr int kChannels = 16;
constexpr uint32_t kGainOne = KP_LED_GAIN_ONE;
constexpr int64_t kMinGap = 8192;
constexpr int64_t kService = 4096;
constexpr int64_t kUpdateLag = 96;
constexpr int64_t kUpdateSpacing = kUpdateLag + 1;
// A slot trigger of sample t is sampled at edge t + 11, and the live, dead and
// inside bits of index n at edge n + 4, where the rate unit takes them
constexpr int64_t kTriggerLag = 11;
constexpr int64_t kInsideLag = 4;
constexpr int64_t kDecideLag = 11;
constexpr uint32_t kAvgMax = 10;
constexpr uint32_t kSaturated = 0xFFFF;
constexpr uint32_t kGoodReasons = 0xFF;
// Edges from an event at the tap to its effect on the channel's state, as the
// specification's section Tracking gives it
constexpr int64_t kTapLag = 3;

// ------------------------------------------------------------ update arithmetic

// Largest g in 0..65535 with M * g <= R * 2^14
inline uint32_t target_gain(uint32_t mean, uint32_t ref) {
  const uint64_t quotient = (static_cast<uint64_t>(ref) << 14) / mean;
  return quotient > 0xFFFFu ? 0xFFFFu : static_cast<uint32_t>(quotient);
}

inline int64_t floor_divide(int64_t value, int64_t divisor) {
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0) --quotient;
  return quotient;
}

// Smoothed step toward the target, rounding half up
inline int64_t smooth_step(int64_t difference, uint32_t smooth) {
  if (smooth == 0) return difference;
  const int64_t divisor = int64_t{1} << smooth;
  return floor_divide(difference + divisor / 2, divisor);
}

struct Update {
  uint32_t target = 0;
  uint32_t gain = 0;
  bool range = false;
};

inline Update update_gain(uint32_t mean, uint32_t ref, uint32_t gain, uint32_t smooth,
                          uint32_t gain_min, uint32_t gain_max) {
  Update result;
  result.target = target_gain(mean, ref);
  const int64_t moved =
      gain + smooth_step(static_cast<int64_t>(result.target) - static_cast<int64_t>(gain), smooth);
  result.gain = static_cast<uint32_t>(
      std::max<int64_t>(gain_min, std::min<int64_t>(moved, gain_max)));
  result.range = result.target < gain_min || result.target > gain_max;
  return result;
}

// ------------------------------------------------------------ unit

// Inputs sampled at one edge, and the register access that completes there
struct Inputs {
  uint64_t time_now = 0;
  bool run = false;
  bool slot_held = false;
  uint32_t slot_trigger = 0;
  uint32_t inside = 0;

  bool adm_valid = false;
  int adm_channel = 0;
  bool adm_led = false;
  uint32_t adm_reasons = 0;
  bool adm_recovered = false;
  int32_t adm_total = 0;

  bool access = false;
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
};

struct Answer {
  bool error = false;
  uint32_t rdata = 0;
};

// Levels of the cycle that follows an edge
struct Outputs {
  bool led_fire = false;
  uint32_t led_window = 0;
  uint32_t led_dead = 0;
  uint32_t gain[kChannels] = {};
  bool scale = false;
  bool irq_led = false;
};

struct FireSettings {
  uint32_t width = 1;
  uint32_t delay = 0;
  uint32_t window = 1;
  uint32_t mask = 0;
};

struct Channel {
  uint32_t gain = kGainOne;
  uint32_t ref = 0;
  uint32_t mean = 0;
  uint32_t miss = 0;
  uint32_t busy = 0;
  uint32_t outlier = 0;
  uint32_t run = 0;
  uint32_t block = 0;
  int64_t sum = 0;
  uint32_t block_avg = 0;
  bool seen = false;       // the fire's LED event has come
  bool triggered = false;  // an LED trigger in the current window
  bool was_inside = false;
};

// An update the engine started
struct Start {
  int64_t edge = 0;
  int channel = 0;
  Update result;
  bool cancelled = false;
};

class Model {
 public:
  Model() { reset(); }

  void reset() {
    enable_ = track_ = scale_ = false;
    period_ = 8192;
    settings_ = FireSettings();
    avg_ = smooth_ = 0;
    low_ = 0;
    high_ = 0x7FFFFFFF;
    gain_min_ = 0;
    gain_max_ = 0xFFFF;
    miss_limit_ = 0;
    fires_ = 0;
    led_time_ = 0;
    alarm_miss_ = alarm_range_ = pending_ = 0;
    for (Channel& channel : channels_) channel = Channel();
    has_fire_ = false;
    last_fire_ = 0;
    enable_edge_ = 0;
    fire_ = FireSettings();
    window_open_ = false;
    engine_busy_ = false;
    edge_ = -1;
    starts_.clear();
    tap_.clear();
  }

  // Edge of the last step; the outputs below hold in the cycle after it
  int64_t edge() const { return edge_; }

  Outputs outputs() const {
    Outputs out;
    out.led_fire = has_fire_ && edge_ >= last_fire_ && edge_ - last_fire_ < fire_.width;
    if (window_open_) {
      if (in_window(edge_ + 1 - kTriggerLag)) out.led_window = fire_.mask;
      if (in_window(edge_ + 1 - kInsideLag)) out.led_dead = fire_.mask;
    }
    for (int c = 0; c < kChannels; ++c) out.gain[c] = channels_[c].gain;
    out.scale = scale_;
    out.irq_led = (alarm_miss_ | alarm_range_) != 0;
    return out;
  }

  // One edge: the access is answered from the state before it
  Answer step(const Inputs& in) {
    ++edge_;
    const int64_t u = edge_;
    Answer answer;
    if (in.access) answer = decide(in);

    // Update engine, on the state before the edge
    const bool was_busy = engine_busy_;
    if (engine_busy_ && u == starts_.back().edge + kUpdateLag && !track_cleared(in, answer)) {
      Start& start = starts_.back();
      channels_[start.channel].gain = start.result.gain;
      if (start.result.range) alarm_range_ |= 1u << start.channel;
      engine_busy_ = false;
    }
    if (!was_busy && pending_ != 0 && has_fire_ && u >= last_fire_ + kService &&
        !track_cleared(in, answer)) {
      Start start;
      start.edge = u;
      start.channel = __builtin_ctz(pending_);
      const Channel& channel = channels_[start.channel];
      start.result =
          update_gain(channel.mean, channel.ref, channel.gain, smooth_, gain_min_, gain_max_);
      pending_ &= ~(1u << start.channel);
      starts_.push_back(start);
      engine_busy_ = true;
    }

    // Fires
    const bool command = in.access && in.write && !answer.error && in.addr == KP_LED_FIRE &&
                         (in.wdata & KP_LED_FIRE_GO);
    const int64_t since = has_fire_ ? std::max(last_fire_, enable_edge_) : enable_edge_;
    const bool periodic = enable_ && u - since >= static_cast<int64_t>(period_);
    const bool fire_now = command || periodic;

    // Window of the current fire
    if (window_open_ && !fire_now) watch_window(u, in);

    // Admission tap
    if (in.adm_valid && in.adm_led) tap_.push_back({u + kTapLag, in});
    while (!tap_.empty() && tap_.front().first <= u) {
      admit(tap_.front().second);
      tap_.pop_front();
    }

    if (fire_now) {
      fire_ = settings_;
      has_fire_ = true;
      last_fire_ = u;
      led_time_ = in.time_now & ((uint64_t{1} << 48) - 1);
      ++fires_;
      window_open_ = true;
      for (Channel& channel : channels_) {
        channel.seen = false;
        channel.triggered = false;
        channel.was_inside = false;
      }
    }

    if (in.access && in.write && !answer.error) apply_write(u, in);
    return answer;
  }

  // ---------------------------------------------------------- views for tests

  const std::vector<Start>& starts() const { return starts_; }
  const Channel& channel(int c) const { return channels_[c]; }
  bool engine_busy() const { return engine_busy_; }
  bool has_fire() const { return has_fire_; }
  int64_t last_fire() const { return last_fire_; }
  bool track() const { return track_; }
  uint32_t alarm_miss() const { return alarm_miss_; }
  uint32_t alarm_range() const { return alarm_range_; }

  // Register value as a read completing at the next edge returns it
  uint32_t read(uint32_t addr) const {
    if (addr >= KP_LED_CH(0) && addr < KP_LED_CH(kChannels)) {
      const Channel& channel = channels_[(addr - KP_LED_CH(0)) / 0x20u];
      switch ((addr - KP_LED_CH(0)) % 0x20u) {
        case 0x00: return channel.gain;
        case 0x04: return channel.ref;
        case 0x08: return channel.mean;
        case 0x0C: return channel.miss;
        case 0x10: return channel.busy;
        case 0x14: return channel.outlier;
        case 0x18: return channel.run;
        case 0x1C: return channel.block;
        default: return 0;
      }
    }
    switch (addr) {
      case KP_LED_CTRL:
        return (enable_ ? KP_LED_CTRL_ENABLE : 0u) | (track_ ? KP_LED_CTRL_TRACK : 0u) |
               (scale_ ? KP_LED_CTRL_SCALE : 0u);
      case KP_LED_PERIOD: return period_;
      case KP_LED_WIDTH: return settings_.width;
      case KP_LED_DELAY: return settings_.delay;
      case KP_LED_WINDOW: return settings_.window;
      case KP_LED_MASK: return settings_.mask;
      case KP_LED_AVG: return avg_;
      case KP_LED_SMOOTH: return smooth_;
      case KP_LED_LOW: return static_cast<uint32_t>(low_);
      case KP_LED_HIGH: return static_cast<uint32_t>(high_);
      case KP_LED_GAIN_MIN: return gain_min_;
      case KP_LED_GAIN_MAX: return gain_max_;
      case KP_LED_MISS_LIMIT: return miss_limit_;
      case KP_LED_FIRES: return fires_;
      case KP_LED_TIME_LO: return static_cast<uint32_t>(led_time_);
      case KP_LED_TIME_HI: return static_cast<uint32_t>(led_time_ >> 32) & 0xFFFFu;
      case KP_LED_ALARM_MISS: return alarm_miss_;
      case KP_LED_ALARM_RANGE: return alarm_range_;
      case KP_LED_STATUS: return pending_ | (engine_busy_ ? KP_LED_STATUS_BUSY : 0u);
      default: return 0;
    }
  }

  static bool in_page(uint32_t addr) { return addr >= KP_LED_CTRL && addr <= KP_LED_PAGE_END; }

 private:
  int64_t decide_edge() const { return last_fire_ + fire_.delay + fire_.window + kDecideLag; }

  bool in_window(int64_t index) const {
    const int64_t first = last_fire_ + fire_.delay;
    return index >= first && index < first + fire_.window;
  }

  static bool track_cleared(const Inputs& in, const Answer& answer) {
    return in.access && in.write && !answer.error && in.addr == KP_LED_CTRL &&
           !(in.wdata & KP_LED_CTRL_TRACK);
  }

  // Refusal and read data of an access, from the state before the edge
  Answer decide(const Inputs& in) const {
    Answer answer;
    const uint32_t addr = in.addr;
    if (!in_page(addr)) {
      answer.error = true;
      return answer;
    }
    if (!in.write) {
      answer.rdata = read(addr);
      return answer;
    }
    const uint32_t data = in.wdata;
    switch (addr) {
      case KP_LED_CTRL: {
        const bool new_scale = (data & KP_LED_CTRL_SCALE) != 0;
        answer.error = new_scale != scale_ && (in.run || in.slot_held);
        break;
      }
      case KP_LED_FIRE:
        answer.error = (data & KP_LED_FIRE_GO) && has_fire_ && edge_ - last_fire_ < kMinGap;
        break;
      case KP_LED_PERIOD: answer.error = data < 8192; break;
      case KP_LED_WIDTH: answer.error = (data & 0xFFu) == 0; break;
      case KP_LED_WINDOW: answer.error = (data & 0xFFu) == 0; break;
      case KP_LED_AVG: answer.error = (data & 0xFu) > kAvgMax; break;
      default:
        if (addr >= KP_LED_CH(0) && (addr - KP_LED_CH(0)) % 0x20u == 0) answer.error = track_;
        break;
    }
    return answer;
  }

  void apply_write(int64_t u, const Inputs& in) {
    const uint32_t data = in.wdata;
    if (in.addr >= KP_LED_CH(0) && in.addr < KP_LED_CH(kChannels)) {
      Channel& channel = channels_[(in.addr - KP_LED_CH(0)) / 0x20u];
      const uint32_t offset = (in.addr - KP_LED_CH(0)) % 0x20u;
      if (offset == 0x00) channel.gain = data & 0xFFFFu;
      if (offset == 0x04) channel.ref = data;
      return;
    }
    switch (in.addr) {
      case KP_LED_CTRL: {
        const bool enable = (data & KP_LED_CTRL_ENABLE) != 0;
        const bool track = (data & KP_LED_CTRL_TRACK) != 0;
        if (enable && !enable_) enable_edge_ = u;
        if (track_ && !track) {
          pending_ = 0;
          if (engine_busy_) starts_.back().cancelled = true;
          engine_busy_ = false;
        }
        enable_ = enable;
        track_ = track;
        scale_ = (data & KP_LED_CTRL_SCALE) != 0;
        break;
      }
      case KP_LED_PERIOD: period_ = data; break;
      case KP_LED_WIDTH: settings_.width = data & 0xFFu; break;
      case KP_LED_DELAY: settings_.delay = data & 0x7FFu; break;
      case KP_LED_WINDOW: settings_.window = data & 0xFFu; break;
      case KP_LED_MASK: settings_.mask = data & 0xFFFFu; break;
      case KP_LED_AVG: avg_ = data & 0xFu; break;
      case KP_LED_SMOOTH: smooth_ = data & 0x7u; break;
      case KP_LED_LOW: low_ = static_cast<int32_t>(data); break;
      case KP_LED_HIGH: high_ = static_cast<int32_t>(data); break;
      case KP_LED_GAIN_MIN: gain_min_ = data & 0xFFFFu; break;
      case KP_LED_GAIN_MAX: gain_max_ = data & 0xFFFFu; break;
      case KP_LED_MISS_LIMIT: miss_limit_ = data & 0xFFFFu; break;
      case KP_LED_ALARM_MISS: {
        const uint32_t cleared = data & alarm_miss_;
        for (int c = 0; c < kChannels; ++c) {
          if (!((cleared >> c) & 1u)) continue;
          channels_[c].run = 0;
          channels_[c].sum = 0;
          channels_[c].block = 0;
        }
        alarm_miss_ &= ~cleared;
        break;
      }
      case KP_LED_ALARM_RANGE: alarm_range_ &= ~(data & 0xFFFFu); break;
      default: break;
    }
  }

  void extend_run(int c) {
    Channel& channel = channels_[c];
    channel.run = std::min(channel.run + 1, kSaturated);
    if (miss_limit_ != 0 && channel.run == miss_limit_) {
      alarm_miss_ |= 1u << c;
      channel.sum = 0;
      channel.block = 0;
      pending_ &= ~(1u << c);
    }
  }

  void watch_window(int64_t u, const Inputs& in) {
    for (int c = 0; c < kChannels; ++c) {
      if (!((fire_.mask >> c) & 1u)) continue;
      Channel& channel = channels_[c];
      if (in_window(u - kTriggerLag) && ((in.slot_trigger >> (2 * c)) & 3u)) channel.triggered = true;
      if (in_window(u - kInsideLag) && ((in.inside >> c) & 1u)) channel.was_inside = true;
    }
    if (u != decide_edge()) return;
    window_open_ = false;
    for (int c = 0; c < kChannels; ++c) {
      Channel& channel = channels_[c];
      if (!((fire_.mask >> c) & 1u) || channel.triggered) continue;
      if (channel.was_inside) {
        channel.busy = std::min(channel.busy + 1, kSaturated);
      } else {
        channel.miss = std::min(channel.miss + 1, kSaturated);
        extend_run(c);
      }
    }
  }

  void admit(const Inputs& in) {
    const int c = in.adm_channel;
    Channel& channel = channels_[c];
    if (channel.seen) return;
    channel.seen = true;
    const bool clean = (in.adm_reasons & kGoodReasons) == 0 && !in.adm_recovered;
    const bool in_band = in.adm_total >= low_ && in.adm_total <= high_;
    if (!clean || !in_band) {
      if (clean) channel.outlier = std::min(channel.outlier + 1, kSaturated);
      extend_run(c);
      return;
    }
    channel.run = 0;
    if ((alarm_miss_ >> c) & 1u) return;
    if (channel.block == 0) channel.block_avg = avg_;
    channel.sum += in.adm_total;
    ++channel.block;
    if (channel.block < (1u << channel.block_avg)) return;
    channel.mean = static_cast<uint32_t>(floor_divide(channel.sum, int64_t{1} << channel.block_avg));
    channel.sum = 0;
    channel.block = 0;
    if (track_ && channel.ref != 0) pending_ |= 1u << c;
  }

  // Registers
  bool enable_, track_, scale_;
  uint32_t period_;
  FireSettings settings_;
  uint32_t avg_, smooth_;
  int32_t low_, high_;
  uint32_t gain_min_, gain_max_, miss_limit_;
  uint32_t fires_;
  uint64_t led_time_;
  uint32_t alarm_miss_, alarm_range_, pending_;
  Channel channels_[kChannels];

  // Fire, window and engine
  bool has_fire_;
  int64_t last_fire_;
  int64_t enable_edge_;
  FireSettings fire_;
  bool window_open_;
  bool engine_busy_;
  int64_t edge_;

  std::deque<std::pair<int64_t, Inputs>> tap_;

  std::vector<Start> starts_;
};

}  // namespace led
