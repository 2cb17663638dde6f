#include <algorithm>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "../aes/crypto_ref.h"
#include "../common/unit_suite.h"
#include "Vbfs_keystream_tb.h"

using crypto_ref::Block;

namespace {

constexpr uint64_t seed_tick_gaps = 0x6b57'0000'0001ull;
constexpr uint64_t seed_butterfly_data = 0x6b57'0000'0002ull;
constexpr uint64_t seed_cmac_traffic = 0x6b57'0000'0003ull;
constexpr uint64_t seed_clear_points = 0x6b57'0000'0004ull;
constexpr int seed_initial_state = 0x6b57;

const Block session_key_a = crypto_ref::from_hex("2b7e151628aed2a6abf7158809cf4f3c");
const Block session_key_b = crypto_ref::from_hex("f0e1d2c3b4a5968778695a4b3c2d1e0f");
const Block test_key = crypto_ref::from_hex("603deb1015ca71be2b73aef0857d7781");
const Block scan_key = crypto_ref::from_hex("8e73b0f7da0e6452c810f32b809079e5");

constexpr int kFifoBlocks = 4;
constexpr uint64_t kCmacLimit = 150;

// the keystream of the specification, from OpenSSL alone
class Reference {
 public:
  explicit Reference(const Block& key) : key_(key) {}

  bool bit(int stream, uint64_t index) {
    const Block& block = this->block(stream, index / 128);
    unsigned offset = index % 128;
    return (block[offset / 8] >> (7 - offset % 8)) & 1;
  }

  const Block& block(int stream, uint64_t counter) {
    auto found = blocks_.find({stream, counter});
    if (found != blocks_.end()) return found->second;
    return blocks_.emplace(std::make_pair(stream, counter), crypto_ref::aes128_encrypt(key_, counter_block(stream, counter)))
        .first->second;
  }

  static Block counter_block(int stream, uint64_t counter) {
    Block block{};
    block[0] = uint8_t(stream);
    for (int i = 0; i < 8; i++) block[8 + i] = uint8_t(counter >> (56 - 8 * i));
    return block;
  }

