#include "upset_injector.h"

#include <algorithm>
#include <cinttypes>
#include <cstdlib>

namespace common {

namespace {

std::string text(PLI_BYTE8* value) { return value ? value : ""; }

int range_bound(vpiHandle array, PLI_INT32 side) {
  vpiHandle bound = vpi_handle(side, array);
  if (!bound) return 0;
  s_vpi_value value{};
  value.format = vpiIntVal;
  vpi_get_value(bound, &value);
  vpi_release_handle(bound);
  return value.value.integer;
}

const char* heading(UpsetKind kind) {
  switch (kind) {
    case UpsetKind::kRegister: return "triplicated registers";
    case UpsetKind::kSram: return "SRAM models";
    case UpsetKind::kFlopRam: return "flop RAMs";
    case UpsetKind::kCam: return "CAM banks";
    case UpsetKind::kBoundary: return "event lists";
    case UpsetKind::kResetChain: return "reset chains";
    case UpsetKind::kCommand: return "command words";
    case UpsetKind::kInput: return "input words";
  }
  return "";
}

}  // namespace

const char* upset_kind_name(UpsetKind kind) {
  switch (kind) {
    case UpsetKind::kRegister: return "triplicated register copy";
    case UpsetKind::kSram: return "SRAM model word";
    case UpsetKind::kFlopRam: return "flop RAM word";
    case UpsetKind::kCam: return "CAM entry";
    case UpsetKind::kBoundary: return "event list entry";
    case UpsetKind::kResetChain: return "reset synchronizer stage";
    case UpsetKind::kCommand: return "command word";
    case UpsetKind::kInput: return "input word";
  }
  return "";
}

UpsetInjector::UpsetInjector(UpsetTargets targets, uint64_t seed, ErrorSink error,
                             StimulusFlip flip_stimulus)
    : targets_(std::move(targets)),
      random_(seed),
      error_(std::move(error)),
      flip_stimulus_(std::move(flip_stimulus)) {}

// DISCOVERY

const UpsetTargets::Rule* UpsetInjector::rule(const std::string& array,
                                              const std::string& module) const {
  for (const UpsetTargets::Rule& rule : targets_.rules)
    if (rule.array == array && module.find(rule.module) != std::string::npos) return &rule;
  return nullptr;
}

void UpsetInjector::find_targets() {
  for (std::vector<Array>& list : arrays_) list.clear();
  stop_storm();
  storm_checks_.clear();
  storm_updates_.clear();
  checked_ = nullptr;

  vpiHandle top = vpi_handle_by_name(const_cast<PLI_BYTE8*>(targets_.scope.c_str()), nullptr);
  if (!top) {
    error_("upset: no scope " + targets_.scope);
    return;
  }

  std::vector<vpiHandle> scopes{top};
  while (!scopes.empty()) {
    vpiHandle scope = scopes.back();
    scopes.pop_back();
    std::string module = text(vpi_get_str(vpiDefName, scope));

    if (vpiHandle variables = vpi_iterate(vpiReg, scope)) {
      while (vpiHandle variable = vpi_scan(variables)) {
        const UpsetTargets::Rule* found = rule(text(vpi_get_str(vpiName, variable)), module);
        if (!found) {
          vpi_release_handle(variable);
          continue;
        }
        Array array;
        array.handle = variable;
        array.name = text(vpi_get_str(vpiFullName, variable));
        array.module = module;
        int left = range_bound(variable, vpiLeftRange);
        int right = range_bound(variable, vpiRightRange);
        array.first = std::min(left, right);
        array.words = std::abs(left - right) + 1;
        if (vpiHandle word = vpi_handle_by_index(variable, array.first)) {
          array.width = vpi_get(vpiSize, word);
          vpi_release_handle(word);
        }
        arrays_[static_cast<int>(found->kind)].push_back(array);
      }
    }

    // generate blocks are scopes, not modules
    if (vpiHandle children = vpi_iterate(vpiInternalScope, scope))
      while (vpiHandle child = vpi_scan(children)) scopes.push_back(child);
  }

  if (!targets_.sorted) return;
  for (std::vector<Array>& list : arrays_)
    std::sort(list.begin(), list.end(),
              [](const Array& a, const Array& b) { return a.name < b.name; });
}

const std::vector<UpsetInjector::Array>& UpsetInjector::arrays(UpsetKind kind) const {
  return arrays_[static_cast<int>(kind)];
}

size_t UpsetInjector::count(UpsetKind kind) const {
  if (kind == targets_.stimulus) return 1;
  return arrays(kind).size();
}

// keeps the arrays whose full name contains one of the parts
void UpsetInjector::keep_only(UpsetKind kind, const std::vector<std::string>& name_parts) {
  std::vector<Array> kept;
  for (const Array* array : matching(kind, name_parts)) kept.push_back(*array);
  arrays_[static_cast<int>(kind)].swap(kept);
}

void UpsetInjector::list(FILE* out) const {
  for (int number = 0; number < kUpsetKinds; ++number) {
    UpsetKind kind = static_cast<UpsetKind>(number);
    bool used = false;
    for (const UpsetTargets::Rule& rule : targets_.rules) used |= rule.kind == kind;
    if (!used) continue;

    uint64_t bits = 0;
    for (const Array& array : arrays_[number])
      bits += static_cast<uint64_t>(array.words) * array.width;
    std::fprintf(out, "%s: %zu arrays, %" PRIu64 " bits\n", heading(kind), arrays_[number].size(),
                 bits);
    for (const Array& array : arrays_[number])
      std::fprintf(out, "  %-72s %-16s %5d x %3d\n", array.name.c_str(), array.module.c_str(),
                   array.words, array.width);
  }
}

// ACCESS

std::vector<s_vpi_vecval> UpsetInjector::read(const Array& array, int index) const {
  std::vector<s_vpi_vecval> parts((array.width + 31) / 32);
  vpiHandle word = vpi_handle_by_index(array.handle, index);
  if (!word) return parts;
  s_vpi_value value{};
  value.format = vpiVectorVal;
  vpi_get_value(word, &value);
  for (size_t part = 0; part < parts.size(); ++part) parts[part] = value.value.vector[part];
  vpi_release_handle(word);
  return parts;
}

uint64_t UpsetInjector::word(const Array& array, int index) const {
  std::vector<s_vpi_vecval> parts = read(array, index);
  uint64_t value = parts.empty() ? 0 : parts[0].aval;
  if (parts.size() > 1) value |= static_cast<uint64_t>(parts[1].aval) << 32;
  if (array.width < 64) value &= (uint64_t{1} << array.width) - 1;
  return value;
}

std::vector<uint64_t> UpsetInjector::snapshot(const Array& array) const {
  std::vector<uint64_t> words(array.words);
  for (int index = 0; index < array.words; ++index) words[index] = word(array, array.first + index);
  return words;
}

void UpsetInjector::flip(const Array& array, int index, int bit) {
  if (verbose)
    std::printf("    flip %s[%d] bit %d, cycle %" PRIu64 "\n", array.name.c_str(), index, bit,
                cycle_);
  std::vector<s_vpi_vecval> parts = read(array, index);
  parts[bit / 32].aval ^= 1u << (bit % 32);
  parts[bit / 32].bval = 0;
  vpiHandle word = vpi_handle_by_index(array.handle, index);
  if (!word) {
    error_("upset: no word " + std::to_string(index) + " in " + array.name);
    return;
  }
  s_vpi_value value{};
  value.format = vpiVectorVal;
  value.value.vector = parts.data();
  vpi_put_value(word, &value, nullptr, vpiNoDelay);
  vpi_release_handle(word);
  if (read(array, index)[bit / 32].aval != parts[bit / 32].aval)
    error_("upset: write to " + array.name + "[" + std::to_string(index) + "] did not take");
}

bool UpsetInjector::copies_agree(const Array& array) const {
  std::vector<s_vpi_vecval> first = read(array, array.first);
  for (int copy = 1; copy < array.words; ++copy) {
    std::vector<s_vpi_vecval> other = read(array, array.first + copy);
    for (size_t part = 0; part < first.size(); ++part)
      if (other[part].aval != first[part].aval) return false;
  }
  return true;
}

int UpsetInjector::disagreeing_registers() const {
  int count = 0;
  for (const Array& array : arrays(UpsetKind::kRegister)) count += !copies_agree(array);
  return count;
}

// RANDOM FLIPS

void UpsetInjector::start(const std::vector<UpsetKind>& kinds, uint64_t interval_cycles) {
  kinds_.clear();
  for (UpsetKind kind : kinds)
    if (count(kind) > 0)
      kinds_.push_back(kind);
    else
      error_(std::string("upset: no target of kind ") + upset_kind_name(kind));
  next_kind_ = random_() % std::max<size_t>(kinds_.size(), 1);
  interval_ = interval_cycles;
  block_ = cycle_;
  due_ = block_ + random_() % interval_;
}

void UpsetInjector::cycle() {
  ++cycle_;
  if (checked_) {
    check_copies(*checked_, flipped_copy_);
    checked_ = nullptr;
  }
  storm_cycle();
  if (kinds_.empty() || cycle_ < due_) return;

  inject(kinds_[next_kind_]);
  next_kind_ = (next_kind_ + 1) % kinds_.size();
  block_ += interval_;
  due_ = block_ + random_() % interval_;
}

void UpsetInjector::inject(UpsetKind kind) {
  ++figures_.injected[static_cast<int>(kind)];
  if (kind == targets_.stimulus) {
    int bit = static_cast<int>(random_() % targets_.stimulus_bits);
    if (verbose)
      std::printf("    flip bit %d of the next %s, cycle %" PRIu64 "\n", bit,
                  upset_kind_name(kind), cycle_);
    flip_stimulus_(bit);
    return;
  }

  const std::vector<Array>& list = arrays(kind);
  const Array& array = list[random_() % list.size()];
  int index = array.first + static_cast<int>(random_() % array.words);
  int bit = static_cast<int>(random_() % array.width);
  flip(array, index, bit);
  if (kind == UpsetKind::kRegister) {
    checked_ = &array;
    flipped_copy_ = index;
  }
}

// The flipped copy is outvoted at the next clock edge and every copy takes the voted value, so
// one edge after the flip the copies must agree again.
void UpsetInjector::check_copies(const Array& array, int flipped_copy) {
  ++figures_.copies_checked;
  if (copies_agree(array)) return;

  ++figures_.copies_disagree;
  std::string values;
  for (int copy = 0; copy < array.words; ++copy) {
    char word[16];
    std::snprintf(word, sizeof word, " 0x%08X", read(array, array.first + copy)[0].aval);
    values += word;
  }
  error_("upset: copies of " + array.name + " disagree one cycle after copy " +
         std::to_string(flipped_copy) + " was flipped, low words" + values);
}

// DIRECTED FLIPS

std::vector<const UpsetInjector::Array*> UpsetInjector::matching(
    UpsetKind kind, const std::vector<std::string>& name_parts) const {
  std::vector<const Array*> found;
  for (const Array& array : arrays(kind))
    for (const std::string& part : name_parts)
      if (array.name.find(part) != std::string::npos) {
        found.push_back(&array);
        break;
      }
  return found;
}

void UpsetInjector::start_storm(const std::vector<const Array*>& registers) {
  storm_ = registers;
  storm_checks_.clear();
  if (storm_.empty()) error_("upset: no register for a storm");
}

// The design asserts that a flipped copy is repaired in the next cycle and that its copies then
// agree, so a register is flipped in every third cycle only. The phase of the crossing in which
// the flip lands alternates.
void UpsetInjector::storm_cycle() {
  for (const StormCheck& check : storm_checks_) {
    check_copies(*check.array, check.copy);
    std::vector<s_vpi_vecval> now = read(*check.array, check.array->first);
    for (size_t part = 0; part < now.size(); ++part)
      if (now[part].aval != check.value[part].aval) {
        ++figures_.storm_updates;
        ++storm_updates_[check.array];
        break;
      }
  }
  storm_checks_.clear();
  if (storm_.empty() || storm_cycle_++ % 3 != 0) return;

  for (const Array* array : storm_) {
    int copy = static_cast<int>(storm_step_ % array->words);
    int bit = static_cast<int>(storm_step_ / array->words % array->width);
    int other = array->first + (copy + 1) % array->words;
    storm_checks_.push_back({array, array->first + copy, read(*array, other)});
    flip(*array, array->first + copy, bit);
    ++figures_.storm_flips;
  }
  ++storm_step_;
}

}  // namespace common
