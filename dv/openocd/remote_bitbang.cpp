#include "remote_bitbang.h"

#include <arpa/inet.h>
#include <cerrno>
#include <cstring>
#include <fcntl.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <sys/socket.h>
#include <unistd.h>

namespace bfs {

RemoteBitbang::~RemoteBitbang() { close(); }

void RemoteBitbang::fail(const std::string &message) {
  if (error_.empty()) error_ = message;
  finished_ = true;
}

bool RemoteBitbang::listen(uint16_t port, std::chrono::seconds limit) {
  deadline_ = std::chrono::steady_clock::now() + limit;
  listener_ = ::socket(AF_INET, SOCK_STREAM, 0);
  if (listener_ < 0) {
    fail(std::string("socket: ") + std::strerror(errno));
    return false;
  }
  int reuse = 1;
  ::setsockopt(listener_, SOL_SOCKET, SO_REUSEADDR, &reuse, sizeof reuse);

  sockaddr_in address{};
  address.sin_family = AF_INET;
  address.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  address.sin_port = htons(port);
  if (::bind(listener_, reinterpret_cast<sockaddr *>(&address), sizeof address) < 0 ||
      ::listen(listener_, 1) < 0) {
    fail(std::string("bind: ") + std::strerror(errno));
    return false;
  }
  socklen_t length = sizeof address;
  ::getsockname(listener_, reinterpret_cast<sockaddr *>(&address), &length);
  port_ = ntohs(address.sin_port);
  ::fcntl(listener_, F_SETFL, O_NONBLOCK);
  return true;
}

bool RemoteBitbang::fill() {
  char buffer[4096];
  ssize_t count = ::recv(client_, buffer, sizeof buffer, MSG_DONTWAIT);
  if (count > 0) {
    input_.assign(buffer, static_cast<size_t>(count));
    input_position_ = 0;
    return true;
  }
  if (count == 0) {
    finished_ = true;
  } else if (errno != EAGAIN && errno != EWOULDBLOCK && errno != EINTR) {
    fail(std::string("recv: ") + std::strerror(errno));
  }
  return false;
}

void RemoteBitbang::flush() {
  size_t sent = 0;
  while (sent < output_.size() && !finished_) {
    ssize_t count = ::send(client_, output_.data() + sent, output_.size() - sent, MSG_NOSIGNAL);
    if (count > 0) {
      sent += static_cast<size_t>(count);
    } else if (count < 0 && errno != EAGAIN && errno != EWOULDBLOCK && errno != EINTR) {
      fail(std::string("send: ") + std::strerror(errno));
    }
  }
  output_.clear();
}

bool RemoteBitbang::service(bool tdo) {
  if (finished_) return false;
  if (std::chrono::steady_clock::now() > deadline_) {
    timed_out_ = true;
    fail("time limit reached");
    return false;
  }

  if (client_ < 0) {
    int client = ::accept(listener_, nullptr, nullptr);
    if (client < 0) return false;
    client_ = client;
    int on = 1;
    ::setsockopt(client_, IPPROTO_TCP, TCP_NODELAY, &on, sizeof on);
  }

  while (!finished_) {
    if (input_position_ >= input_.size()) {
      // answers go out before waiting for more commands
      if (!output_.empty()) flush();
      if (!fill()) return false;
    }
    char command = input_[input_position_++];
    ++commands_;
    switch (command) {
      case 'B':
      case 'b':
        break;
      case 'R':
        output_.push_back(tdo ? '1' : '0');
        break;
      case 'Q':
        flush();
        finished_ = true;
        return false;
      case '0': case '1': case '2': case '3':
      case '4': case '5': case '6': case '7': {
        int value = command - '0';
        pins_.tck = value & 4;
        pins_.tms = value & 2;
        pins_.tdi = value & 1;
        return true;
      }
      case 'r': case 's': case 't': case 'u': {
        // the letter carries trst in bit 1 and srst in bit 0, set when asserted
        int value = command - 'r';
        pins_.trst_n = !(value & 2);
        pins_.srst_n = !(value & 1);
        return true;
      }
      case '\n':
      case '\r':
        break;
      default:
        fail(std::string("unknown remote_bitbang command '") + command + "'");
        return false;
    }
  }
  return false;
}

void RemoteBitbang::close() {
  if (client_ >= 0) {
    if (!output_.empty()) flush();
    ::close(client_);
    client_ = -1;
  }
  if (listener_ >= 0) {
    ::close(listener_);
    listener_ = -1;
  }
}

}  // namespace bfs
