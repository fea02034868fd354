#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "descriptor.h"
#include "layer.h"
#include "memory.h"

namespace kb {

namespace reg {
constexpr uint16_t kId = 0x000;
constexpr uint16_t kCtrl = 0x004;
constexpr uint16_t kStatus = 0x008;
constexpr uint16_t kIntStatus = 0x00c;
constexpr uint16_t kIntEnable = 0x010;
constexpr uint16_t kRingBaseLo = 0x014;
constexpr uint16_t kRingBaseHi = 0x018;
constexpr uint16_t kRingSize = 0x01c;
constexpr uint16_t kRingHead = 0x020;
constexpr uint16_t kRingTail = 0x024;
constexpr uint16_t kErrCode = 0x028;
constexpr uint16_t kErrIndex = 0x02c;
constexpr uint16_t kPerfCycles = 0x030;
constexpr uint16_t kPerfMac = 0x034;
constexpr uint16_t kPerfCtrl = 0x038;
constexpr uint16_t kPerfStallEmpty = 0x03c;
constexpr uint16_t kPerfStallMiss = 0x040;
constexpr uint16_t kPerfStallWeight = 0x044;
constexpr uint16_t kPerfStallHazard = 0x048;
constexpr uint16_t kPerfReadsPeak = 0x04c;
constexpr uint16_t kPerfReadsSum = 0x050;
constexpr uint16_t kErrRoi = 0x054;

constexpr uint32_t kIdValue = 0x4b420100;
constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlAbort = 1u << 1;
constexpr uint32_t kCtrlErrClr = 1u << 2;
constexpr uint32_t kStatusBusy = 1u << 0;
constexpr uint32_t kStatusHalted = 1u << 1;
constexpr uint32_t kStatusAborting = 1u << 2;
constexpr uint32_t kIntDone = 1u << 0;
constexpr uint32_t kIntError = 1u << 1;
constexpr uint32_t kIntAborted = 1u << 2;
}  // namespace reg

// registers and descriptor ring as they stand once the block is quiet: every
// write is applied and the ring is run as far as it can go
class Model {
 public:
  explicit Model(Memory& memory) : memory_(memory) {}

  void reset();
  uint32_t read(uint16_t address, bool* slverr = nullptr) const;
  void write(uint16_t address, uint32_t data, uint8_t strobe = 0xf, bool* slverr = nullptr);

  // off: descriptors run only on run(), so a test can stop at a given head
  void set_auto_run(bool enabled) { auto_run_ = enabled; }
  void run(unsigned limit = ~0u);

  bool irq() const { return (int_status_ & int_enable_) != 0; }
  unsigned head() const { return head_; }
  unsigned tail() const { return tail_; }
  unsigned entries() const { return 1u << ring_size_; }
  uint64_t ring_base() const { return ring_base_; }
  bool halted() const { return halted_; }

  // AXI error responses the memory will give, mirrored here
  void add_error_range(uint64_t low, uint64_t high, bool reads, bool writes);
  void clear_error_ranges() { error_ranges_.clear(); }
  // The specification leaves some reads to the block, such as the records after a failing ROI
  // record, and an AXI error on one counts only when the block made the read and had its answer
  // before it recorded the waiting error. A test that saw this on the bus sets taken.
  void set_optional_reads_taken(bool taken) { optional_reads_taken_ = taken; }

  // output bytes whose value is undefined after an error or abort
  const std::vector<ByteRange>& undefined_ranges() const { return undefined_; }
  void clear_undefined() { undefined_.clear(); }
  // a layer cut short by a reset or an abort leaves its output undefined
  void mark_undefined(const Descriptor& descriptor);

  uint64_t needed_macs() const { return needed_macs_; }
  uint64_t point_samples() const { return point_samples_; }
  unsigned completed() const { return completed_; }

  // called with each layer before it runs, to attach hooks or dump vectors
  void on_layer(std::function<void(unsigned, const Descriptor&, Layer&)> hook) {
    layer_hook_ = std::move(hook);
  }
  // called with each layer once it has completed
  void on_complete(std::function<void(unsigned, const Descriptor&)> hook) { complete_hook_ = std::move(hook); }
  // called with each layer once it has written its output, also when a record error stopped it
  void on_executed(std::function<void(unsigned, const Descriptor&, const Layer&)> hook) {
    executed_hook_ = std::move(hook);
  }

  // read and write ranges that answer with an error, as added
  std::vector<ByteRange> error_ranges(bool writes) const {
    std::vector<ByteRange> ranges;
    for (const auto& range : error_ranges_)
      if (writes ? range.writes : range.reads) ranges.push_back({range.low, range.high});
    return ranges;
  }

 private:
  struct ErrorRange {
    uint64_t low;
    uint64_t high;
    bool reads;
    bool writes;
  };

  bool busy() const { return head_ != tail_ && enable_ && !halted_; }
  bool read_error(uint64_t low, uint64_t high) const;
  bool write_error(const Layer& layer) const;
  void record_error(unsigned code, unsigned index, unsigned roi = 0);
  void mark_pending_undefined(unsigned from);
  DescriptorWords fetch(unsigned index) const;

  Memory& memory_;
  bool auto_run_ = true;
  bool optional_reads_taken_ = false;
  bool enable_ = false;
  bool halted_ = false;
  uint32_t int_status_ = 0;
  uint32_t int_enable_ = 0;
  uint64_t ring_base_ = 0;
  unsigned ring_size_ = 0;
  unsigned head_ = 0;
  unsigned tail_ = 0;
  unsigned err_code_ = 0;
  unsigned err_index_ = 0;
  unsigned err_roi_ = 0;
  std::vector<ErrorRange> error_ranges_;
  std::vector<ByteRange> undefined_;
  uint64_t needed_macs_ = 0;
  uint64_t point_samples_ = 0;
  unsigned completed_ = 0;
  std::function<void(unsigned, const Descriptor&, Layer&)> layer_hook_;
  std::function<void(unsigned, const Descriptor&)> complete_hook_;
  std::function<void(unsigned, const Descriptor&, const Layer&)> executed_hook_;
};

}  // namespace kb
