#ifndef BFS_MBIST_REFERENCE_H
#define BFS_MBIST_REFERENCE_H

#include <cstdint>
#include <sstream>
#include <string>
#include <vector>

// Reference of the march order and of the fail log, written from the memory BIST section of
// the interface specification.

namespace mbist_reference {

constexpr unsigned kLogEntries = 8;

enum Algorithm { kMatsPlus = 0, kMarchCMinus = 1, kMarchSs = 2, kProgrammed = 3 };

// march notation: u or d, then the operations w0, w1, r0, r1 (codes 0 to 3)
struct Element {
  bool down = false;
  std::vector<unsigned> ops;
};

std::vector<Element> parse_march(const std::string& text) {
  std::vector<Element> elements;
  Element element;
  for (std::size_t i = 0; i < text.size(); ++i) {
    const char c = text[i];
    if (c == 'u' || c == 'd') {
      element = Element{c == 'd', {}};
    } else if (c == 'w' || c == 'r') {
      element.ops.push_back((c == 'r' ? 2u : 0u) + unsigned(text[i + 1] - '0'));
      ++i;
    } else if (c == ')') {
      elements.push_back(element);
    }
  }
  return elements;
}

std::vector<Element> builtin(unsigned algorithm) {
  switch (algorithm) {
    case kMatsPlus: return parse_march("u(w0); u(r0,w1); d(r1,w0)");
    case kMarchCMinus: return parse_march("u(w0); u(r0,w1); u(r1,w0); d(r0,w1); d(r1,w0); u(r0)");
    default:
      return parse_march(
          "u(w0); u(r0,r0,w0,r0,w1); u(r1,r1,w1,r1,w0); d(r0,r0,w0,r0,w1); d(r1,r1,w1,r1,w0); u(r0)");
  }
}

struct MarchOp {
  unsigned addr;
  unsigned element;
  unsigned index;
  unsigned background;
  bool read;
  bool invert;
};

// every background of the mask in code order, every element, every address, every operation
std::vector<MarchOp> march_reference(const std::vector<Element>& elements, unsigned backgrounds, unsigned bits) {
  std::vector<MarchOp> ops;
  const unsigned words = 1u << bits;
  for (unsigned bg = 0; bg < 4; ++bg) {
    if (!((backgrounds >> bg) & 1)) continue;
    for (unsigned e = 0; e < elements.size(); ++e) {
      for (unsigned i = 0; i < words; ++i) {
        const unsigned addr = elements[e].down ? words - 1 - i : i;
        for (unsigned k = 0; k < elements[e].ops.size(); ++k) {
          const unsigned op = elements[e].ops[k];
          ops.push_back({addr, e, k, bg, op >= 2, (op & 1) != 0});
        }
      }
    }
  }
  return ops;
}

// background bit of physical row r and column c
unsigned background_bit(unsigned bg, unsigned row, unsigned column) {
  switch (bg) {
    case 0: return 0;
    case 1: return (row + column) % 2;
    case 2: return row % 2;
    default: return column % 2;
  }
}

// geometry of one memory as its collar sees it
struct Shape {
  unsigned bits;
  unsigned width;
  unsigned col_mux;
};

uint64_t background_word(const Shape& shape, unsigned bg, unsigned addr, bool invert) {
  const unsigned row = addr / shape.col_mux;
  uint64_t word = 0;
  for (unsigned b = 0; b < shape.width; ++b) {
    const unsigned column = b * shape.col_mux + addr % shape.col_mux;
    word |= uint64_t(background_bit(bg, row, column) ^ unsigned(invert)) << b;
  }
  return word;
}

// a bit of the main array stuck at a value; addr -1 means every word
struct Stuck {
  unsigned mem;
  int addr;
  unsigned bit;
  unsigned value;
};

uint64_t apply_stuck(const std::vector<Stuck>& stuck, unsigned m, unsigned addr, uint64_t word) {
  for (const Stuck& s : stuck) {
    if (s.mem != m || (s.addr >= 0 && unsigned(s.addr) != addr)) continue;
    word = (word & ~(1ULL << s.bit)) | (uint64_t(s.value) << s.bit);
  }
  return word;
}

unsigned lowest_bit(uint64_t v) {
  unsigned b = 0;
  while (!((v >> b) & 1)) ++b;
  return b;
}

unsigned ones(uint64_t v) {
  unsigned n = 0;
  for (; v; v &= v - 1) ++n;
  return n;
}

struct LogEntry {
  unsigned addr = 0, mem = 0, element = 0, op = 0, invert = 0, background = 0, bit = 0, multi = 0, round = 0,
           verify = 0;
  bool operator==(const LogEntry& o) const {
    return addr == o.addr && mem == o.mem && element == o.element && op == o.op && invert == o.invert &&
           background == o.background && bit == o.bit && multi == o.multi && round == o.round &&
           verify == o.verify;
  }
  std::string text() const {
    std::ostringstream s;
    s << "addr " << addr << " mem " << mem << " element " << element << " op " << op << " inv " << invert
      << " bg " << background << " bit " << bit << " multi " << multi << " round " << round << " verify "
      << verify;
    return s.str();
  }
};

struct FailReference {
  std::vector<LogEntry> log;
  uint64_t total = 0;
  unsigned failed = 0;
};

// fails of a run in return order: by read, then by memory; a read above a memory's depth is ignored
FailReference fail_reference(const std::vector<MarchOp>& ops, unsigned memories, const std::vector<Shape>& shapes,
                             const std::vector<Stuck>& stuck) {
  FailReference r;
  for (const MarchOp& op : ops) {
    if (!op.read) continue;
    for (unsigned m = 0; m < shapes.size(); ++m) {
      if (!((memories >> m) & 1) || op.addr >= (1u << shapes[m].bits)) continue;
      const uint64_t expected = background_word(shapes[m], op.background, op.addr, op.invert);
      const uint64_t diff = expected ^ apply_stuck(stuck, m, op.addr, expected);
      if (!diff) continue;
      r.total++;
      r.failed |= 1u << m;
      if (r.log.size() < kLogEntries) {
        LogEntry e;
        e.addr = op.addr;
        e.mem = m;
        e.element = op.element;
        e.op = op.index;
        e.invert = op.invert;
        e.background = op.background;
        e.bit = lowest_bit(diff);
        e.multi = ones(diff) > 1;
        r.log.push_back(e);
      }
    }
  }
  return r;
}

}  // namespace mbist_reference

#endif
