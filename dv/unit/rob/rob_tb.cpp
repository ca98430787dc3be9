// kp_rob against a reference queue built from the specification
#include <algorithm>
#include <deque>
#include <list>

#include "Vdut.h"
#include "kp_tb.h"
#include "rob_tb.h"

namespace {

constexpr int kDepth = TB_DEPTH;
constexpr int kSlots = TB_NUM_SLOTS;
constexpr int kChannels = kSlots / 2;

// Slot buses, per slot
constexpr int kFeatW = 384;
constexpr int kMetaW = 71;
constexpr int kLateW = 24;
constexpr int kMetaTime = 0;
constexpr int kMetaFine = 48;
constexpr int kMetaReason = 54;
constexpr int kMetaTailSel = 66;
constexpr int kMetaRecovered = 68;
constexpr int kMetaFitRecord = 69;
constexpr int kMetaLed = 70;

// Record fields
constexpr int kRecW = 256;
constexpr int kRecChannel = 54;
constexpr int kRecClass = 58;
constexpr int kRecBank = 60;
constexpr int kRecCaptured = 61;
constexpr int kRecVeto = 62;
constexpr int kRecPuPost = 63;
constexpr int kRecTotal = 64;
constexpr int kRecShort = 96;
constexpr int kRecTail = 128;
constexpr int kRecPeak = 160;
constexpr int kRecRise = 181;
constexpr int kRecTot = 192;
constexpr int kRecMult = 203;
constexpr int kRecReasons = 208;
constexpr int kRecShift = 220;
constexpr int kRecRecovered = 236;
constexpr int kRecFitRecord = 237;
constexpr int kRecLed = 238;
constexpr int kRecSequence = 240;
constexpr unsigned kClassReject = 3;
constexpr int kReasonShift = 8;
constexpr int kReasonForest = 9;

// Admission tap: reasons 0 to 7 only
constexpr int kTapReasons = 8;

// Features, by index
constexpr int kFeatShort = 1;
constexpr int kFeatFitA = 8;
constexpr int kFeatFitB = 9;

// Timing the checks allow. The last gate ends at least two cycles before the
// close, and a fit window's 24 close samples can add up to 24 more. Admission
// may lag a close by the slots ahead of it, and a class latency may reach the
// register a few cycles after the class is known.
constexpr uint64_t kGateEndToClose = 2;
constexpr uint64_t kFitCloseLag = 24;
constexpr uint64_t kAdmitBound = kSlots + 8;
constexpr uint64_t kReleaseBound = kSlots + 16;
constexpr uint64_t kLatencyLag = 5;
constexpr unsigned kLatencyLimit = 255;
constexpr uint64_t kDrainCycles = 4000;

uint64_t field(const kp::Bits& bits, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((bits[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

void set_field(kp::Bits& bits, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      bits[bit / 32] |= mask;
    } else {
      bits[bit / 32] &= ~mask;
    }
  }
}

void copy_field(kp::Bits& to, int to_lsb, const kp::Bits& from, int from_lsb, int width) {
  if (to_lsb % 32 == 0 && from_lsb % 32 == 0 && width % 32 == 0) {
    std::copy_n(from.begin() + from_lsb / 32, width / 32, to.begin() + to_lsb / 32);
    return;
  }
  for (int done = 0; done < width; done += 32) {
    const int part = std::min(32, width - done);
    set_field(to, to_lsb + done, part, field(from, from_lsb + done, part));
  }
}

struct Event {
  int slot = 0;
  int channel = 0;
  uint64_t gate_end = 0;
  uint64_t close = 0;
  uint64_t tree_at = 0;
  uint64_t shift_at = 0;
  uint64_t late_at = 0;
  bool gate_end_seen = true;
  kp::Bits feat;
  kp::Bits meta;
  bool bank = false;
  unsigned tree_class = 0;
  unsigned tree_reason = 0;
  unsigned shift_reject = 0;
  uint32_t late = 0;
  kp::Bits record;
  uint64_t known = 0;
  unsigned latency = 0;
  bool released = false;
};

// The record an event must produce, from the record layout and the Class
// section. The sequence number is filled in at retire.
kp::Bits expected_record(const Event& event) {
  kp::Bits record(kp::words_for(kRecW), 0);
  // A close-time reason or an LED event cancels the forest, so FOREST and
  // TABLE are dropped, and an LED event is REJECT whatever its reasons
  const unsigned close_reasons = static_cast<unsigned>(field(event.meta, kMetaReason, 12));
  const bool led = field(event.meta, kMetaLed, 1) != 0;
  const unsigned forest_reasons = close_reasons != 0 || led ? 0 : event.tree_reason;
  const unsigned reasons =
      close_reasons | (event.shift_reject << kReasonShift) | (forest_reasons << kReasonForest);
  const unsigned tail_sel = static_cast<unsigned>(field(event.meta, kMetaTailSel, 2));
  const bool fit_record = field(event.meta, kMetaFitRecord, 1) != 0;
  const int short_feature = fit_record ? kFeatFitA : kFeatShort;
  const int tail_feature = fit_record ? kFeatFitB : tail_sel == 0 ? 2 : tail_sel == 1 ? 3 : 4;
  copy_field(record, 0, event.meta, kMetaTime, 48);
  copy_field(record, 48, event.meta, kMetaFine, 6);
  set_field(record, kRecChannel, 4, static_cast<uint64_t>(event.channel));
  set_field(record, kRecClass, 2, reasons != 0 || led ? kClassReject : event.tree_class);
  set_field(record, kRecBank, 1, event.bank);
  set_field(record, kRecCaptured, 1, (event.late >> 2) & 1u);
  set_field(record, kRecVeto, 1, (event.late >> 1) & 1u);
  set_field(record, kRecPuPost, 1, event.late & 1u);
  copy_field(record, kRecTotal, event.feat, 0 * 32, 32);
  copy_field(record, kRecShort, event.feat, short_feature * 32, 32);
  copy_field(record, kRecTail, event.feat, tail_feature * 32, 32);
  copy_field(record, kRecPeak, event.feat, 5 * 32, 21);
  copy_field(record, kRecRise, event.feat, 6 * 32, 11);
  copy_field(record, kRecTot, event.feat, 7 * 32, 11);
  copy_field(record, kRecRecovered, event.meta, kMetaRecovered, 1);
  set_field(record, kRecFitRecord, 1, fit_record);
  set_field(record, kRecLed, 1, led);
  set_field(record, kRecMult, 5, (event.late >> 3) & 0x1fu);
  set_field(record, kRecReasons, 12, reasons);
  set_field(record, kRecShift, 16, (event.late >> 8) & 0xffffu);
  return record;
}

struct Drop {
  int channel;
  uint64_t cycle;
};

struct Latency {
  uint64_t known;
  unsigned value;
};

class RobTest {
 public:
  RobTest(int argc, char** argv)
      : bench_(argc, argv, kProfile.name, kProfile.cycles + kDrainCycles + 1000),
        dut_(*bench_.dut),
        slot_event_(kSlots, -1),
        channel_busy_until_(kChannels, 0) {}

  int run() {
    reset(4);
    while (bench_.cycle() < kProfile.cycles) {
      if (kProfile.resets_per_10k != 0 && bench_.below(10000) < kProfile.resets_per_10k) {
        reset(1 + static_cast<int>(bench_.below(4)));
        continue;
      }
      step(true);
    }
    traffic_records_ = records_;
    drain();
    finish_checks();
    return bench_.finish();
  }

 private:
  // The whole block resets together, so the slots, the forest and every
  // pending event go with it
  void reset(int cycles) {
    for (int i = 0; i < cycles; ++i) {
      dut_.rst_n = 0;
      drive_idle();
      bench_.tick();
    }
    dut_.rst_n = 1;
    std::fill(slot_event_.begin(), slot_event_.end(), -1);
    std::fill(channel_busy_until_.begin(), channel_busy_until_.end(), 0);
    pending_.clear();
    tap_due_.clear();
    taps_ = 0;
    drops_.clear();
    latencies_.clear();
    retired_ = 0;
    admitted_last_ = 0;
    drops_seen_ = 0;
    closed_total_ = 0;
    closed_cycles_.clear();
    occupancy_history_.clear();
    record_pending_ = false;
    last_retire_ = 0;
    latency_anchor_ = bench_.cycle();
    surely_ = 0;
    possibly_ = 0;
    after_reset_ = true;
    ++resets_;

    // Closes in the first cycle after reset, with their gates unseen
    const int count = 1 + static_cast<int>(bench_.below(4));
    for (int i = 0; i < count; ++i) {
      const int channel = static_cast<int>(bench_.below(kChannels));
      if (slot_event_[channel * 2] < 0) {
        start_event(channel * 2, bench_.cycle(), false, bench_.chance(kProfile.led_percent));
      }
    }
  }

  void drive_idle() {
    dut_.slot_close = 0;
    dut_.slot_gate_end = 0;
    dut_.tree_done = 0;
    dut_.shift_valid = 0;
    dut_.late_valid = 0;
    dut_.m_rec_ready = 0;
    dut_.class_latency_clear = 0;
  }

  void start_event(int slot, uint64_t close, bool gate_end_seen, bool led) {
    Event event;
    event.slot = slot;
    event.channel = slot / 2;
    event.close = close;
    event.gate_end_seen = gate_end_seen;
    const uint64_t now = bench_.cycle();

    // Half the events end their last sample further ahead of close, as an
    // event does whose fit window ends after its gates
    const uint64_t fit_lag = bench_.chance(50) ? bench_.below(kFitCloseLag + 1) : 0;
    const int64_t gate_end = static_cast<int64_t>(close) -
                             static_cast<int64_t>(kGateEndToClose + fit_lag);
    event.gate_end = static_cast<uint64_t>(std::max(static_cast<int64_t>(now), gate_end));

    // Results come before or after close, some with a post-gate window of 0
    // or 2 samples
    const int64_t tree_delay =
        kProfile.tree_delay_min +
        static_cast<int64_t>(bench_.below(kProfile.tree_delay_max - kProfile.tree_delay_min + 1));
    event.tree_at = std::max<int64_t>(static_cast<int64_t>(now) + 1,
                                      static_cast<int64_t>(close) + tree_delay);
    if (bench_.below(100) < kProfile.slow_tree_percent) {
      event.tree_at = event.gate_end + kLatencyLimit - 3 + bench_.below(40);
    }
    if (bench_.chance(kProfile.short_window_percent)) {
      event.shift_at = close + 2 * bench_.below(2);
      event.late_at = close + 2 * bench_.below(2);
    } else {
      event.shift_at = close + bench_.below(kProfile.shift_delay_max + 1);
      event.late_at = close + bench_.below(kProfile.late_delay_max + 1);
    }

    event.feat = bench_.random_bits(kFeatW);
    event.meta = bench_.random_bits(kMetaW);
    if (!bench_.chance(15)) set_field(event.meta, kMetaReason, 12, 0);
    set_field(event.meta, kMetaLed, 1, led);
    event.bank = bench_.chance(50);
    event.tree_class = static_cast<unsigned>(bench_.below(3));
    event.tree_reason = bench_.chance(10) ? static_cast<unsigned>(1 + bench_.below(3)) : 0;
    event.shift_reject = bench_.chance(10) ? 1 : 0;
    event.late = static_cast<uint32_t>(bench_.random()) & ((1u << kLateW) - 1);
    event.record = expected_record(event);

    event.known = std::max({event.gate_end, event.tree_at, event.shift_at});
    event.latency = static_cast<unsigned>(
        std::min<uint64_t>(event.known - event.gate_end, kLatencyLimit));
    if (gate_end_seen) latencies_.push_back({event.known, event.latency});

    slot_event_[slot] = static_cast<int>(events_.size());
    channel_busy_until_[event.channel] = close + 1;
    events_.push_back(event);
  }

  int free_slot(int channel) const {
    int slot = -1;
    for (int candidate = channel * 2; candidate < channel * 2 + 2; ++candidate) {
      if (slot_event_[candidate] < 0) slot = candidate;
    }
    return slot;
  }

  // New events on idle channels. A channel has one open event at a time, so
  // two slots of a channel never close together. An LED fire lights every
  // idle channel at once, and its events close together.
  void start_events() {
    const uint64_t now = bench_.cycle();
    const bool fire = kProfile.led_fire_period != 0 && now % kProfile.led_fire_period == 0;
    const uint64_t fire_close =
        fire ? now + kProfile.duration_min +
                   bench_.below(kProfile.duration_max - kProfile.duration_min + 1)
             : 0;
    for (int channel = 0; channel < kChannels; ++channel) {
      if (channel_busy_until_[channel] > now) continue;
      const int slot = free_slot(channel);
      if (slot < 0) continue;
      if (fire) {
        start_event(slot, fire_close, true, true);
        continue;
      }
      if (!bench_.chance(kProfile.start_percent)) continue;
      uint64_t close =
          now + kProfile.duration_min +
          bench_.below(kProfile.duration_max - kProfile.duration_min + 1);
      if (kProfile.close_grid > 1) {
        close = (close + kProfile.close_grid - 1) / kProfile.close_grid * kProfile.close_grid;
      }
      start_event(slot, close, true, bench_.chance(kProfile.led_percent));
    }
  }

  bool ready_now() {
    const uint64_t now = bench_.cycle();
    if (now >= phase_end_) {
      phase_end_ = now + 200 + bench_.below(1500);
      if (bench_.chance(kProfile.stall_percent)) {
        stall_end_ = now + kProfile.stall_min +
                     bench_.below(kProfile.stall_max - kProfile.stall_min + 1);
        phase_end_ = std::max(phase_end_, stall_end_ + 50);
      }
      ready_percent_ = kProfile.ready_min_percent;
      if (ready_percent_ < 100) {
        ready_percent_ = bench_.chance(30) ? 100
                                           : ready_percent_ + static_cast<unsigned>(bench_.below(
                                                                  101 - ready_percent_));
      }
    }
    if (now < stall_end_) return false;
    return bench_.chance(ready_percent_);
  }

  // Inputs, output checks and the edge of one cycle
  void step(bool traffic) {
    const uint64_t now = bench_.cycle();
    if (traffic) start_events();

    kp::Bits feat = bench_.random_bits(kSlots * kFeatW);
    kp::Bits meta = bench_.random_bits(kSlots * kMetaW);
    kp::Bits late = bench_.random_bits(kSlots * kLateW);
    uint64_t tree_class = bench_.random();
    uint64_t tree_reason = bench_.random();
    uint32_t shift_reject = static_cast<uint32_t>(bench_.random());
    uint32_t bank = static_cast<uint32_t>(bench_.random());
    uint32_t close = 0;
    uint32_t gate_end = 0;
    uint32_t tree_done = 0;
    uint32_t shift_valid = 0;
    uint32_t late_valid = 0;
    std::vector<int> closing;

    for (int slot = 0; slot < kSlots; ++slot) {
      const int id = slot_event_[slot];
      if (id < 0) continue;
      const Event& event = events_[id];
      const uint32_t bit = 1u << slot;
      // Slot buses hold garbage until close and are stable from then on
      if (now >= event.close) {
        copy_field(feat, slot * kFeatW, event.feat, 0, kFeatW);
        copy_field(meta, slot * kMetaW, event.meta, 0, kMetaW);
      }
      bank = (bank & ~bit) | (event.bank ? bit : 0);
      if (now == event.close) {
        close |= bit;
        closing.push_back(id);
      }
      if (now == event.gate_end && event.gate_end_seen) gate_end |= bit;
      if (now >= event.tree_at) {
        tree_done |= bit;
        tree_class = (tree_class & ~(3ull << (2 * slot))) |
                     (static_cast<uint64_t>(event.tree_class) << (2 * slot));
        tree_reason = (tree_reason & ~(3ull << (2 * slot))) |
                      (static_cast<uint64_t>(event.tree_reason) << (2 * slot));
      }
      if (now >= event.shift_at) {
        shift_valid |= bit;
        shift_reject = (shift_reject & ~bit) | (event.shift_reject ? bit : 0);
      }
      if (now >= event.late_at) {
        late_valid |= bit;
        set_field(late, slot * kLateW, kLateW, event.late);
      }
    }

    const bool clear = traffic && kProfile.clears_per_10k != 0 &&
                       bench_.below(10000) < kProfile.clears_per_10k;
    const bool ready = traffic ? ready_now() : true;

    dut_.rst_n = 1;
    kp::put(dut_.slot_feat, feat);
    kp::put(dut_.slot_meta, meta);
    kp::put(dut_.slot_late, late);
    dut_.slot_close = close;
    dut_.slot_gate_end = gate_end;
    dut_.tree_done = tree_done;
    dut_.tree_class = tree_class;
    dut_.tree_reason = tree_reason;
    dut_.tree_bank = bank;
    dut_.shift_valid = shift_valid;
    dut_.shift_reject = shift_reject;
    dut_.late_valid = late_valid;
    dut_.m_rec_ready = ready;
    dut_.class_latency_clear = clear;
    bench_.settle();

    check_outputs(now, ready);

    bench_.tick();
    after_reset_ = false;

    // Close order by cycle, then by channel
    std::sort(closing.begin(), closing.end(),
              [this](int a, int b) { return events_[a].channel < events_[b].channel; });
    for (int id : closing) {
      pending_.push_back(id);
      tap_due_.push_back(id);
    }
    if (!closing.empty()) {
      closed_total_ += closing.size();
      max_burst_ = std::max<unsigned>(max_burst_, static_cast<unsigned>(closing.size()));
    }
    closed_cycles_.push_back(closed_total_);
    if (clear) {
      latency_anchor_ = now;
      surely_ = 0;
      possibly_ = 0;
      ++clears_;
    }
  }

  void check_outputs(uint64_t now, bool ready) {
    const unsigned occupancy = dut_.occupancy;

    // Straight out of reset everything reads empty
    if (after_reset_) {
      bench_.check(occupancy == 0 && !dut_.m_rec_valid && dut_.slot_release == 0 &&
                       dut_.drop == 0 && dut_.class_latency_max == 0 && !dut_.adm_valid,
                   "outputs not idle in the first cycle after reset");
    }
    bench_.check(occupancy <= static_cast<unsigned>(kDepth), "occupancy %u over %d", occupancy,
                 kDepth);
    occupancy_history_.push_back(occupancy);
    if (occupancy_history_.size() > 4) occupancy_history_.pop_front();
    if (occupancy == static_cast<unsigned>(kDepth)) ++full_cycles_;

    check_releases(now);
    check_drops(now);
    check_tap();
    check_admission(now, occupancy);
    check_retire(now, ready);
    check_latency(now);
  }

  // A slot is released only when its results are in, after its close, once
  void check_releases(uint64_t now) {
    const uint32_t release = dut_.slot_release;
    bench_.check((release & (release - 1)) == 0, "two releases in one cycle: %08x", release);
    for (int slot = 0; slot < kSlots; ++slot) {
      const int id = slot_event_[slot];
      if ((release >> slot) & 1u) {
        if (id < 0) {
          bench_.check(false, "release of free slot %d", slot);
          continue;
        }
        Event& event = events_[id];
        bench_.check(now > event.close && now > event.tree_at && now > event.shift_at &&
                         now > event.late_at,
                     "slot %d released before close or results", slot);
        event.released = true;
        slot_event_[slot] = -1;
        ++releases_;
        if (std::max({event.tree_at, event.shift_at, event.late_at}) <= event.close + 2) {
          ++early_results_;
        }
      } else if (id >= 0) {
        const Event& event = events_[id];
        const uint64_t deadline =
            std::max({event.close + kAdmitBound, event.tree_at, event.shift_at, event.late_at}) +
            kReleaseBound;
        if (now == deadline) bench_.check(false, "slot %d not released by cycle %" PRIu64, slot,
                                          deadline);
      }
    }
  }

  // A drop names one channel and comes only while the buffer is full
  void check_drops(uint64_t now) {
    const unsigned drop = dut_.drop;
    if (drop == 0) return;
    bench_.check((drop & (drop - 1)) == 0, "two drops in one cycle: %04x", drop);
    bool was_full = false;
    for (unsigned held : occupancy_history_) was_full |= held == static_cast<unsigned>(kDepth);
    bench_.check(was_full, "drop while the buffer held fewer than %d events", kDepth);
    for (int channel = 0; channel < kChannels; ++channel) {
      if ((drop >> channel) & 1u) drops_.push_back({channel, now});
    }
    ++drops_seen_;
  }

  // The tap shows every closed event once, in close order, admitted or
  // dropped, with the fields the LED unit reads
  void check_tap() {
    if (!dut_.adm_valid) return;
    ++taps_;
    if (tap_due_.empty()) {
      bench_.check(false, "admission tap with no event closed");
      return;
    }
    const Event& event = events_[tap_due_.front()];
    tap_due_.pop_front();
    const unsigned channel = dut_.adm_channel;
    const bool led = dut_.adm_led;
    const unsigned reasons = dut_.adm_reasons;
    const bool recovered = dut_.adm_recovered;
    const uint32_t total = dut_.adm_total;
    const bool expected_led = field(event.meta, kMetaLed, 1) != 0;
    const unsigned expected_reasons =
        static_cast<unsigned>(field(event.meta, kMetaReason, kTapReasons));
    const bool expected_recovered = field(event.meta, kMetaRecovered, 1) != 0;
    const uint32_t expected_total = static_cast<uint32_t>(field(event.feat, 0, 32));
    bench_.check(channel == static_cast<unsigned>(event.channel) && led == expected_led &&
                     reasons == expected_reasons && recovered == expected_recovered &&
                     total == expected_total,
                 "tap channel %u LED %d reasons %02x recovered %d total %08x, expected %d %d "
                 "%02x %d %08x",
                 channel, led, reasons, recovered, total, event.channel, expected_led,
                 expected_reasons, expected_recovered, expected_total);
    if (expected_led) ++led_taps_;
  }

  // Admissions are the entries held plus those retired. They rise by one a
  // cycle at most, and with the drops they keep up with the closes.
  void check_admission(uint64_t now, unsigned occupancy) {
    const uint64_t admitted = occupancy + retired_;
    bench_.check(admitted >= admitted_last_ && admitted <= admitted_last_ + 1,
                 "admissions went from %" PRIu64 " to %" PRIu64, admitted_last_, admitted);
    admitted_last_ = admitted;
    bench_.check(taps_ == admitted + drops_seen_,
                 "%" PRIu64 " taps for %" PRIu64 " admitted and %" PRIu64 " dropped", taps_,
                 admitted, drops_seen_);
    bench_.check(admitted + drops_seen_ <= closed_total_,
                 "%" PRIu64 " admitted and %" PRIu64 " dropped of %" PRIu64 " closed", admitted,
                 drops_seen_, closed_total_);
    if (closed_cycles_.size() > kAdmitBound) {
      const uint64_t due = closed_cycles_[closed_cycles_.size() - kAdmitBound];
      bench_.check(admitted + drops_seen_ >= due,
                   "admission behind: %" PRIu64 " resolved of %" PRIu64 " due", admitted + drops_seen_,
                   due);
      closed_cycles_.pop_front();
    }
    (void)now;
  }

  void check_retire(uint64_t now, bool ready) {
    const bool valid = dut_.m_rec_valid;
    const kp::Bits data = kp::get(dut_.m_rec_data, kRecW);
    if (record_pending_) {
      bench_.check(valid && data == record_held_, "record changed or withdrawn while not taken");
    }
    record_pending_ = valid && !ready;
    record_held_ = data;
    if (!(valid && ready)) return;

    bench_.check(retired_ == 0 || now >= last_retire_ + 2, "records %" PRIu64 " cycle apart",
                 now - last_retire_);
    last_retire_ = now;

    // Find the record's event. Every earlier pending event must be a drop.
    const uint64_t timestamp = field(data, 0, 48);
    const int channel = static_cast<int>(field(data, kRecChannel, 4));
    size_t position = 0;
    while (position < pending_.size()) {
      const Event& event = events_[pending_[position]];
      if (event.channel == channel && field(event.record, 0, 48) == timestamp) break;
      ++position;
    }
    if (position == pending_.size()) {
      bench_.check(false, "record of channel %d time %012" PRIx64 " matches no pending event",
                   channel, timestamp);
      ++retired_;
      return;
    }
    for (size_t i = 0; i < position; ++i) match_drop(pending_.front());
    const Event& event = events_[pending_.front()];
    kp::Bits expected = event.record;
    set_field(expected, kRecSequence, 16, retired_ & 0xffffu);
    bench_.check(data == expected, "record of channel %d: got %s, expected %s", channel,
                 kp::hex(data).c_str(), kp::hex(expected).c_str());
    bench_.check(now > event.close, "record before its close");
    if (std::max({event.tree_at, event.shift_at, event.late_at}) <= event.close) {
      fastest_record_ = std::min(fastest_record_, now - event.close);
    }
    if (field(data, kRecLed, 1) != 0) ++led_records_;
    pending_.pop_front();
    ++retired_;
    ++records_;
  }

  void match_drop(int id) {
    const Event& event = events_[id];
    if (drops_.empty()) {
      bench_.check(false, "event of channel %d closed at %" PRIu64 " neither retired nor dropped",
                   event.channel, event.close);
    } else {
      const Drop drop = drops_.front();
      drops_.pop_front();
      bench_.check(drop.channel == event.channel && drop.cycle > event.close,
                   "drop of channel %d at %" PRIu64 " for event of channel %d closed at %" PRIu64,
                   drop.channel, drop.cycle, event.channel, event.close);
      ++drops_matched_;
    }
    pending_.pop_front();
  }

  // The maximum must lie between what is surely in and what may be in. A
  // latency settles once it is old enough to have reached the register.
  void check_latency(uint64_t now) {
    for (auto latency = latencies_.begin(); latency != latencies_.end();) {
      if (latency->known + 1 < latency_anchor_) {
        latency = latencies_.erase(latency);
        continue;
      }
      if (latency->known <= now) possibly_ = std::max(possibly_, latency->value);
      if (latency->known + kLatencyLag <= now) {
        if (latency->known > latency_anchor_ + 1) surely_ = std::max(surely_, latency->value);
        latency = latencies_.erase(latency);
        continue;
      }
      ++latency;
    }
    const unsigned reported = dut_.class_latency_max;
    bench_.check(reported >= surely_ && reported <= possibly_,
                 "class latency max %u, expected %u to %u", reported, surely_, possibly_);
    saturated_ |= reported == kLatencyLimit;
  }

  // Traffic stops, ready stays high and everything must come out
  void drain() {
    const uint64_t end = bench_.cycle() + kDrainCycles;
    while (bench_.cycle() < end) {
      step(false);
      bool busy = dut_.m_rec_valid || dut_.occupancy != 0;
      for (int slot = 0; slot < kSlots; ++slot) busy |= slot_event_[slot] >= 0;
      if (!busy) break;
    }
    for (int slot = 0; slot < kSlots; ++slot) {
      bench_.check(slot_event_[slot] < 0, "slot %d still held after the drain", slot);
    }
    bench_.check(dut_.occupancy == 0, "%u events still held after the drain", dut_.occupancy);
    while (!pending_.empty()) match_drop(pending_.front());
    bench_.check(drops_.empty(), "%zu drops match no event", drops_.size());
    bench_.check(tap_due_.empty(), "%zu events never seen on the tap", tap_due_.size());
  }

  void finish_checks() {
    std::printf(
        "%s: %u records, %u drops, %u releases, %u early results, largest close burst %u, "
        "%u full cycles, %u resets, %u clears\n",
        kProfile.name, records_, drops_matched_, releases_, early_results_, max_burst_,
        full_cycles_, resets_ - 1, clears_);
    bench_.check(records_ >= kProfile.min_records, "only %u records", records_);
    std::printf("%s: fastest record %" PRIu64 " cycles after its close\n", kProfile.name,
                fastest_record_);
    const uint64_t rate = traffic_records_ * 1000 / kProfile.cycles;
    std::printf("%s: %" PRIu64 " records per 1,000 cycles of traffic\n", kProfile.name, rate);
    bench_.check(rate >= kProfile.min_records_per_1k, "retire rate below %u per 1,000 cycles",
                 kProfile.min_records_per_1k);
    bench_.check(drops_matched_ >= kProfile.min_drops, "only %u drops", drops_matched_);
    bench_.check(max_burst_ >= kProfile.min_burst, "largest close burst only %u", max_burst_);
    bench_.check(early_results_ > 0 || kProfile.short_window_percent == 0,
                 "no event had its results before admission");
    bench_.check(saturated_ || kProfile.slow_tree_percent == 0,
                 "class latency never saturated");
    std::printf("%s: %u LED events on the tap, %u LED records\n", kProfile.name, led_taps_,
                led_records_);
    bench_.check(led_taps_ >= kProfile.min_led_taps, "only %u LED events on the tap", led_taps_);
  }

  kp::Bench<Vdut> bench_;
  Vdut& dut_;
  std::vector<Event> events_;
  std::vector<int> slot_event_;
  std::vector<uint64_t> channel_busy_until_;
  std::deque<int> pending_;
  std::deque<int> tap_due_;
  std::deque<Drop> drops_;
  std::list<Latency> latencies_;
  std::deque<uint64_t> closed_cycles_;
  std::deque<unsigned> occupancy_history_;
  kp::Bits record_held_;
  bool record_pending_ = false;
  bool after_reset_ = false;
  bool saturated_ = false;
  uint64_t retired_ = 0;
  uint64_t admitted_last_ = 0;
  uint64_t drops_seen_ = 0;
  uint64_t closed_total_ = 0;
  uint64_t last_retire_ = 0;
  uint64_t latency_anchor_ = 0;
  uint64_t phase_end_ = 0;
  uint64_t stall_end_ = 0;
  unsigned ready_percent_ = 100;
  unsigned surely_ = 0;
  unsigned possibly_ = 0;
  unsigned records_ = 0;
  uint64_t traffic_records_ = 0;
  uint64_t fastest_record_ = UINT64_MAX;
  unsigned drops_matched_ = 0;
  unsigned releases_ = 0;
  unsigned early_results_ = 0;
  unsigned max_burst_ = 0;
  unsigned full_cycles_ = 0;
  unsigned resets_ = 0;
  unsigned clears_ = 0;
  uint64_t taps_ = 0;
  unsigned led_taps_ = 0;
  unsigned led_records_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  RobTest test(argc, argv);
  return test.run();
}
