#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "axi_memory.h"
#include "log.h"
#include "memory.h"

class VerilatedContext;
class Vkb_top;
class VerilatedFstC;

namespace kb {

struct TestOptions {
  std::string name;
  uint64_t seed = 1;
  bool random_init = true;
  std::string trace_file;
  std::vector<std::string> plusargs;
};

// one AXI burst seen at the ports: its address handshake or its completion
struct BusEvent {
  enum Kind : uint8_t { kReadAddress, kReadDone, kWriteAddress, kWriteDone };
  Kind kind;
  uint64_t cycle;
  uint64_t address;
  unsigned beats;
};

// kb_top driven from C++: clock, reset, the APB driver and the AXI memory
class Testbench {
 public:
  Testbench(const TestOptions& options, Log& log);
  ~Testbench();
  Testbench(const Testbench&) = delete;
  Testbench& operator=(const Testbench&) = delete;

  void step(uint64_t cycles = 1);

  // asynchronous assertion between clock edges, release before the next edge
  void assert_reset();
  void release_reset();
  void reset(unsigned cycles = 8);
  bool in_reset() const;

  uint32_t read(uint16_t address, bool* slverr = nullptr);
  void write(uint16_t address, uint32_t data, uint8_t strobe = 0xf, bool* slverr = nullptr);
  uint64_t issue_read(uint16_t address);
  uint64_t issue_write(uint16_t address, uint32_t data, uint8_t strobe = 0xf);
  bool apb_done(uint64_t ticket) const { return apb.done(ticket); }
  const ApbTransfer& apb_result(uint64_t ticket) const { return apb.result(ticket); }

  // steps until condition holds; false and an error after limit cycles
  bool wait_until(const std::function<bool()>& condition, uint64_t limit, const char* what);

  // bursts and completions in handshake order, recorded while tracing is on
  void trace_bus(bool enable) {
    bus_tracing_ = enable;
    bus_trace_.clear();
  }
  const std::vector<BusEvent>& bus_trace() const { return bus_trace_; }
  // told of every burst and completion as it happens, whether tracing is on or not
  std::function<void(const BusEvent&)> on_bus;

  // told of every completed APB transfer and of every reset assertion, for the cover points
  std::function<void(const ApbTransfer&)> on_apb_done;
  std::function<void()> on_reset;

  // irq_o of any client, or of one client
  bool irq() const;
  bool irq(unsigned client) const;
  // ecc_ce_o and ecc_ue_o as sampled before the last edge, and the cycles in which each was high
  // since construction
  bool ecc_ce() const { return ecc_ce_; }
  bool ecc_ue() const { return ecc_ue_; }
  uint64_t ecc_ce_cycles() const { return ecc_ce_cycles_; }
  uint64_t ecc_ue_cycles() const { return ecc_ue_cycles_; }
  // told of every cycle in which either fault output is high: cycle, ecc_ce_o, ecc_ue_o
  std::function<void(uint64_t, bool, bool)> on_ecc_fault;
  uint64_t cycle() const { return cycle_; }
  uint64_t release_cycle() const { return release_cycle_; }
  uint64_t irq_rise_cycle() const { return irq_rise_cycle_; }
  uint64_t irq_rise_cycle(unsigned client) const { return client_irq_rise_cycle_[client & 1]; }
  // a watchdog or RTL assertion stopped the run; the test should return
  bool halted() const { return halted_; }

  Log& log;
  Memory memory;
  AxiMemory axi;
  ApbDriver apb;
  Watchdog watchdog;

 private:
  void sample(AxiManagerPins& axi_pins, ApbSubordinatePins& apb_pins) const;
  void drive();
  void check_reset_rules(const ApbSubordinatePins& apb_pins, bool resetting);
  void sample_faults(bool resetting);
  void watch_bus(const AxiManagerPins& manager, const AxiSubordinatePins& subordinate, bool resetting);
  void check_read_burst(uint64_t address, unsigned beats);
  void check_write_beat(uint16_t strobe);
  void dump();
  void bus_event(BusEvent::Kind kind, uint64_t address, unsigned beats);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkb_top> top_;
  VerilatedFstC* trace_ = nullptr;
  uint64_t cycle_ = 0;
  uint64_t time_ = 0;
  uint64_t irq_rise_cycle_ = 0;
  uint64_t release_cycle_ = 0;
  bool irq_previous_ = false;
  std::array<uint64_t, 2> client_irq_rise_cycle_{};
  std::array<bool, 2> client_irq_previous_{};
  bool ecc_ce_ = false;
  bool ecc_ue_ = false;
  uint64_t ecc_ce_cycles_ = 0;
  uint64_t ecc_ue_cycles_ = 0;
  bool halted_ = false;
  bool reset_seen_ = false;

  struct OpenBurst {
    uint64_t address;
    unsigned beats;
    unsigned beat;
    unsigned bytes_outside;
    uint64_t first_outside;
  };
  std::array<std::deque<OpenBurst>, 16> open_reads_;
  std::deque<OpenBurst> open_writes_;
  std::deque<uint16_t> early_strobes_;
  std::deque<OpenBurst> unanswered_writes_;
  bool bus_tracing_ = false;
  std::vector<BusEvent> bus_trace_;
};

}  // namespace kb