 private:
  Block key_;
  std::map<std::pair<int, uint64_t>, Block> blocks_;
};

// butterfly of the specification: stage s swaps i and i + 2^s for the k-th
// index i with bit s clear when control bit s * N / 2 + k is set
std::vector<uint8_t> permute(const std::vector<uint8_t>& data, const std::vector<uint8_t>& control) {
  std::vector<uint8_t> x = data;
  unsigned chains = data.size();
  unsigned stages = 0;
  while ((1u << stages) < chains) stages++;
  for (unsigned s = 0; s < stages; s++) {
    unsigned k = 0;
    for (unsigned i = 0; i < chains; i++) {
      if (i & (1u << s)) continue;
      if (control[s * chains / 2 + k]) std::swap(x[i], x[i + (1u << s)]);
      k++;
    }
  }
  return x;
}

template <std::size_t W>
bool get_bit(const VlWide<W>& value, unsigned index) {
  return (value[index / 32] >> (index % 32)) & 1;
}

template <std::size_t W>
void set_bit(VlWide<W>& value, unsigned index, bool bit) {
  uint32_t mask = 1u << (index % 32);
  value[index / 32] = bit ? (value[index / 32] | mask) : (value[index / 32] & ~mask);
}

struct Request {
  uint8_t msg;
  Block nonce;
  uint64_t device_id;
  uint8_t level;
};

Block random_block(std::mt19937_64& random) {
  Block block;
  for (auto& byte : block) byte = uint8_t(random());
  return block;
}

Block cmac_expected(const Request& request) {
  std::vector<uint8_t> message(request.nonce.begin(), request.nonce.end());
  if (request.msg == 0)
    for (int i = 7; i >= 0; i--) message.push_back(uint8_t(request.device_id >> (8 * i)));
  message.push_back(request.level);
  return crypto_ref::aes128_cmac(request.msg == 0 ? test_key : scan_key, message);
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context), top_(new Vbfs_keystream_tb{context}) {
    top_->eval();
    chains = top_->num_chains_o;
    channels = top_->num_channels_o;
    tick_bits = 2 * channels;
    stages = 0;
    while ((1u << stages) < chains) stages++;
    control_bits = chains / 2 * stages;
    crypto_ref::to_port(top_->test_key_i, test_key);
    crypto_ref::to_port(top_->scan_key_i, scan_key);
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < 4; i++) step();
    top_->rst_n = 1;
    step();
  }
  ~Bench() { top_->final(); }

  Vbfs_keystream_tb* top() { return top_.get(); }
  VerilatedContext* context() { return context_; }
  int errors() const { return errors_; }
  void error(const std::string& what) {
    if (errors_++ < 10) std::printf("  cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
  }

  // one clock, monitors read the handshakes just before the edge
  void step() {
    top_->clk = 0;
    top_->eval();
    monitor();
    top_->clk = 1;
    top_->eval();
    top_->stage_i = 0;
    top_->commit_i = 0;
    top_->drop_i = 0;
    top_->tick_take_i = 0;
    top_->control_advance_i = 0;
    cycle++;
    if (cycle > budget) throw CycleBudgetExceeded("cycle budget exceeded");
  }
  void steps(int count) {
    for (int i = 0; i < count; i++) step();
  }

  // a grant whose key is staged, then committed a little later
  void start(const Block& key) {
    reference = std::make_unique<Reference>(key);
    live_key = key;
    new_key = true;
    ticks = 0;
    patterns = 0;
    expected_counter[0] = expected_counter[1] = 0;
    crypto_ref::to_port(top_->session_key_i, key);
    top_->grant_i = 1;
    top_->stage_i = 1;
    step();
    steps(3);
    top_->commit_i = 1;
    step();
  }

  void close() {
    top_->grant_i = 0;
    top_->open_i = 0;
    step();
  }

  // take one tick as soon as it is valid, counting the cycles waited
  bool take() {
    int waited = 0;
    while (!top_->tick_valid_o) {
      step();
      stalls++;
      if (++waited > 4000) {
        error("no keystream for a tick");
        return false;
      }
    }
    uint32_t bits = top_->tick_bits_o;
    bool ok = true;
    for (unsigned j = 0; j < tick_bits; j++) {
      bool want = reference->bit(0, uint64_t(tick_bits) * ticks + j);
      if (((bits >> j) & 1) != want) ok = false;
    }
    if (!ok) error("tick " + std::to_string(ticks) + " keystream differs from AES-CTR");
    top_->tick_take_i = 1;
    step();
    ticks++;
    return ok;
  }

  // advance to the next pattern's control and check it and the permutation
  bool advance(std::mt19937_64& random, bool check_permutation = true) {
    int waited = 0;
    while (!top_->control_ready_o) {
      step();
      if (++waited > 4000) {
        error("butterfly control never complete");
        return false;
      }
    }
    top_->control_advance_i = 1;
    step();
    std::vector<uint8_t> control(control_bits);
    bool ok = true;
    for (unsigned m = 0; m < control_bits; m++) {
      control[m] = get_bit(top_->control_o, m);
      if (control[m] != reference->bit(1, uint64_t(control_bits) * patterns + m)) ok = false;
    }
    if (!ok) error("control of pattern " + std::to_string(patterns) + " differs from stream 1");
    for (int trial = 0; check_permutation && trial < 3; trial++) {
      std::vector<uint8_t> data(chains);
      for (auto& bit : data) bit = random() & 1;
      for (unsigned j = 0; j < chains; j++) set_bit(top_->butterfly_in_i, j, data[j]);
      steps(2);
      std::vector<uint8_t> want = permute(data, control);
      for (unsigned j = 0; j < chains; j++) {
        if (get_bit(top_->butterfly_out_o, j) != want[j]) {
          error("butterfly output " + std::to_string(j) + " of pattern " + std::to_string(patterns));
          ok = false;
          break;
        }
      }
    }
    patterns++;
    return ok;
  }

  // clear with the stale-block rule armed
  void clear_now(bool by_drop) {
    stale = stream_issues - stream_returns + (top_->stream_issue_o ? 1 : 0);
    stale_pending = top_->stream_pending_o && !top_->stream_issue_o;
    new_key = false;
    if (by_drop) {
      top_->drop_i = 1;
    } else {
      top_->grant_i = 0;
      top_->open_i = 0;
    }
    step();
    top_->grant_i = 1;
  }

  unsigned chains;
  unsigned channels;
  unsigned tick_bits;
  unsigned stages;
  unsigned control_bits;
  uint64_t cycle = 0;
  uint64_t budget = 400000;
  uint64_t ticks = 0;
  uint64_t patterns = 0;
  uint64_t stalls = 0;
  int stream_issues = 0;
  int stream_returns = 0;
  int stream_issues_by_kind[2] = {0, 0};
  int cmac_overtaken = 0;
  int stale = 0;
  bool stale_pending = false;
  bool new_key = false;
  int stale_dropped = 0;
  uint64_t last_stream_issue = 0;
  std::unique_ptr<Reference> reference;
  Block live_key{};
  uint64_t expected_counter[2] = {0, 0};

 private:
  void monitor() {
    auto* t = top_.get();
    if (t->stream_issue_o) {
      stream_issues++;
      last_stream_issue = cycle;
      if (t->cmac_pending_o) cmac_overtaken++;
      Block block = crypto_ref::from_port(t->aes_block_o);
      Block key = crypto_ref::from_port(t->aes_key_o);
      int stream = block[0];
      uint64_t counter = 0;
      for (int i = 8; i < 16; i++) counter = (counter << 8) | block[i];
      if (stale_pending) {
        stale_pending = false;
        stale++;
        if (key != Block{}) error("stale request leaves under a key other than zero");
      } else if (stream > 1) {
        error("request for an unknown stream");
      } else {
        if (counter != expected_counter[stream])
          error("stream " + std::to_string(stream) + " counter " + std::to_string(counter) + ", expected " +
                std::to_string(expected_counter[stream]));
        expected_counter[stream] = counter + 1;
        stream_issues_by_kind[stream]++;
        if (key != live_key) error("stream request under a key other than the session key");
      }
    }
    if (t->stream_issue_o && stale > 0 && new_key && crypto_ref::from_port(t->aes_key_o) == live_key)
      error("request under the new key before the stale block returned, stale " + std::to_string(stale) + " issues " + std::to_string(stream_issues) + " returns " + std::to_string(stream_returns));
    if (t->stream_return_o) {
      stream_returns++;
      if (stale > 0) {
        stale--;
        stale_dropped++;
      }
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vbfs_keystream_tb> top_;
  int errors_ = 0;
};

bool ticks_in_order(Bench& b) {
  std::mt19937_64 random(seed_tick_gaps);
  b.start(session_key_a);
  unsigned count = 6 * 128 / b.tick_bits + 7;
  bool ok = true;
  for (unsigned i = 0; i < count; i++) {
    ok &= b.take();
    b.steps(random() % 7);
  }
  return ok && expect(b, b.stream_issues_by_kind[0] >= 6, "stream 0 blocks in counter order");
}

bool control_and_butterfly(Bench& b) {
  std::mt19937_64 random(seed_butterfly_data);
  b.start(session_key_a);
  bool ok = true;
  for (int pattern = 0; pattern < 5; pattern++) {
    ok &= b.advance(random);
    for (int i = 0; i < 20; i++) ok &= b.take();
  }
  return ok;
}

bool backpressure(Bench& b) {
  b.start(session_key_a);
  b.steps(3000);
  int blocks_per_control = (b.control_bits + 127) / 128;
  bool ok = expect(b, b.stream_issues_by_kind[0] == kFifoBlocks, "stream 0 stops at four blocks");
  ok &= expect(b, b.stream_issues_by_kind[1] == blocks_per_control, "stream 1 stops at one control");
  ok &= expect(b, b.cycle - b.last_stream_issue > 2000, "no request while full");
  // a consumer faster than the engine stalls and still sees every bit
  b.stalls = 0;
  for (int i = 0; i < 600; i++) ok &= b.take();
  // one tick a cycle outruns the engine's block per 20 cycles above 6 bits a tick
  if (b.tick_bits * 20 > 128) ok &= expect(b, b.stalls > 0, "the fast consumer stalls");
  std::mt19937_64 random(seed_butterfly_data);
  for (int i = 0; i < 3; i++) ok &= b.advance(random);
  for (int i = 0; i < 40; i++) ok &= b.take();
  return ok;
}

bool cmac_first(Bench& b) {
  std::mt19937_64 random(seed_cmac_traffic);
  b.start(session_key_a);
  bool ok = true;
  for (int round = 0; round < 30; round++) {
    Request request{uint8_t(random() & 1), random_block(random), random(), uint8_t(random() % 8)};
    auto* t = b.top();
    t->req_msg_i = request.msg;
    crypto_ref::to_port(t->req_nonce_i, request.nonce);
    t->req_device_id_i = request.device_id;
    t->req_level_i = request.level;
    t->req_valid_i = 1;
    while (!t->req_ready_o) b.step();
    uint64_t accepted = b.cycle;
    b.step();
    t->req_valid_i = 0;
    // the keystream keeps running at one tick per four cycles
    int waited = 0;
    while (!t->rsp_valid_o) {
      if (t->tick_valid_o && (b.cycle % 4) == 0) {
        t->tick_take_i = 1;
        b.ticks++;
      }
      b.step();
      if (++waited > 400) break;
    }
    ok &= expect(b, t->rsp_valid_o, "cmac tag");
    ok &= expect(b, b.cycle - accepted <= kCmacLimit, "cmac tag within 150 cycles");
    ok &= expect(b, crypto_ref::from_port(t->rsp_tag_o) == cmac_expected(request), "cmac tag equals OpenSSL");
    b.step();
    if (round % 5 == 4) ok &= b.advance(random);
    ok &= b.take();
  }
  ok &= expect(b, b.cmac_overtaken == 0, "no keystream block taken while cmac waits");
  return ok;
}

bool clear_in_flight(Bench& b, bool by_drop) {
  std::mt19937_64 random(seed_clear_points);
  bool ok = true;
  for (int trial = 0; trial < 12; trial++) {
    b.start(trial % 2 ? session_key_a : session_key_b);
    for (int i = 0; i < 3; i++) ok &= b.take();
    // wait for a block to enter the engine, then clear a few cycles later
    int offset = random() % 24;
    while (!b.top()->stream_issue_o) b.step();
    b.steps(offset);
    b.clear_now(by_drop);
    b.step();
    ok &= expect(b, !b.top()->tick_valid_o && !b.top()->control_ready_o, "cleared keystream gives nothing");
    // a new key at once: its stream restarts at counter zero
    Block next = trial % 2 ? session_key_b : session_key_a;
    b.start(next);
    ok &= b.advance(random);
    for (int i = 0; i < 12; i++) ok &= b.take();
    ok &= expect(b, b.stale == 0 && !b.stale_pending, "stale blocks returned");
    b.clear_now(false);
    b.steps(random() % 30);
  }
  return ok && expect(b, b.stale_dropped > 0, "a stale block was discarded");
}

bool stream_continues(Bench& b) {
  std::mt19937_64 random(seed_butterfly_data);
  b.start(session_key_a);
  bool ok = b.advance(random);
  for (int i = 0; i < 30; i++) ok &= b.take();
  // a later transition of the grant stages again, and nothing restarts
  auto* t = b.top();
  t->open_i = 1;
  crypto_ref::to_port(t->session_key_i, session_key_b);
  t->stage_i = 1;
  b.step();
  t->commit_i = 1;
  b.step();
  ok &= b.advance(random);
  for (int i = 0; i < 30; i++) ok &= b.take();
  // the grant ends while the pins are open: the stream lives until they close
  t->grant_i = 0;
  b.steps(2);
  for (int i = 0; i < 10; i++) ok &= b.take();
  t->open_i = 0;
  b.steps(2);
  ok &= expect(b, !t->tick_valid_o, "cleared once the pins close");
  return ok;
}

// patterns of mask, fill and shift ticks at the shift rate, with the capture
// phase in between, counting withheld ticks after the first pattern
uint64_t pattern_stalls(Bench& b, unsigned shift_length, unsigned shift_div, int pattern_count) {
  std::mt19937_64 random(seed_butterfly_data);
  b.start(session_key_a);
  unsigned ratio = b.chains / b.channels;
  unsigned fill = (64 + b.channels - 1) / b.channels + 4;
  unsigned capture = 2 * 4 + 3 * 2 + 2 * 4;
  uint64_t stalls = 0;
  for (int pattern = 0; pattern < pattern_count; pattern++) {
    uint64_t before = b.stalls;
    uint64_t start = b.cycle;
    b.advance(random, false);
    uint64_t control_wait = b.cycle - start - 1;
    for (unsigned tick = 0; tick < ratio + fill + shift_length; tick++) {
      b.take();
      b.steps(shift_div - 1);
    }
    b.steps(capture);
    if (pattern > 0) stalls += (b.stalls - before) + control_wait;
  }
  return stalls;
}

bool throughput(Bench& b) {
  unsigned shift_div = b.channels > 12 ? 6 : 4;
  unsigned ratio = b.chains / b.channels;
  unsigned fill = (64 + b.channels - 1) / b.channels + 4;
  bool ok = true;
  for (unsigned total : {60u, 90u, 110u, 160u}) {
    if (total <= ratio + fill) continue;
    Bench fresh(b.context());
    fresh.budget = 2000000;
    uint64_t stalls = pattern_stalls(fresh, total - ratio - fill, shift_div, 8);
    std::printf("  patterns of %u ticks at %u cycles per tick: %llu stall cycles over 7 patterns\n", total, shift_div,
                (unsigned long long)stalls);
    ok &= fresh.errors() == 0;
    if (b.chains == 256 && b.channels == 8 && total >= 110) ok &= expect(b, stalls == 0, "no stall at 110 ticks or more");
  }
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->randReset(2);
  context->randSeed(seed_initial_state);
  Suite<Bench> suite{context.get()};
  {
    Bench probe(context.get());
    std::printf("keystream, %u chains, %u channels\n", probe.chains, probe.channels);
  }
  suite.run("stream 0 ticks in counter and bit order", ticks_in_order);
  suite.run("stream 1 control and the butterfly", control_and_butterfly);
  suite.run("fifo backpressure and stalls", backpressure);
  suite.run("cmac served first and exact", cmac_first);
  suite.run("clear with a block in flight", [](Bench& b) { return clear_in_flight(b, false); });
  suite.run("drop with a block in flight", [](Bench& b) { return clear_in_flight(b, true); });
  suite.run("one stream across transitions of a grant", stream_continues);
  suite.run("throughput per pattern length", throughput);
  std::printf("%d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed == 0 && suite.passed > 0 ? 0 : 1;
}
