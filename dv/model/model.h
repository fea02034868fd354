#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "descriptor.h"
#include "ecc.h"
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
constexpr uint16_t kEccStatus = 0x058;
constexpr uint16_t kEccCeLoc = 0x05c;
constexpr uint16_t kEccUeLoc = 0x060;
constexpr uint16_t kEccCeCount = 0x064;
constexpr uint16_t kEccInject = 0x068;
constexpr uint16_t kEccInjectLoc = 0x06c;
constexpr uint16_t kClientCtrl = 0x070;
// client c's registers sit at their offset plus c x kClientStride
constexpr uint16_t kClientStride = 0x800;

constexpr uint32_t kIdValue = 0x4b420100;
constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlAbort = 1u << 1;
constexpr uint32_t kCtrlErrClr = 1u << 2;
constexpr uint32_t kCtrlEccClr = 1u << 3;
constexpr uint32_t kStatusBusy = 1u << 0;
constexpr uint32_t kStatusHalted = 1u << 1;
constexpr uint32_t kStatusAborting = 1u << 2;
constexpr uint32_t kStatusEccInit = 1u << 3;
constexpr uint32_t kStatusPreempted = 1u << 4;
constexpr uint32_t kIntDone = 1u << 0;
constexpr uint32_t kIntError = 1u << 1;
constexpr uint32_t kIntAborted = 1u << 2;
constexpr uint32_t kIntEccCe = 1u << 3;
constexpr uint32_t kIntAll = 0xfu;
constexpr uint32_t kIntClient = 0x7u;
constexpr uint32_t kClientCtrlHigh0 = 1u << 0;
constexpr uint32_t kClientCtrlHigh1 = 1u << 1;
constexpr uint32_t kClientCtrlPreempt = 1u << 4;
constexpr uint32_t kClientCtrlFields = kClientCtrlHigh0 | kClientCtrlHigh1 | kClientCtrlPreempt;
constexpr uint32_t kClientCtrlReset = kClientCtrlPreempt;
constexpr unsigned kClients = 2;

constexpr uint16_t client_address(unsigned client, uint16_t offset) {
  return static_cast<uint16_t>(offset + kClientStride * client);
}
// the registers that each client has in its own half
constexpr bool client_register(uint16_t offset) {
  return (offset >= kCtrl && offset <= kErrIndex) || offset == kErrRoi;
}
}  // namespace reg

// registers and descriptor ring as they stand once the block is quiet: every
// write is applied and the ring is run as far as it can go
class Model {
 public:
  // STATUS.ECC_INIT reads 0 first in a cycle from the 1,024th to the 1,028th out of reset
  static constexpr uint64_t kEccInitLatest = kEccInitCycles + 4;

  explicit Model(Memory& memory, unsigned client = 0) : memory_(memory), client_(client) {}

  // Client 0 holds the global registers as well. Client 1's model takes offsets within its own
  // half and refuses the global ones, and its INT_STATUS has no ECC_CE bit.
  unsigned client() const { return client_; }

  void reset();
  uint32_t read(uint16_t address, bool* slverr = nullptr) const;
  void write(uint16_t address, uint32_t data, uint8_t strobe = 0xf, bool* slverr = nullptr);

  // off: descriptors run only on run(), so a test can stop at a given head
  void set_auto_run(bool enabled) { auto_run_ = enabled; }
  void run(unsigned limit = ~0u);

  bool irq() const { return (int_status_ & int_enable_) != 0; }
  // false while an enabled interrupt bit depends on reads the model cannot order
  bool irq_known() const { return (int_uncertain_ & int_enable_) == 0; }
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

  // Cycles from the block leaving reset to the setup phase of the next read, for STATUS.ECC_INIT.
  void set_cycles_out_of_reset(uint64_t cycles) { cycles_out_of_reset_ = cycles; }
  // Whether a value read from the block agrees with the model. Some bits are left to timing: the
  // corrected counts are bounded, and a location taken from several reads of one layer may be
  // any of them.
  bool accepts(uint16_t address, uint32_t value) const;
  // the accepted values, for a failure message
  std::string expectation(uint16_t address) const;

