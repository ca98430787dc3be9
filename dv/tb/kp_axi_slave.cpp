// Host memory behind an AXI4 write slave, with back-pressure and injected responses
#include "kp_axi_slave.h"

#include <cstdio>

namespace kp {

AxiSlave::AxiSlave(uint64_t seed) : random_(seed) { reset(); }

void AxiSlave::reset() {
    out_ = AxiWriteSlave();
    last_ = AxiWriteMaster();
    last_out_ = AxiWriteSlave();
    data_order_.clear();
    early_beats_.clear();
    responses_.clear();
    presenting_stray_ = false;
    outstanding_ = 0;
    for (uint64_t& count : burst_count_)
        count = 0;
    out_.awready = out_.wready = true;
}

void AxiSlave::violation(uint64_t cycle, const std::string& what) {
    char line[160];
    std::snprintf(line, sizeof line, "cycle %llu: %s", static_cast<unsigned long long>(cycle), what.c_str());
    violations.push_back(line);
}

void AxiSlave::next_ready(bool& ready, int& run) {
    if (max_run == 0) {
        ready = true;
        return;
    }
    if (run > 0) {
        run--;
        return;
    }
    ready = !ready;
    run = int(random_() % uint64_t(max_run));
}

bool AxiSlave::in_flight(uint8_t id) {
    for (const Burst& b : data_order_)
        if (b.id == id) return true;
    return !responses_[id].empty();
}

bool AxiSlave::busy() const {
    if (out_.bvalid || !data_order_.empty()) return true;
    for (const auto& queue : responses_)
        if (!queue.second.empty()) return true;
    return false;
}

uint32_t AxiSlave::read32(uint64_t address) const {
    const auto line = memory.find(address & ~uint64_t(15));
    return line == memory.end() ? 0 : line->second[(address >> 2) & 3];
}

void AxiSlave::write_beat(Burst& burst, const std::array<uint32_t, 4>& data, bool last, uint64_t cycle) {
    memory[burst.address + 16 * uint64_t(burst.received)] = data;
    written_at[burst.address + 16 * uint64_t(burst.received)] = cycle;
    burst.received++;
    if (last != (burst.received == burst.beats)) violation(cycle, "WLAST not on the last beat of its burst");
}

void AxiSlave::edge(const AxiWriteMaster& m, uint64_t cycle) {
    // Valid held and payload stable until ready
    const AxiWriteSlave now = out_;
    if (last_.awvalid && !last_out_.awready &&
        (!m.awvalid || m.awaddr != last_.awaddr || m.awlen != last_.awlen || m.awid != last_.awid))
        violation(cycle, "AW changed or dropped before AWREADY");
    if (last_.wvalid && !last_out_.wready && (!m.wvalid || m.wdata != last_.wdata || m.wlast != last_.wlast))
        violation(cycle, "W changed or dropped before WREADY");

    // Address
    if (m.awvalid && out_.awready) {
        Burst burst{m.awid, m.awaddr, m.awlen + 1};
        if (m.awsize != 4 || m.awburst != 1 || m.awlen > 15) violation(cycle, "AW size, burst or length");
        if (m.awcache != 3 || m.awlock != 0 || m.awprot != 0 || m.awqos != 0)
            violation(cycle, "AW cache, lock, prot or qos");
        if ((m.awaddr & 15) != 0 || (m.awaddr & 0xFF) + 16 * uint64_t(burst.beats) > 256)
            violation(cycle, "AW address unaligned or crossing 256 bytes");
        if (++outstanding_ > 8) violation(cycle, "more than eight bursts in flight");
        const auto key = std::make_pair(int(m.awid), burst_count_[m.awid & 15]++);
        const auto injected = inject.find(key);
        if (injected != inject.end()) burst.response = injected->second;
        data_order_.push_back(burst);
        while (!early_beats_.empty() && data_order_.front().received < data_order_.front().beats) {
            write_beat(data_order_.front(), early_beats_.front().first, early_beats_.front().second, cycle);
            early_beats_.pop_front();
        }
    }

    // Data, which may come ahead of its address
    if (m.wvalid && out_.wready) {
        if (m.wstrb != 0xFFFF) violation(cycle, "WSTRB not all ones");
        Burst* target = nullptr;
        for (Burst& b : data_order_)
            if (b.received < b.beats) {
                target = &b;
                break;
            }
        if (target)
            write_beat(*target, m.wdata, m.wlast, cycle);
        else
            early_beats_.emplace_back(m.wdata, m.wlast);
    }
    while (!data_order_.empty() && data_order_.front().received == data_order_.front().beats) {
        Burst done = data_order_.front();
        data_order_.pop_front();
        done.ready_at = cycle + 1 + random_() % uint64_t(b_delay_max + 1);
        responses_[done.id].push_back(done);
    }

    // Response taken
    if (out_.bvalid && m.bready) {
        out_.bvalid = false;
        if (presenting_stray_) {
            presenting_stray_ = false;
            stray_sent_++;
        } else {
            responses_[out_.bid].pop_front();
            outstanding_--;
            if (out_.bresp >= kSlverr) error_responses_++;
        }
    }

    // Next response: a stray one when due, else any ready ID, in order within the ID
    if (!out_.bvalid) {
        for (auto& s : stray)
            if (s.first <= cycle && s.first != UINT64_MAX && !in_flight(s.second)) {
                out_.bvalid = true;
                out_.bid = s.second;
                out_.bresp = kOkay;
                presenting_stray_ = true;
                s.first = UINT64_MAX;
                break;
            }
    }
    if (!out_.bvalid) {
        std::vector<int> ready;
        for (auto& queue : responses_)
            if (!queue.second.empty() && queue.second.front().ready_at <= cycle) ready.push_back(queue.first);
        if (!ready.empty()) {
            const Burst& b = responses_[ready[random_() % ready.size()]].front();
            out_.bvalid = true;
            out_.bid = b.id;
            out_.bresp = uint8_t(b.response);
        }
    }

    next_ready(out_.awready, aw_run_);
    next_ready(out_.wready, w_run_);
    last_ = m;
    last_out_ = now;
}

}  // namespace kp
