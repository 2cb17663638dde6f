#pragma once

#include <chrono>
#include <cstdint>
#include <string>

namespace bfs {

// OpenOCD remote_bitbang server on the loopback address
class RemoteBitbang {
 public:
  struct Pins {
    bool tck = false;
    bool tms = true;
    bool tdi = false;
    bool trst_n = true;
    bool srst_n = true;
  };

  RemoteBitbang() = default;
  ~RemoteBitbang();
  RemoteBitbang(const RemoteBitbang &) = delete;
  RemoteBitbang &operator=(const RemoteBitbang &) = delete;

  // port 0 takes a free port; the server gives up after the time limit
  bool listen(uint16_t port, std::chrono::seconds limit);
  uint16_t port() const { return port_; }

  // Call between clk cycles with the present tdo. Acts on queued commands up
  // to and including the next pin change and never blocks. Returns true when
  // the pins changed, so the caller evaluates the model before the next call.
  bool service(bool tdo);

  const Pins &pins() const { return pins_; }
  bool connected() const { return client_ >= 0; }
  // quit received, peer gone, or time limit reached
  bool finished() const { return finished_; }
  bool timed_out() const { return timed_out_; }
  const std::string &error() const { return error_; }
  uint64_t commands() const { return commands_; }

  void close();

 private:
  bool fill();
  void flush();
  void fail(const std::string &message);

  int listener_ = -1;
  int client_ = -1;
  uint16_t port_ = 0;
  Pins pins_;
  bool finished_ = false;
  bool timed_out_ = false;
  std::string error_;
  std::string input_;
  size_t input_position_ = 0;
  std::string output_;
  uint64_t commands_ = 0;
  std::chrono::steady_clock::time_point deadline_;
};

}  // namespace bfs
