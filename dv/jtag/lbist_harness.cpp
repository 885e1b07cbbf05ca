#include <arpa/inet.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <poll.h>
#include <sys/socket.h>
#include <unistd.h>

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "Vtb_lbist_jtag.h"
#include "verilated.h"

namespace {

using Clock = std::chrono::steady_clock;

struct Options {
  double timeout_s = 120.0;
  unsigned long long max_cycles = 20000000ULL;
  int edge_cycles = 5;
  int boot_cycles = 4000;
  std::string port_file;
};

class Harness {
 public:
  Harness(VerilatedContext* context, const Options& options)
      : context_(context),
        options_(options),
        top_(new Vtb_lbist_jtag{context}),
        deadline_(Clock::now() + std::chrono::milliseconds(
                                     static_cast<long long>(options.timeout_s * 1000))) {}

  ~Harness() {
    if (client_ >= 0) close(client_);
    if (listener_ >= 0) close(listener_);
  }

  bool reset_and_boot() {
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->tck_i = 0;
    top_->trst_ni = 1;
    top_->tms_i = 1;
    top_->tdi_i = 0;
    top_->eval();

    // falling edges, because flops with a random start state reset only on one
    top_->rst_ni = 0;
    top_->trst_ni = 0;
    top_->eval();
    if (!clock(16)) return false;

    // both resets leave between clock edges, so rst_ni is released synchronously
    top_->rst_ni = 1;
    top_->trst_ni = 1;
    top_->eval();
    return clock(options_.boot_cycles);
  }

  bool listen_loopback() {
    listener_ = socket(AF_INET, SOCK_STREAM, 0);
    if (listener_ < 0) return fail("cannot create a socket");
    sockaddr_in address{};
    address.sin_family = AF_INET;
    address.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
    address.sin_port = 0;
    if (bind(listener_, reinterpret_cast<sockaddr*>(&address), sizeof(address)) != 0) {
      return fail("cannot bind to 127.0.0.1");
    }
    if (listen(listener_, 1) != 0) return fail("cannot listen");
    socklen_t length = sizeof(address);
    if (getsockname(listener_, reinterpret_cast<sockaddr*>(&address), &length) != 0) {
      return fail("cannot read the port");
    }
    port_ = ntohs(address.sin_port);

    // the runner waits for the file, so it is renamed into place only when complete
    if (!options_.port_file.empty()) {
      const std::string partial = options_.port_file + ".part";
      FILE* file = std::fopen(partial.c_str(), "w");
      if (file == nullptr) return fail("cannot write the port file");
      std::fprintf(file, "%d\n", port_);
      std::fclose(file);
      if (std::rename(partial.c_str(), options_.port_file.c_str()) != 0) {
        return fail("cannot rename the port file");
      }
    }
    std::printf("harness: listening on 127.0.0.1:%d\n", port_);
    std::fflush(stdout);
    return true;
  }

  bool accept_client() {
    while (true) {
      if (expired()) return fail("no connection before the wall-clock limit");
      pollfd waiting{listener_, POLLIN, 0};
      const int ready = poll(&waiting, 1, 200);
      if (ready < 0) return fail("poll on the listener failed");
      if (ready == 0) continue;
      client_ = accept(listener_, nullptr, nullptr);
      if (client_ < 0) return fail("accept failed");
      const int one = 1;
      setsockopt(client_, IPPROTO_TCP, TCP_NODELAY, &one, sizeof(one));
      close(listener_);
      listener_ = -1;
      return true;
    }
  }

  bool serve() {
    char buffer[4096];
    std::string reply;
    while (!quit_) {
      if (expired()) return fail("wall-clock limit reached");
      pollfd waiting{client_, POLLIN, 0};
      const int ready = poll(&waiting, 1, 200);
      if (ready < 0) return fail("poll on the connection failed");
      if (ready == 0) continue;
      const ssize_t count = recv(client_, buffer, sizeof(buffer), 0);
      if (count < 0) return fail("receive failed");
      if (count == 0) {
        std::printf("harness: connection closed without a quit command\n");
        break;
      }
      for (ssize_t i = 0; i < count && !quit_; i++) {
        if (!command(buffer[i], reply)) return false;
      }
      if (!reply.empty() && !send_all(reply)) return fail("send failed");
      reply.clear();
    }
    return true;
  }

