// kp_ram_sp against a word array, at the shape given by TB_DEPTH and TB_WIDTH
#include "Vdut.h"
#include "ram_model.h"

int main(int argc, char** argv) {
  constexpr int kCycles = 40000;
  kp::Bench<Vdut> bench(argc, argv, "ram_sp", kCycles + 100);
  Vdut& dut = *bench.dut;
  RamModel model(TB_DEPTH);
  int address_span = TB_DEPTH;

  for (int step = 0; step < kCycles; ++step) {
    // Narrow the address range now and then so that reads meet recent writes
    if (step % 2000 == 0) address_span = bench.chance(50) ? TB_DEPTH : 1 + bench.below(8);
    const bool enable = bench.chance(70);
    const bool write = bench.chance(50);
    const int address = static_cast<int>(bench.below(address_span));
    const kp::Bits data = bench.random_bits(TB_WIDTH);

    dut.en = enable;
    dut.we = write;
    dut.addr = address;
    kp::put(dut.wdata, data);
    bench.tick();

    // Every enabled cycle reads, a write cycle included
    if (enable) {
      model.read(address);
      if (write) model.write(address, data);
    }
    model.check(bench, kp::get(dut.rdata, TB_WIDTH));
  }

  return bench.finish();
}
