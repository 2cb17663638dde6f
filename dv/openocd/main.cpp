#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vbfs_top.h"
#include "remote_bitbang.h"
#include "verilated.h"

namespace {

constexpr uint64_t seed_entropy = 0xE27A0B1E5EED0001ull;
constexpr uint64_t seed_core_state = 0xC02E57A7E5EED002ull;
constexpr unsigned num_chains = 256;
constexpr unsigned max_chain_len = 1024;
constexpr unsigned capture_groups = 4;
constexpr unsigned num_cores = 4;
constexpr unsigned wir_width = 3;
// tck period of 12 clk cycles, about 37 MHz against 450 MHz
constexpr unsigned clk_per_pin_change = 6;
constexpr unsigned otp_read_latency = 8;
constexpr unsigned otp_program_latency = 32;
constexpr unsigned otp_max_outstanding = 4;
constexpr unsigned quiesce_ack_delay = 4;
constexpr uint64_t max_cycles = 400000000ull;

unsigned passed = 0;
unsigned failed = 0;

void check(bool ok, const std::string &what) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", what.c_str());
  }
}

uint64_t next_random(uint64_t &state) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

template <typename Wide>
bool wide_bit(const Wide &wide, unsigned index) {
  return (wide[index / 32] >> (index % 32)) & 1;
}

template <typename Wide>
void set_wide_bit(Wide &wide, unsigned index, bool value) {
  uint32_t mask = uint32_t{1} << (index % 32);
  wide[index / 32] = value ? (wide[index / 32] | mask) : (wide[index / 32] & ~mask);
}

struct OtpModel {
  std::vector<uint32_t> words = std::vector<uint32_t>(512, 0);
  struct Response {
    uint64_t due;
    uint32_t rdata;
  };
  std::deque<Response> pending;
  uint64_t last_due = 0;
  bool overfull = false;

  bool load(const std::string &path) {
    std::ifstream file(path);
    if (!file) return false;
    std::string line;
    while (std::getline(file, line)) {
      if (line.empty() || line[0] == '#') continue;
      std::istringstream fields(line);
      unsigned address = 0;
      uint32_t value = 0;
      if (!(fields >> std::hex >> address >> value) || address >= words.size()) return false;
      words[address] = value;
    }
    return true;
  }
};

struct CoreModel {
  std::vector<std::vector<uint8_t>> cells;
  std::vector<unsigned> head;

  explicit CoreModel(uint64_t seed) : cells(num_chains), head(num_chains, 0) {
    for (auto &chain : cells) {
      chain.resize(max_chain_len);
      for (auto &cell : chain) cell = next_random(seed) & 1;
    }
  }
  bool out(unsigned chain) const {
    return cells[chain][(head[chain] + max_chain_len - 1) % max_chain_len];
  }
  void shift(unsigned chain, bool in) {
    head[chain] = (head[chain] + max_chain_len - 1) % max_chain_len;
    cells[chain][head[chain]] = in;
  }
};

// The WIR daisy chain of the wrappers, from wsp_si through core 0 to the last core. The
// harness has no core complex, yet every session loads and reads back the instructions.
struct WirChain {
  std::vector<unsigned> shift_stage = std::vector<unsigned>(num_cores, 0);
  std::vector<unsigned> update_stage = std::vector<unsigned>(num_cores, 0);

  bool so() const { return shift_stage[num_cores - 1] & 1; }

  void reset() {
    shift_stage.assign(num_cores, 0);
    update_stage.assign(num_cores, 0);
  }

