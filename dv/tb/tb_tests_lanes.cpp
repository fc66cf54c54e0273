// Top-level tests: four-lane line side
#include <algorithm>
#include <array>
#include <cstdlib>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "tb_test_util.h"

#include "Vdsn_fec.h"

namespace tb {

namespace {

constexpr uint32_t kFlags = dsn::kUserUncorrectable | dsn::kUserUnprotected;
constexpr uint64_t kLaneWordBits = dsn::kLaneBits;
constexpr uint64_t kSkewLimit = 64;

std::string order_text(const Order& order) {
  char text[32];
  std::snprintf(text, sizeof text, "%d%d%d%d", order[0], order[1], order[2], order[3]);
  return text;
}

// Registers as the deskew model reads them
struct DeskewRegs {
  uint32_t status = 0;
  uint32_t map = 0;
  uint32_t skew = 0;
};

DeskewRegs read_deskew(Bench& b) {
  DeskewRegs regs;
  regs.status = b.read(DSN_REG_DESKEW_STATUS);
  regs.map = b.read(DSN_REG_LANE_MAP);
  regs.skew = b.read(DSN_REG_DESKEW_SKEW);
  return regs;
}

bool deskew_locked(uint32_t status) { return (status & DSN_DESKEW_LOCKED_MASK) != 0; }

// Physical lane p reads logical lane map[p] when its valid bit is set
int mapped_lane(uint32_t map, int physical) {
  if (!(map & DSN_LANE_MAP_VALID_MASK(physical))) return -1;
  return static_cast<int>((map & DSN_LANE_MAP_LOGICAL_MASK(physical)) >> DSN_LANE_MAP_LOGICAL_SHIFT(physical));
}

std::string regs_text(const DeskewRegs& regs) {
  char text[96];
  std::snprintf(text, sizeof text, "DESKEW_STATUS 0x%08x LANE_MAP 0x%08x DESKEW_SKEW %u", regs.status, regs.map,
                regs.skew);
  return text;
}

// The register file shows the deskew unit a few cycles after the lane words, so the
// model's status is compared field by field once it has settled. With independent
// gaps the skew moves by a few words from cycle to cycle, so it gets `skew_slack`.
void check_deskew_regs(Result& r, Bench& b, const char* when, int skew_slack = 0) {
  const DeskewRegs regs = read_deskew(b);
  const dsn::DeskewStatus s = b.deskew->status();
  r.check(deskew_locked(regs.status) == s.locked, "%s: deskew lock reads %d, model %d (%s)", when,
          deskew_locked(regs.status), s.locked, regs_text(regs).c_str());
  for (int p = 0; p < 4; ++p) {
    const bool in_frame = (regs.status >> (DSN_DESKEW_IN_FRAME_SHIFT + p)) & 1u;
    const bool lof = (regs.status >> (DSN_DESKEW_LOF_SHIFT + p)) & 1u;
    r.check(in_frame == s.lanes[p].in_frame, "%s: lane %d in frame reads %d, model %d (%s)", when, p, in_frame,
            s.lanes[p].in_frame, regs_text(regs).c_str());
    r.check(lof == s.lanes[p].lof, "%s: lane %d LOF reads %d, model %d (%s)", when, p, lof, s.lanes[p].lof,
            regs_text(regs).c_str());
    const int expected = s.lanes[p].in_frame ? s.lanes[p].logical : -1;
    if (expected >= 0 || mapped_lane(regs.map, p) >= 0)
      r.check(mapped_lane(regs.map, p) == expected, "%s: lane %d maps to logical %d, model %d (%s)", when, p,
              mapped_lane(regs.map, p), expected, regs_text(regs).c_str());
  }
  const struct {
    const char* name;
    uint32_t mask;
    bool expected;
  } causes[] = {
      {"lane OOF", DSN_DESKEW_LANE_OOF_MASK, s.cause_oof},
      {"slip", DSN_DESKEW_SLIP_MASK, s.cause_slip},
      {"duplicated or missing lane", DSN_DESKEW_LANE_MISSING_MASK, s.cause_duplicate},
      {"MFAS copies disagree", DSN_DESKEW_MFAS_MASK, s.cause_mfas},
      {"skew beyond the limit", DSN_DESKEW_SKEW_OVER_MASK, s.cause_skew},
  };
  for (const auto& cause : causes)
    r.check(((regs.status & cause.mask) != 0) == cause.expected, "%s: cause %s reads %d, model %d (%s)", when,
            cause.name, (regs.status & cause.mask) != 0, cause.expected, regs_text(regs).c_str());
  if (s.locked)
    r.check(std::abs(static_cast<int>(regs.skew) - s.skew) <= skew_slack, "%s: DESKEW_SKEW %u, model %d lane words",
            when, regs.skew, s.skew);
}

// Client words that left with wrong data and neither flag
struct Unflagged {
  uint64_t words = 0;
  uint64_t wrong = 0;
  uint64_t unflagged = 0;
  uint64_t flagged = 0;
  uint64_t first_cycle = 0;
  std::vector<std::string> examples;
};

void watch_unflagged(Bench& b, Unflagged& u) {
  b.rule.on_word = [&b, &u](const ClientOut& out, const PayloadPlace& place) {
    const int errors = bit_errors(out.data, b.history.word(place.sequence));
    ++u.words;
    u.flagged += (out.user & kFlags) != 0;
    if (!errors) return;
    ++u.wrong;
    if (out.user & kFlags) return;
    if (!u.unflagged) u.first_cycle = out.cycle;
    ++u.unflagged;
    if (u.examples.size() < 4) {
      char text[160];
      std::snprintf(text, sizeof text, "cycle %llu, transmit frame %llu payload word %d, %d bits, tuser 0x%x",
                    static_cast<unsigned long long>(out.cycle),
                    static_cast<unsigned long long>(place.frame_word / kFrame), place.index, errors, out.user);
      u.examples.emplace_back(text);
    }
  };
}

void check_unflagged(Result& r, const Unflagged& u) {
  r.note("client words %llu, %llu with wrong data, %llu flagged", static_cast<unsigned long long>(u.words),
         static_cast<unsigned long long>(u.wrong), static_cast<unsigned long long>(u.flagged));
  r.check(u.unflagged == 0, "%llu wrong client words left with neither flag, the first %s",
          static_cast<unsigned long long>(u.unflagged), u.examples.empty() ? "" : u.examples[0].c_str());
  for (size_t i = 1; i < u.examples.size(); ++i) r.note("unflagged: %s", u.examples[i].c_str());
}

// Runs until the deskew unit reads locked
bool wait_deskew_lock(Bench& b, uint64_t limit) {
  return b.run_until([&] { return deskew_locked(b.read(DSN_REG_DESKEW_STATUS)); }, limit, "deskew lock");
}

void finish_lanes(Result& r, Bench& b, bool require_clean) {
  b.drain();
  print_rx_summary(r, b);
  if (b.model) check_counters(r, b);
  if (require_clean) check_clean(r, b);
}

// ---------------------------------------------------------------------------
// Lock and traffic

// Runs shorter than about 24 frames end before a decoded block freezes clean, so their
// words are all flagged unprotected and only the long runs require clean words
void lanes_traffic(Result& r, const RunOptions& o, const LaneSetup& s, uint64_t frames, const char* what,
                   int skew_slack = 0, bool require_clean = false) {
  Bench b(r, o, (frames + 60) * kFrame * 4);
  lanes_start(b, s);
  Unflagged u;
  watch_unflagged(b, u);
  // Lock takes about two lane frames and the skew, then the receiver's frame and
  // multiframe lock
  if (!wait_deskew_lock(b, 8 * kFrame)) return;
  r.check(b.deskew->status().locked, "%s: the design locked, the model did not", what);
  // The receive aligner confirms the FAS of the second frame after the deskew lock
  // and locks the multiframe on the third. A FAS or MFAS hit by line errors puts
  // the lock a frame or more later (six frames at BER 4.5e-3 with seed 1), so we
  // wait for it, and the model must be locked too.
  const uint64_t deskew_locked_at = b.cycle();
  uint32_t status = 0;
  b.run_until([&] { return ((status = b.read(DSN_REG_STATUS)) & kLocked) == kLocked; }, 12 * kFrame,
              "in frame and multiframe lock");
  r.check((status & kLocked) == kLocked, "%s: STATUS 0x%02x, in frame and multiframe lock expected", what, status);
  r.note("%s: in frame and multiframe lock %llu cycles after the deskew lock", what,
         static_cast<unsigned long long>(b.cycle() - deskew_locked_at));
  if (b.model) {
    b.run(8);
    const dsn::RxStatus model = b.model->status();
    r.check(model.in_frame && model.mf_locked, "%s: the design locked, the model is in frame %d, multiframe lock %d",
            what, model.in_frame, model.mf_locked);
  }
  run_frames(b, 2);
  check_deskew_regs(r, b, what, skew_slack);
  run_frames(b, frames);
  check_deskew_regs(r, b, what, skew_slack);
  finish_lanes(r, b, require_clean);
  check_unflagged(r, u);
  r.check(b.rx.matched() > (frames - 8) * dsn::kPayloadWords, "%s: only %llu client words compared", what,
          static_cast<unsigned long long>(b.rx.matched()));
  r.check(b.rule.latency_errors() == 0 && b.rule.latency_checked() > 0,
          "%s: %llu of %llu words off the latency from the latest lane", what,
          static_cast<unsigned long long>(b.rule.latency_errors()),
          static_cast<unsigned long long>(b.rule.latency_checked()));
}

void test_lanes_lock_orders(Result& r, const RunOptions& o) {
  const Order orders[] = {{0, 1, 2, 3}, {3, 2, 1, 0}, {2, 0, 3, 1}};
  dsn::Xoshiro256 rng(o.seed * 0x9E3779B97F4A7C15ull + dsn::named_seed("lanes_lock_orders"));
  for (const Order& order : orders) {
    LaneSetup s;
    s.order = order;
    for (uint64_t& skew : s.skew) skew = rng.below(kSkewLimit * kLaneWordBits + 1);
    // The earliest lane sets the reference, so the spread stays within the limit
    const uint64_t least = *std::min_element(s.skew.begin(), s.skew.end());
    for (uint64_t& skew : s.skew) skew -= least;
    s.ber = 1e-4;
    RunOptions local = o;
    local.seed_name = "lanes_lock_orders_" + order_text(order);
    r.note("order %s, skews %llu %llu %llu %llu bits", order_text(order).c_str(),
           static_cast<unsigned long long>(s.skew[0]), static_cast<unsigned long long>(s.skew[1]),
           static_cast<unsigned long long>(s.skew[2]), static_cast<unsigned long long>(s.skew[3]));
    lanes_traffic(r, local, s, frames_scaled(o, 10), ("order " + order_text(order)).c_str());
  }
}

// Skew of exactly the limit, on lanes that share a gapped valid, so that the skew
// in lane words never changes
void test_lanes_skew_limit(Result& r, const RunOptions& o) {
  LaneSetup s;
  s.order = {1, 3, 0, 2};
  s.skew = {0, kSkewLimit * kLaneWordBits, 37, kSkewLimit * kLaneWordBits};
  s.valid.assign(4, Pattern::periodic(2, 3));
  s.latency = 3561;
  s.ber = 1e-4;
  lanes_traffic(r, o, s, frames_scaled(o, 10), "skew of 64 lane words");
}

void test_lanes_skew_past_limit(Result& r, const RunOptions& o) {
  Bench b(r, o, 30 * kFrame * 4);
  LaneSetup s;
  s.order = {1, 3, 0, 2};
  s.skew = {0, (kSkewLimit + 1) * kLaneWordBits, 0, 3};
  s.valid.assign(4, Pattern::periodic(2, 3));
  s.ber = 1e-4;
  s.model = false;
  lanes_start(b, s);
  uint64_t client_words = 0;
  b.each_cycle = [&] { client_words += b.rx_valid; };
  run_frames(b, 12);
  const DeskewRegs regs = read_deskew(b);
  r.check(!deskew_locked(regs.status), "skew of 65 lane words: deskew locked (%s)", regs_text(regs).c_str());
  r.check((regs.status & DSN_DESKEW_SKEW_OVER_MASK) != 0, "skew of 65 lane words: no skew error (%s)",
          regs_text(regs).c_str());
  r.check(!b.deskew->status().locked && b.deskew->status().skew_errors > 0, "model locked or saw no skew error");
  r.check(client_words == 0, "%llu client words with the deskew unit never locked",
          static_cast<unsigned long long>(client_words));
  r.check((b.read(DSN_REG_STATUS) & DSN_STATUS_IN_FRAME_MASK) == 0, "receive aligner in frame without deskew lock");
}

// Independent gaps on every lane at two rates
void test_lanes_gapped(Result& r, const RunOptions& o) {
  LaneSetup s;
  s.order = {2, 3, 1, 0};
  s.skew = {700, 0, 3 * kLaneWordBits + 5, 40 * kLaneWordBits};
  for (int p = 0; p < 4; ++p) s.valid.push_back(Pattern::random(p < 2 ? 0.8 : 0.75, o.seed * 31 + p));
  s.ber = 1e-4;
  lanes_traffic(r, o, s, frames_scaled(o, 12), "independent gaps", 16);
}

// The latency from the latest lane's quarter of every word is constant
void test_lanes_latency(Result& r, const RunOptions& o) {
  Bench b(r, o, 40 * kFrame * 4);
  LaneSetup s;
  s.order = {3, 1, 2, 0};
  s.skew = {9 * kLaneWordBits, 0, 60 * kLaneWordBits + 77, 2};
  for (int p = 0; p < 4; ++p) s.valid.push_back(Pattern::random(0.9, o.seed * 57 + p));
  s.ber = 1e-4;
  lanes_start(b, s);
  if (!wait_deskew_lock(b, 8 * kFrame)) return;
  run_frames(b, frames_scaled(o, 16));
  b.drain();
  print_rx_summary(r, b);
  const uint64_t total = b.latency + b.d_rx + b.deskew_delay;
  r.note("L %u, D_RX %u, deskew delay %u", b.latency, b.d_rx, b.deskew_delay);
  r.check(total <= kLatencyBudget, "latency from the latest lane %llu above %u", static_cast<unsigned long long>(total),
          kLatencyBudget);
  r.check(b.rule.latency_checked() > 8 * dsn::kPayloadWords, "latency checked on only %llu words",
          static_cast<unsigned long long>(b.rule.latency_checked()));
  r.check(b.rule.latency_errors() == 0 && b.rule.min_latency() == b.rule.max_latency() &&
              b.rule.max_latency() == total,
          "latency from the latest lane varies from %llu to %llu, %llu expected, %llu words off",
          static_cast<unsigned long long>(b.rule.min_latency()), static_cast<unsigned long long>(b.rule.max_latency()),
          static_cast<unsigned long long>(total), static_cast<unsigned long long>(b.rule.latency_errors()));
}

// Loopback feeds the four lanes from the transmit word, with no skew. The DSP takes
// nine words in ten, so four periods span at most 2,259 cycles and the 2,560th word
// after a word comes 2,844 cycles after it. L = 2,800 keeps four periods for every
// block and lets no word leave early.
void test_lanes_loopback(Result& r, const RunOptions& o) {
  Bench b(r, o, 40 * kFrame * 4);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.set_rx_force(2);
  b.write(DSN_REG_LANE_MODE, DSN_LANE_MODE_FOUR_LANE_MASK);
  b.write(DSN_REG_LATENCY, 2800);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  b.write(DSN_REG_CTRL, DSN_CTRL_LOOPBACK_MASK);
  b.run(4);
  b.read_build();
  const uint32_t mode = b.read(DSN_REG_LANE_MODE);
  b.deskew_delay = (mode & DSN_LANE_MODE_DELAY_MASK) >> DSN_LANE_MODE_DELAY_SHIFT;
  r.check(mode & DSN_LANE_MODE_ACTIVE_MASK, "LANE_MODE reads 0x%08x, four lanes in use expected", mode);
  r.check(b.latency == 2800, "L in use reads %u, 2800 expected", b.latency);
  b.line.set_four_lanes(true);
  b.internal_loopback = true;
  b.check_latency_rule = false;
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::periodic(9, 10);
  b.start_rx_model(b.rx_config());

  // Every word after the first few delivered frames leaves with neither flag
  uint64_t frames_seen = 0;
  uint64_t flagged_late = 0;
  uint64_t uncorrectable = 0;
  bool counting = true;
  b.each_cycle = [&] {
    if (!b.rx_valid || !counting) return;
    const uint8_t user = b.top()->rx_client_tuser_o;
    frames_seen += (user & dsn::kUserFrameStart) != 0;
    uncorrectable += (user & dsn::kUserUncorrectable) != 0;
    if (frames_seen > 8 && (user & kFlags)) ++flagged_late;
  };
  if (!wait_deskew_lock(b, 8 * kFrame)) return;
  run_frames(b, frames_scaled(o, 24));
  const uint64_t frames_before_drain = frames_seen;
  // The stop at the end leaves the last blocks unprotected
  counting = false;
  b.drain();
  print_rx_summary(r, b);
  r.check(b.rx.matched() > 8 * dsn::kPayloadWords, "only %llu client words compared",
          static_cast<unsigned long long>(b.rx.matched()));
  r.check(uncorrectable == 0, "%llu words flagged uncorrectable in loopback at BER 0",
          static_cast<unsigned long long>(uncorrectable));
  r.check(frames_before_drain > 8 && flagged_late == 0, "%llu words flagged after the first 8 frames of %llu",
          static_cast<unsigned long long>(flagged_late), static_cast<unsigned long long>(frames_before_drain));
}

// The operating point in four-lane mode, bit-exact with the model
void test_lanes_post_fec(Result& r, const RunOptions& o) {
  LaneSetup s;
  s.order = {3, 0, 2, 1};
  s.skew = {1500, 0, 64 * kLaneWordBits, 23 * kLaneWordBits + 99};
  s.ber = 4.5e-3;
  lanes_traffic(r, o, s, frames_scaled(o, 48), "4.5e-3", 0, true);
}

// ---------------------------------------------------------------------------
// Faults on one lane in mid-traffic

struct Fault {
  const char* what;
  std::function<void(Bench&)> apply;
  std::function<void(Bench&)> heal;  // null: the fault stays
  // Status bits that the loss must show
  uint32_t cause;
};

void lanes_fault(Result& r, const RunOptions& o, const Fault& fault) {
  Bench b(r, o, 80 * kFrame * 4);
  LaneSetup s;
  s.order = {2, 0, 1, 3};
  s.skew = {3 * kLaneWordBits + 7, 0, 50 * kLaneWordBits + 100, 17};
  s.ber = 1e-4;
  s.model = false;
  lanes_start(b, s);
  Unflagged u;
  watch_unflagged(b, u);
  if (!wait_deskew_lock(b, 8 * kFrame)) return;
  b.write(DSN_REG_IRQ_ENABLE, DSN_IRQ_DESKEW_LOST_MASK);
  run_frames(b, 14);
  const uint32_t irq_before = b.read(DSN_REG_IRQ_STATUS);
  r.check(!b.irq, "%s: irq_o high before the fault, IRQ_STATUS 0x%03x, %s, model lost the lock %llu times",
          fault.what, irq_before, regs_text(read_deskew(b)).c_str(),
          static_cast<unsigned long long>(b.deskew->status().losses));
  r.check(b.deskew->status().losses == 0, "%s: model lost the lock before the fault", fault.what);

  fault.apply(b);
  const uint64_t at = b.cycle();
  // Five lane frames to see the fault, and room to spare
  b.run_until([&] { return !deskew_locked(b.read(DSN_REG_DESKEW_STATUS)); }, 8 * kFrame, "loss of deskew lock");
  r.note("%s: lock lost %llu cycles after the fault, model %s", fault.what,
         static_cast<unsigned long long>(b.cycle() - at), b.deskew->status().losses ? "lost it too" : "did not");
  b.run(64);
  const DeskewRegs regs = read_deskew(b);
  r.check((regs.status & fault.cause) != 0, "%s: the loss shows none of the causes 0x%x (%s)", fault.what, fault.cause,
          regs_text(regs).c_str());
  r.check(b.irq && (b.read(DSN_REG_IRQ_STATUS) & DSN_IRQ_DESKEW_LOST_MASK), "%s: no DESKEW_LOST interrupt",
          fault.what);
  r.check(b.deskew->status().losses == 1, "%s: model lost the lock %llu times", fault.what,
          static_cast<unsigned long long>(b.deskew->status().losses));
  const uint32_t status = b.read(DSN_REG_STATUS);
  r.check(!(status & DSN_STATUS_IN_FRAME_MASK), "%s: receive aligner still in frame after the loss (STATUS 0x%02x)",
          fault.what, status);

  if (fault.heal) {
    run_frames(b, 6);
    fault.heal(b);
    if (wait_deskew_lock(b, 16 * kFrame)) {
      b.run_until([&] { return (b.read(DSN_REG_STATUS) & kLocked) == kLocked; }, 8 * kFrame,
                  "receive lock after the deskew lock");
      run_frames(b, 14);
      check_deskew_regs(r, b, fault.what);
    }
  } else {
    run_frames(b, 20);
    check_deskew_regs(r, b, fault.what);
  }
  b.drain();
  print_rx_summary(r, b);
  check_unflagged(r, u);
}

void test_lanes_slip_bit(Result& r, const RunOptions& o) {
  // The slipped lane's mark and MFAS copy go bad in the same lane word, and the
  // specification does not say which of the two causes is seen first
  Fault f{"one-bit slip", [](Bench& b) { b.line.slip_lane(2, 1); }, nullptr,
          DSN_DESKEW_LANE_OOF_MASK | DSN_DESKEW_MFAS_MASK};
  lanes_fault(r, o, f);
}

void test_lanes_slip_word(Result& r, const RunOptions& o) {
  Fault f{"one-word slip", [](Bench& b) { b.line.slip_lane(1, -static_cast<int>(kLaneWordBits)); }, nullptr,
          DSN_DESKEW_LANE_OOF_MASK | DSN_DESKEW_MFAS_MASK};
  lanes_fault(r, o, f);
}

void test_lanes_noise(Result& r, const RunOptions& o) {
  Fault f{"noise lane", [](Bench& b) { b.line.set_lane_noise(3, true); },
          [](Bench& b) { b.line.set_lane_noise(3, false); }, DSN_DESKEW_LANE_OOF_MASK | DSN_DESKEW_MFAS_MASK};
  lanes_fault(r, o, f);
}

void test_lanes_stall(Result& r, const RunOptions& o) {
  // The latest lane's valid stops for 100 cycles while the others go on, so the others'
  // FIFOs run ahead of it by more than the skew limit. The transmit side keeps sending,
  // so that the other lanes do not run dry during the stall.
  Fault f{"lane stall",
          [](Bench& b) {
            b.line_queue_limit = 1024;
            b.line.set_lane_pattern(2, Pattern::never());
            b.run(100);
            b.line.set_lane_pattern(2, Pattern::always());
          },
          nullptr, DSN_DESKEW_SKEW_OVER_MASK};
  lanes_fault(r, o, f);
}

// ---------------------------------------------------------------------------
// Lanes that never make a frame

void lanes_no_lock(Result& r, const RunOptions& o, const LaneSetup& setup, uint32_t condition, const char* what,
                   const std::function<bool(const dsn::DeskewStatus&)>& model_condition) {
  Bench b(r, o, 40 * kFrame * 4);
  LaneSetup s = setup;
  s.model = false;
  s.ber = 1e-4;
  lanes_start(b, s);
  uint64_t client_words = 0;
  bool ever_locked = false;
  b.each_cycle = [&] { client_words += b.rx_valid; };
  for (int i = 0; i < 12; ++i) {
    run_frames(b, 1);
    ever_locked |= deskew_locked(b.read(DSN_REG_DESKEW_STATUS));
  }
  const DeskewRegs regs = read_deskew(b);
  r.check(!ever_locked, "%s: deskew locked", what);
  r.check((regs.status & condition) != 0, "%s: condition 0x%x not shown (%s)", what, condition,
          regs_text(regs).c_str());
  r.check(!b.deskew->status().locked && model_condition(b.deskew->status()), "%s: the model locked or missed the condition",
          what);
  r.check(client_words == 0, "%s: %llu client words", what, static_cast<unsigned long long>(client_words));
}

void test_lanes_duplicate(Result& r, const RunOptions& o) {
  LaneSetup s;
  s.order = {0, 2, 1, 2};
  lanes_no_lock(r, o, s, DSN_DESKEW_LANE_MISSING_MASK, "two physical lanes carry logical lane 2",
                [](const dsn::DeskewStatus& d) { return d.duplicate; });
}

void test_lanes_lag_255(Result& r, const RunOptions& o) {
  LaneSetup s;
  s.skew = {0, 0, 255 * kLaneWordBits, 0};
  lanes_no_lock(r, o, s, DSN_DESKEW_MFAS_MASK, "lane 2 lags by 255 lane words",
                [](const dsn::DeskewStatus& d) { return d.mfas_disagree; });
}

void test_lanes_lag_200(Result& r, const RunOptions& o) {
  LaneSetup s;
  s.order = {1, 0, 3, 2};
  s.skew = {0, 200 * kLaneWordBits, 0, 0};
  lanes_no_lock(r, o, s, DSN_DESKEW_MFAS_MASK, "lane 1 lags by 200 lane words",
                [](const dsn::DeskewStatus& d) { return d.mfas_disagree; });
}

// ---------------------------------------------------------------------------
// Receive reset alone, in four-lane mode

// Cycles until the next marker starts on any lane, and since the last one ended
bool far_from_markers(const Bench& b, uint64_t margin) {
  for (int p = 0; p < 4; ++p) {
    const int logical = b.line.lane_order()[p];
    const uint64_t delay = b.line.lane_delay_bits(p);
    const uint64_t word = b.line.lane_words_out(p);
    const uint64_t marker = dsn::lane_marker_position(logical);
    // Lane word in which the marker of lane frame f starts
    for (uint64_t f = 0; f < 1000; ++f) {
      const uint64_t first = (delay + kLaneWordBits * (marker + kFrame * f)) / kLaneWordBits;
      const uint64_t last = (delay + kLaneWordBits * (marker + kFrame * f) + dsn::kMarkerBits - 1) / kLaneWordBits;
      if (last + margin < word) continue;
      if (first <= word + margin) return false;
      break;
    }
  }
  return true;
}

void test_lanes_reset_rx(Result& r, const RunOptions& o) {
  Bench b(r, o, 90 * kFrame * 4);
  LaneSetup s;
  s.order = {1, 2, 3, 0};
  s.skew = {30 * kLaneWordBits, 0, 5, 12 * kLaneWordBits + 64};
  s.ber = 1e-4;
  lanes_start(b, s);
  if (!wait_deskew_lock(b, 8 * kFrame)) return;
  run_frames(b, 12);

  bool in_reset = false;
  uint64_t since = 0;
  int open = 0;
  b.each_cycle = [&] {
    if (in_reset && b.cycle() >= since + 4) open += b.rx_valid;
  };
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  in_reset = true;
  since = b.cycle();
  b.rx.cut(since);
  b.counters_before = b.model->counters();
  b.model.reset();
  b.deskew.reset();
  b.feed_model = false;
  b.run(8);
  // Released where no lane is near a marker, so that the design and a new model find
  // the same markers
  b.run_until([&] { return far_from_markers(b, 12); }, 4 * kFrame, "point between markers");
  b.write(DSN_REG_CTRL, 0);
  in_reset = false;
  // First access in the cycle after the receive reset ends
  const uint32_t status = b.read(DSN_REG_DESKEW_STATUS);
  const uint32_t mode = b.read(DSN_REG_LANE_MODE);
  b.each_cycle = nullptr;
  b.feed_model = true;
  b.start_rx_model(b.rx_config());
  b.rule.restart_warmup();
  r.check(open == 0, "%d cycles with rx_client_tvalid high in RX_RESET", open);
  r.check(!deskew_locked(status), "DESKEW_STATUS right after RX_RESET: 0x%08x", status);
  r.check((mode & ~DSN_LANE_MODE_DELAY_MASK) == (DSN_LANE_MODE_FOUR_LANE_MASK | DSN_LANE_MODE_ACTIVE_MASK),
          "LANE_MODE right after RX_RESET: 0x%08x", mode);
  if (!wait_deskew_lock(b, 8 * kFrame)) return;
  r.check(b.deskew->status().locked, "the design locked again, the model did not");
  run_frames(b, 20);
  check_deskew_regs(r, b, "after RX_RESET");
  finish_lanes(r, b, false);
}

// ---------------------------------------------------------------------------
// One-lane mode

// Bits 3:1 of rx_line_valid_i carry noise and are ignored
void test_lanes_one_lane_spare_valids(Result& r, const RunOptions& o) {
  Bench b(r, o, 40 * kFrame * 4);
  b.spare_valid_noise = true;
  loop_start(b, 1e-4, Pattern::random(0.8, o.seed + 5));
  const uint32_t mode = b.read(DSN_REG_LANE_MODE);
  r.check((mode & ~DSN_LANE_MODE_DELAY_MASK) == 0, "LANE_MODE reads 0x%08x after reset", mode);
  run_frames(b, frames_scaled(o, 14));
  const DeskewRegs regs = read_deskew(b);
  r.check(!deskew_locked(regs.status), "deskew locked in one-lane mode (%s)", regs_text(regs).c_str());
  finish_loop(r, b, false);
}

// LANE_MODE is taken only when the receive datapath leaves reset
void test_lanes_mode_register(Result& r, const RunOptions& o) {
  Bench b(r, o, 40 * kFrame * 4);
  loop_start(b, 0);
  run_frames(b, 6);
  b.write(DSN_REG_LANE_MODE, DSN_LANE_MODE_FOUR_LANE_MASK);
  const uint32_t mode = b.read(DSN_REG_LANE_MODE);
  r.check((mode & ~DSN_LANE_MODE_DELAY_MASK) == DSN_LANE_MODE_FOUR_LANE_MASK,
          "LANE_MODE reads 0x%08x before the receive reset", mode);
  run_frames(b, 6);
  const uint32_t status = b.read(DSN_REG_STATUS);
  r.check((status & kLocked) == kLocked, "one-lane receive lost its lock on a LANE_MODE write: STATUS 0x%02x", status);
  b.write(DSN_REG_LANE_MODE, 0);
  finish_loop(r, b, false);
}

// Physical lane 0, which sets the start position, is the latest lane and exactly the skew
// limit behind physical lane 3. Clean lanes, each valid in every cycle.
void test_lanes_lane0_latest(Result& r, const RunOptions& o) {
  LaneSetup s;
  s.order = {3, 0, 1, 2};
  s.skew = {kSkewLimit * kLaneWordBits, 55 * kLaneWordBits, 31 * kLaneWordBits, 0};
  lanes_traffic(r, o, s, frames_scaled(o, 10), "lane 0 late by the skew limit");
}

// ---------------------------------------------------------------------------
// A mark image in a lane's payload

// The far end's client places the FAS and an MFAS copy that counts with the frame at
// frame bytes 640 to 646, which is bits 0 to 55 of line word 10 and so the start of lane
// word 10 of logical lane 0. The lanes run in order with no skew, and the receive
// datapath leaves its reset after the true FAS of a frame and before the image, so lane 0
// takes the image and the others their true marks. The image lane lags the others by 10
// words and its copies agree with theirs, so the deskew unit locks, and the receive
// aligner goes in frame on the FAS image. Its frames do not decode, and after four
// failures every lane leaves its mark. Lane 0 then confirms the true FAS (a slip), the
// others their old positions, and the far end's data follows.
void test_lanes_image_leave(Result& r, const RunOptions& o) {
  constexpr int kImageWord = 10;
  constexpr int kImageByte = kImageWord * dsn::kWordBytes;
  constexpr int kPayloadWord = (kImageByte - dsn::kOhBytes) / dsn::kWordBytes;
  constexpr int kPayloadByte = (kImageByte - dsn::kOhBytes) % dsn::kWordBytes;
  constexpr uint64_t kFrames = 64;
  Bench b(r, o, (kFrames + 60) * kFrame * 4);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.read_build();
  b.set_rx_force(2);
  b.write(DSN_REG_LANE_MODE, DSN_LANE_MODE_FOUR_LANE_MASK);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  b.deskew_delay = (b.read(DSN_REG_LANE_MODE) & DSN_LANE_MODE_DELAY_MASK) >> DSN_LANE_MODE_DELAY_SHIFT;
  b.line.set_four_lanes(true);

  // Image and copy, scrambled so that they reach the line exact. Row 0's scrambler byte
  // over byte 6 applies to the copy.
  const std::vector<uint8_t>& key = dsn::scrambler_keystream_bytes();
  const uint8_t fas[6] = {0xF6, 0xF6, 0xF6, 0x28, 0x28, 0x28};
  b.client.shape = [&](Word& word) {
    const uint64_t sequence = b.history.size();
    if (sequence % dsn::kPayloadWords != kPayloadWord) return;
    const uint64_t frame = 1 + sequence / dsn::kPayloadWords;
    for (int i = 0; i < 6; ++i) word.set_byte(kPayloadByte + i, key[kImageByte + i] ^ fas[i]);
    word.set_byte(kPayloadByte + 6, key[kImageByte + 6] ^ key[6] ^ static_cast<uint8_t>(frame % dsn::kMfFrames));
  };
  uint64_t images = 0;
  uint64_t line_frames = 0;
  b.line.corrupt = [&](uint64_t word, Word& data) {
    if (word % kFrame != kImageWord || word < kFrame) return;
    ++line_frames;
    bool image = data.byte(6) == ((word / kFrame) % dsn::kMfFrames ^ key[6]);
    for (int i = 0; i < 6; ++i) image &= data.byte(i) == fas[i];
    images += image;
  };
  b.client.set_pattern(Pattern::always());
  b.run(300);
  b.tx_ready = Pattern::always();
  b.run_until([&] { return b.line.lane_words_out(0) >= 2 * kFrame + 2; }, 4 * kFrame, "frame 2 on lane 0");
  b.write(DSN_REG_CTRL, 0);
  const uint64_t start_word = b.line.lane_words_out(0);
  b.run(2);
  b.start_rx_model(b.rx_config());
  b.rule.set_warmup_frames(warmup_for(0));
  r.check(start_word % kFrame < static_cast<uint64_t>(kImageWord),
          "the receive reset ended at lane word %llu of a frame, after the image",
          static_cast<unsigned long long>(start_word % kFrame));

  // Far-end words, the model's fourth failure, and the cycles in which each lane takes
  // the lane word of its held mark
  uint64_t words = 0;
  uint64_t far_end = 0;
  uint64_t other_after = 0;
  uint64_t first_far_end = UINT64_MAX;
  uint64_t fourth_failure = UINT64_MAX;
  std::array<uint64_t, 4> lane_words = {0, 0, 0, 0};
  std::vector<std::pair<uint64_t, int>> marks;
  b.each_cycle = [&] {
    if (fourth_failure == UINT64_MAX && b.model->counters().decode_failures >= 4) fourth_failure = b.cycle();
    for (int p = 0; p < 4; ++p) {
      const uint64_t now = b.line.lane_words_out(p);
      const uint64_t held = p == 0 ? kImageWord : static_cast<uint64_t>(dsn::lane_marker_position(p));
      for (uint64_t w = lane_words[p]; w < now; ++w)
        if (w % kFrame == held) marks.emplace_back(b.cycle(), p);
      lane_words[p] = now;
    }
    if (!b.rx_valid) return;
    Word data;
    for (int i = 0; i < 8; ++i)
      data.w[i] = uint64_t{b.top()->rx_client_tdata_o[2 * i]} | uint64_t{b.top()->rx_client_tdata_o[2 * i + 1]} << 32;
    ++words;
    if (b.history.find(data)) {
      ++far_end;
      first_far_end = std::min(first_far_end, b.cycle());
    } else if (first_far_end != UINT64_MAX) {
      ++other_after;
    }
  };

  // Deskew status once a frame: lock changes and the causes seen without lock
  bool locked = false;
  int locks = 0;
  int losses = 0;
  uint32_t causes = 0;
  uint32_t irq = 0;
  for (uint64_t frame = 0; frame < kFrames; ++frame) {
    run_frames(b, 1);
    const uint32_t status = b.read(DSN_REG_DESKEW_STATUS);
    if (deskew_locked(status) != locked) ++(locked ? losses : locks);
    locked = deskew_locked(status);
    if (!locked && locks > 0) causes |= status;
    irq |= b.read(DSN_REG_IRQ_STATUS);
  }
  const uint32_t status = b.read(DSN_REG_STATUS);
  const uint32_t oof_events = b.read(DSN_REG_OOF_EVENTS);
  check_deskew_regs(r, b, "after the recovery");
  b.each_cycle = nullptr;
  const dsn::DeskewStatus deskew = b.deskew->status();
  const dsn::Counters counters = b.model->counters();

  // Held marks taken near the fourth failure, where the specification leaves the mark
  // at which the lanes leave open. The failure counts up to 32 cycles after the block
  // freezes, the model takes it at the freeze and passes it on three cycles late, and a
  // lane judges a mark up to 7 cycles after it takes it.
  int near = 0;
  for (const auto& mark : marks) {
    if (fourth_failure == UINT64_MAX || mark.first + 12 < fourth_failure || mark.first > fourth_failure + 32) continue;
    ++near;
    r.note("lane %d takes its held mark in cycle %llu, %+lld from the model's fourth failure", mark.second,
           static_cast<unsigned long long>(mark.first), static_cast<long long>(mark.first - fourth_failure));
  }
  r.note("receive reset ended at lane word %llu; deskew locked %d and lost %d times, causes seen 0x%08x; model: %llu "
         "losses, %llu slips, %llu failed and %llu passed decode results, fourth failure in cycle %llu with %d held "
         "marks near it; %llu client words, %llu of them the far end's data, the first in cycle %llu; OOF_EVENTS %u",
         static_cast<unsigned long long>(start_word), locks, losses, causes,
         static_cast<unsigned long long>(deskew.losses), static_cast<unsigned long long>(deskew.slips),
         static_cast<unsigned long long>(counters.decode_failures),
         static_cast<unsigned long long>(counters.decode_passes), static_cast<unsigned long long>(fourth_failure),
         near, static_cast<unsigned long long>(words), static_cast<unsigned long long>(far_end),
         static_cast<unsigned long long>(first_far_end), oof_events);
  r.check(images == line_frames && images >= kFrames, "%llu of %llu frames carry the image at line word 10",
          static_cast<unsigned long long>(images), static_cast<unsigned long long>(line_frames));
  r.check(near == 0, "the model cannot place the lanes' exit: %d held marks taken within 12 cycles before and 32 "
          "after its fourth failure", near);
  r.check(deskew.losses == 1 && deskew.lost_oof && deskew.slips >= 1,
          "model: %llu losses (lane OOF %d) and %llu slips, one loss by lane OOF and a slip of lane 0 expected",
          static_cast<unsigned long long>(deskew.losses), deskew.lost_oof,
          static_cast<unsigned long long>(deskew.slips));
  r.check(counters.decode_failures >= 4 && counters.oof_events == 1,
          "model: %llu failed decode results and %llu OOF entries, at least 4 and exactly 1 expected",
          static_cast<unsigned long long>(counters.decode_failures),
          static_cast<unsigned long long>(counters.oof_events));
  r.check(locks == 2 && losses == 1, "deskew locked %d and lost the lock %d times, twice and once expected", locks,
          losses);
  r.check(causes & DSN_DESKEW_LANE_OOF_MASK, "DESKEW_STATUS without the lane OOF cause while unlocked (0x%08x)",
          causes);
  r.check(irq & DSN_IRQ_DESKEW_LOST_MASK, "IRQ_STATUS 0x%03x without DESKEW_LOST", irq);
  r.check(oof_events == 1, "OOF_EVENTS reads %u, 1 expected", oof_events);
  r.check((status & kLocked) == kLocked, "STATUS 0x%02x at the end, in frame and multiframe lock expected", status);
  r.check(far_end >= 8 * dsn::kPayloadWords && other_after == 0,
          "%llu of %llu client words carry the far end's data, %llu other words after the first of them",
          static_cast<unsigned long long>(far_end), static_cast<unsigned long long>(words),
          static_cast<unsigned long long>(other_after));
  finish_lanes(r, b, false);
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

}  // namespace

// Four-lane mode from power-on: LANE_MODE is written and taken as the receive
// datapath leaves its soft reset
void lanes_start(Bench& b, const LaneSetup& s) {
  Result& r = b.result;
  b.tx_ready = Pattern::never();
  b.power_on();
  b.read_build();
  b.set_rx_force(2);
  b.write(DSN_REG_LANE_MODE, DSN_LANE_MODE_FOUR_LANE_MASK);
  if (s.latency) b.write(DSN_REG_LATENCY, s.latency);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  b.write(DSN_REG_CTRL, 0);
  b.run(4);
  b.read_build();
  const uint32_t mode = b.read(DSN_REG_LANE_MODE);
  r.check((mode & ~DSN_LANE_MODE_DELAY_MASK) == (DSN_LANE_MODE_FOUR_LANE_MASK | DSN_LANE_MODE_ACTIVE_MASK),
          "LANE_MODE reads 0x%08x after the receive reset, four lanes in use expected", mode);
  b.deskew_delay = (mode & DSN_LANE_MODE_DELAY_MASK) >> DSN_LANE_MODE_DELAY_SHIFT;

  b.line.set_four_lanes(true);
  b.line.set_lane_order(s.order);
  for (int p = 0; p < 4; ++p) {
    b.line.set_lane_skew(p, s.skew[p]);
    if (!s.valid.empty()) b.line.set_lane_pattern(p, s.valid[p]);
  }
  b.line.set_ber(s.ber);
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  if (s.model) {
    b.start_rx_model(b.rx_config());
  } else {
    b.deskew = std::make_unique<dsn::DeskewModel>();
    b.rule.set_delay(b.latency + b.d_rx + b.deskew_delay);
  }
  b.rule.set_warmup_frames(warmup_for(s.ber));
}

const std::vector<TestCase>& lane_test_cases() {
  static const std::vector<TestCase> cases = {
      {"lanes_lock_orders", test_lanes_lock_orders, Set::kCi},
      {"lanes_skew_limit", test_lanes_skew_limit, Set::kCi},
      {"lanes_skew_past_limit", test_lanes_skew_past_limit, Set::kCi},
      {"lanes_gapped", test_lanes_gapped, Set::kCi},
      {"lanes_latency", test_lanes_latency, Set::kCi},
      {"lanes_loopback", test_lanes_loopback, Set::kCi},
      {"lanes_slip_bit", test_lanes_slip_bit, Set::kCi},
      {"lanes_slip_word", test_lanes_slip_word, Set::kCi},
      {"lanes_noise", test_lanes_noise, Set::kCi},
      {"lanes_stall", test_lanes_stall, Set::kCi},
      {"lanes_duplicate", test_lanes_duplicate, Set::kCi},
      {"lanes_lag_255", test_lanes_lag_255, Set::kCi},
      {"lanes_lag_200", test_lanes_lag_200, Set::kCi},
      {"lanes_reset_rx", test_lanes_reset_rx, Set::kCi},
      {"lanes_one_lane_spare_valids", test_lanes_one_lane_spare_valids, Set::kCi},
      {"lanes_mode_register", test_lanes_mode_register, Set::kCi},
      {"lanes_post_fec_4.5e-3", test_lanes_post_fec, Set::kLong},
      {"lanes_lane0_latest", test_lanes_lane0_latest, Set::kCiFull},
      {"lanes_image_leave", test_lanes_image_leave, Set::kCiFull},
  };
  return cases;
}

}  // namespace tb
