// Reference of the histogram unit, from the Histograms and Histogram registers
// sections of the interface specification
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "../../../include/kp_regs.h"

namespace hist {

constexpr int kChannels = 16;
constexpr int kBins = 2048;
constexpr int kSpectra = 16 * 3;
constexpr int kMapBins = 256 * 128;
constexpr int kBankBins = kSpectra * kBins + kMapBins;
constexpr int kBoundaries = 127;
constexpr uint64_t kClearEdges = 2048;
constexpr uint64_t kSettleEdges = 40;

// Fields of a list-mode record that the histograms read
struct Record {
  int channel = 0;
  int cls = 0;
  bool veto = false;
  int32_t total = 0;
  int32_t tail = 0;
  uint16_t sequence = 0;
};

// A count known to lie in [lo, hi]; unknown bins span the whole word
struct Count {
  uint32_t lo = 0;
  uint32_t hi = 0xFFFFFFFFu;
  bool exact() const { return lo == hi; }
};

// Expected outcome of one register request
struct Response {
  bool error = false;
  bool window = false;
  uint32_t rdata = 0;
  uint32_t rmask = 0xFFFFFFFFu;
  Count count;
  int bank = 0;
  int index = 0;
};

class Model {
 public:
  Model(int count_bits, bool map_built)
      : max_(count_bits >= 32 ? 0xFFFFFFFFu : ((1u << count_bits) - 1u)), map_built_(map_built) {
    for (auto& bank : bins_) bank.assign(kBankBins, Count{});
    clear_registers();
  }

  // Spectrum bin, energy bin and ratio bin of a record with the current settings
  int spectrum_bin(const Record& record) const {
    const int64_t quotient = static_cast<int64_t>(record.total) >> shift_[record.channel];
    if (quotient < 0) return 0;
    return static_cast<int>(std::min<int64_t>(quotient, kBins - 1));
  }

  int ratio_bin(const Record& record, int bank) const {
    int ratio = 0;
    for (int weight = 64; weight >= 1; weight /= 2) {
      const int64_t left = static_cast<int64_t>(record.tail) * 65536;
      const int64_t right = static_cast<int64_t>(boundary_[bank][ratio + weight - 1]) * record.total;
      if (left >= right) ratio += weight;
    }
    return ratio;
  }

  static bool counted(const Record& record) { return record.cls != KP_CLASS_REJECT && !record.veto; }

  // A record handed over at this edge
  void record(uint64_t edge, const Record& record) {
    next_sequence_ = static_cast<uint16_t>(record.sequence + 1);
    if (!counted(record)) return;
    const int bin = spectrum_bin(record);
    add(edge, live_, spectrum_index(record.channel, record.cls, bin));
    if (map_built_) {
      const int ratio = ratio_bin(record, psd_active_);
      add(edge, live_, kSpectra * kBins + (bin / 8) * 128 + ratio);
    }
  }

  // A register request that completes at this edge, after any record of the
  // same edge. Requests are decided one edge earlier, window reads two.
  Response request(uint64_t edge, bool write, uint32_t addr, uint32_t wdata) {
    Response response;
    const bool clear_seen = clear_running(edge - 1);
    if (addr >= KP_HIST_WINDOW_BASE) {
      response.window = true;
      const bool in_map = addr >= 0xE0000u;
      if (write || (in_map && !map_built_) || clear_running(edge - 2)) {
        response.error = true;
        return response;
      }
      response.bank = frozen();
      response.index = static_cast<int>((addr - KP_HIST_WINDOW_BASE) / 4);
      response.count = bins_[frozen()][response.index];
      return response;
    }
    if (addr >= KP_HIST_CTRL_BASE && addr < KP_BOUNDARY_BASE) {
      if (addr >= KP_HIST_CTRL_BASE + 0x100u) {
        response.error = true;
      } else if (write) {
        if (addr == KP_HIST_CTRL) command(edge, wdata & 3u, clear_seen, response);
        if (addr >= KP_HIST_SHIFT(0) && addr <= KP_HIST_SHIFT(kChannels - 1))
          shift_[(addr - KP_HIST_SHIFT(0)) / 4] = wdata & 0x1Fu;
      } else if (addr == KP_HIST_STATUS) {
        response.rdata = static_cast<uint32_t>(live_) | (clear_seen ? KP_HIST_STATUS_CLEARING : 0u);
      } else if (addr == KP_HIST_SNAP_SEQUENCE) {
        response.rdata = snap_sequence_;
      } else if (addr >= KP_HIST_SHIFT(0) && addr <= KP_HIST_SHIFT(kChannels - 1)) {
        response.rdata = shift_[(addr - KP_HIST_SHIFT(0)) / 4];
      }
      return response;
    }
    if (addr >= KP_BOUNDARY_BASE && addr < KP_TREE_BASE) {
      if (!map_built_) {
        response.error = true;
      } else if (addr < KP_BOUNDARY_BASE + 0x400u) {
        const int bank = static_cast<int>((addr >> 9) & 1u);
        const int index = static_cast<int>((addr >> 2) & 0x7Fu);
        if (index == kBoundaries) return response;
        if (!write) {
          response.rdata = boundary_[bank][index];
        } else if (bank == psd_active_) {
          response.error = true;
        } else {
          boundary_[bank][index] = static_cast<uint16_t>(wdata);
        }
      } else if (addr < KP_BOUNDARY_BASE + 0x500u) {
        if (write && addr == KP_PSD_CTRL && (wdata & KP_PSD_CTRL_SWAP)) {
          psd_active_ ^= 1;
          swap_sequence_ = next_sequence_;
        } else if (!write && addr == KP_PSD_STATUS) {
          // The held bits follow the searches in flight and are not predicted
          response.rdata = static_cast<uint32_t>(psd_active_);
          response.rmask = KP_PSD_STATUS_ACTIVE;
        } else if (!write && addr == KP_PSD_SWAP_SEQUENCE) {
          response.rdata = swap_sequence_;
        }
      } else {
        response.error = true;
      }
      return response;
    }
    response.error = true;
    return response;
  }

