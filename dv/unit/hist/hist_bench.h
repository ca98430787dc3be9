// Testbench of kp_hist: record stream, register port and the reference
#pragma once

#include <algorithm>
#include <deque>
#include <map>

#include "Vdut.h"
#include "hist_model.h"
#include "kp_tb.h"

#ifndef TB_COUNT_W
#define TB_COUNT_W 32
#endif
#ifndef TB_ENABLE_PSD_MAP
#define TB_ENABLE_PSD_MAP 1
#endif

namespace hist {

struct Result {
  bool error = false;
  uint32_t rdata = 0;
  uint64_t edge = 0;
};

class Testbench {
 public:
  Testbench(int argc, char** argv, const char* name, uint64_t max_cycles)
      : bench_(argc, argv, name, max_cycles), model_(TB_COUNT_W, TB_ENABLE_PSD_MAP != 0) {
    auto& dut = *bench_.dut;
    dut.rst_n = 0;
    dut.s_rec_valid = 0;
    dut.s_rec_ready = 0;
    dut.s_reg_valid = 0;
    dut.s_reg_write = 0;
    dut.s_reg_addr = 0;
    dut.s_reg_wdata = 0;
    for (int i = 0; i < 4; ++i) bench_.tick();
    dut.rst_n = 1;
  }

  // Knobs of the record stream: offer chance while allowed, ready chance,
  // chance of a hot record that repeats a recent bin, and class mix
  bool traffic = false;
  unsigned record_percent = 60;
  unsigned ready_percent = 80;
  unsigned hot_percent = 40;
  unsigned reject_percent = 10;
  unsigned veto_percent = 5;
  unsigned tie_percent = 5;
  // Idle cycles the register port leaves between requests, at random up to this
  unsigned request_gap_max = 2;

  kp::Bench<Vdut>& bench() { return bench_; }
  Model& model() { return model_; }

  // One cycle: drive the ports, compare what completes at this edge, tick
  void step() {
    auto& dut = *bench_.dut;
    const uint64_t edge = bench_.cycle() + 1;

    if (!record_valid_ && traffic && edge >= next_record_edge_ && bench_.chance(record_percent)) {
      record_ = make_record();
      record_valid_ = true;
      put_record(record_);
    }
    dut.s_rec_valid = record_valid_;
    dut.s_rec_ready = bench_.chance(ready_percent);

    if (!request_active_ && !requests_.empty() && edge >= next_request_edge_) {
      request_ = requests_.front();
      requests_.pop_front();
      request_active_ = true;
    }
    dut.s_reg_valid = request_active_;
    dut.s_reg_write = request_active_ && request_.write;
    dut.s_reg_addr = request_.addr;
    dut.s_reg_wdata = request_.wdata;
    bench_.settle();

    // A clear ends with the pulse at its last edge
    const bool cleared_expected = model_.clearing() && model_.clear_end() == edge;
    bench_.check(dut.cleared == cleared_expected, "cleared %d at edge %" PRIu64 ", expected %d",
                 dut.cleared, edge, cleared_expected);
    if (cleared_expected) ++clears_seen;

    if (record_valid_ && dut.s_rec_ready) {
      note_handover(edge);
      model_.record(edge, record_);
      latest_.push_back(record_);
      if (latest_.size() > 16) latest_.pop_front();
      record_valid_ = false;
      next_record_edge_ = edge + 2;
      ++records;
    }

    if (request_active_ && dut.s_reg_ready) {
      Result result;
      result.error = dut.s_reg_error;
      result.rdata = dut.s_reg_rdata;
      result.edge = edge;
      compare(edge, result);
      last_result_ = result;
      request_active_ = false;
      ++completed_;
      next_request_edge_ = edge + 1 + bench_.below(request_gap_max + 1);
    }

    model_.settle(edge);
    bench_.tick();
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
  }

  // Run until the next step is the one that ends at this edge
  void run_until(uint64_t edge) {
    while (bench_.cycle() + 1 < edge) step();
  }

  // Records handed over most recently, newest last
  const std::deque<Record>& latest() const { return latest_; }

  // Queue a request; access() waits for it and returns what it gave
  void post(bool write, uint32_t addr, uint32_t wdata = 0) {
    requests_.push_back(Request{write, addr, wdata});
  }
  Result access(bool write, uint32_t addr, uint32_t wdata = 0) {
    post(write, addr, wdata);
    const uint64_t done = completed_ + requests_.size() + (request_active_ ? 1 : 0);
    while (completed_ < done) step();
    return last_result_;
  }
  const Result& last() const { return last_result_; }
  Result write(uint32_t addr, uint32_t wdata) { return access(true, addr, wdata); }
  Result read(uint32_t addr) { return access(false, addr); }
  void drain_requests() {
    while (request_active_ || !requests_.empty()) step();
  }

