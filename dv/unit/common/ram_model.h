// Expected read data of a RAM wrapper
#pragma once

#include "kp_tb.h"

class RamModel {
 public:
  explicit RamModel(int depth) : words_(depth), written_(depth, false) {}

  // A read takes the word as it stands before any write in the same cycle
  void read(int address) {
    held_known_ = written_[address];
    held_ = words_[address];
  }

  void write(int address, const kp::Bits& data) {
    words_[address] = data;
    written_[address] = true;
  }

  bool written(int address) const { return written_[address]; }

  // Read data holds until the next read; words never written are not checked
  template <typename Bench>
  void check(Bench& bench, const kp::Bits& seen) const {
    if (!held_known_) return;
    bench.check(seen == held_, "read data %s, expected %s", kp::hex(seen).c_str(),
                kp::hex(held_).c_str());
  }

 private:
  std::vector<kp::Bits> words_;
  std::vector<bool> written_;
  kp::Bits held_;
  bool held_known_ = false;
};
