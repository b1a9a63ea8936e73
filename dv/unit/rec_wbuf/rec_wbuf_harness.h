// Random writes, reads and consumes against a record model, for either hit select
#pragma once

#include <verilated.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <random>

#include "Vsj_rec_wbuf.h"

namespace rec_wbuf_tb {

constexpr int kNumCtx = 8;
constexpr int kWords = 4;
using Record = std::array<uint32_t, kWords>;

struct Model {
  std::array<Record, kNumCtx> record{};
  std::array<bool, kNumCtx> written{};
  bool held = false;
  bool known = false;
  int held_ctx = 0;
  Record held_data{};
};

inline int run(const char* name, int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  VerilatedContext* context = Verilated::defaultContextp();
  Vsj_rec_wbuf top;
  std::mt19937 rng(1);
  Model model;
  uint64_t checks = 0;
  uint64_t held_updates = 0;
  uint64_t stacked_reads = 0;
  bool last_wr_fire = false;
  int last_wr_ctx = 0;

  auto tick = [&]() {
    top.clk = 0;
    top.eval();
    top.clk = 1;
    top.eval();
  };

  top.rst_n = 0;
  top.wr_valid = 0;
  top.rd_en = 0;
  top.rd_consume = 0;
  top.clk = 0;
  top.eval();
  tick();
  tick();
  top.rst_n = 1;

  const int cycles = 200000;
  for (int cycle = 0; cycle < cycles; cycle++) {
    // Output of the previous cycle's read or hold
    top.clk = 0;
    top.eval();
    if (model.held && model.known) {
      for (int w = 0; w < kWords; w++) {
        if (top.rd_data[w] != model.held_data[w]) {
          std::printf("FAIL %s: cycle %d ctx %d word %d got %08x expected %08x\n", name, cycle,
                      model.held_ctx, w, top.rd_data[w], model.held_data[w]);
          return 1;
        }
      }
      checks++;
    }

    // Inputs of this cycle
    bool wr = (rng() % 3) != 0;
    int wr_ctx = rng() % kNumCtx;
    Record wr_data;
    for (auto& word : wr_data) word = rng();
    bool rd = (rng() % 4) == 0;
    int rd_ctx = rng() % kNumCtx;
    bool consume = (rng() % 8) == 0;

    top.wr_valid = wr;
    top.wr_ctx = wr_ctx;
    for (int w = 0; w < kWords; w++) top.wr_data[w] = wr_data[w];
    top.rd_en = rd;
    top.rd_ctx = rd_ctx;
    top.rd_consume = consume;
    top.eval();
    bool wr_fire = wr && top.wr_ready;
    if (wr && !top.wr_ready) {
      std::printf("FAIL %s: cycle %d write not ready\n", name, cycle);
      return 1;
    }
    if (top.snoop_valid != wr_fire || (wr_fire && top.snoop_ctx != wr_ctx)) {
      std::printf("FAIL %s: cycle %d snoop mismatch\n", name, cycle);
      return 1;
    }
    checks++;

    // A read whose context was written in the last cycle and is written again
    // now has two matches, the buffered one and the write of its own cycle
    if (rd && wr_fire && wr_ctx == rd_ctx && last_wr_fire && last_wr_ctx == rd_ctx) {
      stacked_reads++;
    }
    last_wr_fire = wr_fire;
    last_wr_ctx = wr_ctx;

    // Model update in the order the design defines
    if (wr_fire) {
      model.record[wr_ctx] = wr_data;
      model.written[wr_ctx] = true;
    }
    if (rd) {
      model.held = true;
      model.held_ctx = rd_ctx;
      model.known = model.written[rd_ctx];
      model.held_data = model.record[rd_ctx];
    } else {
      if (consume) model.held = false;
      if (model.held && wr_fire && wr_ctx == model.held_ctx) {
        model.held_data = wr_data;
        model.known = true;
        held_updates++;
      }
    }
    top.clk = 1;
    top.eval();
    context->timeInc(1);
  }
  top.final();
  if (held_updates == 0) {
    std::printf("FAIL %s: no held read was updated\n", name);
    return 1;
  }
  if (stacked_reads == 0) {
    std::printf("FAIL %s: no read met two writes to its context\n", name);
    return 1;
  }
  std::printf("PASS %s (%llu checks, %llu reads with two matches)\n", name,
              static_cast<unsigned long long>(checks),
              static_cast<unsigned long long>(stacked_reads));
  return 0;
}

}  // namespace rec_wbuf_tb
