#pragma once

#include <cstdint>
#include <deque>

#include "log.h"

namespace kb {

struct ApbManagerPins {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
};

struct ApbSubordinatePins {
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

struct ApbTransfer {
  bool write = false;
  uint16_t address = 0;
  uint32_t data = 0;
  uint8_t strobe = 0;
  uint32_t read_data = 0;
  bool slverr = false;
  bool done = false;
  bool aborted = false;
  uint64_t issue_cycle = 0;
  uint64_t setup_cycle = 0;
  uint64_t done_cycle = 0;
};

// one APB4 transfer at a time: a setup cycle, then access cycles until pready;
// queued transfers follow back to back with psel held high
class ApbDriver {
 public:
  explicit ApbDriver(Log& log) : log_(log) {}

  // returns a ticket for result()
  uint64_t issue(bool write, uint16_t address, uint32_t data, uint8_t strobe, uint64_t cycle);
  bool done(uint64_t ticket) const {
    return ticket >= completed_ticket_base_ && ticket < completed_ticket_base_ + completed_.size();
  }
  const ApbTransfer& result(uint64_t ticket) const { return completed_[ticket - completed_ticket_base_]; }
  const ApbTransfer& last() const { return completed_.back(); }
  bool busy() const { return !queue_.empty(); }

  ApbManagerPins outputs(bool in_reset) const;
  // returns true when a transfer completed at this edge
  bool clock(const ApbSubordinatePins& subordinate, bool in_reset, uint64_t cycle);

  // a transfer cut by reset is marked aborted, queued ones start after it
  void reset();
  void set_wait_limit(unsigned cycles) { wait_limit_ = cycles; }

 private:
  Log& log_;
  std::deque<ApbTransfer> queue_;
  std::deque<ApbTransfer> completed_;
  uint64_t next_ticket_ = 0;
  uint64_t completed_ticket_base_ = 0;
  bool access_ = false;
  unsigned waited_ = 0;
  unsigned wait_limit_ = 64;
};

class Watchdog {
 public:
  void set_limit(uint64_t cycles) { limit_ = cycles; }
  uint64_t limit() const { return limit_; }
  void progress(uint64_t cycle) { last_progress_ = cycle; }
  bool expired(uint64_t cycle) const { return cycle - last_progress_ > limit_; }

 private:
  uint64_t limit_ = 100000;
  uint64_t last_progress_ = 0;
};

}  // namespace kb
