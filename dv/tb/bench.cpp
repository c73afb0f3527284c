#include "bench.h"

#include <cinttypes>
#include <cstdio>

#include "../../sw/fv_roc_regs.h"
#include "Vfv_roc_top.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr int kMaxReported = 30;
constexpr int kTdcWords = 80;  // 256 x 10 bits
constexpr int kTotWords = 72;  // 256 x 9 bits

template <typename Words>
void set_field(Words& words, int lsb, int width, uint32_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1)
      words[position / 32] |= mask;
    else
      words[position / 32] &= ~mask;
  }
}

// The model is constructed with the instance name top.
common::UpsetTargets upset_targets() {
  common::UpsetTargets targets;
  targets.scope = "top.fv_roc_top";
  targets.rules = {
      {UpsetKind::kRegister, "copy_r", ""},
      {UpsetKind::kRegister, "run_r", ""},
      {UpsetKind::kResetChain, "chain_r", ""},
      {UpsetKind::kFlopRam, "memory", "fv_ram_flop"},
      {UpsetKind::kSram, "memory", ""},
  };
  targets.stimulus = UpsetKind::kCommand;
  targets.stimulus_bits = 8;
  return targets;
}

int slot_spacing(int rate) { return rate == 0 ? 4 : rate == 1 ? 2 : 1; }

// Cycle after the strobe cycle in which a crossing reads the register. The model takes a write
// before the first crossing whose read comes in or after the cycle of the write.
int read_offset(uint16_t address) {
  switch (address) {
    case fv::reg::kOrbitLength: return 1;
    case fv::reg::kWindow:
    case fv::reg::kLateBound: return 6;
    case fv::reg::kClear: return 2;  // an event shows 4 cycles after its strobe cycle
    default: break;
  }
  // o_inject follows the value of the cycle after the CAL, which the model reads one crossing on
  if (address >= fv::reg::kInjectEnable && address < fv::reg::kInjectEnable + fv::kColumns)
    return -1;
  return 0;
}

// Strobe level of each cycle of a crossing, from its predicted phase-0 cycle on, and the strobe
// errors that the chip counts in them.
std::vector<bool> crossing_strobes(StrobeError kind) {
  switch (kind) {
    case StrobeError::kMissing: return {false, false};
    case StrobeError::kEarly: return {true, true, false};
    case StrobeError::kLate: return {false, true, false};
    case StrobeError::kExtra: return {true, true, true, false};
    default: return {true, false};
  }
}

int strobe_error_count(StrobeError kind) {
  switch (kind) {
    case StrobeError::kMissing:
    case StrobeError::kEarly: return 1;
    case StrobeError::kLate:
    case StrobeError::kExtra: return 2;
    default: return 0;
  }
}

std::string hex(uint16_t value) {
  char text[8];
  std::snprintf(text, sizeof text, "0x%04X", value);
  return text;
}

}  // namespace

int Bench::scl_period = 80;

Bench::Bench(const std::string& name, uint64_t seed, uint64_t max_cycles)
    : random(seed * 13 + 5),
      front_end(seed * 3 + 1),
      commands(seed * 5 + 2),
      i2c(FV_ROC_I2C_ADDRESS(seed % 8)),
      checker(
          model, [this](const std::string& text) { error(text); },
          [this](int64_t crossing) { return strobe_cycle(crossing); }),
      upsets(
          upset_targets(), seed * 11 + 4, [this](const std::string& text) { error(text); },
          [this](int bit) { commands.flip_next(bit); }),
      name_(name),
      max_cycles_(max_cycles),
      noise_(seed * 7 + 3) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed & 0x7FFFFFFF) | 1);
  context_->fatalOnError(false);
  // Assertions see random state until the first reset has reached every register.
  context_->assertOn(false);
  top_ = std::make_unique<Vfv_roc_top>(context_.get(), "top");
  started_ = std::chrono::steady_clock::now();

  int address_bits = static_cast<int>(seed % 8);
  top_->i_i2c_address = address_bits;
  i2c.set_period(scl_period);

  parser.on_frame = [this](const LinkFrame& frame) { checker.frame(frame, crossing()); };
  parser.on_cut = [this](const LinkCut& cut) { checker.cut(cut); };
  parser.on_error = [this](const std::string& text) { error(text); };
  triplication_check = [](Bench& bench) { bench.check_status_registers(); };

  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->i_bc_strobe = 0;
  top_->i_command = command::kIdle;
  top_->i_scl = 1;
  top_->i_sda = 1;
  top_->eval();
}

Bench::~Bench() { top_->final(); }

double Bench::seconds() const {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - started_).count();
}

