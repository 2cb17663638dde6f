// Unit testbench of the wrapper serial port controller. The WIR daisy chain is a
// behavioural model of NUM_CORES wrappers, and every pin, response and status bit is
// compared each cycle with a reference of the Instruction load and WIR check tables of
// the interface specification.

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbfs_wsp_ctrl_tb.h"
#include "verilated.h"
#include "../common/unit_suite.h"

#ifndef NUM_CORES
#define NUM_CORES 4
#endif

namespace {

constexpr int kCores = NUM_CORES;
constexpr int kBits = 3 * kCores;
constexpr int kCheckEnd = 3 * kCores + 3;
constexpr int kLoadEnd = 6 * kCores + 3;

constexpr uint64_t kCycleBudget = 400'000;

// seeds
constexpr uint64_t seed_wir_contents = 0x5E11'0000'0001ULL;
constexpr uint64_t seed_directed_codes = 0x5E11'0000'0002ULL;
constexpr uint64_t seed_random_traffic = 0x5E11'0000'0003ULL;
constexpr uint64_t seed_reset_traffic = 0x5E11'0000'0004ULL;

enum Op { kIdle, kCheck, kLoad };

uint8_t code_of(uint32_t codes, int core) { return (codes >> (3 * core)) & 7; }

// read-back bit j belongs to core N - 1 - floor(j / 3), as in the load table
int core_of_bit(int j) { return kCores - 1 - j / 3; }

bool load_bit(uint32_t codes, int j) { return (code_of(codes, core_of_bit(j)) >> (j % 3)) & 1; }

// WIR daisy chain
struct WirChain {
  int wrappers = kCores;
  std::vector<uint8_t> shift = std::vector<uint8_t>(kCores, 0);
  std::vector<uint8_t> update = std::vector<uint8_t>(kCores, 0);
  int stuck_update_core = -1;
  int stuck_update_bit = 0;
  int stuck_update_value = 0;
  int stuck_so = -1;

  void force() {
    if (stuck_update_core < 0 || stuck_update_core >= wrappers) return;
    uint8_t& u = update[stuck_update_core];
    u = (u & ~(1u << stuck_update_bit)) | (stuck_update_value << stuck_update_bit);
  }
  void clear() {
    for (int k = 0; k < kCores; k++) shift[k] = update[k] = 0;
    force();
  }
  void fill(std::mt19937_64& rng) {
    for (int k = 0; k < kCores; k++) {
      shift[k] = rng() & 7;
      update[k] = rng() & 7;
    }
    force();
  }
  bool so(bool si) const {
    if (stuck_so >= 0) return stuck_so;
    if (wrappers == 0) return si;
    return shift[wrappers - 1] & 1;
  }
  void edge(bool select, bool do_shift, bool do_capture, bool do_update, bool si) {
    if (!select) return;
    if (do_shift) {
      for (int k = wrappers - 1; k >= 0; k--) {
        bool in = k == 0 ? si : (shift[k - 1] & 1);
        shift[k] = (shift[k] >> 1) | (in << 2);
      }
    } else if (do_capture) {
      for (int k = 0; k < wrappers; k++) shift[k] = update[k];
    } else if (do_update) {
      for (int k = 0; k < wrappers; k++) update[k] = shift[k];
      force();
    }
  }
};

struct Inputs {
  bool rst_n = true;
  bool req_valid = false;
  bool req_load = false;
  uint32_t codes = 0;
  bool abort = false;
  bool isolate = false;
  bool release = false;
  bool scan_busy = false;
};

struct Response {
  bool pass;
  uint32_t cores;
  uint64_t cycle;
  Op op;
};

// expected controller, one cycle at a time
struct Reference {
  bool first_after_reset = false;
  Op op = kIdle;
  int pc = 0;
  uint32_t codes = 0;
  bool after_abort = false;
  bool override = true;
  bool eligible = false;
  uint32_t load_cores = 0, check_cores = 0;
  bool load_failed = false, check_failed = false;
  std::vector<int> samples = std::vector<int>(kBits, -1);

  void reset() {
    *this = Reference{};
    first_after_reset = true;
  }

