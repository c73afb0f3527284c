#include "chain_bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstdarg>

#include "Vfv_chain_top.h"
#include "fv_cluster_regs.h"
#include "verilated.h"

namespace chain {

namespace {

constexpr int kTdcWords = 80;  // 256 x 10 bits
constexpr int kTotWords = 72;  // 256 x 9 bits
constexpr int kSclPeriod = 80;
constexpr int kBusFree = kSclPeriod;  // cycles of free bus before each START
constexpr int kMaxReported = 12;
constexpr int kL1aLatencyMargin = 8;
constexpr double kL1aProbability = 1.0 / 40.0;  // 1 MHz at 40 MHz crossings
constexpr int kCoefficientClearCycles = 1100;
constexpr int kDrainCrossings = 6000;

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* pattern, ...) {
  char text[4096];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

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

std::string words_text(const std::vector<uint16_t>& words, size_t from, size_t count) {
  std::string text;
  for (size_t index = from; index < words.size() && index < from + count; ++index)
    text += format(" %04X", words[index]);
  return text;
}

std::string record_text(uint16_t word0, uint16_t word1, uint16_t word2) {
  uint64_t bits = (static_cast<uint64_t>(word0) << 32) | (static_cast<uint64_t>(word1) << 16) | word2;
  return format("seed (%d,%d) offset %d mask 0x%02X t %d tot %d q %d",
                static_cast<int>((bits >> 43) & 0xF), static_cast<int>((bits >> 39) & 0xF),
                static_cast<int>((bits >> 35) & 0xF), static_cast<int>((bits >> 27) & 0xFF),
                static_cast<int16_t>((bits >> 11) & 0xFFFF), static_cast<int>((bits >> 1) & 0x3FF),
                static_cast<int>(bits & 1));
}

}  // namespace

// SETUP

ChainBench::ChainBench(const RunSetup& setup)
    : setup_(setup),
      random_(setup.seed * 13 + 5),
      noise_(setup.seed * 7 + 3),
      front_end_(setup.seed * 3 + 1),
      commands_(setup.seed * 5 + 2),
      readout_checker_(
          model_, [this](const std::string& text) { readout_error(text); },
          [this](int64_t crossing) { return strobe_cycle(crossing); }) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(setup.seed & 0x7FFFFFFF) | 1);
  context_->fatalOnError(false);
  // Assertions see random state until both resets have reached every register.
  context_->assertOn(false);
  top_ = std::make_unique<Vfv_chain_top>(context_.get(), "chain");

  int roc_pins = static_cast<int>(setup.seed % 8);
  int engine_pins = static_cast<int>((setup.seed + 3) % 8);
  top_->i_roc_i2c_address = roc_pins;
  top_->i_cluster_i2c_address = engine_pins;
  i2c_.set_device(FV_CLUSTER_I2C_ADDRESS(engine_pins));
  i2c_.set_period(kSclPeriod);

  parser_.on_frame = [this](const tb::LinkFrame& frame) {
    link_words_[frame.frame.l1id] = frame.words;
    readout_checker_.frame(frame, model_.crossings());
  };
  parser_.on_cut = [this](const tb::LinkCut& cut) { readout_checker_.cut(cut); };
  parser_.on_error = [this](const std::string& text) { readout_error("link " + text); };

  top_->i_roc_clk = 0;
  top_->i_cluster_clk = 0;
  top_->i_roc_rst_n = 0;
  top_->i_cluster_rst_n = 0;
  top_->i_bc_strobe = 0;
  top_->i_command = tb::command::kIdle;
  top_->i_roc_scl = 1;
  top_->i_roc_sda = 1;
  top_->i_cluster_scl = 1;
  top_->i_cluster_sda = 1;
  top_->i_ready = 1;
  top_->eval();
}

ChainBench::~ChainBench() { top_->final(); }

void ChainBench::check(bool ok, const std::string& name, const std::string& detail) {
  if (ok) {
    ++passed_;
    log_ += format("  PASS %s: %s\n", setup_.name.c_str(), name.c_str());
  } else {
    ++failed_;
    log_ += format("  FAIL %s: %s%s%s\n", setup_.name.c_str(), name.c_str(),
                   detail.empty() ? "" : ", ", detail.c_str());
  }
}

