// Top-level bench: the Verilated design with its drivers and checkers
#include "tb_bench.h"

#include <chrono>
#include <cstdio>

#include "Vdsn_fec.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

namespace {

double now_seconds() {
  return std::chrono::duration<double>(std::chrono::steady_clock::now().time_since_epoch()).count();
}

template <typename Wide>
void put_word(Wide& port, const Word& word) {
  for (int i = 0; i < 16; ++i) port[i] = static_cast<uint32_t>(word.w[i / 2] >> (32 * (i % 2)));
}

template <typename Wide>
Word get_word(const Wide& port) {
  Word word;
  for (int i = 0; i < 8; ++i) word.w[i] = uint64_t{port[2 * i]} | (uint64_t{port[2 * i + 1]} << 32);
  return word;
}

}  // namespace

Bench::Bench(Result& result_in, const RunOptions& options_in, uint64_t watchdog_cycles)
    : result(result_in),
      options(options_in),
      client(options_in.seed * 0x9E3779B97F4A7C15ull + 11),
      tx_ready(Pattern::never()),
      line(options_in.seed * 0x9E3779B97F4A7C15ull + 23),
      tx(result_in, history),
      rx(result_in),
      rule(result_in, history, line),
      watchdog_(watchdog_cycles) {
  context_ = std::make_unique<VerilatedContext>();
  context_->fatalOnError(false);
  context_->randReset(2);
  if (options.argc) context_->commandArgs(options.argc, options.argv);
  // Every test starts from its own random state
  const std::string& seed_name = options.seed_name.empty() ? result.test() : options.seed_name;
  context_->randSeed(static_cast<int>((options.seed + dsn::named_seed(seed_name)) & 0x7fffffff));
  top_ = std::make_unique<Vdsn_fec>(context_.get(), "top");
  // rst_n falls after time zero, so the asynchronous resets see an edge
  top_->clk = 0;
  top_->rst_n = 1;
  top_->test_mode_i = 0;
  top_->rx_line_valid_i = 0;
  top_->tx_client_tvalid_i = 0;
  top_->tx_line_ready_i = 0;
  top_->psel_i = 0;
  top_->penable_i = 0;
  top_->pwrite_i = 0;
  top_->paddr_i = 0;
  top_->pwdata_i = 0;
  top_->pstrb_i = 0;
  top_->pprot_i = 0;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  start_time_ = now_seconds();

  rx.describe = [this](const ClientOut& expected) {
    const PayloadPlace* place = history.find(expected.data);
    if (!place) return std::string(", data differ from every sent client word");
    const uint64_t frame = place->frame_word / dsn::kFrameWords;
    const int last_byte = payload_last_frame_byte(place->index);
    const uint64_t bit = line.stream_bit_of_tx_word(place->frame_word) + 8ull * last_byte;
    char text[160];
    std::snprintf(text, sizeof text, ", transmit frame %llu payload word %d, last byte in line word %llu",
                  static_cast<unsigned long long>(frame), place->index,
                  static_cast<unsigned long long>(bit / dsn::kWordBits));
    return std::string(text);
  };
}

Bench::~Bench() {
  top_->final();
  const double seconds = now_seconds() - start_time_;
  result.note("%llu cycles in %.1f s, %.0f cycles/s", static_cast<unsigned long long>(cycle_), seconds,
              seconds > 0 ? cycle_ / seconds : 0.0);
#if VM_COVERAGE
  if (!options.coverage_dir.empty()) {
    // A test may build several benches, so each gets a file of its own
    static int serial = 0;
    const std::string path = options.coverage_dir + "/" + result.test() + "." + std::to_string(serial++) + ".dat";
    context_->coveragep()->write(path.c_str());
  }
#endif
}