  int end() const { return op == kLoad ? kLoadEnd : kCheckEnd; }
  bool responding() const { return op != kIdle && pc == end(); }

  // pins of this cycle: wrstn, select, shift, capture, update, and si (-1 when free)
  void pins(int* wrstn, int* select, int* shift, int* capture, int* update, int* si) const {
    *wrstn = first_after_reset ? 0 : 1;
    *select = *shift = *capture = *update = 0;
    *si = -1;
    if (op == kCheck) {
      if (pc == 0) *wrstn = 0;
      if (pc == 1) *select = *capture = 1;
      if (pc >= 2 && pc <= 3 * kCores + 1) {
        *select = *shift = 1;
        *si = 0;
      }
    } else if (op == kLoad) {
      if (pc < kBits) {
        *select = *shift = 1;
        *si = load_bit(codes, pc);
      } else if (pc == kBits) {
        *select = *update = 1;
        *si = 0;
      } else if (pc == kBits + 1) {
        *select = *capture = 1;
        *si = 0;
      } else if (pc <= 6 * kCores + 1) {
        *select = *shift = 1;
        *si = !load_bit(codes, pc - kBits - 2);
      }
    }
  }

  // ready of this cycle: 1, 0, or -1 where the specification leaves it free
  int ready() const {
    if (after_abort) return -1;
    if (op == kIdle) return 1;
    return pc == end() ? -1 : 0;
  }

  Response response() const {
    Response r{true, 0, 0, op};
    for (int j = 0; j < kBits; j++) {
      int expected = op == kLoad ? load_bit(codes, j) : 0;
      if (samples[j] != expected) r.cores |= 1u << core_of_bit(j);
    }
    r.pass = r.cores == 0;
    return r;
  }

  uint32_t status() const {
    return (load_cores & 0xFF) | (check_cores & 0xFF) << 8 | uint32_t(load_failed) << 16 |
           uint32_t(check_failed) << 17 | uint32_t(override) << 18;
  }

  // clock edge at the end of this cycle; taken tells whether the request was taken
  void edge(const Inputs& in, bool so, bool taken) {
    first_after_reset = false;
    after_abort = false;
    if (op == kCheck && pc >= 2 && pc <= 3 * kCores + 1) samples[pc - 2] = so;
    if (op == kLoad && pc >= kBits + 2 && pc <= 6 * kCores + 1) samples[pc - kBits - 2] = so;

    // the override is high during every load and check, so a taken request raises it as an isolate
    // does; an abort or a request in the release's own cycle also refuses it
    bool next_override = override;
    if (in.isolate || taken)
      next_override = true;
    else if (in.release && eligible && !in.abort && !taken)
      next_override = false;

    if (responding()) {
      Response r = response();
      eligible = r.pass;
      if (op == kLoad) {
        load_cores = r.cores;
        load_failed = !r.pass;
      } else {
        check_cores = r.cores;
        check_failed = !r.pass;
      }
      op = kIdle;
    } else if (op != kIdle) {
      if (in.abort) {
        op = kIdle;
        after_abort = true;
      } else {
        pc++;
      }
    }
    if (in.isolate || in.abort || taken) eligible = false;
    override = next_override;

    if (taken) {
      op = in.req_load ? kLoad : kCheck;
      pc = 0;
      codes = in.codes;
      samples.assign(kBits, -1);
    }
  }
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vbfs_wsp_ctrl_tb{context}), rng_(seed_wir_contents) {
    chain_.fill(rng_);
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
  }

  Vbfs_wsp_ctrl_tb* top() { return top_.get(); }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  void error(const std::string& what) {
    if (errors_ < 20 || trace_) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    errors_++;
  }

  Inputs in;
  WirChain chain_;
  Reference ref_;
  std::vector<Response> responses_;
  bool taken_ = false;
  uint64_t taken_cycle_ = 0;
  std::mt19937_64 rng_;
  bool trace_ = std::getenv("WSP_TRACE") != nullptr;
  bool real_chain = false;
  bool synced_ = false;
  uint64_t cross_checked_ = 0;