void ChainBench::note(const std::string& text) {
  if (reported_ < kMaxReported) {
    log_ += format("    %s (crossing %" PRIu64 ", cycle %" PRIu64 ")\n", text.c_str(),
                   model_.crossings(), cycle_);
  } else if (reported_ == kMaxReported) {
    log_ += format("    further notes not shown\n");
  }
  ++reported_;
}

// TIME

void ChainBench::cycle(bool roc_clock, uint8_t strobe) {
  if (aborted_) return;
  uint8_t roc_rst_n = roc_reset_request_ ? 0 : 1;
  top_->i_bc_strobe = strobe;
  top_->i_roc_rst_n = roc_rst_n;
  top_->i_cluster_rst_n = cluster_rst_n_;
  top_->i_ready = setup_.random_ready ? static_cast<uint8_t>(random_() & 1) : 1;

  uint8_t scl = 1, sda = 1;
  i2c_.drive(scl, sda, cycle_ + 1);
  bool bus = sda && !top_->o_cluster_sda_oe;
  top_->i_cluster_scl = scl;
  top_->i_cluster_sda = bus;
  i2c_.advance(bus);

  top_->i_roc_clk = 0;
  top_->i_cluster_clk = 0;
  top_->eval();
  context_->timeInc(1);
  bool taken = top_->o_valid && top_->i_ready;
  uint16_t word = top_->o_word;
  bool link_valid = top_->o_link_valid;
  uint16_t link_word = top_->o_link_word;

  top_->i_roc_clk = roc_clock;
  top_->i_cluster_clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;

  if (context_->gotError() || context_->gotFinish()) {
    check(false, "simulation", "the design stopped the simulation (message above)");
    aborted_ = true;
    return;
  }
  if (cluster_rst_n_ && link_valid) take_link_word(link_word);
  if (cluster_rst_n_ && taken) take_output(word);
  if (roc_clock) {
    rst_sample_[1] = rst_sample_[0];
    rst_sample_[0] = roc_rst_n;
    if (functional_ && top_->o_link_valid) parser_.word(top_->o_link_word, cycle_);
  }
}

void ChainBench::enter_readout_reset() {
  reset_entered_ = true;
  model_.reset();
  readout_checker_.reset();
  parser_.reset();
  front_end_.clear();
  commands_.clear();
  strobe_cycles_.assign(1, 0);
}

// One crossing of the readout chip as its own harness runs it: the crossing is functional once
// the strobe edge is out of the internal reset, that is i_rst_n was high two edges before it.
void ChainBench::crossing() {
  bool strobe_in_reset = rst_sample_[1] == 0;
  if (strobe_in_reset && !reset_entered_) enter_readout_reset();
  functional_ = !strobe_in_reset;
  if (functional_) reset_entered_ = false;

  fv::CrossingInput in;
  if (functional_) {
    uint64_t number = model_.crossings() + 1;
    in = front_end_.next(number);
    in.command = commands_.next(number);
    model_.crossing(in);
    readout_checker_.crossing_done(number);
    strobe_cycles_.push_back(cycle_ + 1);
    if (fv::decode_command(in.command).command == fv::Command::kLinkReset) {
      parser_.expect_burst(cycle_ + 1);
      readout_checker_.link_reset_sent(number);
    }
  }
  drive_front_end(in);
  cycle(true, 1);
  cycle(true, 0);
}

void ChainBench::step() {
  if (roc_running_)
    crossing();
  else
    engine_cycle();
}

void ChainBench::drive_front_end(const fv::CrossingInput& in) {
  // Pixels without a hit get random TDC values, which the chip must ignore.
  for (int word = 0; word < 8; ++word) top_->i_fe_hit[word] = 0;
  for (int word = 0; word < kTdcWords; ++word) {
    top_->i_fe_toa[word] = static_cast<uint32_t>(noise_());
    top_->i_fe_cal[word] = static_cast<uint32_t>(noise_());
  }
  for (int word = 0; word < kTotWords; ++word)
    top_->i_fe_tot[word] = static_cast<uint32_t>(noise_());

  for (int pixel = 0; pixel < fv::kPixels; ++pixel) {
    if (!in.hit[pixel]) continue;
    top_->i_fe_hit[pixel / 32] |= 1u << (pixel % 32);
    set_field(top_->i_fe_toa, 10 * pixel, 10, in.toa[pixel]);
    set_field(top_->i_fe_tot, 9 * pixel, 9, in.tot[pixel]);
    set_field(top_->i_fe_cal, 10 * pixel, 10, in.cal[pixel]);
  }
  top_->i_command = in.command;
}

