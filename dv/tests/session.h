#pragma once

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "cover_points.h"
#include "descriptor.h"
#include "model.h"
#include "random.h"
#include "registry.h"
#include "stimulus.h"

namespace kb {

// the block under test, its reference model and the expected memory image
class Session {
 public:
  explicit Session(TestContext& context, const AxiMemoryConfig* config = nullptr);
  ~Session();

  Testbench tb;
  Memory expected;
  Model model;
  Random random;
  Stimulus stimulus;
  Log& log;
  CoverTracker cover;

  // reset, ring of 2^size_log2 entries, interrupts and ENABLE on
  void start(unsigned size_log2 = 4);
  void setup_ring(uint64_t base, unsigned size_log2);

  // both sides; the response and, when compare is set, the read value must agree
  uint32_t read(uint16_t address, bool compare = true);
  void write(uint16_t address, uint32_t data, uint8_t strobe = 0xf);

  // memory in both images
  void poke(uint64_t address, const void* data, uint64_t bytes) { stimulus.poke(address, data, bytes); }
  void poke8(uint64_t address, uint8_t value) { stimulus.poke(address, &value, 1); }
  uint64_t allocate(uint64_t bytes, uint64_t align, uint64_t offset = 0, const std::string& name = "buffer") {
    return stimulus.allocate(bytes, align, offset, name);
  }

  Descriptor build(const LayerShape& shape) { return stimulus.build(shape); }
  void place(unsigned index, const DescriptorWords& words);
  // writes descriptors from the tail on and rings the doorbell once
  void submit(const std::vector<DescriptorWords>& ring);
  void submit(const Descriptor& descriptor) { submit(std::vector<DescriptorWords>{encode(descriptor)}); }

  // a CTRL write with ERR_CLR or ABORT that the test gave the block alone: every entry may be
  // fetched again
  void allow_refetch() { std::fill(fetch_count_.begin(), fetch_count_.end(), 0); }

  // polls STATUS until neither busy nor aborting
  bool wait_idle(uint64_t limit = 4000000);
  // registers, interrupt and memory image against the model
  bool check(const char* label = "end");

  // utilization as the performance section defines it, from the cycle counts
  double utilization(uint64_t macs, uint64_t first_fetch_cycle, uint64_t irq_cycle) const;

  const std::vector<DescriptorWords>& submitted() const { return submitted_; }

 private:
  void write_case(const std::string& first_wrong);
  std::string locate(uint64_t address) const;
  void observe_fetch(uint64_t address, unsigned length);

  TestContext& context_;
  std::vector<DescriptorWords> submitted_;
  std::vector<unsigned> fetch_count_;
  unsigned window_start_ = 0;
  bool case_written_ = false;
};

}  // namespace kb
