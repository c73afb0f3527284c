#include "upsets.h"

#include <algorithm>
#include <cinttypes>
#include <cstdlib>

namespace ctb {

namespace {

std::string text(PLI_BYTE8* value) { return value ? value : ""; }

int bound(vpiHandle array, PLI_INT32 side) {
  vpiHandle handle = vpi_handle(side, array);
  if (!handle) return 0;
  s_vpi_value value{};
  value.format = vpiIntVal;
  vpi_get_value(handle, &value);
  vpi_release_handle(handle);
  return value.value.integer;
}

}  // namespace

const char* upset_kind_name(UpsetKind kind) {
  switch (kind) {
    case UpsetKind::kRegister: return "triplicated register copy";
    case UpsetKind::kSram: return "SRAM model word";
    case UpsetKind::kCam: return "CAM entry";
    case UpsetKind::kBoundary: return "event list entry";
    case UpsetKind::kInput: return "input word";
  }
  return "";
}

UpsetInjector::UpsetInjector(uint64_t seed, ErrorSink error, InputFlip flip_input)
    : random_(seed), error_(std::move(error)), flip_input_(std::move(flip_input)) {}

// DISCOVERY

void UpsetInjector::find_targets() {
  for (std::vector<Array>& list : arrays_) list.clear();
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
        UpsetKind kind;
        if (name == "copy_r")
          kind = UpsetKind::kRegister;
        else if (name == "memory" && module == "fv_sram_model")
          kind = UpsetKind::kSram;
        else if (name == "cam_entry_r")
          kind = UpsetKind::kCam;
        else if (name == "boundary_slot_r")
          kind = UpsetKind::kBoundary;
        else {
          vpi_release_handle(variable);
          continue;
        }
        Array array;
        array.handle = variable;
        array.name = text(vpi_get_str(vpiFullName, variable));
        int left = bound(variable, vpiLeftRange);
        int right = bound(variable, vpiRightRange);
        array.first = std::min(left, right);
        array.words = std::abs(left - right) + 1;
        if (vpiHandle word = vpi_handle_by_index(variable, array.first)) {
          array.width = vpi_get(vpiSize, word);
          vpi_release_handle(word);
        }
        arrays_[static_cast<int>(kind)].push_back(array);
      }
    }
    // generate blocks are scopes of their own
    if (vpiHandle children = vpi_iterate(vpiInternalScope, scope))
      while (vpiHandle child = vpi_scan(children)) scopes.push_back(child);
  }
  for (std::vector<Array>& list : arrays_)
    std::sort(list.begin(), list.end(),
              [](const Array& a, const Array& b) { return a.name < b.name; });
}

const std::vector<UpsetInjector::Array>& UpsetInjector::arrays(UpsetKind kind) const {
  return arrays_[static_cast<int>(kind)];
}

void UpsetInjector::list(FILE* out) const {
  for (int kind = 0; kind < kUpsetKinds; ++kind) {
    if (kind == static_cast<int>(UpsetKind::kInput)) continue;
    std::fprintf(out, "%s: %zu arrays\n", upset_kind_name(static_cast<UpsetKind>(kind)),
                 arrays_[kind].size());
    for (const Array& array : arrays_[kind])
      std::fprintf(out, "  %-70s %5d x %3d\n", array.name.c_str(), array.words, array.width);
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

// INJECTION

void UpsetInjector::start(const std::vector<UpsetKind>& kinds, uint64_t interval_cycles) {
  kinds_.clear();
  for (UpsetKind kind : kinds) {
    if (kind == UpsetKind::kInput || !arrays(kind).empty())
      kinds_.push_back(kind);
    else
      error_(std::string("upset: no array of kind ") + upset_kind_name(kind));
  }
  next_kind_ = kinds_.empty() ? 0 : random_() % kinds_.size();
  interval_ = interval_cycles;
  block_ = cycle_;
  due_ = block_ + random_() % interval_;
}

// The flipped copy is outvoted at the next edge, so one cycle later the copies agree again.
void UpsetInjector::cycle() {
  ++cycle_;
  if (checked_) {
    ++copies_checked;
    if (!copies_agree(*checked_))
      error_("upset: copies of " + checked_->name + " disagree one cycle after copy " +
             std::to_string(flipped_copy_) + " was flipped");
    checked_ = nullptr;
  }
  if (kinds_.empty() || cycle_ < due_) return;
  inject(kinds_[next_kind_]);
  next_kind_ = (next_kind_ + 1) % kinds_.size();
  block_ += interval_;
  due_ = block_ + random_() % interval_;
}

void UpsetInjector::inject(UpsetKind kind) {
  ++injected[static_cast<int>(kind)];
  if (kind == UpsetKind::kInput) {
    int bit = static_cast<int>(random_() % 16);
    if (verbose)
      std::printf("    flip bit %d of the next input word, cycle %" PRIu64 "\n", bit, cycle_);
    flip_input_(bit);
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

}  // namespace ctb