// PHASES

// Both tops are clocked in reset until their outputs are defined. The readout chip then stays in
// reset with its clock stopped while the engine is configured, and its link valid stays low.
void ChainBench::power_up() {
  for (int index = 0; index < 4; ++index) crossing();
  context_->assertOn(true);
  cluster_rst_n_ = 1;
  for (int index = 0; index < kCoefficientClearCycles; ++index) engine_cycle();
}

bool ChainBench::transfer_done(int number, const std::string& what) {
  while (i2c_.busy() && !aborted_) step();
  if (i2c_.result(number).failed) {
    check(false, what, i2c_.result(number).error);
    return false;
  }
  return !aborted_;
}

bool ChainBench::engine_write(uint16_t address, const std::vector<uint16_t>& values) {
  int number = i2c_.write(address, values, kBusFree);
  if (!transfer_done(number, format("I2C write at 0x%02X", address))) return false;
  for (size_t index = 0; index < values.size(); ++index)
    cluster_.write_register(static_cast<uint16_t>(address + index), values[index]);
  return true;
}

bool ChainBench::engine_read(uint16_t address, int count, std::vector<uint16_t>& values) {
  int number = i2c_.read(address, count, kBusFree);
  if (!transfer_done(number, format("I2C read at 0x%02X", address))) return false;
  values = i2c_.result(number).data;
  return static_cast<int>(values.size()) == count;
}

void ChainBench::configure_engine() {
  std::uniform_int_distribution<int> small(-4096, 4096), full(-32768, 32767);

  bool written = engine_write(FV_CLUSTER_MODE, {FV_CLUSTER_MODE_CORRECT, setup_.time_cut});

  // One transfer per pixel, as the register address would run on from COEF_C2 to CLEAR. Every
  // eighth pixel takes full-range coefficients, which saturate the corrected time.
  for (int index = 0; index < setup_.pixels && written; ++index) {
    bool wide = index % 8 == 7;
    uint16_t c0 = static_cast<uint16_t>(wide ? full(random_) : small(random_));
    uint16_t c1 = static_cast<uint16_t>(wide ? full(random_) : small(random_));
    uint16_t c2 = static_cast<uint16_t>(full(random_));
    if (index == 0) {
      uint16_t pixel = static_cast<uint16_t>(setup_.first_pixel & 0xFF);
      written = engine_write(FV_CLUSTER_COEF_ADDRESS, {pixel, c0, c1, c2});
    } else {
      written = engine_write(FV_CLUSTER_COEF_C0, {c0, c1, c2});
    }
  }

  // read back the setup and the last pixel's coefficients
  uint16_t last = static_cast<uint16_t>((setup_.first_pixel + setup_.pixels - 1) & 0xFF);
  std::vector<uint16_t> setup_values, coefficients;
  bool read = written && engine_read(FV_CLUSTER_ID, 3, setup_values) &&
              engine_write(FV_CLUSTER_COEF_ADDRESS, {last}) &&
              engine_read(FV_CLUSTER_COEF_ADDRESS, 4, coefficients);
  std::string detail;
  if (read) {
    for (int index = 0; index < 3; ++index)
      if (setup_values[index] != cluster_.read_register(static_cast<uint16_t>(index)))
        detail += format(" register 0x%02X expected 0x%04X seen 0x%04X", index,
                         cluster_.read_register(static_cast<uint16_t>(index)), setup_values[index]);
    for (int index = 0; index < 4; ++index) {
      uint16_t address = static_cast<uint16_t>(FV_CLUSTER_COEF_ADDRESS + index);
      if (coefficients[index] != cluster_.read_register(address))
        detail += format(" register 0x%02X expected 0x%04X seen 0x%04X", address,
                         cluster_.read_register(address), coefficients[index]);
    }
  } else {
    detail = "configuration did not complete";
  }
  check(read && detail.empty(), format("engine setup and coefficients of %d pixels from %d read back",
                                       setup_.pixels, setup_.first_pixel),
        detail);
}

// The readout chip leaves reset at its register defaults, which are the target setup. Its start-up
// sync burst arms the engine's receiver.
void ChainBench::start_readout() {
  roc_running_ = true;
  for (int index = 0; index < 4; ++index) crossing();
  roc_reset_request_ = false;
  while (!functional_ && !aborted_) crossing();
}

