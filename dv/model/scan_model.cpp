#include "scan_model.h"

#include <openssl/evp.h>

#include <stdexcept>

namespace bfs {

Gf2Row::Gf2Row(size_t width) : width_(width), words_((width + 63) / 64, 0) {}

void Gf2Row::set(size_t index, bool value) {
  uint64_t bit = uint64_t{1} << (index & 63);
  if (value) {
    words_[index >> 6] |= bit;
  } else {
    words_[index >> 6] &= ~bit;
  }
}

void Gf2Row::clear() {
  for (auto &word : words_) word = 0;
}

Gf2Row &Gf2Row::operator^=(const Gf2Row &other) {
  for (size_t i = 0; i < words_.size(); ++i) words_[i] ^= other.words_[i];
  return *this;
}

bool Gf2Row::any() const {
  for (auto word : words_) {
    if (word) return true;
  }
  return false;
}

long Gf2Row::lowest() const {
  for (size_t i = 0; i < words_.size(); ++i) {
    if (words_[i]) return static_cast<long>(i * 64 + __builtin_ctzll(words_[i]));
  }
  return -1;
}

bool Gf2Row::evaluate(const Bits &assignment) const {
  bool value = false;
  for (size_t i = 0; i < width_; ++i) {
    if (get(i) && assignment[i]) value = !value;
  }
  return value;
}

ScanModel::ScanModel(const ScanConfig &config) : config_(config) {
  if (config.num_channels == 0 || config.num_chains % config.num_channels != 0) {
    throw std::invalid_argument("NUM_CHANNELS must divide NUM_CHAINS");
  }
  taps_.resize(config.num_chains);
  unsigned chain = 0;
  for (unsigned g1 = 1; g1 < kRingWidth; ++g1) {
    for (unsigned g2 = 1; g1 + g2 < kRingWidth; ++g2) {
      const unsigned g3 = kRingWidth - g1 - g2;
      if (chain >= config.num_chains || !(g1 < g2 && g1 < g3 && g2 != g3)) continue;
      const unsigned a = (35 * chain) % kRingWidth;
      taps_[chain] = {a, (a + g1) % kRingWidth, (a + g1 + g2) % kRingWidth};
      ++chain;
    }
  }
  if (chain != config.num_chains) throw std::invalid_argument("too many chains for the phase shifter");
}

unsigned ScanModel::injector(unsigned channel) const {
  return (kRingWidth * channel) / config_.num_channels;
}

uint64_t ScanModel::injection(const Bits &channel_bits) const {
  uint64_t value = 0;
  for (unsigned channel = 0; channel < config_.num_channels; ++channel) {
    if (channel_bits[channel] & 1) value ^= uint64_t{1} << injector(channel);
  }
  return value;
}

uint64_t ScanModel::ring_step(uint64_t ring, uint64_t injection) {
  uint64_t feedback = (ring >> 63) ? kRingPoly : 0;
  return (ring << 1) ^ feedback ^ injection;
}

Bits ScanModel::step(const Bits &channel_bits) {
  ring_ = ring_step(ring_, injection(channel_bits));
  return phase_shift(ring_);
}

std::array<unsigned, 3> ScanModel::phase_taps(unsigned chain) const { return taps_[chain]; }

Bits ScanModel::phase_shift(uint64_t ring) const {
  Bits chains(config_.num_chains);
  for (unsigned chain = 0; chain < config_.num_chains; ++chain) {
    const auto &tap = taps_[chain];
    chains[chain] = ((ring >> tap[0]) ^ (ring >> tap[1]) ^ (ring >> tap[2])) & 1;
  }
  return chains;
}

Bits ScanModel::mask_from_ticks(const std::vector<Bits> &mask_ticks) const {
  Bits mask(config_.num_chains, 0);
  for (size_t tick = 0; tick < mask_ticks.size(); ++tick) {
    for (unsigned channel = 0; channel < config_.num_channels; ++channel) {
      size_t index = tick * config_.num_channels + channel;
      if (index < mask.size()) mask[index] = mask_ticks[tick][channel] & 1;
    }
  }
  return mask;
}

Bits ScanModel::compact(const Bits &chain_out, const Bits &mask) const {
  Bits channels(config_.num_channels, 0);
  for (unsigned chain = 0; chain < config_.num_chains; ++chain) {
    channels[chain % config_.num_channels] ^= chain_out[chain] & ~mask[chain] & 1;
  }
  return channels;
}

Bits ScanModel::stitch_in(const Bits &channel_bits, const Bits &chain_out) const {
  Bits chain_in(config_.num_chains);
  for (unsigned chain = 0; chain < config_.num_chains; ++chain) {
    if (chain < config_.num_channels) {
      chain_in[chain] = channel_bits[chain] & 1;
    } else {
      chain_in[chain] = chain_out[chain - config_.num_channels] & 1;
    }
  }
  return chain_in;
}

Bits ScanModel::stitch_out(const Bits &chain_out) const {
  Bits scan_out(config_.num_channels);
  unsigned last = config_.num_chains - config_.num_channels;
  for (unsigned channel = 0; channel < config_.num_channels; ++channel) {
    scan_out[channel] = chain_out[last + channel] & 1;
  }
  return scan_out;
}

uint64_t ScanModel::misr_fold(uint64_t misr, const Bits &chain_out, const Bits &mask) {
  uint64_t fold = 0;
  for (size_t chain = 0; chain < chain_out.size(); ++chain) {
    if (chain_out[chain] & ~mask[chain] & 1) fold ^= uint64_t{1} << (chain % kRingWidth);
  }
  return ring_step(misr, 0) ^ fold;
}

LinearRing::LinearRing(const ScanModel &model, size_t ticks)
    : model_(model), ticks_(ticks), variables_(ticks * model.num_channels()) {
  reset();
}

void LinearRing::reset() {
  tick_ = 0;
  ring_.assign(ScanModel::kRingWidth, Gf2Row(variables_));
}

void LinearRing::step() {
  if (tick_ >= ticks_) throw std::out_of_range("linear ring ran past its variables");
  std::vector<Gf2Row> next(ScanModel::kRingWidth);
  const Gf2Row &top = ring_[ScanModel::kRingWidth - 1];
  next[0] = top;
  for (unsigned i = 1; i < ScanModel::kRingWidth; ++i) {
    next[i] = ring_[i - 1];
    if ((ScanModel::kRingPoly >> i) & 1) next[i] ^= top;
  }
  for (unsigned channel = 0; channel < model_.num_channels(); ++channel) {
    next[model_.injector(channel)].flip(variable(tick_, channel));
  }
  ring_.swap(next);
  ++tick_;
}

Gf2Row LinearRing::chain_input(unsigned chain) const {
  auto taps = model_.phase_taps(chain);
  Gf2Row row = ring_[taps[0]];
  row ^= ring_[taps[1]];
  row ^= ring_[taps[2]];
  return row;
}

Keystream::Keystream(const AesKey &key) : key_(key) {}

AesBlock Keystream::counter_block(uint8_t stream, uint64_t counter) {
  AesBlock block{};
  block[0] = stream;
  for (unsigned i = 0; i < 8; ++i) block[15 - i] = static_cast<uint8_t>(counter >> (8 * i));
  return block;
}

AesBlock Keystream::block(uint8_t stream, uint64_t counter) const {
  if (stream == cached_stream_ && counter == cached_counter_) return cached_block_;

  AesBlock input = counter_block(stream, counter);
  AesBlock output{};
  EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();
  int length = 0;
  bool ok = context != nullptr &&
            EVP_EncryptInit_ex(context, EVP_aes_128_ecb(), nullptr, key_.data(), nullptr) == 1 &&
            EVP_CIPHER_CTX_set_padding(context, 0) == 1 &&
            EVP_EncryptUpdate(context, output.data(), &length, input.data(), 16) == 1 &&
            length == 16;
  EVP_CIPHER_CTX_free(context);
  if (!ok) throw std::runtime_error("AES-128 encryption failed in libcrypto");

  cached_stream_ = stream;
  cached_counter_ = counter;
  cached_block_ = output;
  return output;
}

bool Keystream::bit(uint8_t stream, uint64_t index) const {
  AesBlock data = block(stream, index / 128);
  unsigned offset = index % 128;
  return (data[offset / 8] >> (7 - offset % 8)) & 1;
}

Scrambler::Scrambler(const ScanModel &model, const AesKey &session_key)
    : model_(model), keystream_(session_key), stages_(0) {
  while ((1u << stages_) < model.num_chains()) ++stages_;
}

bool Scrambler::in_bit(uint64_t tick, unsigned channel) const {
  return keystream_.bit(0, 2 * model_.num_channels() * tick + channel);
}

bool Scrambler::out_bit(uint64_t tick, unsigned channel) const {
  return keystream_.bit(0, 2 * model_.num_channels() * tick + model_.num_channels() + channel);
}

Bits Scrambler::scramble_in(uint64_t tick, const Bits &scan_in) const {
  Bits result(model_.num_channels());
  for (unsigned channel = 0; channel < model_.num_channels(); ++channel) {
    result[channel] = (scan_in[channel] & 1) ^ in_bit(tick, channel);
  }
  return result;
}

Bits Scrambler::scramble_out(uint64_t tick, const Bits &scan_out) const {
  Bits result(model_.num_channels());
  for (unsigned channel = 0; channel < model_.num_channels(); ++channel) {
    result[channel] = (scan_out[channel] & 1) ^ out_bit(tick, channel);
  }
  return result;
}

uint64_t Scrambler::bits_per_pattern() const {
  return uint64_t{model_.num_chains() / 2} * stages_;
}

bool Scrambler::switch_bit(uint64_t pattern, unsigned stage, unsigned index) const {
  uint64_t position =
      pattern * bits_per_pattern() + uint64_t{stage} * (model_.num_chains() / 2) + index;
  return keystream_.bit(1, position);
}

std::vector<unsigned> Scrambler::butterfly_map(uint64_t pattern) const {
  std::vector<unsigned> map(model_.num_chains());
  for (unsigned i = 0; i < map.size(); ++i) map[i] = i;
  for (unsigned stage = 0; stage < stages_; ++stage) {
    unsigned span = 1u << stage;
    unsigned k = 0;
    for (unsigned i = 0; i < model_.num_chains(); ++i) {
      if (i & span) continue;
      if (switch_bit(pattern, stage, k)) std::swap(map[i], map[i + span]);
      ++k;
    }
  }
  return map;
}

Bits Scrambler::permute(uint64_t pattern, const Bits &chain_inputs) const {
  const std::vector<unsigned> map = butterfly_map(pattern);
  Bits result(chain_inputs.size());
  for (unsigned i = 0; i < map.size(); ++i) result[i] = chain_inputs[map[i]];
  return result;
}

ScrambleSession::ScrambleSession(const ScanConfig &config) : model_(config) {}

void ScrambleSession::start(const AesKey &session_key) {
  key_ = session_key;
  scrambler_ = std::make_unique<Scrambler>(model_, session_key);
  tick_ = 0;
  patterns_ = 0;
  map_pattern_ = ~uint64_t{0};
}

void ScrambleSession::clear() {
  key_ = AesKey{};
  scrambler_.reset();
  tick_ = 0;
  patterns_ = 0;
  map_pattern_ = ~uint64_t{0};
}

Bits ScrambleSession::in_mask() const {
  Bits mask(model_.num_channels(), 0);
  for (unsigned channel = 0; scrambler_ && channel < mask.size(); ++channel)
    mask[channel] = scrambler_->in_bit(tick_, channel);
  return mask;
}

Bits ScrambleSession::out_mask() const {
  Bits mask(model_.num_channels(), 0);
  for (unsigned channel = 0; scrambler_ && channel < mask.size(); ++channel)
    mask[channel] = scrambler_->out_bit(tick_, channel);
  return mask;
}

const std::vector<unsigned> &ScrambleSession::butterfly(uint64_t pattern) {
  if (!scrambler_) throw std::logic_error("butterfly without a session key");
  if (pattern != map_pattern_) {
    map_ = scrambler_->butterfly_map(pattern);
    map_pattern_ = pattern;
  }
  return map_;
}

}  // namespace bfs