  // Scratchpad ECC. The next run of descriptor index reads a stored codeword with the bits at
  // positions inverted (a check bit is 64 + i). The scratchpad layout belongs to the block, so
  // the test finds the word and tells the model where it is.
  void add_corrupt_read(unsigned index, const EccLocation& location, const std::vector<unsigned>& positions);
  // a read whose report is due at once, without a halt, as for reads issued in a drain; certain
  // clear leaves the report optional
  void report_ecc_read(const EccLocation& location, EccOutcome outcome, bool certain = true);
  // The word that took an injection, as ECC_INJECT_LOC shows it. The model predicts memory and
  // codeword only; the test checks the stored word before it gives the site.
  bool injection_site_pending() const { return !site_known_; }
  void set_injection_site(unsigned bank, unsigned word);
  // an injection whose DMA write the test placed itself: ARM clears and ECC_INJECT_LOC names the
  // word; the reads of the flipped word are given with add_corrupt_read
  void record_injection(const EccLocation& location);
  // reads reported since construction, by kind: certain and possible
  struct EccTally {
    unsigned corrected_certain = 0;
    unsigned corrected_possible = 0;
    unsigned uncorrectable_certain = 0;
    unsigned uncorrectable_possible = 0;
  };
  const EccTally& ecc_tally() const { return tally_; }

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

  // a location register: its value and other values a read may show; site marks a value whose
  // bank and word are those of the injection
  struct LocationRegister {
    struct Option {
      uint32_t value;
      bool site;
    };
    std::vector<Option> options;
    bool valid() const { return !options.empty(); }
  };
  struct CorruptRead {
    unsigned index;
    EccLocation location;
    bool site;
    EccOutcome outcome;
  };

  bool busy() const { return head_ != tail_ && enable_ && !halted_; }
  uint32_t location_value(const LocationRegister::Option& option) const;
  bool location_accepts(const LocationRegister& location, uint32_t value) const;
  void record_locations(LocationRegister& location, const std::vector<LocationRegister::Option>& reads, bool certain);
  void report(const std::vector<CorruptRead>& reads, bool corrected_certain, bool uncorrectable_certain);
  void take_injection(const Descriptor& descriptor);
  void clear_ecc();
  bool read_error(uint64_t low, uint64_t high) const;
  bool write_error(const Layer& layer) const;
  void record_error(unsigned code, unsigned index, unsigned roi = 0);
  void mark_pending_undefined(unsigned from);
  DescriptorWords fetch(unsigned index) const;

  Memory& memory_;
  unsigned client_ = 0;
  uint32_t client_ctrl_ = reg::kClientCtrlReset;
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
  // a second code ERR_CODE may hold when errors of one layer meet in one drain in an order left to
  // timing, or 0
  unsigned err_code_other_ = 0;
  std::vector<ErrorRange> error_ranges_;
  std::vector<ByteRange> undefined_;
  uint64_t needed_macs_ = 0;
  uint64_t point_samples_ = 0;
  unsigned completed_ = 0;
  uint64_t cycles_out_of_reset_ = ~uint64_t{0};
  uint32_t int_uncertain_ = 0;
  uint32_t ecc_status_ = 0;
  uint32_t ecc_status_uncertain_ = 0;
  LocationRegister ce_location_;
  LocationRegister ue_location_;
  uint32_t count_low_[2] = {};
  uint32_t count_high_[2] = {};
  uint32_t inject_ = 0;
  uint32_t inject_location_ = 0;
  bool site_known_ = true;
  unsigned site_bank_ = 0;
  unsigned site_word_ = 0;
  std::vector<CorruptRead> corrupt_reads_;
  EccTally tally_;
  std::function<void(unsigned, const Descriptor&, Layer&)> layer_hook_;
  std::function<void(unsigned, const Descriptor&)> complete_hook_;
  std::function<void(unsigned, const Descriptor&, const Layer&)> executed_hook_;
};

}  // namespace kb