void ChainBench::run_traffic() {
  fv::Model defaults;
  int latency = defaults.read_register(fv::reg::kLatency);
  int before = defaults.read_register(fv::reg::kWindow) & 0x7;
  uint64_t first = std::max<uint64_t>(model_.crossings() + 1, latency + before + kL1aLatencyMargin);

  commands_.set_orbit(model_.crossings() + 7, defaults.read_register(fv::reg::kOrbitLength));
  front_end_.set_occupancy(0.02);
  commands_.set_l1a_rate(kL1aProbability, first);
  for (int index = 0; index < setup_.traffic_crossings && !aborted_; ++index) crossing();
  commands_.set_l1a_rate(0.0);
}

void ChainBench::drain() {
  for (int index = 0; index < kDrainCrossings && !aborted_; ++index) {
    bool done = !readout_checker_.outstanding() && expected_.empty() && output_.empty() &&
                !parser_.in_frame();
    if (done) break;
    crossing();
  }
  for (int index = 0; index < 200; ++index) crossing();
  tally_.l1as = commands_.l1as();

  // before the readout chip's reset clears its model
  parser_.finish();
  readout_checker_.finish();
}

// The readout chip goes back into reset, which holds its link valid low, and its clock stops.
void ChainBench::stop_readout() {
  front_end_.set_occupancy(0.0);
  roc_reset_request_ = true;
  for (int index = 0; index < 4; ++index) crossing();
  roc_running_ = false;
  functional_ = false;
  for (int index = 0; index < 2000; ++index) engine_cycle();
}

void ChainBench::check_engine_registers() {
  std::vector<uint16_t> status, counters;
  bool read = engine_read(FV_CLUSTER_STATUS, 2, status) && engine_read(0x40, 16, counters);
  std::string detail;
  if (read) {
    for (int index = 0; index < 2; ++index) {
      uint16_t address = static_cast<uint16_t>(FV_CLUSTER_STATUS + index);
      if (status[index] != cluster_.read_register(address))
        detail += format(" register 0x%02X expected %d seen %d", address,
                         cluster_.read_register(address), status[index]);
    }
    for (int counter = 0; counter < 16; ++counter) {
      uint16_t want = cluster_.read_register(static_cast<uint16_t>(0x40 + counter));
      if (counters[counter] != want)
        detail += format(" counter %d expected %d seen %d", counter, want, counters[counter]);
    }
  } else {
    detail = "registers not read";
  }
  check(read && detail.empty(), "engine status, store level and counters after the traffic",
        detail);
}

// FRAMES

// crossings not yet run are placed two cycles apart after the last one
uint64_t ChainBench::strobe_cycle(int64_t crossing) const {
  if (crossing < 1 || strobe_cycles_.empty()) return 0;
  int64_t last = static_cast<int64_t>(strobe_cycles_.size()) - 1;
  if (crossing > last) return strobe_cycles_.back() + 2 * (crossing - last);
  return strobe_cycles_[crossing];
}

void ChainBench::readout_error(const std::string& text) {
  ++tally_.readout_errors;
  note("readout chip: " + text);
}

// The engine's model takes every word that the engine samples, so it sees the readout chip's
// frames as sent, losses and fill included.
void ChainBench::take_link_word(uint16_t word) {
  ++tally_.link_words;
  cluster_.input_word(word);
  fvc::Frame out;
  while (cluster_.pop_frame(&out)) {
    ++tally_.model_frames;
    expected_.push_back(out);
  }
}

// Output frames are cut by position: a header, then records (bit 15 set) until the trailer.
void ChainBench::take_output(uint16_t word) {
  output_.push_back(word);
  size_t size = output_.size();
  if (size == 1 && (word >> 12) != 0x1) {
    note(format("engine word 0x%04X where an output header belongs", word));
    ++tally_.mismatches;
    output_.clear();
    return;
  }
  if (size > 3 && (size - 3) % 3 == 1) output_trailer_ = !(word & 0x8000);
  if (output_trailer_ && (size - 3) % 3 == 0) {
    ++tally_.engine_frames;
    compare(output_);
    output_.clear();
    output_trailer_ = false;
  }
}