void Bench::error(const std::string& text) {
  ++errors_;
  if (on_error) on_error(text);
  if (reported_ < kMaxReported) {
    std::printf("  ERROR %s, crossing %" PRIu64 ", cycle %" PRIu64 ": %s\n", name_.c_str(),
                crossing(), cycle_, text.c_str());
  } else if (reported_ == kMaxReported) {
    std::printf("  ERROR %s: further errors not shown\n", name_.c_str());
  }
  ++reported_;
}

bool Bench::busy_output() const { return top_->o_busy; }

// crossings not yet run are placed two cycles apart after the last one
uint64_t Bench::strobe_cycle(int64_t crossing) const {
  if (crossing < 1 || strobe_cycles_.empty()) return 0;
  int64_t last = static_cast<int64_t>(strobe_cycles_.size()) - 1;
  if (crossing > last) return strobe_cycles_.back() + 2 * (crossing - last);
  return strobe_cycles_[crossing];
}

// RESET

void Bench::reset(int crossings_low, bool release_in_phase1) {
  uint64_t resets = resets_;
  reset_requested_ = true;
  for (int index = 0; index < crossings_low; ++index) step();
  release_reset(release_in_phase1);
  while (resets_ == resets || !was_functional_) step();
}

void Bench::release_reset(bool in_phase1) { release_phase_ = in_phase1 ? 1 : 0; }

void Bench::pulse_reset(bool in_phase1) {
  if (in_phase1)
    pulse_phase1_ = true;
  else
    release_reset(true);
}

void Bench::enter_reset() {
  reset_entered_ = true;
  ++resets_;
  model.reset();
  checker.reset();
  parser.reset();
  i2c.abort();
  front_end.clear();
  commands.clear();
  strobe_cycles_.assign(1, 0);
  strobe_errors_.clear();
  reset_output_reported_ = false;
  first_slot_ = true;
  frame_spacing_ = 0;
  previous_rate_ = 2;
  link_resets_ = 0;
  if (on_reset) on_reset(*this);
}

// TIME

void Bench::apply_writes() {
  for (const I2cMaster::RegisterWrite& write : i2c.take_writes()) pending_writes_.push_back(write);

  uint64_t strobe = cycle_ + 1;
  std::vector<I2cMaster::RegisterWrite> later;
  for (const I2cMaster::RegisterWrite& write : pending_writes_) {
    if (static_cast<int64_t>(strobe) + read_offset(write.address) <
        static_cast<int64_t>(write.effect_cycle)) {
      later.push_back(write);
      continue;
    }
    if (write.address == fv::reg::kLinkRate) {
      previous_rate_ = model.read_register(fv::reg::kLinkRate);
      rate_written_cycle_ = write.effect_cycle;
    }
    model.write_register(write.address, write.value);
  }
  pending_writes_.swap(later);
}

void Bench::step() {
  uint8_t rst_strobe = reset_requested_ ? 0 : 1;
  uint8_t rst_phase1 = rst_strobe;
  if (release_phase_ >= 0) {
    rst_strobe = release_phase_ == 0 ? 1 : 0;
    rst_phase1 = 1;
    reset_requested_ = false;
    release_phase_ = -1;
  }
  if (pulse_phase1_) {
    rst_phase1 = 0;
    pulse_phase1_ = false;
  }

  // The strobe edge is inside the internal reset when i_rst_n was low two edges before it.
  bool strobe_in_reset = rst_sample_[1] == 0;
  if (strobe_in_reset) ever_reset_ = true;
  bool functional = ever_reset_ && !strobe_in_reset;
  if (strobe_in_reset && !reset_entered_) enter_reset();
  if (functional) reset_entered_ = false;

  fv::CrossingInput in;
  StrobeError strobe_error = StrobeError::kNone;
  if (functional) {
    apply_writes();
    uint64_t number = model.crossings() + 1;
    in = front_end.next(number);
    in.command = commands.next(number);
    auto scheduled = strobe_errors_.find(number);
    if (scheduled != strobe_errors_.end()) {
      strobe_error = scheduled->second;
      strobe_errors_.erase(scheduled);
    }
    in.strobe_errors = strobe_error_count(strobe_error);
    model.crossing(in);
    checker.crossing_done(number);
    strobe_cycles_.push_back(cycle_ + 1);
    if (fv::decode_command(in.command).command == fv::Command::kLinkReset) {
      ++link_resets_;
      parser.expect_burst(cycle_ + 1);
      checker.link_reset_sent(number);
    }
  } else {
    i2c.take_writes();
    pending_writes_.clear();
    if (reset_noise_) in = front_end.noise();
  }

  // The crossing's inputs go with its predicted phase-0 cycle. A strobe in a later cycle comes
  // with random inputs, which the chip must ignore.
  std::vector<bool> strobes = crossing_strobes(strobe_error);
  drive_inputs(in);
  edge(strobes[0], rst_strobe);
  if (functional) check_inject(true);
  for (size_t index = 1; index < strobes.size(); ++index) {
    if (strobes[index]) drive_inputs(front_end.noise());

    // a reset that starts after the strobe cycle drops the crossing just sampled
    bool in_reset = rst_sample_[1] == 0;
    if (in_reset && functional && !reset_entered_) {
      pending_writes_.clear();
      enter_reset();
    }
    edge(strobes[index], rst_phase1);
    if (functional && !in_reset) check_inject(false);
  }
  was_functional_ = functional;
  if (reset_entered_ && !context_->assertOn()) context_->assertOn(true);
}

