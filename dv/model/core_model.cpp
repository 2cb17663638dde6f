#include "core_model.h"

#include <algorithm>
#include <stdexcept>

namespace bfs {

namespace {

enum State : unsigned { kIdle = 0, kMultiply = 1, kAccumulate = 2, kCheck = 3 };

constexpr uint32_t kCrcPoly = 0x04C11DB7;

uint64_t read_bits(const std::vector<uint64_t> &words, unsigned offset, unsigned width) {
  const unsigned word = offset >> 6;
  const unsigned bit = offset & 63;
  uint64_t value = words[word] >> bit;
  if (bit && word + 1 < words.size()) value |= words[word + 1] << (64 - bit);
  return width == 64 ? value : value & ((uint64_t{1} << width) - 1);
}

void write_bits(std::vector<uint64_t> &words, unsigned offset, unsigned width, uint64_t value) {
  const uint64_t mask = width == 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  value &= mask;
  const unsigned word = offset >> 6;
  const unsigned bit = offset & 63;
  words[word] = (words[word] & ~(mask << bit)) | (value << bit);
  if (bit && bit + width > 64) {
    const unsigned spill = 64 - bit;
    words[word + 1] = (words[word + 1] & ~(mask >> spill)) | (value >> spill);
  }
}

// dst[offset + i] = src[i] for i below length, the two ranges apart
void copy_bits(std::vector<uint64_t> &words, unsigned offset, unsigned length) {
  for (unsigned done = 0; done < length; done += 64) {
    const unsigned width = std::min(64u, length - done);
    write_bits(words, offset + done, width, read_bits(words, done, width));
  }
}

uint32_t crc_word(uint32_t crc, uint32_t data) {
  for (int bit = 31; bit >= 0; bit--) {
    const bool feedback = ((crc >> 31) ^ (data >> bit)) & 1;
    crc <<= 1;
    if (feedback) crc ^= kCrcPoly;
  }
  return crc;
}

}  // namespace

CoreModel::CoreModel(unsigned num_chains, unsigned chain_length)
    : num_chains_(num_chains),
      chain_length_(chain_length),
      cells_(num_chains * chain_length),
      words_((num_chains * chain_length + 63) / 64) {
  if (cells_ <= kMissionBits || num_chains % kGroups != 0 || chain_length < 2)
    throw std::invalid_argument("sample core too small for its mission flops");
  cells_q_.assign(words_, 0);
  stuck_mask_.assign(words_, 0);
  stuck_value_.assign(words_, 0);
  unknown_.assign(words_, 0);
  scratch_.assign(words_, 0);
  replica_.assign(words_ + 2, 0);
  // chain j is in group j mod 4, and cell index p x NUM_CHAINS + j keeps that residue
  for (unsigned g = 0; g < kGroups; g++) {
    group_mask_[g].assign(words_, 0);
    for (unsigned i = g; i < cells_; i += kGroups) group_mask_[g][i >> 6] |= uint64_t{1} << (i & 63);
  }
}

void CoreModel::reset() {
  std::fill(cells_q_.begin(), cells_q_.end(), 0);
  std::fill(unknown_.begin(), unknown_.end(), 0);
  any_unknown_ = false;
}

void CoreModel::set_unknown() {
  std::fill(unknown_.begin(), unknown_.end(), ~uint64_t{0});
  if (cells_ & 63) unknown_[words_ - 1] &= (uint64_t{1} << (cells_ & 63)) - 1;
  any_unknown_ = true;
}

void CoreModel::update_any_unknown() {
  any_unknown_ = false;
  for (uint64_t word : unknown_)
    if (word) any_unknown_ = true;
}

bool CoreModel::field_unknown(unsigned low, unsigned width) const {
  return any_unknown_ && read_bits(unknown_, low, width) != 0;
}

Bits CoreModel::chain_out_unknown() const {
  Bits out(num_chains_, 0);
  if (!any_unknown_) return out;
  const unsigned base = (chain_length_ - 1) * num_chains_;
  for (unsigned j = 0; j < num_chains_; j++) out[j] = cell_unknown(base + j);
  return out;
}

void CoreModel::set_stuck(const Bits &mask, const Bits &value) {
  std::fill(stuck_mask_.begin(), stuck_mask_.end(), 0);
  std::fill(stuck_value_.begin(), stuck_value_.end(), 0);
  const unsigned base = (chain_length_ / 2) * num_chains_;
  for (unsigned j = 0; j < num_chains_ && j < mask.size(); j++) {
    if (!(mask[j] & 1)) continue;
    const unsigned i = base + j;
    stuck_mask_[i >> 6] |= uint64_t{1} << (i & 63);
    if (j < value.size() && (value[j] & 1)) stuck_value_[i >> 6] |= uint64_t{1} << (i & 63);
  }
}

uint64_t CoreModel::field(unsigned low, unsigned width) const { return read_bits(cells_q_, low, width); }

bool CoreModel::any() const {
  for (uint64_t word : cells_q_)
    if (word) return true;
  return false;
}

Bits CoreModel::chain_out() const {
  Bits out(num_chains_);
  const unsigned base = (chain_length_ - 1) * num_chains_;
  for (unsigned j = 0; j < num_chains_; j++) out[j] = cell(base + j);
  return out;
}

bool CoreModel::mission_ready(bool quiesce_req) const {
  return field(kState, 3) == kIdle && !quiesce_req && !quiesce_ack();
}

void CoreModel::shift_next(const Bits &chain_in, Words &next) const {
  // every cell takes the one below it in its chain, cell 0 takes chain_in
  const unsigned word_shift = num_chains_ >> 6;
  const unsigned bit_shift = num_chains_ & 63;
  for (unsigned w = words_; w-- > 0;) {
    uint64_t value = 0;
    if (w >= word_shift) {
      value = cells_q_[w - word_shift] << bit_shift;
      if (bit_shift && w > word_shift) value |= cells_q_[w - word_shift - 1] >> (64 - bit_shift);
    }
    next[w] = value;
  }
  for (unsigned j = 0; j < num_chains_; j++)
    if (chain_in[j] & 1) next[j >> 6] |= uint64_t{1} << (j & 63);
  if (cells_ & 63) next[words_ - 1] &= (uint64_t{1} << (cells_ & 63)) - 1;
  for (unsigned w = 0; w < words_; w++) next[w] = (next[w] & ~stuck_mask_[w]) | (stuck_value_[w] & stuck_mask_[w]);
}

void CoreModel::shift_unknown_next(const Bits &chain_in_unknown, Words &next) const {
  const unsigned word_shift = num_chains_ >> 6;
  const unsigned bit_shift = num_chains_ & 63;
  for (unsigned w = words_; w-- > 0;) {
    uint64_t value = 0;
    if (w >= word_shift) {
      value = unknown_[w - word_shift] << bit_shift;
      if (bit_shift && w > word_shift) value |= unknown_[w - word_shift - 1] >> (64 - bit_shift);
    }
    next[w] = value;
  }
  for (unsigned j = 0; j < num_chains_ && j < chain_in_unknown.size(); j++)
    if (chain_in_unknown[j] & 1) next[j >> 6] |= uint64_t{1} << (j & 63);
  if (cells_ & 63) next[words_ - 1] &= (uint64_t{1} << (cells_ & 63)) - 1;
  for (unsigned w = 0; w < words_; w++) next[w] &= ~stuck_mask_[w];
}

void CoreModel::capture_next(const Inputs &in, Words &next) const {
  // fillers: d[k] = q[k-1] ^ (q[k] & hold) ^ (mix & ~gate), where hold, mix and gate
  // repeat the mission bits from cell 0 with offsets 0, 1 and 3
  std::fill(replica_.begin(), replica_.end(), 0);
  for (unsigned done = 0; done < kMissionBits; done += 64) {
    const unsigned width = std::min(64u, kMissionBits - done);
    write_bits(replica_, done, width, read_bits(cells_q_, done, width));
  }
  const unsigned replica_bits = cells_ + 3;
  for (unsigned filled = kMissionBits; filled < replica_bits; filled *= 2)
    copy_bits(replica_, filled, std::min(filled, replica_bits - filled));
  for (unsigned w = 0; w < words_; w++) {
    const uint64_t below = (cells_q_[w] << 1) | (w ? cells_q_[w - 1] >> 63 : 0);
    const uint64_t hold = replica_[w];
    const uint64_t mix = (replica_[w] >> 1) | (replica_[w + 1] << 63);
    const uint64_t gate = (replica_[w] >> 3) | (replica_[w + 1] << 61);
    next[w] = below ^ (cells_q_[w] & hold) ^ (mix & ~gate);
  }

  // mission flops
  const unsigned state = unsigned(field(kState, 3));
  uint32_t operand = uint32_t(field(kOperand, 32));
  uint32_t product = uint32_t(field(kProduct, 32));
  uint32_t accum = uint32_t(field(kAccum, 32));
  uint32_t crc = uint32_t(field(kCrc, 32));
  uint64_t secret_low = field(kSecret, 64);
  uint64_t secret_high = field(kSecret + 64, 64);
  unsigned count = unsigned(field(kCount, 8));
  bool match = cell(kMatch);
  bool above = cell(kAbove);
  uint32_t result = uint32_t(field(kResult, 32));
  bool result_valid = false;
  unsigned next_state = state;

  const unsigned key_index = count & 3;
  const uint32_t key_word = uint32_t(field(kSecret + 32 * key_index, 32));
  const bool accept = in.mission_valid && mission_ready(in.quiesce_req);
  switch (state) {
    case kIdle:
      if (accept && in.secret_load) {
        secret_low = uint64_t(in.secret_data[1]) << 32 | in.secret_data[0];
        secret_high = uint64_t(in.secret_data[3]) << 32 | in.secret_data[2];
      } else if (accept) {
        operand = in.mission_data;
        next_state = kMultiply;
      }
      break;
    case kMultiply: {
      const uint32_t multiplicand = operand & 0xFFFF;
      const uint32_t multiplier = (operand >> 16) ^ (key_word & 0xFFFF);
      product = multiplicand * multiplier;
      crc = crc_word(crc, operand ^ key_word);
      next_state = kAccumulate;
      break;
    }
    case kAccumulate:
      accum = accum + product;
      next_state = kCheck;
      break;
    case kCheck: {
      const bool is_above = accum > key_word;
      const bool is_match = (crc & 0xFF) == (key_word >> 24);
      above = is_above;
      match = is_match;
      result = accum ^ ((crc << 16) | (crc >> 16)) ^ (uint32_t(is_above) << 1 | uint32_t(is_match));
      count = (count + 1) & 0xFF;
      result_valid = true;
      next_state = kIdle;
      break;
    }
    default:
      next_state = kIdle;
      break;
  }
  const bool ack = in.quiesce_req && state == kIdle;

  write_bits(next, kState, 3, next_state);
  write_bits(next, kOperand, 32, operand);
  write_bits(next, kProduct, 32, product);
  write_bits(next, kAccum, 32, accum);
  write_bits(next, kCrc, 32, crc);
  write_bits(next, kSecret, 64, secret_low);
  write_bits(next, kSecret + 64, 64, secret_high);
  write_bits(next, kCount, 8, count);
  write_bits(next, kMatch, 1, match);
  write_bits(next, kAbove, 1, above);
  write_bits(next, kResult, 32, result);
  write_bits(next, kResultValid, 1, result_valid);
  write_bits(next, kQuiesceAck, 1, ack);
  if (cells_ & 63) next[words_ - 1] &= (uint64_t{1} << (cells_ & 63)) - 1;
}

void CoreModel::merge(const Words &next, unsigned clock_enable) {
  if ((clock_enable & 0xF) == 0xF) {
    std::copy(next.begin(), next.end(), cells_q_.begin());
    return;
  }
  for (unsigned w = 0; w < words_; w++) {
    uint64_t enable = 0;
    for (unsigned g = 0; g < kGroups; g++)
      if ((clock_enable >> g) & 1) enable |= group_mask_[g][w];
    cells_q_[w] = (next[w] & enable) | (cells_q_[w] & ~enable);
  }
}

void CoreModel::merge_unknown(const Words &next, unsigned clock_enable) {
  for (unsigned w = 0; w < words_; w++) {
    uint64_t enable = 0;
    for (unsigned g = 0; g < kGroups; g++)
      if ((clock_enable >> g) & 1) enable |= group_mask_[g][w];
    unknown_[w] = (next[w] & enable) | (unknown_[w] & ~enable);
  }
  update_any_unknown();
}

void CoreModel::clock(const Inputs &inputs) {
  if (inputs.clock_unknown) {
    set_unknown();
    return;
  }
  if ((inputs.clock_enable & 0xF) == 0) return;
  bool chain_in_unknown = false;
  for (auto b : inputs.chain_in_unknown)
    if (b) chain_in_unknown = true;
  if (inputs.scan_enable) {
    if (any_unknown_ || chain_in_unknown) {
      shift_unknown_next(inputs.chain_in_unknown, scratch_);
      merge_unknown(scratch_, inputs.clock_enable);
    }
    shift_next(inputs.chain_in, scratch_);
  } else {
    if (any_unknown_ || (inputs.inputs_unknown && !inputs.quiesce_req)) {
      std::fill(scratch_.begin(), scratch_.end(), ~uint64_t{0});
      merge_unknown(scratch_, inputs.clock_enable);
    }
    capture_next(inputs, scratch_);
  }
  merge(scratch_, inputs.clock_enable);
}

void CoreModel::shift(const Bits &chain_in) {
  Inputs inputs;
  inputs.scan_enable = true;
  inputs.clock_enable = 0xF;
  inputs.chain_in = chain_in;
  clock(inputs);
}

void CoreModel::pulse(unsigned clock_enable) {
  Inputs inputs;
  inputs.clock_enable = clock_enable;
  inputs.quiesce_req = true;
  clock(inputs);
}

}  // namespace bfs
