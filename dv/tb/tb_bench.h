// Top-level bench: the Verilated design with its drivers and checkers
#pragma once

#include <deque>
#include <functional>
#include <memory>
#include <string>

#include "tb_check.h"
#include "tb_regs.h"

class Vdsn_fec;
class VerilatedContext;

namespace tb {

struct RunOptions {
  uint64_t seed = 1;
  // Test name that seeds the design's random initial state, the running test's own when empty
  std::string seed_name;
  int argc = 0;
  char** argv = nullptr;
  double scale = 1.0;  // stretches traffic lengths (long runs)
  std::string coverage_dir;
  bool assertions = true;  // off only to triage a failure past an assertion
  int d_rx_override = -1;  // triage: D_RX to use in place of BUILD.D_RX
};

class Bench {
 public:
  Bench(Result& result, const RunOptions& options, uint64_t watchdog_cycles);
  ~Bench();
  Bench(const Bench&) = delete;
  Bench& operator=(const Bench&) = delete;

  // Clock
  void tick();
  void run(uint64_t cycles);
  // Runs until `done` holds; a run past `limit` cycles fails the test
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  uint64_t cycle() const { return cycle_; }
  Vdsn_fec* top() const { return top_.get(); }

  // rst_n low for `cycles`, released, and the two synchronizing edges
  void power_on(int cycles = 4);
  void assert_reset();
  void release_reset();

  // APB4, back to back, while the rest of the bench keeps running
  uint32_t read(uint32_t address, bool* error = nullptr);
  void write(uint32_t address, uint32_t data, uint32_t strobe = 0xF, bool* error = nullptr);
  bool apb_wait_state() const { return apb_wait_states_ > 0; }

  // Reads BUILD and sets the receive delay
  void read_build();
  // Writes RX_MODE.FORCE; rx_config() and a running model follow it
  void set_rx_force(uint32_t value);
  dsn::RxConfig rx_config() const;
  void start_rx_model(const dsn::RxConfig& config);
  void stop_rx_model();
  // Stops the receive line and runs until every client word is out, then compares
  void drain();

  // Sources and checkers
  Result& result;
  RunOptions options;
  ClientHistory history;
  ClientSource client;
  Pattern tx_ready;
  LinePath line;
  TxChecker tx;
  RxScoreboard rx;
  ClientRule rule;
  std::unique_ptr<dsn::RxModel> model;
  // Four-lane mode: the deskew model takes the lanes and feeds the receive model.
  // start_rx_model makes a new one when the line runs four lanes.
  std::unique_ptr<dsn::DeskewModel> deskew;
  uint32_t deskew_delay = 0;  // cycles the deskew unit adds to the receive latency
  // Counters of receive models replaced after a receive reset, which the counters survive
  dsn::Counters counters_before;
  bool feed_rx_line = true;   // drive rx_line from the line path
  bool line_stopped = false;  // holds the line path
  bool feed_model = true;     // receive datapath out of reset
  bool internal_loopback = false;  // CTRL.LOOPBACK: the model takes transmit words
  bool check_latency_rule = true;
  bool spare_valid_noise = false;  // one-lane mode: random values on rx_line_valid_i[3:1]
  size_t line_queue_limit = 8;
  std::function<void()> each_cycle;  // extra checks, after the outputs are sampled
  std::function<void(const ClientOut&)> on_expected;  // every client word the model gives
  // Joined words on their way from the deskew model to the receive model
  struct Joined {
    uint64_t cycle = 0;
    bool valid = false;
    bool force = false;
    Word data;
  };
  std::deque<Joined> joined;

  // Build information
  uint32_t build = 0;
  uint32_t d_rx = 0;
  uint32_t latency = 2541;
  uint32_t rx_force = 0;
  bool rs_built = false;
  bool errins_built = false;

  // Port values sampled in the last cycle
  bool tready = false;
  bool tx_valid = false;
  bool tx_taken = false;
  bool rx_valid = false;
  bool rst_n = false;
  bool irq = false;
  bool pready = false;
  uint64_t rx_words_in = 0;

 private:
  void apb_cycle();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdsn_fec> top_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_;
  double start_time_ = 0;

  // APB state
  bool psel_ = false;
  bool penable_ = false;
  bool pwrite_ = false;
  uint32_t paddr_ = 0;
  uint32_t pwdata_ = 0;
  uint32_t pstrb_ = 0;
  bool apb_done_ = false;
  uint32_t prdata_ = 0;
  bool pslverr_ = false;
  int apb_wait_states_ = 0;
};

}  // namespace tb
