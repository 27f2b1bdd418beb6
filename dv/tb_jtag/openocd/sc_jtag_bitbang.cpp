// remote_bitbang server around the sc_top model

#include <arpa/inet.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <poll.h>
#include <sys/socket.h>
#include <unistd.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>

#include "Vsc_top.h"
#include "verilated.h"

namespace {

// Core clock half periods run for every TCK, TMS or TDI change
constexpr int CLOCK_HALVES_PER_WRITE = 5;
constexpr int RESET_CYCLES = 16;
constexpr int CHAIN_WORDS = 128 / 32;
// Test read data of the four memories, 64 bits each
constexpr int MEM_RDATA_WORDS = 4 * 64 / 32;
constexpr int ACCEPT_TIMEOUT_MS = 30000;
constexpr int IDLE_TIMEOUT_MS = 30000;
constexpr unsigned WATCHDOG_SECONDS = 120;

// Instrument register lengths, as in dv/tests/cases/instruments.txt
constexpr int INSTRUMENT_LENGTHS[] = {1, 3, 7, 12, 16, 24, 33, 40};
constexpr int INSTRUMENT_COUNT = 8;
constexpr uint64_t CAPTURE_KEY = 0x9e3779b97f4a7c15ull;

// Instrument TDR on one network port, as the reference model describes it
struct Instrument {
  int length = 1;
  uint64_t shift = 0;
  uint64_t update = 0;
  unsigned count = 0;

  uint64_t mask() const { return length >= 64 ? ~0ull : (1ull << length) - 1; }

  void reset() {
    shift = 0;
    update = 0;
    count = 0;
  }

  // Rising TCK with the enables seen just before it
  void edge(bool capture, bool shift_enable, bool update_enable, bool scan_in) {
    uint64_t old = shift;
    if (capture) {
      shift = (update ^ (uint64_t(count) * CAPTURE_KEY)) & mask();
    } else if (shift_enable) {
      shift = (shift >> 1) | (uint64_t(scan_in) << (length - 1));
    }
    if (update_enable) {
      update = old;
      count = (count + 1) & 0xffffu;
    }
  }
};

class Harness {
 public:
  explicit Harness(VerilatedContext* context) : context_(context), top_(new Vsc_top{context}) {
    top_->i_clk = 0;
    top_->i_rst_n = 0;
    top_->i_tck = 0;
    top_->i_trst_n = 0;
    top_->i_tms = 1;
    top_->i_tdi = 0;
    top_->i_bsr_tdo = 0;
    top_->i_chan = 0;
    top_->i_quiesce_ack = 0;
    top_->i_wake_req = 0;
    top_->i_lbist_start = 0;
    top_->i_psel = 0;
    top_->i_penable = 0;
    top_->i_pwrite = 0;
    top_->i_paddr = 0;
    top_->i_pwdata = 0;
    top_->i_pstrb = 0;
    top_->i_pprot = 0;
    for (int word = 0; word < CHAIN_WORDS; word++) top_->i_chain_so[word] = 0;
    // Memory BIST idle: no collars and no fuse box
    top_->i_por_n = 0;
    top_->i_mbist_start = 0;
    for (int word = 0; word < MEM_RDATA_WORDS; word++) top_->i_mem_test_rdata[word] = 0;
    top_->i_fuse_valid = 0;
    top_->i_fuse_rdata = 0;
    for (int port = 0; port < INSTRUMENT_COUNT; port++) instruments_[port].length = INSTRUMENT_LENGTHS[port];
    top_->i_ijtag_so = 0;
    top_->eval();
  }

  ~Harness() { top_->final(); }

  // Hold both resets, then release them
  void power_up() {
    for (int i = 0; i < 2 * RESET_CYCLES; i++) half_clock();
    top_->i_rst_n = 1;
    top_->i_por_n = 1;
    top_->i_trst_n = 1;
    for (int i = 0; i < 4 * RESET_CYCLES; i++) half_clock();
  }

  // Toggle the core clock; the functional side acknowledges at once
  void half_clock() {
    top_->i_clk = !top_->i_clk;
    if (top_->i_clk) top_->i_quiesce_ack = top_->o_quiesce_req;
    top_->eval();
    context_->timeInc(1);
  }

  void write_pins(int tck, int tms, int tdi) {
    bool rising = tck && !top_->i_tck;
    int select = top_->o_ijtag_sel;
    bool capture = top_->o_ijtag_capture;
    bool shift = top_->o_ijtag_shift;
    bool update = top_->o_ijtag_update;
    int scan_in = top_->o_ijtag_si;
    top_->i_tck = tck;
    top_->i_tms = tms;
    top_->i_tdi = tdi;
    top_->eval();

    // Clock the instruments on the enables from before the edge
    if (rising) {
      for (int port = 0; port < INSTRUMENT_COUNT; port++) {
        if ((select >> port) & 1) instruments_[port].edge(capture, shift, update, (scan_in >> port) & 1);
      }
    }
    drive_instruments();
    context_->timeInc(1);
    for (int i = 0; i < CLOCK_HALVES_PER_WRITE; i++) half_clock();
  }