  void step() {
    auto* t = top_.get();
    if (cycle_ >= kCycleBudget) throw CycleBudgetExceeded("cycle budget of " + std::to_string(kCycleBudget) + " exceeded");
    t->rst_n = in.rst_n;
    t->req_valid = in.req_valid;
    t->req_load = in.req_load;
    t->req_codes = in.codes;
    t->abort_op = in.abort;
    t->isolate = in.isolate;
    t->release_override = in.release;
    t->scan_busy = in.scan_busy;
    t->real_chain = real_chain;
    t->clk = 0;
    settle();

    if (!in.rst_n) ref_.reset();
    check_outputs();

    taken_ = in.rst_n && in.req_valid && t->req_ready && !in.abort;
    if (taken_) taken_cycle_ = cycle_;
    if (t->rsp_valid) responses_.push_back({bool(t->rsp_pass), uint32_t(t->rsp_cores), cycle_, ref_.op});
    const bool so = real_chain ? t->real_so : t->wsp_so;
    cross_check();
    if (trace_)
      std::printf("  %llu rst %d v %d rdy %d ab %d iso %d rel %d | wr %d sel %d sh %d cap %d up %d si %d so %d "
                  "ovr %d rsp %d | ref op %d pc %d elig %d ovr %d\n",
                  (unsigned long long)cycle_, in.rst_n, in.req_valid, t->req_ready, in.abort, in.isolate, in.release,
                  t->wsp_wrstn, t->wsp_select_wir, t->wsp_shift, t->wsp_capture, t->wsp_update, t->wsp_si, so,
                  t->core_wrap_flush, t->rsp_valid, ref_.op, ref_.pc, ref_.eligible, ref_.override);
    if (in.rst_n) ref_.edge(in, so, taken_);
    if (t->wsp_shift + t->wsp_capture + t->wsp_update > 1) error("two strobes in one cycle");
    chain_.edge(t->wsp_select_wir, t->wsp_shift, t->wsp_capture, t->wsp_update, t->wsp_si);

    t->clk = 1;
    t->eval();
    cycle_++;
    settle();
  }
  void steps(int n) {
    for (int i = 0; i < n; i++) step();
  }

  // rst_n low for a few cycles; the chain is left as it is, as a real WIR would be
  void reset(int cycles = 3) {
    in = Inputs{};
    in.rst_n = false;
    steps(cycles);
    in.rst_n = true;
  }

  // offers a request with a random delay and holds it until it is taken
  bool request(bool load, uint32_t codes, int max_delay = 0, int limit = 200) {
    if (max_delay) steps(rng_() % (max_delay + 1));
    in.req_valid = true;
    in.req_load = load;
    in.codes = codes;
    for (int i = 0; i < limit; i++) {
      step();
      if (taken_) {
        in.req_valid = false;
        in.codes = rng_() & 0xFFFFFF;
        return true;
      }
    }
    in.req_valid = false;
    error("request never taken");
    return false;
  }

  // one operation from request to response
  bool operation(bool load, uint32_t codes, Response* rsp, int max_delay = 0) {
    size_t before = responses_.size();
    if (!request(load, codes, max_delay)) return false;
    uint64_t start = taken_cycle_;
    int end = load ? kLoadEnd : kCheckEnd;
    for (int i = 0; i <= end + 4 && responses_.size() == before; i++) step();
    if (responses_.size() != before + 1) {
      error("no response");
      return false;
    }
    *rsp = responses_.back();
    bool ok = true;
    if (rsp->cycle != start + 1 + end) {
      error("response in pin cycle " + std::to_string(int64_t(rsp->cycle - start - 1)) + ", expected " +
            std::to_string(end));
      ok = false;
    }
    return ok;
  }

  bool check(Response* rsp, int max_delay = 0) { return operation(false, 0, rsp, max_delay); }
  bool load(uint32_t codes, Response* rsp, int max_delay = 0) { return operation(true, codes, rsp, max_delay); }

  // codes held in the update stages of the chain
  uint32_t chain_codes() const {
    uint32_t codes = 0;
    for (int k = 0; k < kCores; k++) codes |= uint32_t(chain_.update[k]) << (3 * k);
    return codes;
  }