  // Edge at which a running clear finishes, or 0
  uint64_t clear_end() const { return clearing_ ? clear_edge_ + kClearEdges : 0; }

  // Called at every edge after the requests: a clear that ends here zeroes the bank
  void settle(uint64_t edge) {
    if (clearing_ && edge == clear_end()) {
      for (auto& count : bins_[clear_bank_]) count = Count{0, 0};
      clearing_ = false;
    }
    while (!recent_.empty() && recent_.front().edge + kSettleEdges < edge) recent_.pop_front();
  }

  // Reset asserted at this edge: recent records may be lost, a clear stops
  void reset(uint64_t edge) {
    for (const auto& update : recent_) {
      if (update.edge + kSettleEdges < edge) continue;
      Count& count = bins_[update.bank][update.index];
      if (count.lo > 0) --count.lo;
    }
    recent_.clear();
    if (clearing_ && edge <= clear_end()) {
      for (auto& count : bins_[clear_bank_]) count.lo = 0;
    }
    clearing_ = false;
    run_last_ = std::min(run_last_, edge - 1);
    clear_registers();
  }

  // A read taught us the bin's value
  void learn(int bank, int index, uint32_t value) { bins_[bank][index] = Count{value, value}; }

  int live() const { return live_; }
  int frozen() const { return live_ ^ 1; }
  int psd_active() const { return psd_active_; }
  bool clearing() const { return clearing_; }
  uint16_t boundary(int bank, int index) const { return boundary_[bank][index]; }
  const Count& bin(int bank, int index) const { return bins_[bank][index]; }
  // The edges of the latest clear stay known after it ends, for requests decided then
  bool clear_running(uint64_t edge) const { return edge >= run_first_ && edge <= run_last_; }

  static int spectrum_index(int channel, int cls, int bin) {
    return (3 * channel + cls) * kBins + bin;
  }

 private:
  struct Update {
    uint64_t edge;
    int bank;
    int index;
  };

  void add(uint64_t edge, int bank, int index) {
    Count& count = bins_[bank][index];
    if (count.lo < max_) ++count.lo;
    if (count.hi < max_) ++count.hi;
    recent_.push_back(Update{edge, bank, index});
  }

  void command(uint64_t edge, uint32_t code, bool clear_seen, Response& response) {
    if (code == 3u || ((code == KP_HIST_CMD_SNAPSHOT || code == KP_HIST_CMD_CLEAR) && clear_seen)) {
      response.error = true;
      return;
    }
    if (code == KP_HIST_CMD_SNAPSHOT) {
      live_ ^= 1;
      snap_sequence_ = next_sequence_;
    } else if (code == KP_HIST_CMD_CLEAR) {
      clearing_ = true;
      clear_edge_ = edge;
      clear_bank_ = frozen();
      run_first_ = edge + 1;
      run_last_ = edge + kClearEdges;
    }
  }

  void clear_registers() {
    live_ = 0;
    psd_active_ = 0;
    for (auto& bank : boundary_) bank.fill(0);
    shift_.fill(0);
    next_sequence_ = 0;
    snap_sequence_ = 0;
    swap_sequence_ = 0;
  }

  uint32_t max_;
  bool map_built_;
  std::array<std::vector<Count>, 2> bins_;
  std::array<std::array<uint16_t, kBoundaries>, 2> boundary_{};
  std::array<uint32_t, kChannels> shift_{};
  int live_ = 0;
  int psd_active_ = 0;
  uint16_t next_sequence_ = 0;
  uint16_t snap_sequence_ = 0;
  uint16_t swap_sequence_ = 0;
  bool clearing_ = false;
  uint64_t clear_edge_ = 0;
  int clear_bank_ = 0;
  uint64_t run_first_ = 1;
  uint64_t run_last_ = 0;
  std::deque<Update> recent_;
};

}  // namespace hist