  // Reset for some cycles; the request in flight is dropped with the unit
  void reset(int cycles) {
    auto& dut = *bench_.dut;
    model_.reset(bench_.cycle() + 1);
    dut.rst_n = 0;
    dut.s_rec_valid = 0;
    dut.s_reg_valid = 0;
    record_valid_ = false;
    request_active_ = false;
    requests_.clear();
    for (int i = 0; i < cycles; ++i) bench_.tick();
    dut.rst_n = 1;
    next_record_edge_ = bench_.cycle() + 1;
    next_request_edge_ = bench_.cycle() + 1;
    sequence_ = 0;
  }

  // Clear the frozen bank and wait for the clear to end
  void clear_frozen() {
    bench_.check(!write(KP_HIST_CTRL, KP_HIST_CMD_CLEAR).error, "CLEAR refused");
    while (model_.clearing()) step();
  }
  void snapshot() { bench_.check(!write(KP_HIST_CTRL, KP_HIST_CMD_SNAPSHOT).error, "SNAPSHOT refused"); }

  // Start from known banks, shifts and boundaries
  void setup() {
    const bool was = traffic;
    traffic = false;
    for (int c = 0; c < kChannels; ++c) write(KP_HIST_SHIFT(c), static_cast<uint32_t>(random_shift()));
    if (TB_ENABLE_PSD_MAP) {
      for (int bank = 0; bank < 2; ++bank) {
        load_boundaries(model_.psd_active() ^ 1, random_boundaries());
        swap();
      }
    }
    clear_frozen();
    snapshot();
    clear_frozen();
    traffic = was;
  }

  // A record at every second cycle, all counted
  void stream_at_full_rate() {
    record_percent = 100;
    ready_percent = 100;
    reject_percent = 0;
    veto_percent = 0;
    traffic = true;
  }

  void swap() { bench_.check(!write(KP_PSD_CTRL, KP_PSD_CTRL_SWAP).error, "SWAP refused"); }

  void load_boundaries(int bank, const std::vector<uint16_t>& values) {
    for (int i = 0; i < kBoundaries; ++i) post(true, KP_PSD_BOUNDARY(bank, i), values[i]);
    drain_requests();
  }

  std::vector<uint16_t> random_boundaries() {
    std::vector<uint16_t> values(kBoundaries);
    for (auto& value : values) value = static_cast<uint16_t>(bench_.random());
    if (!bench_.chance(20)) std::sort(values.begin(), values.end());
    return values;
  }

  int random_shift() { return bench_.chance(10) ? static_cast<int>(bench_.below(32)) : 4 + static_cast<int>(bench_.below(14)); }

  // Read every bin of the frozen bank (spectra, then the map when built)
  void read_frozen(int stride = 1) {
    const int spectra_words = kSpectra * kBins;
    for (int index = 0; index < spectra_words; index += stride) {
      post(false, KP_HIST_WINDOW_BASE + 4u * static_cast<uint32_t>(index));
      if (requests_.size() > 64) drain_requests();
    }
    if (TB_ENABLE_PSD_MAP) {
      for (int index = 0; index < kMapBins; index += stride) {
        post(false, KP_HIST_MAP(0, 0) + 4u * static_cast<uint32_t>(index));
        if (requests_.size() > 64) drain_requests();
      }
    }
    drain_requests();
  }

  // Sum of the exact counts of the frozen bank
  uint64_t frozen_total(bool map) const {
    uint64_t sum = 0;
    const int first = map ? kSpectra * kBins : 0;
    const int last = map ? kBankBins : kSpectra * kBins;
    for (int index = first; index < last; ++index) sum += model_.bin(model_.frozen(), index).lo;
    return sum;
  }

  // Repeated bins: smallest spacing of two records in one spectrum bin, seen
  std::map<uint64_t, uint64_t> spacing;
  uint64_t records = 0;
  uint64_t window_checks = 0;
  uint64_t nonzero_checks = 0;
  uint64_t refused = 0;
  uint64_t clears_seen = 0;

  int finish() { return bench_.finish(); }

  Record make_record() {
    Record record;
    if (!hot_.empty() && bench_.chance(hot_percent)) {
      record = hot_[bench_.below(hot_.size())];
    } else {
      record.channel = static_cast<int>(bench_.below(kChannels));
      record.cls = bench_.chance(reject_percent) ? KP_CLASS_REJECT : static_cast<int>(bench_.below(3));
      record.veto = bench_.chance(veto_percent);
      random_features(record);
      if (hot_.size() < 6) {
        hot_.push_back(record);
      } else if (bench_.chance(10)) {
        hot_[bench_.below(hot_.size())] = record;
      }
    }
    record.sequence = sequence_;
    return record;
  }