 private:
  // the chain's asynchronous clear follows wsp_wrstn, and wsp_so follows the chain
  void settle() {
    auto* t = top_.get();
    t->eval();
    if (!t->wsp_wrstn) chain_.clear();
    t->wsp_so = chain_.so(t->wsp_si);
    t->eval();
    if (!t->wsp_wrstn) chain_.clear();
    t->wsp_so = chain_.so(t->wsp_si);
    t->eval();
  }

  // the real wrappers' WIRs follow the same pins as the bench's chain, once both were reset
  void cross_check() {
    auto* t = top_.get();
    bool clean = chain_.stuck_so < 0 && chain_.stuck_update_core < 0 && chain_.wrappers == kCores;
    synced_ = clean && (synced_ || !t->wsp_wrstn);
    if (synced_) cross_checked_++;
    if (synced_ && bool(t->real_so) != chain_.so(t->wsp_si)) error("real wrapper chain differs from the bench's chain");
  }

  void check_outputs() {
    auto* t = top_.get();
    int wrstn, select, shift, capture, update, si;
    ref_.pins(&wrstn, &select, &shift, &capture, &update, &si);
    if (!in.rst_n) {
      wrstn = select = shift = capture = update = 0;
    }
    auto pin = [&](const char* name, int seen, int expected) {
      if (expected >= 0 && seen != expected)
        error(std::string(name) + " " + std::to_string(seen) + ", expected " + std::to_string(expected) +
              " (pin cycle " + (ref_.op == kIdle ? std::string("idle") : std::to_string(ref_.pc)) + ")");
    };
    pin("wsp_wrstn", t->wsp_wrstn, wrstn);
    pin("wsp_select_wir", t->wsp_select_wir, select);
    pin("wsp_shift", t->wsp_shift, shift);
    pin("wsp_capture", t->wsp_capture, capture);
    pin("wsp_update", t->wsp_update, update);
    pin("wsp_si", t->wsp_si, si);
    pin("core_wrap_flush", t->core_wrap_flush, in.rst_n ? ref_.override : 1);
    // a design may lower ready in the cycle of an abort, since the abort wins over the request
    if (in.rst_n && !in.abort) pin("req_ready", t->req_ready, ref_.ready());

    bool expect_rsp = in.rst_n && ref_.responding();
    pin("rsp_valid", t->rsp_valid, expect_rsp);
    if (expect_rsp && t->rsp_valid) {
      Response r = ref_.response();
      if (bool(t->rsp_pass) != r.pass || uint32_t(t->rsp_cores) != r.cores) {
        char text[120];
        std::snprintf(text, sizeof text, "response pass %d cores %02x, expected pass %d cores %02x",
                      int(t->rsp_pass), unsigned(t->rsp_cores), int(r.pass), unsigned(r.cores));
        error(text);
      }
    }

    uint32_t status = t->status;
    if (((status >> 18) & 1) != t->core_wrap_flush) error("status flush_override differs from core_wrap_flush");
    uint32_t expected = in.rst_n ? ref_.status() : (1u << 18);
    // the word may take the result in the response cycle or the next
    if (in.rst_n && ref_.responding()) return;
    if ((status & ~(1u << 18)) != (expected & ~(1u << 18))) {
      char text[80];
      std::snprintf(text, sizeof text, "status %05x, expected %05x", status, expected);
      error(text);
    }
  }

  std::unique_ptr<Vbfs_wsp_ctrl_tb> top_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
};

uint32_t random_codes(std::mt19937_64& rng, bool any = true) {
  uint32_t codes = 0;
  for (int k = 0; k < kCores; k++) codes |= uint32_t(any ? rng() & 7 : 1 + rng() % 3) << (3 * k);
  return codes;
}

uint32_t all_cores() { return (1u << kCores) - 1; }

bool expect_rsp(Bench& b, const Response& r, bool pass, uint32_t cores, const std::string& what) {
  if (r.pass == pass && r.cores == cores) return true;
  char text[160];
  std::snprintf(text, sizeof text, "%s: pass %d cores %02x, expected pass %d cores %02x", what.c_str(), r.pass,
                r.cores, pass, cores);
  b.error(text);
  return false;
}

bool boot(Bench& b) {
  b.reset();
  Response r{};
  return b.check(&r) && expect_rsp(b, r, true, 0, "boot check");
}

