// Host side of the trace ring, and the checks of captured traces against the port samples
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

#include "../model/kp_model_wave.h"
#include "kp_harness.h"

namespace kp {

struct HostTrace {
    std::array<uint32_t, 8> header{};
    std::vector<uint16_t> samples;
    uint32_t offset = 0;
    bool padding_clear = true;
    int64_t freed_by = kNever;
};

struct TraceRingCounters {
    uint32_t written = 0;
    uint32_t drop_full = 0;
    uint32_t drop_error = 0;
    uint32_t drop_disabled = 0;
    uint32_t total() const { return written + drop_full + drop_error + drop_disabled; }
};

struct TraceCheckOptions {
    // Every trace taken reached the host
    bool all_written = true;
    // Traces the ring dropped, cut or lost to a reset break the host's framing or its count
    bool count_drops = true;
};

class TraceRing {
  public:
    explicit TraceRing(Harness& h);
    ~TraceRing();

    void start(uint32_t size_bytes, bool enable = true, uint32_t flush_timeout = 64);
    bool write(uint32_t address, uint32_t data, const char* what);
    void drain(uint64_t limit = 200000);
    TraceRingCounters counters();

    // Settles the model on what the design showed, then checks traces, CAPTURED and the counters
    void check(const TraceCheckOptions& options = {});

    WaveModel wave;
    bool consume = true;
    int poll_period = 150;
    uint64_t ring_base = 0x20'0000'0000ull;
    uint32_t ring_size = 0;
    std::vector<HostTrace> traces;
    uint64_t checked = 0;

    const std::vector<uint16_t>& history(int channel) const { return history_[channel]; }

  private:
    void edge();
    void restart();
    void poll();
    void take_slots(uint32_t head);
    void parse();
    uint16_t sample(int channel, int64_t index) const;

    Harness& h_;
    std::shared_ptr<bool> alive_ = std::make_shared<bool>(true);
    std::vector<uint16_t> history_[kNumChannels];
    uint64_t seen_triggers_[kNumChannels] = {};
    uint64_t previous_time_ = 0;
    int64_t cycle_offset_ = 0;

    uint32_t tail_ = 0;
    std::deque<std::pair<uint32_t, std::array<uint32_t, 8>>> slots_;
    std::shared_ptr<ApbAccess> head_read_;
    std::shared_ptr<ApbAccess> tail_write_;
    uint64_t next_poll_ = 0;
};

// Shared steps of the capture tests: standard channels with CAPTURE on the selected ones, bank 1 active and both
// rings running; then the drain and every check
void capture_setup(Harness& h, TraceRing& trace, uint32_t selected, uint32_t trace_ring_bytes,
                   bool trace_enable = true, uint32_t trace_flush = 64);
void capture_finish(Harness& h, TraceRing& trace, const TraceCheckOptions& options = {},
                    const CheckOptions& records = {});

}  // namespace kp