 private:
  struct Request {
    bool write;
    uint32_t addr;
    uint32_t wdata;
  };

  void random_features(Record& record) {
    const int choice = static_cast<int>(bench_.below(100));
    int64_t total;
    if (choice < 45) {
      total = 1 + static_cast<int64_t>(bench_.below(1ull << std::min(31, 12 + random_shift())));
    } else if (choice < 65) {
      total = 1 + static_cast<int64_t>(bench_.below(4096));
    } else if (choice < 80) {
      total = 1 + static_cast<int64_t>(bench_.below(0x7FFFFFFFull));
    } else if (choice < 85) {
      total = -static_cast<int64_t>(bench_.below(1ull << 20));
    } else if (choice < 85 + static_cast<int>(tie_percent)) {
      // Tail exactly on a boundary: tail * 2^16 == P * total
      const int64_t scale = 1 + static_cast<int64_t>(bench_.below(32767));
      record.total = static_cast<int32_t>(scale * 65536);
      record.tail = static_cast<int32_t>(
          scale * model_.boundary(model_.psd_active(), static_cast<int>(bench_.below(kBoundaries))));
      return;
    } else {
      total = 1 + static_cast<int64_t>(bench_.below(1ull << 24));
    }
    record.total = static_cast<int32_t>(total);
    const int64_t permille = static_cast<int64_t>(bench_.below(1100)) - 50;
    int64_t tail = total * permille / 1000;
    tail = std::max<int64_t>(INT32_MIN, std::min<int64_t>(INT32_MAX, tail));
    record.tail = static_cast<int32_t>(tail);
  }

  void put_record(const Record& record) {
    kp::Bits data = bench_.random_bits(256);
    const uint32_t fields = (static_cast<uint32_t>(record.channel) << 22) |
                            (static_cast<uint32_t>(record.cls) << 26) | (record.veto ? 1u << 30 : 0u);
    data[1] = (data[1] & ~((0xFu << 22) | (0x3u << 26) | (1u << 30))) | fields;
    data[2] = static_cast<uint32_t>(record.total);
    data[4] = static_cast<uint32_t>(record.tail);
    data[7] = (data[7] & 0xFFFFu) | (static_cast<uint32_t>(record.sequence) << 16);
    kp::put(bench_.dut->s_rec_data, data);
  }

  // Spacing of repeated spectrum bins, in edges
  void note_handover(uint64_t edge) {
    sequence_ = static_cast<uint16_t>(sequence_ + 1);
    if (!Model::counted(record_)) return;
    const int key = Model::spectrum_index(record_.channel, record_.cls, model_.spectrum_bin(record_));
    auto last = last_edge_.find(key);
    if (last != last_edge_.end()) {
      const uint64_t gap = edge - last->second;
      if (gap <= 64) ++spacing[gap];
    }
    last_edge_[key] = edge;
  }

  void compare(uint64_t edge, const Result& result) {
    const Response expected = model_.request(edge, request_.write, request_.addr, request_.wdata);
    bench_.check(result.error == expected.error,
                 "%s 0x%05x at edge %" PRIu64 ": error %d, expected %d", request_.write ? "write" : "read",
                 request_.addr, edge, result.error, expected.error);
    if (result.error) ++refused;
    if (request_.write) return;
    if (expected.window && !expected.error) {
      const Count& count = expected.count;
      bench_.check(result.rdata >= count.lo && result.rdata <= count.hi,
                   "window 0x%05x (bank %d bin %d) at edge %" PRIu64 ": %u, expected %u to %u",
                   request_.addr, expected.bank, expected.index, edge, result.rdata, count.lo, count.hi);
      if (count.exact()) {
        ++window_checks;
        if (count.lo != 0) ++nonzero_checks;
      }
      model_.learn(expected.bank, expected.index, result.rdata);
      return;
    }
    bench_.check((result.rdata & expected.rmask) == expected.rdata,
                 "read 0x%05x at edge %" PRIu64 ": 0x%08x, expected 0x%08x", request_.addr, edge,
                 result.rdata & expected.rmask, expected.rdata);
  }

  kp::Bench<Vdut> bench_;
  Model model_;
  std::vector<Record> hot_;
  std::deque<Record> latest_;
  std::map<int, uint64_t> last_edge_;
  Record record_;
  bool record_valid_ = false;
  uint64_t next_record_edge_ = 0;
  uint16_t sequence_ = 0;
  std::deque<Request> requests_;
  Request request_{false, 0, 0};
  bool request_active_ = false;
  uint64_t next_request_edge_ = 0;
  uint64_t completed_ = 0;
  Result last_result_;
};

}  // namespace hist
