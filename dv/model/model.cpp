#include "model.h"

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
}

uint32_t Model::read(uint16_t address, bool* slverr) const {
  bool refused = false;
  uint32_t value = 0;
  switch (address & 0xffc) {
    case reg::kId: value = reg::kIdValue; break;
    case reg::kCtrl: value = enable_ ? reg::kCtrlEnable : 0; break;
    case reg::kStatus: value = (busy() ? reg::kStatusBusy : 0) | (halted_ ? reg::kStatusHalted : 0); break;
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
  switch (address & 0xffc) {
    case reg::kCtrl:
      if (strobe & 1) {
        enable_ = data & reg::kCtrlEnable;
        if (data & reg::kCtrlErrClr) {
          halted_ = false;
          err_code_ = 0;
          err_index_ = 0;
          err_roi_ = 0;
        }
        if (data & reg::kCtrlAbort) {
          // descriptors not completed may have started, so their outputs are void
          mark_pending_undefined(head_);
          tail_ = head_;
          int_status_ |= reg::kIntAborted;
        }
      }
      break;
    case reg::kIntStatus: int_status_ &= ~(data & mask & 7u); break;
    case reg::kIntEnable: int_enable_ = merge(int_enable_) & 7u; break;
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

    bool failed_read = false;
    for (const auto& range : error_ranges_)
      if (range.reads && (layer.reads(range.low, range.high) ||
                          (optional_reads_taken_ && layer.optional_reads(range.low, range.high))))
        failed_read = true;
    if (failed_read || write_error(layer)) {
      record_error(failed_read ? kErrAxiRead : kErrAxiWrite, head_);
      halted_ = true;
      mark_pending_undefined(head_);
      return;
    }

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

}  // namespace kb