  void clock(bool select, bool shift, bool capture, bool update, bool si) {
    if (!select) return;
    const std::vector<unsigned> old_shift = shift_stage;
    for (unsigned k = 0; k < num_cores; ++k) {
      const bool in = k == 0 ? si : (old_shift[k - 1] & 1);
      if (shift) {
        shift_stage[k] = (old_shift[k] >> 1) | (unsigned(in) << (wir_width - 1));
      } else if (capture) {
        shift_stage[k] = update_stage[k];
      }
      if (update) update_stage[k] = old_shift[k];
    }
  }
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string otp_path;
  std::string port_file;
  unsigned port = 0;
  unsigned limit_seconds = 120;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--otp" && i + 1 < argc) {
      otp_path = argv[++i];
    } else if (arg == "--port" && i + 1 < argc) {
      port = std::strtoul(argv[++i], nullptr, 0);
    } else if (arg == "--port-file" && i + 1 < argc) {
      port_file = argv[++i];
    } else if (arg == "--limit" && i + 1 < argc) {
      limit_seconds = std::strtoul(argv[++i], nullptr, 0);
    } else if (arg[0] != '+') {
      std::printf("unknown argument %s\n0 passed, 1 failed\n", arg.c_str());
      return 1;
    }
  }

  OtpModel otp;
  if (otp_path.empty() || !otp.load(otp_path)) {
    std::printf("cannot read the OTP image '%s'\n0 passed, 1 failed\n", otp_path.c_str());
    return 1;
  }

  bfs::RemoteBitbang server;
  if (!server.listen(static_cast<uint16_t>(port), std::chrono::seconds(limit_seconds))) {
    std::printf("%s\n0 passed, 1 failed\n", server.error().c_str());
    return 1;
  }
  if (!port_file.empty()) {
    std::ofstream(port_file) << server.port() << "\n";
  }
  std::printf("remote_bitbang on 127.0.0.1 port %u\n", server.port());
  std::fflush(stdout);

  auto top = std::make_unique<Vbfs_top>();
  CoreModel core(seed_core_state);
  WirChain wir;
  uint64_t entropy_state = seed_entropy;
  uint32_t entropy_word = static_cast<uint32_t>(next_random(entropy_state));
  std::deque<bool> quiesce_line(quiesce_ack_delay, false);
  uint64_t cycle = 0;

  // idle inputs
  top->clk = 0;
  top->rst_n = 0;
  top->trst_n = 0;
  top->tck = 0;
  top->tms = 1;
  top->tdi = 0;
  top->scan_in = 0;
  top->psel = 0;
  top->penable = 0;
  top->pwrite = 0;
  top->paddr = 0;
  top->pwdata = 0;
  top->pstrb = 0;
  top->pprot = 0;
  top->otp_req_ready = 0;
  top->otp_rsp_valid = 0;
  top->otp_rsp_rdata = 0;
  top->otp_rsp_error = 0;
  top->entropy_valid = 0;
  top->entropy_data = 0;
  top->quiesce_ack = 0;
  top->eval();

  auto clock_cycle = [&](bool system_reset) {
    // inputs for this edge
    top->rst_n = !system_reset && server.pins().srst_n;
    top->otp_req_ready = 1;
    bool respond = !otp.pending.empty() && otp.pending.front().due <= cycle;
    top->otp_rsp_valid = respond;
    top->otp_rsp_rdata = respond ? otp.pending.front().rdata : 0;
    top->otp_rsp_error = 0;
    top->entropy_valid = 1;
    top->entropy_data = entropy_word;
    top->quiesce_ack = quiesce_line.front();
    for (unsigned j = 0; j < num_chains; ++j) set_wide_bit(top->chain_out, j, core.out(j));
    top->wsp_so = wir.so();
    top->eval();

    // outputs seen at this edge, all from flops
    bool take_request = top->rst_n && top->otp_req_valid && top->otp_req_ready;
    bool take_entropy = top->rst_n && top->entropy_valid && top->entropy_ready;
    bool scan_enable = top->core_scan_enable;
    unsigned clock_enable = top->core_clock_enable;
    std::vector<bool> chain_in(num_chains);
    for (unsigned j = 0; j < num_chains; ++j) chain_in[j] = wide_bit(top->chain_in, j);
    bool request_write = top->otp_req_write;
    unsigned request_addr = top->otp_req_addr;
    uint32_t request_wdata = top->otp_req_wdata;
    bool quiesce_req = top->quiesce_req;
    bool wir_reset = !top->wsp_wrstn;
    bool wir_select = top->wsp_select_wir;
    bool wir_shift = top->wsp_shift;
    bool wir_capture = top->wsp_capture;
    bool wir_update = top->wsp_update;
    bool wir_in = top->wsp_si;

    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
    ++cycle;

    // models after the edge
    if (respond) otp.pending.pop_front();
    if (!top->rst_n) {
      otp.pending.clear();
    } else if (take_request) {
      uint32_t rdata = 0;
      unsigned latency = otp_read_latency;
      if (request_write) {
        otp.words[request_addr] |= request_wdata;
        latency = otp_program_latency;
      } else {
        rdata = otp.words[request_addr];
      }
      uint64_t due = std::max<uint64_t>(cycle + latency - 1, otp.last_due + 1);
      otp.last_due = due;
      otp.pending.push_back({due, rdata});
      if (otp.pending.size() > otp_max_outstanding) otp.overfull = true;
    }
    if (take_entropy) entropy_word = static_cast<uint32_t>(next_random(entropy_state));
    if (scan_enable) {
      for (unsigned j = 0; j < num_chains; ++j) {
        if ((clock_enable >> (j % capture_groups)) & 1) core.shift(j, chain_in[j]);
      }
    }
    quiesce_line.pop_front();
    quiesce_line.push_back(quiesce_req);

    // wsp_wrstn resets the WIRs at once, so a fall at this edge clears them before the next
    if (wir_reset) {
      wir.reset();
    } else {
      wir.clock(wir_select, wir_shift, wir_capture, wir_update, wir_in);
    }
    if (!top->wsp_wrstn) wir.reset();
  };

  // power-on: both resets with tms high, trst_n released first
  for (int i = 0; i < 8; ++i) clock_cycle(true);
  top->trst_n = 1;
  top->eval();
  for (int i = 0; i < 8; ++i) clock_cycle(true);

  while (!server.finished() && cycle < max_cycles) {
    if (server.service(top->tdo)) {
      const auto &pins = server.pins();
      top->tck = pins.tck;
      top->tms = pins.tms;
      top->tdi = pins.tdi;
      top->trst_n = pins.trst_n;
      top->eval();
      for (unsigned i = 0; i < clk_per_pin_change; ++i) clock_cycle(false);
    } else {
      clock_cycle(false);
    }
  }
  top->final();
  server.close();

  std::printf("%llu clk cycles, %llu remote_bitbang commands\n",
              static_cast<unsigned long long>(cycle),
              static_cast<unsigned long long>(server.commands()));
  check(cycle < max_cycles, "cycle watchdog");
  check(!server.timed_out(), "session ended within " + std::to_string(limit_seconds) + " s");
  check(server.error().empty() || server.timed_out(), "remote_bitbang protocol: " + server.error());
  check(!otp.overfull, "at most four OTP requests outstanding");
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