  // Reset the instruments while the TAP is in reset and present their scan outputs
  void drive_instruments() {
    int scan_out = 0;
    if (top_->o_ijtag_reset) {
      for (auto& instrument : instruments_) instrument.reset();
    }
    for (int port = 0; port < INSTRUMENT_COUNT; port++) {
      scan_out |= int(instruments_[port].shift & 1u) << port;
    }
    top_->i_ijtag_so = scan_out;
    top_->eval();
  }

  const Instrument& instrument(int port) const { return instruments_[port]; }

  void set_resets(bool trst, bool srst) {
    top_->i_trst_n = !trst;
    top_->i_rst_n = !srst;
    top_->i_por_n = !srst;
    top_->eval();
    drive_instruments();
    for (int i = 0; i < CLOCK_HALVES_PER_WRITE; i++) half_clock();
  }

  int tdo() const { return top_->o_tdo; }
  bool finished() const { return context_->gotFinish(); }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vsc_top> top_;
  Instrument instruments_[INSTRUMENT_COUNT];
};

// Open a listening socket on a free loopback port
int open_listener(int* port) {
  int listener = socket(AF_INET, SOCK_STREAM, 0);
  if (listener < 0) return -1;
  sockaddr_in address{};
  address.sin_family = AF_INET;
  address.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  address.sin_port = 0;
  if (bind(listener, reinterpret_cast<sockaddr*>(&address), sizeof(address)) != 0) return -1;
  if (listen(listener, 1) != 0) return -1;
  socklen_t length = sizeof(address);
  if (getsockname(listener, reinterpret_cast<sockaddr*>(&address), &length) != 0) return -1;
  *port = ntohs(address.sin_port);
  return listener;
}

bool write_port_file(const std::string& path, int port) {
  std::string temporary = path + ".tmp";
  FILE* file = std::fopen(temporary.c_str(), "w");
  if (!file) return false;
  std::fprintf(file, "%d\n", port);
  std::fclose(file);
  return std::rename(temporary.c_str(), path.c_str()) == 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s PORT_FILE\n", argv[0]);
    return 2;
  }
  alarm(WATCHDOG_SECONDS);

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Harness harness{context.get()};
  harness.power_up();
  std::printf("harness: model out of reset\n");

  int port = 0;
  int listener = open_listener(&port);
  if (listener < 0 || !write_port_file(argv[1], port)) {
    std::perror("harness: listen");
    return 2;
  }
  std::printf("harness: listening on 127.0.0.1:%d\n", port);
  std::fflush(stdout);

  pollfd waiting{listener, POLLIN, 0};
  if (poll(&waiting, 1, ACCEPT_TIMEOUT_MS) <= 0) {
    std::fprintf(stderr, "harness: no connection\n");
    return 2;
  }
  int connection = accept(listener, nullptr, nullptr);
  close(listener);
  if (connection < 0) {
    std::perror("harness: accept");
    return 2;
  }
  int one = 1;
  setsockopt(connection, IPPROTO_TCP, TCP_NODELAY, &one, sizeof(one));
  std::printf("harness: OpenOCD connected\n");

  // Serve commands until quit or disconnect
  long writes = 0;
  long reads = 0;
  bool quit = false;
  int status = 0;
  char input[4096];
  std::string output;
  while (!quit) {
    pollfd ready{connection, POLLIN, 0};
    if (poll(&ready, 1, IDLE_TIMEOUT_MS) <= 0) {
      std::fprintf(stderr, "harness: OpenOCD went silent\n");
      status = 2;
      break;
    }
    ssize_t count = recv(connection, input, sizeof(input), 0);
    if (count <= 0) break;
    for (ssize_t i = 0; i < count && !quit; i++) {
      char command = input[i];
      if (command >= '0' && command <= '7') {
        int bits = command - '0';
        harness.write_pins((bits >> 2) & 1, (bits >> 1) & 1, bits & 1);
        writes++;
      } else if (command == 'R') {
        output.push_back(harness.tdo() ? '1' : '0');
        reads++;
      } else if (command >= 'r' && command <= 'u') {
        int bits = command - 'r';
        harness.set_resets((bits >> 1) & 1, bits & 1);
      } else if (command == 'Q') {
        quit = true;
      } else if (command == 'B' || command == 'b' || command == '\n' || command == '\r') {
        continue;
      } else {
        std::fprintf(stderr, "harness: unknown command 0x%02x\n", command);
        status = 2;
        quit = true;
      }
      if (harness.finished()) {
        std::fprintf(stderr, "harness: the model stopped\n");
        status = 2;
        quit = true;
      }
    }
    if (!output.empty()) {
      if (send(connection, output.data(), output.size(), 0) != static_cast<ssize_t>(output.size())) {
        std::perror("harness: send");
        status = 2;
        break;
      }
      output.clear();
    }
  }
  close(connection);
  for (int port = 0; port < INSTRUMENT_COUNT; port++) {
    const Instrument& instrument = harness.instrument(port);
    if (instrument.count > 0) {
      std::printf("harness: instrument %d holds 0x%llx after %u updates\n", port,
                  static_cast<unsigned long long>(instrument.update), instrument.count);
    }
  }
  std::printf("harness: %ld pin writes, %ld reads, exit %d\n", writes, reads, status);
  return status;
}