  void finish() {
    top_->final();
    std::printf("harness: %llu engine cycles, %llu TCK rising edges\n", cycles_, tck_edges_);
  }

  bool fail(const std::string& reason) {
    std::fprintf(stderr, "harness: FAIL: %s\n", reason.c_str());
    std::fflush(stderr);
    return false;
  }

 private:
  bool expired() const { return Clock::now() > deadline_; }

  bool clock(int count) {
    for (int i = 0; i < count; i++) {
      top_->clk_i = 1;
      top_->eval();
      top_->clk_i = 0;
      top_->eval();
      cycles_++;
      if (context_->gotError() || context_->gotFinish()) {
        return fail("the simulation reported an error");
      }
    }
    if (cycles_ > options_.max_cycles) return fail("engine cycle limit reached");
    return true;
  }

  // remote_bitbang: '0'..'7' write tck, tms and tdi, 'R' reads tdo,
  // 'r'..'u' set trst and srst, 'B'/'b' drive the LED, 'Q' quits
  bool command(char code, std::string& reply) {
    if (code >= '0' && code <= '7') {
      const int bits = code - '0';
      const int tck = (bits >> 2) & 1;
      if (tck && !top_->tck_i) tck_edges_++;
      top_->tck_i = tck;
      top_->tms_i = (bits >> 1) & 1;
      top_->tdi_i = bits & 1;
      top_->eval();
      return clock(options_.edge_cycles);
    }
    if (code >= 'r' && code <= 'u') {
      const int bits = code - 'r';
      top_->trst_ni = (bits & 2) ? 0 : 1;
      top_->rst_ni = (bits & 1) ? 0 : 1;
      top_->eval();
      return clock(options_.edge_cycles);
    }
    switch (code) {
      case 'R':
        reply.push_back(top_->tdo_o ? '1' : '0');
        return true;
      case 'B':
      case 'b':
        return true;
      case 'Q':
        quit_ = true;
        return true;
      default:
        return fail("unknown remote_bitbang command 0x" + hex(code));
    }
  }

  bool send_all(const std::string& data) {
    size_t sent = 0;
    while (sent < data.size()) {
      const ssize_t count = send(client_, data.data() + sent, data.size() - sent, 0);
      if (count <= 0) return false;
      sent += static_cast<size_t>(count);
    }
    return true;
  }

  static std::string hex(char code) {
    char text[8];
    std::snprintf(text, sizeof(text), "%02x", static_cast<unsigned char>(code));
    return text;
  }

  VerilatedContext* context_;
  Options options_;
  std::unique_ptr<Vtb_lbist_jtag> top_;
  Clock::time_point deadline_;
  int listener_ = -1;
  int client_ = -1;
  int port_ = 0;
  bool quit_ = false;
  unsigned long long cycles_ = 0;
  unsigned long long tck_edges_ = 0;
};

bool parse_options(int argc, char** argv, Options& options) {
  for (int i = 1; i < argc; i++) {
    const std::string name = argv[i];
    if (name.rfind("+", 0) == 0) continue;
    if (i + 1 >= argc) {
      std::fprintf(stderr, "harness: %s needs a value\n", name.c_str());
      return false;
    }
    const char* value = argv[++i];
    if (name == "--port-file") {
      options.port_file = value;
    } else if (name == "--timeout") {
      options.timeout_s = std::atof(value);
    } else if (name == "--max-cycles") {
      options.max_cycles = std::strtoull(value, nullptr, 10);
    } else if (name == "--edge-cycles") {
      options.edge_cycles = std::atoi(value);
    } else if (name == "--boot-cycles") {
      options.boot_cycles = std::atoi(value);
    } else {
      std::fprintf(stderr, "harness: unknown option %s\n", name.c_str());
      return false;
    }
  }
  if (options.timeout_s <= 0 || options.max_cycles == 0 || options.edge_cycles < 1 ||
      options.boot_cycles < 0) {
    std::fprintf(stderr, "harness: option out of range\n");
    return false;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  if (!parse_options(argc, argv, options)) return 2;

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  Harness harness(context.get(), options);
  bool ok = harness.reset_and_boot() && harness.listen_loopback() && harness.accept_client() &&
            harness.serve();
  harness.finish();
  if (context->gotError()) ok = harness.fail("the simulation reported an error");
  return ok ? 0 : 1;
}