void Bench::run(int crossings) {
  for (int index = 0; index < crossings; ++index) step();
}

void Bench::run_until(uint64_t crossing_number) {
  while (crossing() < crossing_number) step();
}

void Bench::drain(int max_crossings) {
  commands.set_l1a_rate(0.0);
  for (int index = 0; index < max_crossings; ++index) {
    if (!checker.outstanding() && !parser.in_frame() && !commands.scheduled_pending()) {
      run(40);
      return;
    }
    step();
  }
  error("link did not drain within " + std::to_string(max_crossings) + " crossings, " +
        std::to_string(model.expected().size()) + " frames outstanding");
}

void Bench::finish() {
  drain();
  if (triplication_check) triplication_check(*this);

  // a hit excused as a lost second hit must have stepped its pixel's counter
  int checked = 0;
  for (int pixel : checker.second_hit_pixels()) {
    if (++checked > 8) break;
    uint16_t lost = read(static_cast<uint16_t>(fv::reg::kLostCount + pixel), 1)[0];
    if (lost == 0)
      error("LOST_COUNT[" + std::to_string(pixel) +
            "]: expected at least 1 for a hit excused as a lost second hit, seen 0");
  }
  run(20);
  parser.finish();
  checker.finish();
}

void Bench::drive_inputs(const fv::CrossingInput& in) {
  // Pixels without a hit get random TDC values, which the chip must ignore.
  for (int word = 0; word < 8; ++word) top_->i_fe_hit[word] = 0;
  for (int word = 0; word < kTdcWords; ++word) {
    top_->i_fe_toa[word] = static_cast<uint32_t>(noise_());
    top_->i_fe_cal[word] = static_cast<uint32_t>(noise_());
  }
  for (int word = 0; word < kTotWords; ++word) top_->i_fe_tot[word] = static_cast<uint32_t>(noise_());

  for (int pixel = 0; pixel < fv::kPixels; ++pixel) {
    if (!in.hit[pixel]) continue;
    top_->i_fe_hit[pixel / 32] |= 1u << (pixel % 32);
    set_field(top_->i_fe_toa, 10 * pixel, 10, in.toa[pixel]);
    set_field(top_->i_fe_tot, 9 * pixel, 9, in.tot[pixel]);
    set_field(top_->i_fe_cal, 10 * pixel, 10, in.cal[pixel]);
  }
  top_->i_command = in.command;
}

void Bench::edge(bool strobe, uint8_t rst_n) {
  top_->i_bc_strobe = strobe;
  top_->i_rst_n = rst_n;

  uint8_t scl = 1, sda = 1;
  i2c.drive(scl, sda, cycle_ + 1);
  bool bus = sda && !top_->o_sda_oe;
  top_->i_scl = scl;
  top_->i_sda = bus;
  i2c.advance(bus);

  top_->i_clk = 0;
  top_->eval();
  context_->timeInc(1);
  top_->i_clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;

  internal_reset_ = rst_sample_[1] == 0;
  rst_sample_[1] = rst_sample_[0];
  rst_sample_[0] = rst_n;
  after_edge();
}

void Bench::tolerate_assertions() {
  tolerate_assertions_ = true;
  context_->errorLimit(1 << 30);
}

