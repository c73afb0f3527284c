#include "upsets.h"

#include <algorithm>
#include <cinttypes>
#include <cstdlib>

namespace tb {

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

}  // namespace

const char* upset_kind_name(UpsetKind kind) {
  switch (kind) {
    case UpsetKind::kRegister: return "triplicated register copy";
    case UpsetKind::kSram: return "SRAM model word";
    case UpsetKind::kCommand: return "command word";
    case UpsetKind::kFlopRam: return "flop RAM word";
  }
  return "";
}

UpsetInjector::UpsetInjector(uint64_t seed, ErrorSink error, CommandFlip flip_command)
    : random_(seed), error_(std::move(error)), flip_command_(std::move(flip_command)) {}

// DISCOVERY

void UpsetInjector::find_targets() {
  registers_.clear();
  srams_.clear();
  flop_rams_.clear();
  reset_chains_.clear();
  stop_storm();
  storm_checks_.clear();
  storm_updates_.clear();

  std::vector<vpiHandle> scopes;
  if (vpiHandle tops = vpi_iterate(vpiModule, nullptr))
    while (vpiHandle top = vpi_scan(tops)) scopes.push_back(top);

  while (!scopes.empty()) {
    vpiHandle scope = scopes.back();
    scopes.pop_back();
    std::string module = text(vpi_get_str(vpiDefName, scope));

    if (vpiHandle variables = vpi_iterate(vpiReg, scope)) {
      while (vpiHandle variable = vpi_scan(variables)) {
        std::string name = text(vpi_get_str(vpiName, variable));
        if (name != "copy_r" && name != "run_r" && name != "chain_r" && name != "memory") {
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
        if (name == "copy_r" || name == "run_r")
          registers_.push_back(array);
        else if (name == "chain_r")
          reset_chains_.push_back(array);
        else if (module.find("fv_ram_flop") != std::string::npos)
          flop_rams_.push_back(array);
        else
          srams_.push_back(array);
      }
    }

    // generate blocks are scopes, not modules
    if (vpiHandle children = vpi_iterate(vpiInternalScope, scope))
      while (vpiHandle child = vpi_scan(children)) scopes.push_back(child);
  }
}

std::vector<UpsetInjector::Array>* UpsetInjector::arrays(UpsetKind kind) {
  switch (kind) {
    case UpsetKind::kRegister: return &registers_;
    case UpsetKind::kSram: return &srams_;
    case UpsetKind::kFlopRam: return &flop_rams_;
    case UpsetKind::kCommand: return nullptr;
  }
  return nullptr;
}

size_t UpsetInjector::count(UpsetKind kind) const {
  if (kind == UpsetKind::kCommand) return 1;
  return const_cast<UpsetInjector*>(this)->arrays(kind)->size();
}

// keeps the arrays whose full name contains one of the parts
void UpsetInjector::keep_only(UpsetKind kind, const std::vector<std::string>& name_parts) {
  std::vector<Array>* list = arrays(kind);
  if (!list) return;
  std::vector<Array> kept;
  for (const Array& array : *list)
    for (const std::string& part : name_parts)
      if (array.name.find(part) != std::string::npos) {
        kept.push_back(array);
        break;
      }
  list->swap(kept);
}

void UpsetInjector::list(FILE* out) const {
  auto show = [out](const char* title, const std::vector<Array>& arrays) {
    uint64_t bits = 0;
    for (const Array& array : arrays) bits += static_cast<uint64_t>(array.words) * array.width;
    std::fprintf(out, "%s: %zu arrays, %" PRIu64 " bits\n", title, arrays.size(), bits);
    for (const Array& array : arrays)
      std::fprintf(out, "  %-72s %-16s %5d x %3d\n", array.name.c_str(), array.module.c_str(),
                   array.words, array.width);
  };
  show("triplicated registers", registers_);
  show("SRAM models", srams_);
  show("flop RAMs", flop_rams_);
  show("reset chains", reset_chains_);
}

// ACCESS

std::vector<s_vpi_vecval> UpsetInjector::read(const Array& array, int index) const {
  std::vector<s_vpi_vecval> words((array.width + 31) / 32);
  vpiHandle word = vpi_handle_by_index(array.handle, index);
  if (!word) return words;
  s_vpi_value value{};
  value.format = vpiVectorVal;
  vpi_get_value(word, &value);
  for (size_t part = 0; part < words.size(); ++part) words[part] = value.value.vector[part];
  vpi_release_handle(word);
  return words;
}

void UpsetInjector::write(const Array& array, int index, std::vector<s_vpi_vecval> words) {
  vpiHandle word = vpi_handle_by_index(array.handle, index);
  if (!word) return;
  s_vpi_value value{};
  value.format = vpiVectorVal;
  value.value.vector = words.data();
  vpi_put_value(word, &value, nullptr, vpiNoDelay);
  vpi_release_handle(word);
}

void UpsetInjector::flip(const Array& array, int index, int bit) {
  if (verbose)
    std::printf("    flip %s[%d] bit %d, functional cycle %" PRIu64 "\n", array.name.c_str(), index,
                bit, cycle_);
  std::vector<s_vpi_vecval> words = read(array, index);
  words[bit / 32].aval ^= 1u << (bit % 32);
  words[bit / 32].bval = 0;
  write(array, index, words);
  if (read(array, index)[bit / 32].aval != words[bit / 32].aval)
    error_("upset: write to " + array.name + "[" + std::to_string(index) + "] did not take");
}

// INJECTION

void UpsetInjector::start(const std::vector<UpsetKind>& kinds, uint64_t interval_cycles) {
  kinds_.clear();
  for (UpsetKind kind : kinds)
    if (count(kind) > 0) kinds_.push_back(kind);
    else error_(std::string("upset: no target of kind ") + upset_kind_name(kind));
  next_kind_ = random_() % std::max<size_t>(kinds_.size(), 1);
  interval_ = interval_cycles;
  block_ = cycle_;
  due_ = block_ + random_() % interval_;
}

void UpsetInjector::cycle() {
  ++cycle_;
  if (check_due_) {
    check_due_ = false;
    check_copies(*checked_, flipped_copy_);
  }
  storm_cycle();
  if (kinds_.empty() || cycle_ < due_) return;

  inject(kinds_[next_kind_]);
  next_kind_ = (next_kind_ + 1) % kinds_.size();
  block_ += interval_;
  due_ = block_ + random_() % interval_;
}

void UpsetInjector::inject(UpsetKind kind) {
  auto pick = [this](const std::vector<Array>& arrays) -> const Array& {
    return arrays[random_() % arrays.size()];
  };
  ++figures_.injected[static_cast<int>(kind)];

  switch (kind) {
    case UpsetKind::kRegister: {
      const Array& array = pick(registers_);
      int copy = array.first + static_cast<int>(random_() % array.words);
      int bit = static_cast<int>(random_() % array.width);
      checked_ = &array;
      flipped_copy_ = copy;
      flip(array, copy, bit);
      check_due_ = true;
      return;
    }
    case UpsetKind::kSram:
    case UpsetKind::kFlopRam: {
      const Array& array = pick(kind == UpsetKind::kSram ? srams_ : flop_rams_);
      int index = array.first + static_cast<int>(random_() % array.words);
      flip(array, index, static_cast<int>(random_() % array.width));
      return;
    }
    case UpsetKind::kCommand: {
      int bit = static_cast<int>(random_() % 8);
      if (verbose)
        std::printf("    flip bit %d of the next command word, functional cycle %" PRIu64 "\n",
                    bit, cycle_);
      flip_command_(bit);
      return;
    }
  }
}

// The flipped copy is outvoted at the next clock edge and every copy takes the voted value, so
// one edge after the flip the three copies must agree again.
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

bool UpsetInjector::copies_agree(const Array& array) const {
  std::vector<s_vpi_vecval> first = read(array, array.first);
  for (int copy = 1; copy < array.words; ++copy) {
    std::vector<s_vpi_vecval> other = read(array, array.first + copy);
    for (size_t part = 0; part < first.size(); ++part)
      if (other[part].aval != first[part].aval) return false;
  }
  return true;
}

// DIRECTED FLIPS

std::vector<const UpsetInjector::Array*> UpsetInjector::matching(
    UpsetKind kind, const std::vector<std::string>& name_parts) {
  std::vector<const Array*> found;
  std::vector<Array>* list = arrays(kind);
  if (!list) return found;
  for (const Array& array : *list)
    for (const std::string& part : name_parts)
      if (array.name.find(part) != std::string::npos) {
        found.push_back(&array);
        break;
      }
  return found;
}

uint64_t UpsetInjector::word(const Array& array, int index) const {
  std::vector<s_vpi_vecval> parts = read(array, index);
  uint64_t value = parts[0].aval;
  if (parts.size() > 1) value |= static_cast<uint64_t>(parts[1].aval) << 32;
  if (array.width < 64) value &= (uint64_t{1} << array.width) - 1;
  return value;
}

std::vector<uint64_t> UpsetInjector::snapshot(const Array& array) const {
  std::vector<uint64_t> words(array.words);
  for (int index = 0; index < array.words; ++index) words[index] = word(array, array.first + index);
  return words;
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

}  // namespace tb
