// Reference of the rate unit, from the Rates and live time section
#pragma once

#include <array>
#include <cstdint>
#include <deque>

namespace rate {

constexpr int kChannels = 16;
constexpr int kReasons = 12;
constexpr int kClassCounts = 5;  // GAMMA, NEUTRON, AMBIGUOUS, REJECT, VETOED
constexpr int kVetoed = 4;
constexpr int kGamma = 0;
constexpr int kNeutron = 1;
constexpr int kAmbiguous = 2;
constexpr int kReject = 3;

// What the unit sees at one edge
struct EdgeInputs {
  bool pps = false;       // pps_pulse sampled at this edge: a latch edge L
  uint32_t live = 0;      // live flags of index e - 4, counted as of edge e - 1
  bool handover = false;  // record handed over at this edge
  int channel = 0;
  int record_class = 0;
  bool veto = false;
  uint32_t reasons = 0;
  bool recovered = false;
  bool led = false;
  bool rob_drop = false;
  uint32_t ring_items = 0;  // drops decided at the edge before this one
};

// One set of interval counts
struct Counts {
  uint64_t elapsed = 0;
  std::array<uint64_t, kChannels> live{};
  std::array<uint64_t, kChannels> dead{};
  std::array<std::array<uint64_t, kClassCounts>, kChannels> classes{};
  std::array<uint64_t, kReasons> reasons{};
  std::array<uint64_t, kChannels> recovered{};
  std::array<uint64_t, kChannels> led{};
  uint64_t rob_drops = 0;
  uint64_t ring_drops = 0;
};

// What a read sees: the state after one edge
struct Visible {
  Counts latched;
  uint32_t latches = 0;
  uint32_t sequence = 0;
  uint32_t alarm_window = 0;
  uint32_t alarm_threshold = 0;
  bool alarm_status = false;
};

class Model {
 public:
  Model(int count_w, int time_w)
      : count_max_((count_w >= 64) ? ~uint64_t{0} : (uint64_t{1} << count_w) - 1u),
        time_mask_((time_w >= 64) ? ~uint64_t{0} : (uint64_t{1} << time_w) - 1u) {
    reset();
  }

  void reset() {
    edge_ = 0;
    running_ = Counts();
    records_ = 0;
    now_ = Visible();
    pending_latch_ = false;
    history_.clear();
    fire_history_.clear();
    window_start_ = 0;
    window_index_ = -1;
    window_count_ = 0;
    fires_ = 0;
  }

  // A register write that completes at the coming edge, before step()
  void write_alarm_window(uint32_t value) {
    now_.alarm_window = value;
    restart_window();
  }
  void write_alarm_threshold(uint32_t value) {
    now_.alarm_threshold = value;
    restart_window();
  }
  void clear_alarm() { clear_pending_ = true; }

  // One edge with rst_n high
  void step(const EdgeInputs& in) {
    const int64_t e = edge_;

    // Ring drops decided at edge e - 1, and the live flags of index e - 4,
    // which count as of edge e - 1, are still in an interval that ends at or
    // after e - 1
    add(running_.ring_drops, in.ring_items);
    if (e > 0) {
      for (int ch = 0; ch < kChannels; ++ch) {
        if ((in.live >> ch) & 1u) {
          running_.live[ch] = (running_.live[ch] + 1) & time_mask_;
        } else {
          running_.dead[ch] = (running_.dead[ch] + 1) & time_mask_;
        }
      }
    }

    // Latch copied at L, seen from L + 1
    bool latch_now = false;
    Counts latched;
    uint32_t sequence = 0;
    if (in.pps) {
      latch_now = true;
      latched = running_;
      sequence = static_cast<uint32_t>(records_ & 0xFFFFu);
      running_ = Counts();
    }

    // Events of edge e
    running_.elapsed = (running_.elapsed + 1) & time_mask_;
    bool fire = false;
    if (in.handover) {
      ++records_;
      const int count = in.veto ? kVetoed : in.record_class;
      add(running_.classes[in.channel][count], 1);
      for (int r = 0; r < kReasons; ++r) {
        if ((in.reasons >> r) & 1u) add(running_.reasons[r], 1);
      }
      // Vetoed or not, whatever the class
      if (in.recovered) add(running_.recovered[in.channel], 1);
      if (in.led) add(running_.led[in.channel], 1);
      if (!in.veto && in.record_class == kNeutron) fire = count_neutron(e);
    }
    if (in.rob_drop) add(running_.rob_drops, 1);

    // State after this edge, as reads see it
    if (pending_latch_) {
      now_.latched = pending_counts_;
      now_.sequence = pending_sequence_;
      ++now_.latches;
    }
    pending_latch_ = latch_now;
    pending_counts_ = latched;
    pending_sequence_ = sequence;
    now_.alarm_status = (now_.alarm_status && !clear_pending_) || last_fire_;
    clear_pending_ = false;
    last_fire_ = fire;
    if (fire) ++fires_;
    history_.push_front(now_);
    if (history_.size() > 4) history_.pop_back();
    fire_history_.push_front(fire);
    if (fire_history_.size() > 4) fire_history_.pop_back();
    ++edge_;
  }

  // A read that completes at the coming edge sees the state after the edge
  // two before it
  const Visible& read_view() const {
    static const Visible zero;
    return history_.size() >= 2 ? history_[1] : zero;
  }

  // irq_alarm as sampled at the coming edge: the firing two edges before
  bool irq_expected() const { return fire_history_.size() >= 2 && fire_history_[1]; }

  int64_t edge() const { return edge_; }
  uint64_t records() const { return records_; }
  uint64_t fires() const { return fires_; }
  uint64_t count_max() const { return count_max_; }
  uint64_t time_mask() const { return time_mask_; }
  const Counts& running() const { return running_; }

 private:
  void add(uint64_t& count, uint64_t amount) {
    count = (count + amount > count_max_) ? count_max_ : count + amount;
  }

  // The write's edge starts window 0
  void restart_window() {
    window_start_ = edge_;
    window_index_ = -1;
    window_count_ = 0;
  }

  bool count_neutron(int64_t e) {
    if (now_.alarm_window == 0 || now_.alarm_threshold == 0) return false;
    const int64_t index = (e - window_start_) / now_.alarm_window;
    if (index != window_index_) {
      window_index_ = index;
      window_count_ = 0;
    }
    ++window_count_;
    return window_count_ == now_.alarm_threshold;
  }

  uint64_t count_max_;
  uint64_t time_mask_;
  int64_t edge_ = 0;
  Counts running_;
  uint64_t records_ = 0;
  Visible now_;
  bool pending_latch_ = false;
  Counts pending_counts_;
  uint32_t pending_sequence_ = 0;
  bool clear_pending_ = false;
  bool last_fire_ = false;
  uint64_t fires_ = 0;
  std::deque<Visible> history_;
  std::deque<bool> fire_history_;
  int64_t window_start_ = 0;
  int64_t window_index_ = -1;
  uint64_t window_count_ = 0;
};

}  // namespace rate