void Bench::after_edge() {
  if (tolerate_assertions_) assertion_reports_ = context_->errorCount();
  if (context_->gotError() || context_->gotFinish()) {
    error("the design stopped the simulation (assertion or $fatal, message above)");
    throw TestAbort("design assertion");
  }
  if (cycle_ > max_cycles_) {
    error("watchdog: " + std::to_string(max_cycles_) + " cycles used up");
    throw TestAbort("watchdog");
  }
  if (!ever_reset_) return;

  if (internal_reset_) {
    bool inject = false;
    for (int word = 0; word < 8; ++word) inject |= top_->o_inject[word] != 0;
    if ((top_->o_link_valid || top_->o_link_word != fv::kIdleWord || inject || top_->o_busy ||
         top_->o_sda_oe) &&
        !reset_output_reported_) {
      error("outputs in reset: expected link_valid 0, link_word 0x4B78, inject 0, busy 0, "
            "sda_oe 0; seen " +
            std::to_string(top_->o_link_valid) + ", " + hex(top_->o_link_word) + ", " +
            std::to_string(inject) + ", " + std::to_string(top_->o_busy) + ", " +
            std::to_string(top_->o_sda_oe));
      reset_output_reported_ = true;
    }
    last_valid_cycle_ = cycle_ + 4;
    last_word_ = fv::kIdleWord;
    first_slot_ = true;
    return;
  }

  check_link();
  upsets.cycle();
  if (measuring_) {
    busy_cycles_ += top_->o_busy;
    ++measured_cycles_;
  }
}

void Bench::check_link() {
  uint16_t word = top_->o_link_word;
  int64_t since = static_cast<int64_t>(cycle_) - static_cast<int64_t>(last_valid_cycle_);

  if (!top_->o_link_valid) {
    if (word != last_word_ && !word_change_reported_) {
      error("link word changed from " + hex(last_word_) + " to " + hex(word) +
            " outside a word slot");
      word_change_reported_ = true;
    }
    if (since > 4 && !slot_gap_reported_) {
      error("no word slot for " + std::to_string(since) + " cycles");
      slot_gap_reported_ = true;
    }
    return;
  }

  last_valid_cycle_ = cycle_;
  last_word_ = word;
  if (first_slot_) {
    first_slot_ = false;
  } else {
    // A rate change waits for the end of a frame, so both rates are accepted for a while. The
    // chip takes a register a few SCL edges before the master has seen the acknowledge.
    int rate = model.read_register(fv::reg::kLinkRate);
    bool recent = cycle_ - rate_written_cycle_ < 20000 && rate_written_cycle_ != 0;
    bool writing = i2c.busy() && (since == 1 || since == 2 || since == 4);
    bool allowed = since == slot_spacing(rate) || writing ||
                   (recent && since == slot_spacing(previous_rate_));
    if (parser.in_frame()) {
      if (frame_spacing_ == 0) frame_spacing_ = static_cast<int>(since);
      allowed &= since == frame_spacing_;
    } else {
      frame_spacing_ = 0;
    }
    if (!allowed && !spacing_reported_) {
      error("word slots " + std::to_string(since) + " cycles apart, LINK_RATE " +
            std::to_string(rate) + " expects " + std::to_string(slot_spacing(rate)));
      spacing_reported_ = true;
    }
  }
  parser.word(word, cycle_);
}

void Bench::check_inject(bool strobe_edge) {
  std::array<bool, 256> now = model.inject_now();
  std::array<bool, 256> next = model.inject_next();
  std::array<bool, 256> seen{};
  int wrong = 0, first = -1;
  for (int pixel = 0; pixel < fv::kPixels; ++pixel) {
    seen[pixel] = (top_->o_inject[pixel / 32] >> (pixel % 32)) & 1;
    bool bad = strobe_edge ? seen[pixel] != now[pixel] : seen[pixel] && !now[pixel] && !next[pixel];
    if (bad && wrong++ == 0) first = pixel;
  }
  if (wrong)
    error("o_inject " + std::string(strobe_edge ? "after the strobe edge" : "in phase 1") + ": " +
          std::to_string(wrong) + " pixels differ, first pixel " + std::to_string(first) +
          " expected " + std::to_string(now[first]) + " seen " + std::to_string(seen[first]));
  if (strobe_edge) front_end.note_inject(seen);
}

// I2C

void Bench::wait_i2c(int number) {
  while (!i2c.result(number).done) step();
  const I2cMaster::Transfer& transfer = i2c.result(number);
  if (transfer.failed)
    error("I2C " + std::string(transfer.read ? "read" : "write") + " at " + hex(transfer.address) +
          ": " + transfer.error);
}

void Bench::write(uint16_t address, const std::vector<uint16_t>& values) {
  wait_i2c(i2c.write(address, values));
}

std::vector<uint16_t> Bench::read(uint16_t address, int count) {
  int number = i2c.read(address, count);
  wait_i2c(number);
  std::vector<uint16_t> values = i2c.result(number).data;
  values.resize(count, 0);
  return values;
}

