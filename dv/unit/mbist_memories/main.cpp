#include <cstdio>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_memories.h"
#include "mbist_model.h"
#include "verilated.h"

using namespace bfs;

namespace {

unsigned failures = 0;

struct Harness {
  std::unique_ptr<VerilatedContext> context = std::make_unique<VerilatedContext>();
  std::unique_ptr<Vtb_memories> top;
  uint64_t cycle = 0;

  Harness() {
    context->randReset(2);
    top = std::make_unique<Vtb_memories>(context.get(), "mem");
    // reset starts high so that its fall reaches every asynchronous reset
    top->clk = 0;
    top->rst_n = 1;
    top->mbist_cmd = 0;
    top->func_en = 0;
    top->fault_write = 0;
    top->fault_clear = 0;
    top->eval();
    top->rst_n = 0;
    top->eval();
    for (int i = 0; i < 4; i++) tick();
    top->rst_n = 1;
    tick();
  }
  ~Harness() { top->final(); }

  void tick() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
    cycle++;
  }

  void fault(unsigned memory, unsigned index, const SramFault &f) {
    top->fault_mem = memory;
    top->fault_index = index;
    top->fault_write = 1;
    const auto words = f.pack();
    for (unsigned w = 0; w < 3; w++) top->fault[w] = words[w];
    top->eval();
    tick();
    top->fault_write = 0;
  }

  static uint64_t bus(const MbistCommand &c) {
    return uint64_t(c.select & 0xFF) << 38 | uint64_t(c.op & 3) << 36 | uint64_t(c.address & 0xFFFF) << 20 |
           uint64_t(c.background & 3) << 18 | uint64_t(c.invert) << 17 | uint64_t(c.run & 3) << 15;
  }

  unsigned ret(unsigned memory) const {
    // four memories of 12 bits fit one 64-bit port
    return unsigned(top->mbist_ret >> (12 * memory)) & 0xFFF;
  }
};

// one plain run of the model's commands through the memories, every return against the model's compare
void plain_run(const std::string &name, const MbistSettings &settings,
               const std::vector<std::pair<unsigned, SramFault>> &faults) {
  const MbistConfig config = default_mbist_config();
  Harness h;
  MbistModel model(config);
  for (unsigned i = 0; i < faults.size(); i++) {
    h.fault(faults[i].first, i, faults[i].second);
    model.set_fault(faults[i].first, i, faults[i].second);
  }
  MbistModel reference = model;
  const auto session = reference.run(settings);
  const unsigned latency = config.fail_latency();

  // expected return of each memory per command, from a read-by-read replay of the model
  struct Expect {
    unsigned memory;
    bool fail;
    unsigned bit;
    bool multi;
  };
  std::vector<std::vector<Expect>> expected(session.commands.size());
  for (size_t i = 0; i < session.commands.size(); i++) {
    const MbistCommand &c = session.commands[i];
    for (unsigned m = 0; m < config.num_mems; m++) {
      if (!((c.select >> m) & 1) || c.address >= config.memories[m].depth()) continue;
      const uint64_t data = background_word(config.memories[m], c.background, c.invert, c.address);
      if (c.op == 1) {
        model.func_write(m, c.address, data);
        continue;
      }
      const uint64_t differ = model.func_read(m, c.address) ^ data;
      unsigned bit = 0;
      while (differ && !((differ >> bit) & 1)) bit++;
      expected[i].push_back({m, differ != 0, differ ? bit : 0, (differ & (differ - 1)) != 0});
    }
  }

  // select rises a cycle before the first command
  MbistCommand select;
  select.select = settings.memories;
  h.top->mbist_cmd = Harness::bus(select);
  h.top->eval();
  h.tick();
  unsigned fails = 0, errors = 0;
  const size_t total = session.commands.size() + latency + 2;
  for (size_t n = 0; n < total; n++) {
    MbistCommand c = n < session.commands.size() ? session.commands[n] : select;
    h.top->mbist_cmd = Harness::bus(c);
    h.top->eval();
    if (n >= latency && n - latency < session.commands.size()) {
      const size_t i = n - latency;
      for (unsigned m = 0; m < config.num_mems; m++) {
        const unsigned r = h.ret(m);
        const bool fail = r >> 11 & 1, multi = r >> 10 & 1;
        const unsigned bit = r >> 4 & 0x3F;
        bool want = false;
        unsigned want_bit = 0;
        bool want_multi = false;
        for (const Expect &e : expected[i])
          if (e.memory == m) {
            want = e.fail;
            want_bit = e.bit;
            want_multi = e.multi;
          }
        fails += fail;
        if ((fail != want || (want && (bit != want_bit || multi != want_multi))) && errors++ < 5)
          std::printf("  %s: command %zu (%s) memory %u returns fail %d bit %u multi %d, expected %d %u %d\n",
                      name.c_str(), i, session.commands[i].describe().c_str(), m, fail, bit, multi, want, want_bit,
                      want_multi);
      }
    }
    h.tick();
  }
  if (h.top->read_before_write && errors++ < 5) std::printf("  %s: read_before_write %u\n", name.c_str(), h.top->read_before_write);
  const bool ok = errors == 0 && fails == reference.results().fail_count;
  if (!ok) failures++;
  std::printf("%s %s (%zu commands, %u fails returned, model %u)\n", ok ? "PASS" : "FAIL", name.c_str(),
              session.commands.size(), fails, reference.results().fail_count);
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  const MemoryShape m2{8, 16, 4};
  const MemoryShape m1{10, 64, 4};
  MbistSettings s;
  s.algorithm = kMarchCMinus;
  s.backgrounds = 0xF;
  s.memories = 0x4;
  plain_run("fault_free", s, {});
  plain_run("stuck_and_transition", s,
            {{2, SramFault::stuck(cell_of(m2, 3, 1), 0)}, {2, SramFault::transition(cell_of(m2, 200, 15), true)}});
  plain_run("coupling", s,
            {{2, SramFault::inversion(cell_of(m2, 21, 4), true, cell_of(m2, 20, 4))},
             {2, SramFault::idempotent(cell_of(m2, 30, 0), true, cell_of(m2, 30, 1), 1)},
             {2, SramFault::idempotent(cell_of(m2, 9, 7), false, cell_of(m2, 8, 7), 0)}});
  plain_run("address_decoder", s, {{2, SramFault::decoder(12, 44)}});
  MbistSettings two = s;
  two.algorithm = kMatsPlus;
  two.backgrounds = 0x6;
  two.memories = 0x6;
  plain_run("two_memories", two,
            {{1, SramFault::stuck(cell_of(m1, 1000, 63), 1)}, {2, SramFault::stuck(cell_of(m2, 255, 0), 1)},
             {1, SramFault::decoder(7, 300)}});
  std::printf("%u failed\n", failures);
  return failures == 0 ? 0 : 1;
}