// the override falls only through a release that the rules allow
bool release_now(Bench& b) {
  b.in.release = true;
  b.step();
  b.in.release = false;
  return !b.top()->core_wrap_flush;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Suite<Bench> suite{context.get()};
  std::printf("wrapper serial port controller, NUM_CORES %d\n", kCores);

  suite.run("reset values and override high", [](Bench& b) {
    b.in.rst_n = false;
    bool ok = true;
    for (int i = 0; i < 5; i++) {
      b.step();
      ok &= expect(b, !b.top()->wsp_wrstn && b.top()->core_wrap_flush, "wrstn low and override high in reset");
    }
    b.in.rst_n = true;
    b.steps(20);
    ok &= expect(b, b.top()->core_wrap_flush, "override high after reset");
    ok &= expect(b, b.top()->wsp_wrstn, "wrstn high once idle");
    ok &= expect(b, !release_now(b), "release with no response since reset refused");
    return ok;
  });

  suite.run("check of a clean chain", [](Bench& b) {
    b.reset();
    Response r{};
    bool ok = b.check(&r) && expect_rsp(b, r, true, 0, "check");
    ok &= expect(b, b.chain_codes() == 0, "every WIR at WS_BYPASS after the check");
    return ok;
  });

  suite.run("request in the first cycle after reset", [](Bench& b) {
    b.reset();
    b.in.rst_n = false;
    b.in.req_valid = true;
    b.in.req_load = false;
    b.step();
    b.in.rst_n = true;
    b.step();
    bool ok = expect(b, b.taken_, "check taken in the first cycle after reset");
    b.in.req_valid = false;
    b.steps(kCheckEnd + 3);
    ok &= expect(b, b.responses_.size() == 1 && b.responses_[0].pass, "one passed check");
    b.reset();
    b.in.req_valid = true;
    b.in.req_load = true;
    b.in.codes = 0x249249 & ((1u << kBits) - 1);
    b.step();
    ok &= expect(b, b.taken_, "load taken in the first cycle after reset");
    b.in.req_valid = false;
    b.steps(kLoadEnd + 3);
    ok &= expect(b, b.responses_.size() == 2 && b.responses_[1].pass, "one passed load");
    return ok;
  });

  suite.run("load of every code in every core", [](Bench& b) {
    if (!boot(b)) return false;
    std::mt19937_64 rng(seed_directed_codes);
    bool ok = true;
    for (int code = 0; code < 8; code++) {
      for (int shift = 0; shift < kCores; shift++) {
        uint32_t codes = random_codes(rng);
        codes = (codes & ~(7u << (3 * shift))) | uint32_t(code) << (3 * shift);
        Response r{};
        ok &= b.load(codes, &r, 3) && expect_rsp(b, r, true, 0, "load");
        ok &= expect(b, b.chain_codes() == codes, "update stages hold the codes of their cores");
      }
    }
    return ok;
  });

  suite.run("stuck update bit", [](Bench& b) {
    bool ok = true;
    for (int core = 0; core < kCores; core++) {
      for (int bit = 0; bit < 3; bit++) {
        for (int value = 0; value < 2; value++) {
          b.chain_ = WirChain{};
          b.chain_.stuck_update_core = core;
          b.chain_.stuck_update_bit = bit;
          b.chain_.stuck_update_value = value;
          b.reset();
          Response r{};
          ok &= b.check(&r) && expect_rsp(b, r, value == 0, value ? 1u << core : 0, "check with a stuck update bit");
          uint32_t codes = 0;
          for (int k = 0; k < kCores; k++) codes |= uint32_t(value ? 0 : 7) << (3 * k);
          ok &= b.load(codes, &r) && expect_rsp(b, r, false, 1u << core, "load with a stuck update bit");
          uint32_t agreeing = codes ^ (uint32_t(1) << (3 * core + bit));
          ok &= b.load(agreeing, &r) && expect_rsp(b, r, true, 0, "load that agrees with the stuck bit");
        }
      }
    }
    return ok;
  });

  suite.run("stuck wsp_so", [](Bench& b) {
    std::mt19937_64 rng(seed_directed_codes + 1);
    bool ok = true;
    for (int value = 0; value < 2; value++) {
      b.chain_ = WirChain{};
      b.chain_.stuck_so = value;
      b.reset();
      Response r{};
      ok &= b.check(&r) && expect_rsp(b, r, value == 0, value ? all_cores() : 0, "check with wsp_so stuck");
      for (int i = 0; i < 4; i++) {
        uint32_t codes = random_codes(rng);
        uint32_t cores = 0;
        for (int k = 0; k < kCores; k++)
          if (code_of(codes, k) != (value ? 7 : 0)) cores |= 1u << k;
        ok &= b.load(codes, &r) && expect_rsp(b, r, cores == 0, cores, "load with wsp_so stuck");
      }
    }
    return ok;
  });

  suite.run("chain one wrapper short", [](Bench& b) {
    std::mt19937_64 rng(seed_directed_codes + 2);
    b.chain_ = WirChain{};
    b.chain_.wrappers = kCores - 1;
    b.reset();
    Response r{};
    bool ok = b.check(&r) && expect_rsp(b, r, true, 0, "check of a short chain");
    for (int i = 0; i < 8; i++) {
      uint32_t codes = i == 0 ? 0x249249 & ((1u << kBits) - 1) : random_codes(rng);
      ok &= b.load(codes, &r);
      ok &= expect(b, !r.pass, "a short chain fails the load");
    }
    return ok;
  });

  suite.run("release rules", [](Bench& b) {
    bool ok = boot(b);
    Response r{};
    ok &= expect(b, release_now(b), "release after a passed check");
    b.steps(3);
    ok &= expect(b, !b.top()->core_wrap_flush, "override stays low");
    b.in.isolate = true;
    b.step();
    b.in.isolate = false;
    ok &= expect(b, b.top()->core_wrap_flush, "isolate raises the override in the next cycle");
    ok &= expect(b, !release_now(b), "release after an isolate refused");

    ok &= b.check(&r);
    b.steps(2);
    b.in.isolate = b.in.release = true;
    b.step();
    b.in.isolate = b.in.release = false;
    ok &= expect(b, b.top()->core_wrap_flush, "isolate wins over release");
    ok &= expect(b, !release_now(b), "release after the isolate refused");

    ok &= b.check(&r);
    b.in.abort = true;
    b.step();
    b.in.abort = false;
    ok &= expect(b, !release_now(b), "release after an idle abort refused");

    ok &= b.load(0x249249 & ((1u << kBits) - 1), &r);
    ok &= b.request(false, 0);
    ok &= expect(b, !release_now(b), "release during a check refused");
    b.steps(kCheckEnd + 2);
    ok &= expect(b, release_now(b), "release after that check passed");

    b.in.isolate = true;
    b.step();
    b.in.isolate = false;
    b.chain_.stuck_so = 1;
    ok &= b.check(&r) && expect_rsp(b, r, false, all_cores(), "check with wsp_so stuck high");
    ok &= expect(b, !release_now(b), "release after a failed check refused");
    b.chain_.stuck_so = -1;
    ok &= b.load(0, &r) && expect_rsp(b, r, true, 0, "load of WS_BYPASS");
    b.steps(5);
    ok &= expect(b, release_now(b), "release after a passed load, some cycles later");
    ok &= expect(b, release_now(b), "a second release keeps the override low");
    return ok;
  });

  suite.run("abort or request in the cycle of a release", [](Bench& b) {
    bool ok = boot(b);
    Response r{};
    b.steps(2);
    b.in.abort = b.in.release = true;
    b.step();
    b.in.abort = b.in.release = false;
    ok &= expect(b, b.top()->core_wrap_flush, "release refused in the cycle of an abort");
    ok &= b.check(&r);
    b.steps(2);
    b.in.req_valid = b.in.release = true;
    b.in.req_load = false;
    b.step();
    b.in.req_valid = b.in.release = false;
    ok &= expect(b, b.taken_ && b.top()->core_wrap_flush, "release refused in the cycle of a taken request");
    b.steps(kCheckEnd + 2);
    ok &= expect(b, release_now(b), "release after that check passed");
    return ok;
  });

  suite.run("release during a load that later passes", [](Bench& b) {
    bool ok = boot(b);
    Response r{};
    ok &= b.request(true, 0x492492 & ((1u << kBits) - 1));
    for (int i = 0; i < kLoadEnd; i++) {
      b.in.release = i % 3 == 0;
      b.step();
      ok &= expect(b, b.top()->core_wrap_flush, "override high during the load");
    }
    b.in.release = false;
    b.steps(3);
    ok &= expect(b, b.responses_.size() == 2 && b.responses_.back().pass, "load passed");
    ok &= expect(b, release_now(b), "release after the load");
    return ok;
  });

  suite.run("isolate during an operation, then its passed response", [](Bench& b) {
    bool ok = boot(b);
    for (int load = 0; load < 2; load++) {
      int end = load ? kLoadEnd : kCheckEnd;
      for (int at : {0, end / 2, end - 1}) {
        Response r{};
        ok &= b.request(load, 0x249249 & ((1u << kBits) - 1));
        b.steps(at);
        b.in.isolate = true;
        b.step();
        b.in.isolate = false;
        b.steps(end - at + 2);
        ok &= expect(b, !b.responses_.empty() && b.responses_.back().pass, "operation passed");
        ok &= expect(b, release_now(b), "release honoured after a passed response that followed the isolate");
      }
    }
    return ok;
  });

  suite.run("abort at every cycle of a check", [](Bench& b) {
    bool ok = boot(b);
    for (int at = -1; at < kCheckEnd; at++) {
      Response r{};
      size_t before = b.responses_.size();
      if (at < 0) {
        b.in.req_valid = true;
        b.in.req_load = false;
        b.in.abort = true;
        b.step();
        // the reference takes no request here, so pins of a started check fail the test
        b.in.req_valid = b.in.abort = false;
        b.steps(kCheckEnd + 3);
      } else {
        ok &= b.request(false, 0);
        b.steps(at);
        b.in.abort = true;
        b.step();
        b.in.abort = false;
        ok &= expect(b, !b.top()->wsp_select_wir && !b.top()->wsp_shift && !b.top()->wsp_capture,
                     "strobes low in the cycle after the abort");
        b.steps(kCheckEnd + 3);
      }
      ok &= expect(b, b.responses_.size() == before, "no response after the abort");
      ok &= expect(b, !release_now(b), "no release after an abort");
      ok &= b.check(&r) && expect_rsp(b, r, true, 0, "check after the abort");
    }
    return ok;
  });

  suite.run("abort at every cycle of a load", [](Bench& b) {
    bool ok = boot(b);
    std::mt19937_64 rng(seed_directed_codes + 3);
    for (int at = 0; at < kLoadEnd; at++) {
      Response r{};
      size_t before = b.responses_.size();
      uint32_t codes = random_codes(rng, false);
      ok &= b.request(true, codes);
      b.steps(at);
      b.in.abort = true;
      b.step();
      b.in.abort = false;
      ok &= expect(b, !b.top()->wsp_select_wir && !b.top()->wsp_shift && !b.top()->wsp_capture && !b.top()->wsp_update,
                   "strobes low in the cycle after the abort");
      b.steps(kLoadEnd + 3);
      ok &= expect(b, b.responses_.size() == before, "no response after the abort");
      ok &= expect(b, !release_now(b), "no release after an abort");
      ok &= b.check(&r) && expect_rsp(b, r, true, 0, "check after the abort");
      ok &= b.load(codes, &r) && expect_rsp(b, r, true, 0, "load after the abort");
    }
    return ok;
  });

  suite.run("rst_n at every cycle of both operations", [](Bench& b) {
    bool ok = boot(b);
    std::mt19937_64 rng(seed_reset_traffic);
    for (int load = 0; load < 2; load++) {
      int end = load ? kLoadEnd : kCheckEnd;
      for (int at = 0; at <= end; at++) {
        uint32_t codes = random_codes(rng, false);
        size_t before = b.responses_.size();
        ok &= b.request(load, codes);
        b.steps(at);
        b.in.rst_n = false;
        b.step();
        ok &= expect(b, !b.top()->wsp_wrstn && b.top()->core_wrap_flush, "wrstn low and override high at once");
        b.steps(1 + rng() % 3);
        b.in.rst_n = true;
        ok &= expect(b, b.responses_.size() == before, "no response of the reset operation");
        b.in.req_valid = true;
        b.in.req_load = false;
        b.step();
        ok &= expect(b, b.taken_, "check taken in the first cycle after reset");
        b.in.req_valid = false;
        b.steps(kCheckEnd + 2);
        ok &= expect(b, b.responses_.size() >= before + 1 && b.responses_.back().pass, "boot check passes");
        ok &= expect(b, b.top()->core_wrap_flush, "override still high");
      }
    }
    return ok;
  });

  suite.run("real wrappers on the port", [](Bench& b) {
    std::mt19937_64 rng(seed_random_traffic + 1);
    b.real_chain = true;
    bool ok = boot(b);
    for (int i = 0; i < 60; i++) {
      Response r{};
      uint32_t codes = random_codes(rng);
      ok &= b.load(codes, &r, 4) && expect_rsp(b, r, true, 0, "load through real wrappers");
      ok &= expect(b, b.chain_codes() == codes, "bench chain holds the codes");
      if (i % 4 == 0) {
        ok &= expect(b, release_now(b), "release after the load");
        b.steps(rng() % 5);
        b.in.isolate = true;
        b.step();
        b.in.isolate = false;
      }
      if (i % 5 == 0) ok &= b.check(&r, 3) && expect_rsp(b, r, true, 0, "check through real wrappers");
    }
    return ok && expect(b, b.cross_checked_ + 100 > b.cycle(), "real chain compared in nearly every cycle");
  });

  suite.run("random traffic", [](Bench& b) {
    std::mt19937_64 rng(seed_random_traffic);
    b.reset();
    int loads = 0, checks = 0, aborts = 0, releases = 0, failures = 0, resets = 0;
    for (int i = 0; i < 60000; i++) {
      auto& in = b.in;
      bool idle = b.ref_.op == kIdle && !in.req_valid;
      // faults change only while the chain is idle
      if (idle && rng() % 200 == 0) {
        WirChain fresh{};
        switch (rng() % 5) {
          case 0:
            fresh.stuck_update_core = rng() % kCores;
            fresh.stuck_update_bit = rng() % 3;
            fresh.stuck_update_value = rng() & 1;
            break;
          case 1:
            fresh.stuck_so = rng() & 1;
            break;
          case 2:
            fresh.wrappers = kCores - 1;
            break;
          default:
            break;
        }
        fresh.shift = b.chain_.shift;
        fresh.update = b.chain_.update;
        fresh.force();
        b.chain_ = fresh;
      }
      // requests mostly come while idle, so released windows occur; some wait on a busy controller
      if (!in.req_valid && rng() % (b.ref_.op == kIdle ? 10 : 8 * kLoadEnd) == 0) {
        in.req_valid = true;
        in.req_load = rng() & 1;
        in.codes = random_codes(rng);
      }
      // nothing meets the response cycle, where the specification leaves the order open
      bool response_cycle = b.ref_.responding();
      in.abort = !response_cycle && rng() % 120 == 0;
      in.isolate = !response_cycle && rng() % 150 == 0;
      in.release = !response_cycle && rng() % 5 == 0;
      in.scan_busy = idle && !in.req_valid && rng() % 3 == 0;
      if (rng() % 4000 == 0) {
        b.reset(1 + rng() % 3);
        resets++;
        continue;
      }
      size_t before = b.responses_.size();
      bool was_low = !b.top()->core_wrap_flush;
      b.step();
      if (b.taken_) {
        in.req_valid = false;
        in.req_load ? loads++ : checks++;
      }
      if (in.abort) aborts++;
      if (!was_low && !b.top()->core_wrap_flush) releases++;
      if (b.responses_.size() > before && !b.responses_.back().pass) failures++;
      in.abort = in.isolate = in.release = false;
    }
    std::printf("  %d loads, %d checks, %d aborts, %d releases, %d failed responses, %d resets\n", loads, checks,
                aborts, releases, failures, resets);
    return expect(b, loads > 200 && checks > 200 && releases > 20 && failures > 20, "traffic mix");
  });

  std::printf("%d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed ? 1 : 0;
}
