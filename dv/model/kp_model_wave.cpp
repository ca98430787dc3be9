// Reference model of waveform capture
#include "kp_model_wave.h"

#include <algorithm>
#include <cstdio>

#include "../../include/kp_regs.h"

namespace kp {

void WaveModel::reset() { *this = WaveModel(); }

bool WaveModel::write(uint32_t address, uint32_t data, int64_t edge) {
    if (address > KP_WAVE_PAGE_END) return false;
    if (address == KP_WAVE_SHAPE) {
        const uint32_t length = data & 0x7FF;
        const uint32_t pre = (data >> 16) & 0x7F;
        if (length == 0 || length > KP_WAVE_MAX_LENGTH || pre > KP_WAVE_MAX_PRE || pre >= length) return false;
        shape_ = WaveShape{int(length), int(pre)};
    }
    writes_.push_back(Write{edge, address, data});
    return true;
}

const WaveDecision* WaveModel::find(int channel, int64_t t) const {
    for (const WaveDecision& d : decisions_)
        if (d.trigger.channel == channel && d.trigger.t == t) return &d;
    return nullptr;
}

void WaveModel::resolve(const std::function<int(const WaveTrigger&)>& observed,
                        const std::function<int64_t(const WaveTrigger&)>& freed_by, std::vector<std::string>& errors) {
    auto error = [&errors](const WaveTrigger& trigger, const char* what) {
        char line[200];
        std::snprintf(line, sizeof line, "capture of channel %d t %lld: %s", trigger.channel, (long long)trigger.t,
                      what);
        errors.push_back(line);
    };

    std::vector<WaveTrigger> triggers = triggers_;
    std::stable_sort(triggers.begin(), triggers.end(), [](const WaveTrigger& a, const WaveTrigger& b) {
        return a.t != b.t ? a.t < b.t : a.channel < b.channel;
    });
    std::vector<Write> writes = writes_;
    std::stable_sort(writes.begin(), writes.end(), [](const Write& a, const Write& b) { return a.edge < b.edge; });

    struct Engine {
        bool busy = false;
        size_t decision = 0;
        int64_t earliest = 0;
        int64_t latest = 0;
    };

    // Traces enter the ring whole, in the order their captures end. A trace's last beat is taken no earlier
    // than 2 * beats + 2 after its capture ends, and no earlier than one beat a cycle after the traces ahead
    auto earliest_free = [this](size_t index) {
        const WaveDecision& mine = decisions_[index];
        auto ahead = [](const WaveDecision* a, const WaveDecision* b) {
            return a->capture_end() != b->capture_end() ? a->capture_end() < b->capture_end() : a->number < b->number;
        };
        std::vector<const WaveDecision*> chain;
        for (const WaveDecision& d : decisions_)
            if (d.taken && !ahead(&mine, &d)) chain.push_back(&d);
        std::sort(chain.begin(), chain.end(), ahead);
        int64_t last_beat = INT64_MIN / 2;
        for (const WaveDecision* d : chain)
            last_beat = std::max(d->capture_end() + 2 * d->beats() + 2, last_beat + d->beats());
        return last_beat + 1;
    };
    Engine engine[kWaveEngines];
    WaveShape shape;
    int prescale[16] = {};
    int count[16] = {};
    std::vector<WaveTrigger> pending;
    decisions_.clear();
    taken_ = skipped_ = uncertain_ = passed_over_ = 0;

    size_t next_trigger = 0, next_write = 0;
    while (next_trigger < triggers.size() || next_write < writes.size() || !pending.empty()) {
        int64_t edge = kNever;
        if (next_trigger < triggers.size()) edge = std::min(edge, triggers[next_trigger].t + kWaveCountEdge);
        if (next_write < writes.size()) edge = std::min(edge, writes[next_write].edge);
        if (!pending.empty()) edge = std::min(edge, pending.front().t + kWaveDecisionEdge);

        // Decisions of this edge take the engines in channel order, with the shape from before the edge
        std::vector<WaveTrigger> now;
        while (!pending.empty() && pending.front().t + kWaveDecisionEdge == edge) {
            now.push_back(pending.front());
            pending.erase(pending.begin());
        }
        std::stable_sort(now.begin(), now.end(),
                         [](const WaveTrigger& a, const WaveTrigger& b) { return a.channel < b.channel; });
        bool maybe_free[kWaveEngines];
        for (int e = 0; e < kWaveEngines; e++) {
            maybe_free[e] = true;
            if (!now.empty() && engine[e].busy && edge < engine[e].latest) {
                engine[e].earliest = earliest_free(engine[e].decision);
                if (engine[e].latest < engine[e].earliest)
                    error(decisions_[engine[e].decision].trigger,
                          "its last beat was on the bus before the traces ahead of it could be taken");
            }
        }
        for (const WaveTrigger& candidate : now) {
            WaveDecision d;
            d.trigger = candidate;
            d.edge = edge;
            d.shape = shape;
            const int seen = observed(candidate);
            int sure = -1, maybe = -1;
            for (int e = 0; e < kWaveEngines; e++) {
                if (!engine[e].busy || edge >= engine[e].latest) {
                    if (sure < 0) sure = e;
                } else if (edge >= engine[e].earliest && maybe_free[e]) {
                    if (maybe < 0 || engine[e].latest < engine[maybe].latest) maybe = e;
                }
            }
            if (sure >= 0) {
                d.engine = sure;
                if (seen == 0) error(candidate, "an engine was free, yet the design did not take the trace");
            } else if (maybe >= 0) {
                d.uncertain = true;
                uncertain_++;
                if (seen < 0) error(candidate, "an engine may have been free and the design showed no outcome");
                if (seen == 1) d.engine = maybe;
                if (seen == 0)
                    for (int e = 0; e < kWaveEngines; e++)
                        maybe_free[e] = false;
            } else if (seen == 1) {
                error(candidate, "both engines were busy, yet the design took the trace");
            }

            if (d.engine >= 0) {
                d.taken = true;
                d.number = taken_++;
                d.sequence = uint32_t(d.number) & 0xFFFF;
                Engine& e = engine[d.engine];
                e.busy = true;
                e.decision = decisions_.size();
                e.earliest = d.capture_end() + 2 * d.beats() + 3;
                e.latest = freed_by(candidate);
                if (e.latest < e.earliest) error(candidate, "its last beat was on the bus before the capture ended");
            } else {
                skipped_++;
            }
            decisions_.push_back(d);
        }

        // Counts read and advanced at t + 11, in channel order
        while (next_trigger < triggers.size() && triggers[next_trigger].t + kWaveCountEdge == edge) {
            const WaveTrigger& trigger = triggers[next_trigger++];
            if (!trigger.selected) continue;
            const int c = trigger.channel;
            if (count[c] == 0)
                pending.push_back(trigger);
            else
                passed_over_++;
            count[c] = prescale[c] <= 1 || count[c] + 1 == prescale[c] ? 0 : count[c] + 1;
        }

        // Register writes of this edge come after the counts and decisions
        while (next_write < writes.size() && writes[next_write].edge == edge) {
            const Write& w = writes[next_write++];
            if (w.address == KP_WAVE_SHAPE) shape = WaveShape{int(w.data & 0x7FF), int((w.data >> 16) & 0x7F)};
            if (w.address >= KP_WAVE_PRESCALE(0) && w.address <= KP_WAVE_PRESCALE(15)) {
                const int c = int((w.address - KP_WAVE_PRESCALE(0)) / 4);
                prescale[c] = int(w.data & 0xFFFF);
                count[c] = 0;
            }
        }
    }
}

}  // namespace kp