void ChainBench::compare(const std::vector<uint16_t>& seen) {
  if (expected_.empty()) {
    ++tally_.mismatches;
    note(format("engine frame L1ID %d with no frame from the engine's model:%s", seen[0] & 0xFFF,
                words_text(seen, 0, 12).c_str()));
    return;
  }
  fvc::Frame want = expected_.front();
  expected_.pop_front();
  if (!fvc::frame_matches(want, seen)) {
    ++tally_.mismatches;
    report_mismatch(want, seen);
    return;
  }

  ++tally_.frames;
  size_t records = (seen.size() - 6) / 3;
  tally_.records += records;
  tally_.hits += want.stored_hits;
  for (size_t index = 0; index < records; ++index)
    if ((seen[3 + 3 * index + 1] >> 11) & 0xFF) ++tally_.claimed;
  if (seen[seen.size() - 2] & (1 << 14)) ++tally_.fallback_frames;
  link_words_.erase(want.l1id);
}

void ChainBench::report_mismatch(const fvc::Frame& want, const std::vector<uint16_t>& seen) {
  note(format("engine frame %d differs from the engine's model (L1ID expected %d, seen %d)",
              static_cast<int>(tally_.engine_frames), want.l1id, seen[0] & 0xFFF));
  if (reported_ > kMaxReported) return;
  auto input = link_words_.find(want.l1id);
  if (input != link_words_.end())
    log_ += format("      link frame:%s\n",
                   words_text(input->second, 0, input->second.size()).c_str());
  log_ += format("      expected:%s\n", words_text(want.words, 0, want.words.size()).c_str());
  log_ += format("      seen:    %s\n", words_text(seen, 0, seen.size()).c_str());
  size_t length = std::max(want.words.size(), seen.size());
  for (size_t index = 3; index + 3 < length; index += 3) {
    bool want_record = index + 3 < want.words.size() && (want.words[index] & 0x8000);
    bool seen_record = index + 3 < seen.size() && (seen[index] & 0x8000);
    std::string left = want_record ? record_text(want.words[index], want.words[index + 1],
                                                 want.words[index + 2])
                                   : "-";
    std::string right =
        seen_record ? record_text(seen[index], seen[index + 1], seen[index + 2]) : "-";
    if (left != right)
      log_ += format("      record %zu: expected %s, seen %s\n", (index - 3) / 3, left.c_str(),
                     right.c_str());
  }
}

void ChainBench::check_frames() {
  const tb::Tally& readout = readout_checker_.tally();
  std::string counts = format("%" PRIu64 " L1As, %" PRIu64 " readout frames on the link, %" PRIu64
                              " engine model frames, %" PRIu64 " engine frames",
                              tally_.l1as, readout.frames, tally_.model_frames,
                              tally_.engine_frames);
  check(tally_.l1as > 0 && readout.frames == tally_.l1as &&
            tally_.model_frames == tally_.l1as && tally_.engine_frames == tally_.l1as,
        "one readout frame and one engine frame per L1A", counts);

  std::string excused;
  for (const auto& [cause, count] : readout.excused)
    excused += format(", %" PRIu64 " %s", count, cause.c_str());
  check(readout.frames > 0 && tally_.readout_errors == 0,
        "readout frames on the link against the readout chip's model",
        format("%" PRIu64 " findings", tally_.readout_errors));

  std::string detail = format("%" PRIu64 " differ, %zu expected and not seen", tally_.mismatches,
                              expected_.size());
  if (!output_.empty()) detail += format(", %zu words of an unfinished frame", output_.size());
  check(tally_.frames > 0 && tally_.mismatches == 0 && expected_.empty() && output_.empty(),
        "engine frames against the engine's model fed with the link words", detail);

  log_ += format("  %s: link %" PRIu64 " words, %" PRIu64 " window hits, %" PRIu64
                 " in frames%s\n",
                 setup_.name.c_str(), tally_.link_words, readout.expected_hits, readout.found_hits,
                 excused.empty() ? "" : (", missing" + excused.substr(1)).c_str());
  log_ += format("  %s: compared %" PRIu64 " engine frames, %" PRIu64 " records (%" PRIu64
                 " with claimed neighbours), %" PRIu64 " hits; %" PRIu64
                 " frames with the fallback flag\n",
                 setup_.name.c_str(), tally_.frames, tally_.records, tally_.claimed, tally_.hits,
                 tally_.fallback_frames);
}

}  // namespace chain
