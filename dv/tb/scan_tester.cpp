#include "scan_tester.h"

#include "bench.h"

namespace bfs {

namespace {

Bits xor_bits(const Bits &a, const Bits &b) {
  Bits result(a.size());
  for (size_t i = 0; i < a.size(); i++) result[i] = (a[i] ^ b[i]) & 1;
  return result;
}

}  // namespace

void ScanTester::start(Bench &b) {
  AesKey scan_key = b.model.personality().scan_key;
  if (wrong_scan_key) scan_key[15] ^= 0x01;
  const Challenge &nonce = b.last_challenge;
  session_->start(session_key(scan_key, nonce.nonce, nonce.level));
  timing.clear();
  grants_++;
}

// a new grant restarts the keystream at zero under its own key; the end of a
// grant changes nothing here, because ticks still come until the pins close
void ScanTester::drive(Bench &b, bool strobed) {
  auto &top = *b.top;
  if (plain_.size() != b.config.num_channels) plain_.assign(b.config.num_channels, 0);
  if (!session_) session_ = std::make_unique<ScrambleSession>(ScanConfig{b.config.num_chains, b.config.num_channels});
  if (b.model.granted && !granted_) start(b);
  granted_ = b.model.granted;

  const bool closed = b.pins.state() == PinChecker::kClosed;
  if ((closed && top.rst_n) || strobed) {
    for (auto &bit : plain_)
      if (b.uniform() < 0.5) bit ^= 1;
  }
  if (!closed && keyed()) {
    b.set_scan_in(xor_bits(plain_, session_->in_mask()));
  } else {
    b.set_scan_in(plain_);
  }
}

Bits ScanTester::decrypt_in(const Bits &pins) const {
  return keyed() ? xor_bits(pins, session_->in_mask()) : pins;
}

Bits ScanTester::decrypt_out(const Bits &pins) const {
  return keyed() ? xor_bits(pins, session_->out_mask()) : pins;
}

void ScanTester::pattern_started(bool compressed, uint64_t cycle) {
  PatternTiming pattern;
  pattern.compressed = compressed;
  pattern.first_strobe = cycle;
  pattern.last_strobe = cycle;
  timing.push_back(pattern);
}

void ScanTester::ticked(uint64_t cycle) {
  if (timing.empty()) return;
  timing.back().ticks++;
  timing.back().last_strobe = cycle;
}

void ScanTester::withheld() {
  stall_cycles++;
  if (!timing.empty()) timing.back().stall_cycles++;
}

}  // namespace bfs
