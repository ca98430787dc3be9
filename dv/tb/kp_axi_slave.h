// Host memory behind an AXI4 write slave, with back-pressure and injected responses
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

namespace kp {

struct AxiWriteMaster {
    uint8_t awid = 0;
    uint64_t awaddr = 0;
    uint8_t awlen = 0;
    uint8_t awsize = 0;
    uint8_t awburst = 0;
    uint8_t awlock = 0;
    uint8_t awcache = 0;
    uint8_t awprot = 0;
    uint8_t awqos = 0;
    bool awvalid = false;
    std::array<uint32_t, 4> wdata{};
    uint16_t wstrb = 0;
    bool wlast = false;
    bool wvalid = false;
    bool bready = false;
};

struct AxiWriteSlave {
    bool awready = false;
    bool wready = false;
    uint8_t bid = 0;
    uint8_t bresp = 0;
    bool bvalid = false;
};

enum AxiResponse { kOkay = 0, kExokay = 1, kSlverr = 2, kDecerr = 3 };

class AxiSlave {
  public:
    explicit AxiSlave(uint64_t seed);

    // Ready is low half the time, in runs of 1 to max_run cycles; 0 keeps it high
    int max_run = 0;
    int b_delay_max = 24;

    // Responses by burst number (counted per ID from reset) and stray responses by cycle
    std::map<std::pair<int, uint64_t>, int> inject;
    std::vector<std::pair<uint64_t, uint8_t>> stray;

    void reset();
    AxiWriteSlave outputs() const { return out_; }
    void edge(const AxiWriteMaster& master, uint64_t cycle);

    uint32_t read32(uint64_t address) const;
    int outstanding() const { return outstanding_; }
    uint64_t bursts(int id) const { return burst_count_[id & 15]; }
    uint64_t stray_sent() const { return stray_sent_; }
    uint64_t error_responses() const { return error_responses_; }
    bool busy() const;

    std::vector<std::string> violations;
    std::map<uint64_t, std::array<uint32_t, 4>> memory;
    // Cycle of the last write to each 16-byte line
    std::map<uint64_t, uint64_t> written_at;

  private:
    struct Burst {
        uint8_t id;
        uint64_t address;
        int beats;
        int received = 0;
        int response = kOkay;
        uint64_t ready_at = 0;
    };

    void violation(uint64_t cycle, const std::string& what);
    bool in_flight(uint8_t id);
    void next_ready(bool& ready, int& run);
    void write_beat(Burst& burst, const std::array<uint32_t, 4>& data, bool last, uint64_t cycle);

    std::mt19937_64 random_;
    AxiWriteSlave out_;
    AxiWriteMaster last_;
    AxiWriteSlave last_out_;
    int aw_run_ = 0;
    int w_run_ = 0;
    std::deque<Burst> data_order_;
    std::deque<std::pair<std::array<uint32_t, 4>, bool>> early_beats_;
    std::map<int, std::deque<Burst>> responses_;
    bool presenting_stray_ = false;
    int outstanding_ = 0;
    uint64_t burst_count_[16] = {};
    uint64_t stray_sent_ = 0;
    uint64_t error_responses_ = 0;
};

}  // namespace kp