void Bench::check_registers(uint16_t address, int count) {
  std::vector<uint16_t> values = read(address, count);
  for (int index = 0; index < count; ++index) {
    uint16_t where = static_cast<uint16_t>(address + index);
    uint16_t known = fv::Model::known_bits(where);
    uint16_t want = model.read_register(where);
    if ((values[index] ^ want) & known)
      error("register " + hex(where) + ": expected " + hex(want & known) + " (mask " + hex(known) +
            "), seen " + hex(values[index] & known));
  }
}

void Bench::configure(const ChipSetup& setup) {
  write(fv::reg::kLatency,
        {static_cast<uint16_t>(setup.latency),
         static_cast<uint16_t>(setup.before | (setup.after << 4)),
         static_cast<uint16_t>(setup.late_bound), static_cast<uint16_t>(setup.link_rate),
         static_cast<uint16_t>(setup.source), static_cast<uint16_t>(setup.self_threshold),
         static_cast<uint16_t>(setup.cal_delay), static_cast<uint16_t>(setup.orbit_length),
         static_cast<uint16_t>(setup.ring_busy_free)});
  check_registers(fv::reg::kChipId, 13);
  commands.set_orbit_length(setup.orbit_length);
}

void Bench::check_status_registers() {
  uint16_t status = read(fv::reg::kStatus, 1)[0];
  std::vector<uint16_t> counters = read(fv::reg::kCounter, fv::kCounterCount);

  uint16_t known = fv::Model::known_bits(fv::reg::kStatus);
  uint16_t want = model.read_register(fv::reg::kStatus);
  if ((status ^ want) & known)
    error("STATUS: expected " + hex(want & known) + " (mask " + hex(known) + "), seen " +
          hex(status & known));
  for (int counter = 0; counter < fv::kCounterCount; ++counter) {
    uint16_t where = static_cast<uint16_t>(fv::reg::kCounter + counter);
    uint16_t mask = fv::Model::known_bits(where);
    uint16_t expected = model.read_register(where);
    if ((counters[counter] ^ expected) & mask)
      error("COUNTER[" + std::to_string(counter) + "]: expected " + std::to_string(expected) +
            ", seen " + std::to_string(counters[counter]));
  }

  // without upsets no stored word is corrected and the triplicated copies always agree
  if (!upsets_injected) {
    if (status & (fv::kStatusRegUncorrectable | fv::kStatusRegTmrMismatch))
      error("STATUS: expected no ECC or triplication error without upsets, seen " + hex(status));
    for (int counter : {0, 1, 2, 3, 4, 5, 6, 7, 11, 12, 13, 14, 15, 16, 25})
      if (counters[counter] != 0)
        error("COUNTER[" + std::to_string(counter) + "]: expected 0 without upsets, seen " +
              std::to_string(counters[counter]));
  }
  if (expect_no_strobe_errors) {
    uint16_t strobe_errors = model.read_register(
        static_cast<uint16_t>(fv::reg::kCounter + fv::kCounterStrobeErrors));
    if (counters[18] != strobe_errors)
      error("COUNTER[18] strobe errors: expected " + std::to_string(strobe_errors) + ", seen " +
            std::to_string(counters[18]));
    if ((status ^ want) & fv::kStatusRegStrobeError)
      error("STATUS bit 1 strobe error: expected " + hex(want & fv::kStatusRegStrobeError) +
            ", seen " + hex(status & fv::kStatusRegStrobeError));
  }
  uint64_t link_resets = std::min<uint64_t>(link_resets_, 0xFFFF);
  if (counters[29] != link_resets)
    error("COUNTER[29] link resets: expected " + std::to_string(link_resets) + ", seen " +
          std::to_string(counters[29]));
}

// MEASUREMENT

void Bench::print_summary() const {
  std::printf("  link: %" PRIu64 " frames, %" PRIu64 " cut, %" PRIu64 " fill words, %" PRIu64
              " idle words (longest run %d), %" PRIu64 " periodic syncs, %" PRIu64 " bursts\n",
              parser.frames, parser.cut_frames, parser.fill_words, parser.idle_words,
              parser.longest_idle_run, parser.periodic_syncs, parser.bursts);
  if (assertion_reports_)
    std::printf("  design assertions reported and passed over: %" PRIu64 "\n", assertion_reports_);
  std::printf("  front end: %" PRIu64 " hits, %" PRIu64 " injected; commands: %" PRIu64
              " L1As, %" PRIu64 " words with bit errors\n",
              front_end.hits(), front_end.injected(), commands.l1as(), commands.flipped_words());
  checker.print(stdout);
}

void Bench::start_measurement() {
  measuring_ = true;
  busy_cycles_ = 0;
  measured_cycles_ = 0;
}

}  // namespace tb