void Bench::tick() {
  const uint64_t t = cycle_;

  // Inputs of this cycle
  bool client_valid = false;
  Word client_data;
  client.drive(t, client_valid, client_data);
  top_->tx_client_tvalid_i = client_valid;
  put_word(top_->tx_client_tdata_i, client_data);

  const bool ready = tx_ready.next(t) && (!feed_rx_line || line.queued() < line_queue_limit);
  top_->tx_line_ready_i = ready;

  Word rx_data;
  uint32_t lane_valid = 0;
  bool rx_line_valid = false;
  if (line.four_lanes()) {
    // A lane without its valid carries noise, which must be ignored
    for (int limb = 0; limb < 8; ++limb) rx_data.w[limb] = (t + limb) * 0xD1B54A32D192ED03ull;
    if (feed_rx_line && !line_stopped) lane_valid = line.drive_lanes(t, rx_data);
    rx_line_valid = lane_valid != 0;
  } else {
    rx_line_valid = feed_rx_line && !line_stopped && line.drive(t, rx_data);
    lane_valid = rx_line_valid;
    if (spare_valid_noise) lane_valid |= static_cast<uint32_t>((t * 0x9E3779B97F4A7C15ull) >> 60) & 0xE;
  }
  if (internal_loopback) {
    // The line inputs must be ignored, so they carry noise
    rx_line_valid = (t & 3) != 0;
    lane_valid = line.four_lanes() ? static_cast<uint32_t>(t * 7 >> 2) & 0xF : rx_line_valid;
    rx_data.w[t & 7] ^= t * 0x9E3779B97F4A7C15ull;
  }
  top_->rx_line_valid_i = lane_valid;
  if (rx_line_valid) put_word(top_->rx_line_data_i, rx_data);

  top_->psel_i = psel_;
  top_->penable_i = penable_;
  top_->pwrite_i = pwrite_;
  top_->paddr_i = paddr_;
  top_->pwdata_i = pwdata_;
  top_->pstrb_i = pstrb_;
  top_->rst_n = rst_n;
  top_->clk = 0;
  top_->eval();

  // Outputs of this cycle
  tready = top_->tx_client_tready_o;
  tx_valid = top_->tx_line_valid_o;
  tx_taken = tx_valid && ready;
  Word tx_word;
  if (tx_taken) {
    tx_word = get_word(top_->tx_line_data_o);
    tx.line_word(t, tx_word);
    if (!internal_loopback && feed_rx_line) line.push(tx_word);
  }
  tx.client_valid(t, client_valid);
  if (client_valid && tready) {
    tx.client_word(history.add(client_data));
    client.taken();
  }

  Word deskewed;
  bool have_deskewed = false;
  bool deskew_lost = false;
  if (deskew && feed_model) {
    // Loopback feeds the four lanes from the transmit word, with no skew
    if (internal_loopback)
      deskew->push(t, tx_taken ? 0xF : 0, tx_word);
    else
      deskew->push(t, lane_valid, rx_data);
    deskew_lost = deskew->lost();
    have_deskewed = deskew->pop(deskewed);
  }
  if (model) {
    if (deskew && feed_model) {
      // The receive aligner delivers no word that entered it in the three cycles
      // before the force, so the receive model takes the joined words three cycles
      // late and drops those that a loss of lock overtakes.
      if (deskew_lost)
        for (Joined& j : joined) j.valid = false;
      joined.push_back({t, have_deskewed && !deskew_lost, deskew_lost, deskewed});
      if (joined.size() > 3) {
        const Joined j = joined.front();
        joined.pop_front();
        if (j.force) model->force_out_of_frame();
        if (j.valid) {
          model->push(j.cycle, j.data);
          ++rx_words_in;
        } else {
          model->advance(j.cycle);
        }
      }
    } else if (internal_loopback && tx_taken && feed_model) {
      model->push(t, tx_word);
      ++rx_words_in;
    } else if (!internal_loopback && rx_line_valid && feed_model) {
      model->push(t, rx_data);
      ++rx_words_in;
    } else {
      model->advance(t);
    }
    ClientOut out;
    while (model->pop(out)) {
      if (on_expected) on_expected(out);
      rx.expect(out);
    }
    if (deskew && model->take_lane_release()) deskew->release_lanes();
  }

  rx_valid = top_->rx_client_tvalid_o;
  // Registers start at random values and take their reset at the first edge
  if (cycle_ > 0 && !rx_valid && (top_->rx_client_tlast_o || top_->rx_client_tuser_o))
    throw Abort{"rx_client_tlast_o or rx_client_tuser_o high while rx_client_tvalid_o is low"};
  if (rx_valid) {
    ClientOut out;
    out.cycle = t;
    out.data = get_word(top_->rx_client_tdata_o);
    out.last = top_->rx_client_tlast_o;
    out.user = top_->rx_client_tuser_o;
    if (model) rx.seen(out);
    if (check_latency_rule) rule.seen(out);
  }
  irq = top_->irq_o;
  pready = top_->pready_o;

  if (psel_ && penable_) {
    if (top_->pready_o) {
      apb_done_ = true;
      prdata_ = top_->prdata_o;
      pslverr_ = top_->pslverr_o;
    } else {
      ++apb_wait_states_;
    }
  }

  if (each_cycle) each_cycle();

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;

  if ((cycle_ & 255) == 0) rx.compare();
  if (context_->gotError()) throw Abort{"the design stopped on an assertion or $error"};
  if (cycle_ > watchdog_) throw Abort{"cycle watchdog expired"};
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) tick();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  for (uint64_t i = 0; i < limit; ++i) {
    if (done()) return true;
    tick();
  }
  if (done()) return true;
  result.fail("%s: not reached within %llu cycles", what, static_cast<unsigned long long>(limit));
  return false;
}

