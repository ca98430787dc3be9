// Reference model of waveform capture: prescale, engine decisions and the traces they take
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace kp {

constexpr int kWaveEngines = 2;
constexpr int kWaveCountEdge = 11;
constexpr int kWaveDecisionEdge = 12;
constexpr int kWaveCaptureEnd = 131;
constexpr int64_t kNever = INT64_MAX / 4;

struct WaveShape {
    int length = 256;
    int pre = 16;
};

struct WaveTrigger {
    int channel = 0;
    int64_t t = 0;
    uint64_t timestamp = 0;
    bool selected = false;
};

// Outcome of one candidate. An engine frees at an edge the specification does not fix, so a candidate
// that meets an engine between its earliest and latest free edge is uncertain and is settled by what the
// design showed (its record's CAPTURED bit or its trace).
struct WaveDecision {
    WaveTrigger trigger;
    int64_t edge = 0;
    WaveShape shape;
    bool taken = false;
    bool uncertain = false;
    uint32_t sequence = 0;
    uint64_t number = 0;
    int engine = -1;

    int64_t capture_end() const { return trigger.t - shape.pre + shape.length + kWaveCaptureEnd; }
    int beats() const { return 2 + 2 * ((shape.length + 15) / 16); }
};

class WaveModel {
  public:
    void reset();

    // Register writes completing at an edge; false when the write is refused
    bool write(uint32_t address, uint32_t data, int64_t edge);
    void trigger(const WaveTrigger& trigger) { triggers_.push_back(trigger); }

    // Settles every candidate. observed gives 1 or 0 for a candidate the design took or passed over, and -1
    // when it showed nothing; freed_by gives the edge by which an engine that took the trace was surely
    // free (the edge after the trace's last beat was seen on the bus), or kNever.
    void resolve(const std::function<int(const WaveTrigger&)>& observed,
                 const std::function<int64_t(const WaveTrigger&)>& freed_by, std::vector<std::string>& errors);

    const std::vector<WaveDecision>& decisions() const { return decisions_; }
    const WaveDecision* find(int channel, int64_t t) const;
    uint64_t taken() const { return taken_; }
    uint64_t skipped() const { return skipped_; }
    uint64_t uncertain() const { return uncertain_; }
    uint64_t passed_over() const { return passed_over_; }
    WaveShape shape() const { return shape_; }

  private:
    struct Write {
        int64_t edge;
        uint32_t address;
        uint32_t data;
    };

    std::vector<WaveTrigger> triggers_;
    std::vector<Write> writes_;
    std::vector<WaveDecision> decisions_;
    WaveShape shape_;
    uint64_t taken_ = 0;
    uint64_t skipped_ = 0;
    uint64_t uncertain_ = 0;
    uint64_t passed_over_ = 0;
};

}  // namespace kp
