// kp_ram_1r1w against a word array, at the shape given by TB_DEPTH and TB_WIDTH
#include "Vdut.h"
#include "ram_model.h"

int main(int argc, char** argv) {
  constexpr int kCycles = 40000;
  kp::Bench<Vdut> bench(argc, argv, "ram_1r1w", kCycles + 100);
  Vdut& dut = *bench.dut;
  RamModel model(TB_DEPTH);
  int same_address = 0;

  for (int step = 0; step < kCycles; ++step) {
    const bool read = bench.chance(60);
    const bool write = bench.chance(60);
    const int write_address = static_cast<int>(bench.below(TB_DEPTH));
    // One read in four goes to the address being written
    const int read_address =
        bench.chance(25) ? write_address : static_cast<int>(bench.below(TB_DEPTH));
    const kp::Bits data = bench.random_bits(TB_WIDTH);

    dut.rd_en = read;
    dut.rd_addr = read_address;
    dut.wr_en = write;
    dut.wr_addr = write_address;
    kp::put(dut.wr_data, data);
    bench.tick();

    // A read that meets a write on its address returns the old word
    if (read) {
      model.read(read_address);
      same_address += write && read_address == write_address && model.written(read_address);
    }
    if (write) model.write(write_address, data);
    model.check(bench, kp::get(dut.rd_data, TB_WIDTH));
  }

  bench.check(same_address > 1000, "only %d reads met a write", same_address);
  return bench.finish();
}
