#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <memory>
#include <vector>

namespace bfs {

// one bit per element, 0 or 1
using Bits = std::vector<uint8_t>;
using AesKey = std::array<uint8_t, 16>;
using AesBlock = std::array<uint8_t, 16>;

struct ScanConfig {
  unsigned num_chains = 256;
  unsigned num_channels = 8;
};

// dense row over GF(2)
class Gf2Row {
 public:
  Gf2Row() = default;
  explicit Gf2Row(size_t width);

  size_t width() const { return width_; }
  bool get(size_t index) const { return (words_[index >> 6] >> (index & 63)) & 1; }
  void set(size_t index, bool value = true);
  void flip(size_t index) { words_[index >> 6] ^= uint64_t{1} << (index & 63); }
  void clear();
  Gf2Row &operator^=(const Gf2Row &other);
  bool any() const;
  // lowest set column, or -1 when the row is zero
  long lowest() const;
  // value of the combination under an assignment of every variable
  bool evaluate(const Bits &assignment) const;

  const std::vector<uint64_t> &words() const { return words_; }
  std::vector<uint64_t> &words() { return words_; }

 private:
  size_t width_ = 0;
  std::vector<uint64_t> words_;
};

class ScanModel {
 public:
  static constexpr unsigned kRingWidth = 64;
  // x^64 + x^4 + x^3 + x + 1 without the x^64 term
  static constexpr uint64_t kRingPoly = 0x1B;

  explicit ScanModel(const ScanConfig &config);

  const ScanConfig &config() const { return config_; }
  unsigned num_chains() const { return config_.num_chains; }
  unsigned num_channels() const { return config_.num_channels; }
  // M, also the mask ticks and the stitch length
  unsigned chains_per_channel() const { return config_.num_chains / config_.num_channels; }

  // ring generator
  void reset_pattern() { ring_ = 0; }
  uint64_t ring() const { return ring_; }
  void set_ring(uint64_t value) { ring_ = value; }
  unsigned injector(unsigned channel) const;
  uint64_t injection(const Bits &channel_bits) const;
  static uint64_t ring_step(uint64_t ring, uint64_t injection);
  // steps the ring with the channel bits injected and returns the phase
  // shifter outputs of the new state
  Bits step(const Bits &channel_bits);

  // phase shifter
  std::array<unsigned, 3> phase_taps(unsigned chain) const;
  Bits phase_shift(uint64_t ring) const;
  Bits phase_shift() const { return phase_shift(ring_); }

  // x-mask and compactor; a set mask bit blocks its chain
  Bits mask_from_ticks(const std::vector<Bits> &mask_ticks) const;
  Bits compact(const Bits &chain_out, const Bits &mask) const;

  // full-scan stitch
  unsigned stitch_channel(unsigned chain) const { return chain % config_.num_channels; }
  unsigned stitch_rank(unsigned chain) const { return chain / config_.num_channels; }
  // chain_in of every chain for one tick; the channel bits are those of the
  // stitch pipeline flops, that is the pins of the tick before
  Bits stitch_in(const Bits &channel_bits, const Bits &chain_out) const;
  Bits stitch_out(const Bits &chain_out) const;

  // lbist
  static uint64_t prpg_step(uint64_t prpg) { return ring_step(prpg, 0); }
  // one shift: chain j lands on bit j mod 64, mask as for the compactor
  static uint64_t misr_fold(uint64_t misr, const Bits &chain_out, const Bits &mask);

 private:
  ScanConfig config_;
  uint64_t ring_ = 0;
  std::vector<std::array<unsigned, 3>> taps_;
};

// ring generator over GF(2): variable tick x NUM_CHANNELS + c is the bit of
// channel c injected at ring step `tick` since the pattern start
class LinearRing {
 public:
  LinearRing(const ScanModel &model, size_t ticks);

  size_t variables() const { return variables_; }
  size_t variable(size_t tick, unsigned channel) const {
    return tick * model_.num_channels() + channel;
  }
  void reset();
  void step();
  size_t tick() const { return tick_; }
  const Gf2Row &ring_bit(unsigned index) const { return ring_[index]; }
  Gf2Row chain_input(unsigned chain) const;

 private:
  const ScanModel &model_;
  size_t ticks_;
  size_t variables_;
  size_t tick_ = 0;
  std::vector<Gf2Row> ring_;
};

// AES-128-CTR keystream of the scrambler
class Keystream {
 public:
  explicit Keystream(const AesKey &key);

  static AesBlock counter_block(uint8_t stream, uint64_t counter);
  AesBlock block(uint8_t stream, uint64_t counter) const;
  bool bit(uint8_t stream, uint64_t index) const;

 private:
  AesKey key_;
  mutable uint8_t cached_stream_ = 0xFF;
  mutable uint64_t cached_counter_ = 0;
  mutable AesBlock cached_block_{};
};

class Scrambler {
 public:
  Scrambler(const ScanModel &model, const AesKey &session_key);

  // stream 0, t counts strobed ticks since the key was committed
  bool in_bit(uint64_t tick, unsigned channel) const;
  bool out_bit(uint64_t tick, unsigned channel) const;
  Bits scramble_in(uint64_t tick, const Bits &scan_in) const;
  Bits scramble_out(uint64_t tick, const Bits &scan_out) const;

  // stream 1, butterfly control of pattern p
  unsigned stages() const { return stages_; }
  uint64_t bits_per_pattern() const;
  bool switch_bit(uint64_t pattern, unsigned stage, unsigned index) const;
  // chain i of pattern p takes phase shifter output map[i]
  std::vector<unsigned> butterfly_map(uint64_t pattern) const;
  Bits permute(uint64_t pattern, const Bits &chain_inputs) const;

 private:
  const ScanModel &model_;
  Keystream keystream_;
  unsigned stages_;
};

// Keystream position of one grant. The tick counter t runs over every strobed
// tick of the grant, in either scan mode, and the pattern counter p over the
// compressed-scan patterns only. Both continue across the transitions of the
// grant and restart at zero only with the key of a new grant.
class ScrambleSession {
 public:
  explicit ScrambleSession(const ScanConfig &config);
  ScrambleSession(const ScrambleSession &) = delete;
  ScrambleSession &operator=(const ScrambleSession &) = delete;

  // first commit under a new grant
  void start(const AesKey &session_key);
  // grant ended with the pins closed, or rst_n
  void clear();
  bool keyed() const { return scrambler_ != nullptr; }
  const AesKey &key() const { return key_; }
  uint64_t tick() const { return tick_; }
  uint64_t patterns() const { return patterns_; }
  const Scrambler &scrambler() const { return *scrambler_; }

  // stream 0 of the current tick, then the step to the next one
  Bits in_mask() const;
  Bits out_mask() const;
  void next_tick() { tick_++; }
  // first tick of a compressed pattern, returns the p of that pattern
  uint64_t begin_compressed_pattern() { return patterns_++; }
  // permutation of pattern p, kept for the pattern in use
  const std::vector<unsigned> &butterfly(uint64_t pattern);

 private:
  ScanModel model_;
  AesKey key_{};
  std::unique_ptr<Scrambler> scrambler_;
  uint64_t tick_ = 0;
  uint64_t patterns_ = 0;
  uint64_t map_pattern_ = ~uint64_t{0};
  std::vector<unsigned> map_;
};

}  // namespace bfs