// ---------------------------------------------------------------------------

void Bench::assert_reset() {
  rst_n = false;
  rx_force = 0;
  top_->rst_n = 0;
  top_->eval();
}

void Bench::release_reset() { rst_n = true; }

void Bench::power_on(int cycles) {
  assert_reset();
  // From a random start, a reset derived inside the design can already be low at time
  // zero and so get no falling edge in simulation. Its flops then reset at the first
  // clock edge, and assertions sampled at that edge see random state, so they are off
  // for that one edge only.
  if (cycle_ == 0) {
    context_->assertOn(false);
    tick();
    context_->assertOn(options.assertions);
    --cycles;
  }
  run(cycles);
  release_reset();
  run(2);
}

// ---------------------------------------------------------------------------

void Bench::apb_cycle() {
  penable_ = true;
  apb_done_ = false;
  for (int i = 0; i < 16 && !apb_done_; ++i) tick();
  if (!apb_done_) result.fail("APB access to 0x%03x never completed (pready low)", paddr_);
  psel_ = false;
  penable_ = false;
}

uint32_t Bench::read(uint32_t address, bool* error) {
  const int waits = apb_wait_states_;
  psel_ = true;
  penable_ = false;
  pwrite_ = false;
  paddr_ = address;
  pstrb_ = 0;
  tick();
  apb_cycle();
  if (apb_wait_states_ != waits)
    result.fail("APB read of 0x%03x took %d wait states", address, apb_wait_states_ - waits);
  if (error) {
    *error = pslverr_;
  } else if (pslverr_) {
    result.fail("APB read of 0x%03x: unexpected pslverr", address);
  }
  return prdata_;
}

void Bench::write(uint32_t address, uint32_t data, uint32_t strobe, bool* error) {
  const int waits = apb_wait_states_;
  psel_ = true;
  penable_ = false;
  pwrite_ = true;
  paddr_ = address;
  pwdata_ = data;
  pstrb_ = strobe;
  tick();
  apb_cycle();
  if (apb_wait_states_ != waits)
    result.fail("APB write of 0x%03x took %d wait states", address, apb_wait_states_ - waits);
  if (error) {
    *error = pslverr_;
  } else if (pslverr_) {
    result.fail("APB write of 0x%03x: unexpected pslverr", address);
  }
}

// ---------------------------------------------------------------------------

void Bench::read_build() {
  build = read(DSN_REG_BUILD);
  d_rx = build >> 16;
  if (options.d_rx_override >= 0) d_rx = static_cast<uint32_t>(options.d_rx_override);
  rs_built = build & 1;
  errins_built = (build >> 1) & 1;
  const uint32_t latency_register = read(DSN_REG_LATENCY);
  latency = (latency_register >> 16) & 0x1FFF;
}

void Bench::set_rx_force(uint32_t value) {
  write(DSN_REG_RX_MODE, value);
  rx_force = value & 3;
  if (model) model->write_rx_mode_force(static_cast<int>(rx_force));
}

dsn::RxConfig Bench::rx_config() const {
  dsn::RxConfig config;
  config.latency = latency;
  config.d_rx = d_rx;
  config.force_mode = rx_force >= 2;
  config.forced_mode = rx_force == 3 ? Mode::kRs : Mode::kStaircase;
  if (line.four_lanes()) config.d_rx += deskew_delay;
  config.four_lane = line.four_lanes();
  if (build) config.rs_codec = rs_built;
  return config;
}

void Bench::start_rx_model(const dsn::RxConfig& config) {
  model = std::make_unique<dsn::RxModel>(config);
  joined.clear();
  if (line.four_lanes()) deskew = std::make_unique<dsn::DeskewModel>();
  const uint64_t l = config.latency < 1024 ? 1024 : config.latency;
  rule.set_delay(l + config.d_rx);
}

void Bench::stop_rx_model() {
  if (model) rx.finish();
  model.reset();
  deskew.reset();
}

void Bench::drain() {
  // Five block periods before the stop
  const uint64_t tail = 5 * 510;
  rule.set_tail_from(line.words_out() > tail ? line.words_out() - tail : 0);
  line_stopped = true;
  // In loopback the receiver takes the transmit words, so the transmit side stops too
  if (internal_loopback) tx_ready = Pattern::never();
  const uint64_t l = model ? model->config().latency : latency;
  run(l + d_rx + 2 * dsn::kFrameWords);
  rx.finish();
  line_stopped = false;
}

}  // namespace tb
