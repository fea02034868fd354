#include "model.h"

#include <algorithm>
#include <cstdio>

namespace kb {

namespace {

uint32_t strobe_mask(uint8_t strobe) {
  uint32_t mask = 0;
  for (unsigned lane = 0; lane < 4; ++lane)
    if (strobe >> lane & 1) mask |= 0xffu << (8 * lane);
  return mask;
}

}  // namespace

void Model::reset() {
  enable_ = false;
  halted_ = false;
  int_status_ = 0;
  int_enable_ = 0;
  ring_base_ = 0;
  ring_size_ = 0;
  head_ = 0;
  tail_ = 0;
  err_code_ = 0;
  err_index_ = 0;
  err_roi_ = 0;
  err_code_other_ = 0;
  cycles_out_of_reset_ = 0;
  int_uncertain_ = 0;
  clear_ecc();
  inject_ = 0;
  inject_location_ = 0;
  site_known_ = true;
  corrupt_reads_.clear();
  client_ctrl_ = reg::kClientCtrlReset;
}

void Model::clear_ecc() {
  ecc_status_ = 0;
  ecc_status_uncertain_ = 0;
  ce_location_.options.clear();
  ue_location_.options.clear();
  for (unsigned memory = 0; memory < 2; ++memory) count_low_[memory] = count_high_[memory] = 0;
}

uint32_t Model::read(uint16_t address, bool* slverr) const {
  bool refused = false;
  uint32_t value = 0;
  if (client_ != 0 && !reg::client_register(address & 0xffc)) {
    if (slverr != nullptr) *slverr = true;
    return 0;
  }
  switch (address & 0xffc) {
    case reg::kId: value = reg::kIdValue; break;
    case reg::kCtrl: value = enable_ ? reg::kCtrlEnable : 0; break;
    case reg::kStatus:
      value = (busy() ? reg::kStatusBusy : 0) | (halted_ ? reg::kStatusHalted : 0) |
              (cycles_out_of_reset_ < kEccInitCycles ? reg::kStatusEccInit : 0);
      break;
    case reg::kIntStatus: value = int_status_; break;
    case reg::kIntEnable: value = int_enable_; break;
    case reg::kRingBaseLo: value = static_cast<uint32_t>(ring_base_) & ~0x7fu; break;
    case reg::kRingBaseHi: value = static_cast<uint32_t>(ring_base_ >> 32) & 0xff; break;
    case reg::kRingSize: value = ring_size_; break;
    case reg::kRingHead: value = head_; break;
    case reg::kRingTail: value = tail_; break;
    case reg::kErrCode: value = err_code_; break;
    case reg::kErrIndex: value = err_index_; break;
    case reg::kErrRoi: value = err_roi_; break;
    case reg::kEccStatus: value = ecc_status_; break;
    case reg::kEccCeLoc: value = ce_location_.valid() ? location_value(ce_location_.options.front()) : 0; break;
    case reg::kEccUeLoc: value = ue_location_.valid() ? location_value(ue_location_.options.front()) : 0; break;
    case reg::kEccCeCount: value = count_low_[0] | count_low_[1] << 16; break;
    case reg::kEccInject: value = inject_; break;
    case reg::kEccInjectLoc: value = location_value({inject_location_, true}); break;
    case reg::kClientCtrl: value = client_ctrl_; break;
    // the counters depend on timing, so tests read them without comparing
    case reg::kPerfCycles:
    case reg::kPerfMac:
    case reg::kPerfCtrl:
    case reg::kPerfStallEmpty:
    case reg::kPerfStallMiss:
    case reg::kPerfStallWeight:
    case reg::kPerfStallHazard:
    case reg::kPerfReadsPeak:
    case reg::kPerfReadsSum: value = 0; break;
    default: refused = true; break;
  }
  if (slverr != nullptr) *slverr = refused;
  return value;
}

void Model::write(uint16_t address, uint32_t data, uint8_t strobe, bool* slverr) {
  const uint32_t mask = strobe_mask(strobe);
  auto merge = [&](uint32_t old) { return (old & ~mask) | (data & mask); };
  bool refused = false;
  if (client_ != 0 && !reg::client_register(address & 0xffc)) {
    if (slverr != nullptr) *slverr = true;
    return;
  }
  const uint32_t int_bits = client_ == 0 ? reg::kIntAll : reg::kIntClient;
  switch (address & 0xffc) {
    case reg::kCtrl:
      if (strobe & 1) {
        enable_ = data & reg::kCtrlEnable;
        if (data & reg::kCtrlErrClr) {
          halted_ = false;
          err_code_ = 0;
          err_code_other_ = 0;
          err_index_ = 0;
          err_roi_ = 0;
        }
        if (client_ == 0 && (data & reg::kCtrlEccClr)) clear_ecc();
        if (data & reg::kCtrlAbort) {
          // descriptors not completed may have started, so their outputs are void
          mark_pending_undefined(head_);
          tail_ = head_;
          int_status_ |= reg::kIntAborted;
        }
      }
      break;
    case reg::kIntStatus:
      int_status_ &= ~(data & mask & reg::kIntAll);
      int_uncertain_ &= ~(data & mask & reg::kIntAll);
      break;
    case reg::kIntEnable: int_enable_ = merge(int_enable_) & int_bits; break;
    case reg::kClientCtrl: client_ctrl_ = merge(client_ctrl_) & reg::kClientCtrlFields; break;
    case reg::kEccInject: inject_ = merge(inject_) & ecc::kInjectFields; break;
    case reg::kRingBaseLo:
    case reg::kRingBaseHi:
    case reg::kRingSize: {
      if (busy()) {
        refused = true;
        break;
      }
      const uint16_t which = address & 0xffc;
      if (which == reg::kRingSize) {
        const uint32_t value = merge(ring_size_);
        if (value > 12) {
          refused = true;
          break;
        }
        ring_size_ = value;
      } else if (which == reg::kRingBaseLo) {
        const uint32_t low = merge(static_cast<uint32_t>(ring_base_)) & ~0x7fu;
        ring_base_ = (ring_base_ & 0xff00000000ull) | low;
      } else {
        const uint32_t high = merge(static_cast<uint32_t>(ring_base_ >> 32)) & 0xff;
        ring_base_ = (ring_base_ & 0xffffffffull) | (uint64_t{high} << 32);
      }
      head_ = 0;
      tail_ = 0;
      break;
    }
    case reg::kRingTail: {
      const uint32_t value = merge(tail_);
      if (value >= entries()) {
        refused = true;
        record_error(kErrTailRange, value & 0xfff);
        break;
      }
      tail_ = value;
      break;
    }
    case reg::kPerfCtrl: break;
    default: refused = true; break;
  }
  if (slverr != nullptr) *slverr = refused;
  if (auto_run_) run();
}

void Model::add_error_range(uint64_t low, uint64_t high, bool reads, bool writes) {
  error_ranges_.push_back({low, high, reads, writes});
}

bool Model::read_error(uint64_t low, uint64_t high) const {
  for (const auto& range : error_ranges_)
    if (range.reads && low < range.high && range.low < high) return true;
  return false;
}

bool Model::write_error(const Layer& layer) const {
  for (const auto& range : error_ranges_)
    if (range.writes && layer.writes(range.low, range.high)) return true;
  return false;
}

void Model::record_error(unsigned code, unsigned index, unsigned roi) {
  if (err_code_ == 0) {
    err_code_ = code;
    err_index_ = index;
    err_roi_ = code == kErrRoiRecord ? roi : 0;
  }
  int_status_ |= reg::kIntError;
}

DescriptorWords Model::fetch(unsigned index) const {
  DescriptorWords words;
  const uint64_t address = ring_base_ + uint64_t{kDescriptorBytes} * index;
  for (unsigned word = 0; word < kDescriptorWords; ++word) words[word] = memory_.read32(address + 4 * word);
  return words;
}

void Model::mark_pending_undefined(unsigned from) {
  for (unsigned index = from; index != tail_; index = (index + 1) % entries()) {
    const DescriptorWords words = fetch(index);
    if (validate(words, memory_) != kErrNone) break;
    const Descriptor descriptor = decode(words);
    if (index != from && descriptor.fence) break;
    const Layer layer(descriptor, memory_);
    for (const ByteRange& range : layer.output_ranges()) undefined_.push_back(range);
  }
}

void Model::mark_undefined(const Descriptor& descriptor) {
  const Layer layer(descriptor, memory_);
  for (const ByteRange& range : layer.output_ranges()) undefined_.push_back(range);
}

void Model::run(unsigned limit) {
  for (unsigned count = 0; count < limit && busy(); ++count) {
    const uint64_t address = ring_base_ + uint64_t{kDescriptorBytes} * head_;
    if (read_error(address, address + kDescriptorBytes)) {
      record_error(kErrAxiRead, head_);
      halted_ = true;
      return;
    }
    const DescriptorWords words = fetch(head_);

    // the level table is read with its descriptor, and a failed read stops the ring there
    if (fetches_level_table(words)) {
      const uint64_t table = decode(words).level_table_base() & ~uint64_t{kLevelTableBytes - 1};
      if (read_error(table, table + kLevelTableBytes)) {
        record_error(kErrAxiRead, head_);
        halted_ = true;
        return;
      }
    }
    // the codebook is read the same way, one beat, before any check
    if (fetches_codebook(words)) {
      const uint64_t codebook = codebook_address(words);
      if (read_error(codebook, codebook + kCodebookBytes)) {
        record_error(kErrAxiRead, head_);
        halted_ = true;
        return;
      }
    }
    const ErrorCode code = validate(words, memory_);
    if (code != kErrNone) {
      record_error(code, head_);
      halted_ = true;
      return;
    }
    const Descriptor descriptor = decode(words);
    Layer layer(descriptor, memory_);
    if (layer_hook_) layer_hook_(head_, descriptor, layer);

    // the loads take a pending injection, and the layer reads the words it loads
    take_injection(descriptor);
    std::vector<CorruptRead> reads;
    bool activation_uncorrectable = false;
    bool weight_uncorrectable = false;
    for (auto read = corrupt_reads_.begin(); read != corrupt_reads_.end();) {
      if (read->index != head_) {
        ++read;
        continue;
      }
      if (read->outcome == EccOutcome::kUncorrectable)
        (read->location.memory == EccMemory::kWeight ? weight_uncorrectable : activation_uncorrectable) = true;
      reads.push_back(*read);
      read = corrupt_reads_.erase(read);
    }

    bool failed_read = false;
    for (const auto& range : error_ranges_)
      if (range.reads && (layer.reads(range.low, range.high) ||
                          (optional_reads_taken_ && layer.optional_reads(range.low, range.high))))
        failed_read = true;
    const bool uncorrectable = activation_uncorrectable || weight_uncorrectable;
    if (failed_read || uncorrectable || write_error(layer)) {
      // Which corrected words the layer reached before the drain depends on timing. A read error
      // and an uncorrectable word of one layer are ordered by timing too; the model takes the
      // read error, as the specification does for one cycle.
      report(reads, false, !failed_read);
      const ErrorCode code = failed_read                ? kErrAxiRead
                             : activation_uncorrectable ? kErrEccAct
                             : weight_uncorrectable     ? kErrEccWgt
                                                        : kErrAxiWrite;
      const bool recorded = err_code_ != 0;
      record_error(code, head_);
      // the error that starts the drain gives the code
      if (!recorded && failed_read && uncorrectable)
        err_code_other_ = activation_uncorrectable ? kErrEccAct : kErrEccWgt;
      else if (!recorded && activation_uncorrectable && weight_uncorrectable)
        err_code_other_ = kErrEccWgt;
      halted_ = true;
      mark_pending_undefined(head_);
      return;
    }
    report(reads, true, true);

    layer.execute(memory_);
    needed_macs_ += layer.needed_macs();
    point_samples_ += layer.point_samples();
    if (executed_hook_) executed_hook_(head_, descriptor, layer);

    // a failing record stops the layer before its ROI, once the earlier ROIs are in memory
    if (layer.roi_record_error()) {
      record_error(kErrRoiRecord, head_, layer.roi_failing());
      halted_ = true;
      return;
    }
    ++completed_;
    if (complete_hook_) complete_hook_(head_, descriptor);
    head_ = (head_ + 1) % entries();
    if (descriptor.irq_en) int_status_ |= reg::kIntDone;
  }
}

void Model::add_corrupt_read(unsigned index, const EccLocation& location, const std::vector<unsigned>& positions) {
  corrupt_reads_.push_back({index, location, false, ecc_outcome(positions)});
}

void Model::report_ecc_read(const EccLocation& location, EccOutcome outcome, bool certain) {
  report({{head_, location, false, outcome}}, certain, certain);
}

void Model::report(const std::vector<CorruptRead>& reads, bool corrected_certain, bool uncorrectable_certain) {
  std::vector<LocationRegister::Option> corrected;
  std::vector<LocationRegister::Option> uncorrectable;
  bool uncorrectable_kinds[2] = {false, false};
  for (const CorruptRead& read : reads) {
    if (read.outcome == EccOutcome::kNone) continue;
    const unsigned memory = read.location.memory == EccMemory::kWeight ? 1 : 0;
    const LocationRegister::Option option{read.location.value(), read.site};
    if (read.outcome == EccOutcome::kUncorrectable) {
      uncorrectable.push_back(option);
      uncorrectable_kinds[memory] = true;
      continue;
    }
    corrected.push_back(option);
    const uint32_t bit = memory ? ecc::kStatusWgtCe : ecc::kStatusActCe;
    if (corrected_certain) {
      ecc_status_ |= bit;
      ecc_status_uncertain_ &= ~bit;
      count_low_[memory] = std::min(count_low_[memory] + 1, kEccCountMax);
      int_status_ |= reg::kIntEccCe;
      int_uncertain_ &= ~reg::kIntEccCe;
      ++tally_.corrected_certain;
    } else {
      if (!(ecc_status_ & bit)) ecc_status_uncertain_ |= bit;
      if (!(int_status_ & reg::kIntEccCe)) int_uncertain_ |= reg::kIntEccCe;
    }
    count_high_[memory] = kEccCountMax;
    ++tally_.corrected_possible;
  }

  // with several uncorrectable words, at least one is read; one kind alone is certain
  const bool one_kind = !(uncorrectable_kinds[0] && uncorrectable_kinds[1]);
  for (unsigned memory = 0; memory < 2; ++memory) {
    if (!uncorrectable_kinds[memory]) continue;
    const uint32_t bit = memory ? ecc::kStatusWgtUe : ecc::kStatusActUe;
    if (uncorrectable_certain && one_kind) {
      ecc_status_ |= bit;
      ecc_status_uncertain_ &= ~bit;
    } else if (!(ecc_status_ & bit)) {
      ecc_status_uncertain_ |= bit;
    }
  }
  if (!uncorrectable.empty()) {
    tally_.uncorrectable_certain += uncorrectable_certain;
    tally_.uncorrectable_possible += static_cast<unsigned>(uncorrectable.size());
  }
  record_locations(ce_location_, corrected, corrected_certain);
  record_locations(ue_location_, uncorrectable, uncorrectable_certain);
}

void Model::record_locations(LocationRegister& location, const std::vector<LocationRegister::Option>& reads,
                             bool certain) {
  if (reads.empty()) return;
  bool may_be_clear = location.options.empty();
  for (const auto& option : location.options) may_be_clear = may_be_clear || option.value == 0;
  if (!may_be_clear) return;

  // the first report since the clear is kept, so every read of the layer is a candidate
  std::vector<LocationRegister::Option> options;
  for (const auto& option : location.options)
    if (option.value != 0) options.push_back(option);
  for (const auto& option : reads) options.push_back(option);
  if (!certain) options.push_back({0, false});
  location.options = options;
}

uint32_t Model::location_value(const LocationRegister::Option& option) const {
  if (option.value == 0 || !option.site) return option.value;
  const uint32_t site = site_known_ ? (site_bank_ << ecc::kLocBankShift | site_word_) : 0;
  return (option.value & ~ecc::kLocSiteMask) | site;
}

bool Model::location_accepts(const LocationRegister& location, uint32_t value) const {
  if (location.options.empty()) return value == 0;
  for (const auto& option : location.options) {
    if (option.value == 0 ? value == 0
        : option.site && !site_known_
            ? (value & ~ecc::kLocSiteMask) == (option.value & ~ecc::kLocSiteMask)
            : value == location_value(option))
      return true;
  }
  return false;
}

void Model::take_injection(const Descriptor& descriptor) {
  if (!(inject_ & ecc::kInjectArm)) return;
  const bool weight = inject_ & ecc::kInjectMemWeight;
  if (weight && (descriptor.attention() || descriptor.roi())) return;

  // an earlier site stays with the reports that used it
  set_injection_site(site_bank_, site_word_);
  const unsigned codeword = inject_ >> ecc::kInjectCodewordShift & 3u;
  const EccLocation location{weight ? EccMemory::kWeight : EccMemory::kActivation, 0, 0, codeword};
  const EccOutcome outcome = ecc_outcome(ecc::inject_positions(inject_));
  inject_ &= ~ecc::kInjectArm;
  inject_location_ = location.value();
  site_known_ = false;
  if (outcome != EccOutcome::kNone) corrupt_reads_.push_back({head_, location, true, outcome});
}

void Model::set_injection_site(unsigned bank, unsigned word) {
  site_bank_ = bank;
  site_word_ = word;
  site_known_ = true;
  for (LocationRegister* location : {&ce_location_, &ue_location_})
    for (auto& option : location->options) {
      option.value = location_value(option);
      option.site = false;
    }
}

void Model::record_injection(const EccLocation& location) {
  set_injection_site(site_bank_, site_word_);
  inject_ &= ~ecc::kInjectArm;
  inject_location_ = location.value();
  set_injection_site(location.bank, location.word);
}

bool Model::accepts(uint16_t address, uint32_t value) const {
  bool refused = false;
  const uint32_t wanted = read(address, &refused);
  switch (address & 0xffc) {
    case reg::kStatus: {
      const bool edge = cycles_out_of_reset_ >= kEccInitCycles && cycles_out_of_reset_ < kEccInitLatest;
      const uint32_t free = edge ? reg::kStatusEccInit : 0;
      return ((value ^ wanted) & ~free) == 0;
    }
    case reg::kIntStatus: return ((value ^ wanted) & ~int_uncertain_) == 0;
    case reg::kEccStatus: return ((value ^ wanted) & ~ecc_status_uncertain_) == 0;
    case reg::kEccCeLoc: return location_accepts(ce_location_, value);
    case reg::kEccUeLoc: return location_accepts(ue_location_, value);
    case reg::kEccInjectLoc: {
      LocationRegister location;
      if (inject_location_ != 0) location.options.push_back({inject_location_, true});
      return location_accepts(location, value);
    }
    case reg::kEccCeCount:
      for (unsigned memory = 0; memory < 2; ++memory) {
        const uint32_t count = value >> (16 * memory) & 0xffff;
        if (count < count_low_[memory] || count > count_high_[memory]) return false;
      }
      return true;
    case reg::kErrCode: return value == wanted || (err_code_other_ != 0 && value == err_code_other_);
    default: return value == wanted;
  }
}

std::string Model::expectation(uint16_t address) const {
  char text[200];
  const uint32_t wanted = read(address);
  auto locations = [&](const LocationRegister& location) {
    if (location.options.empty()) return std::string("0x00000000");
    std::string list;
    for (const auto& option : location.options) {
      char one[64];
      std::snprintf(one, sizeof one, "%s0x%08x%s", list.empty() ? "" : " or ", location_value(option),
                    option.site && !site_known_ && option.value != 0 ? " (bank and word of the injection)" : "");
      list += one;
    }
    return list;
  };
  switch (address & 0xffc) {
    case reg::kEccCeCount:
      std::snprintf(text, sizeof text, "activation %u to %u, weight %u to %u", count_low_[0], count_high_[0],
                    count_low_[1], count_high_[1]);
      return text;
    case reg::kEccCeLoc: return locations(ce_location_);
    case reg::kEccUeLoc: return locations(ue_location_);
    case reg::kEccInjectLoc: {
      LocationRegister location;
      if (inject_location_ != 0) location.options.push_back({inject_location_, true});
      return locations(location);
    }
    case reg::kEccStatus:
      std::snprintf(text, sizeof text, "0x%08x (bits 0x%x left to timing)", wanted, ecc_status_uncertain_);
      return text;
    case reg::kIntStatus:
      std::snprintf(text, sizeof text, "0x%08x (bits 0x%x left to timing)", wanted, int_uncertain_);
      return text;
    default: std::snprintf(text, sizeof text, "0x%08x", wanted); return text;
  }
}

}  // namespace kb
