#include "apb_driver.h"

namespace kb {

uint64_t ApbDriver::issue(bool write, uint16_t address, uint32_t data, uint8_t strobe,
                          uint64_t cycle) {
  ApbTransfer transfer;
  transfer.write = write;
  transfer.address = address;
  transfer.data = data;
  transfer.strobe = write ? strobe : 0;
  transfer.issue_cycle = cycle;
  queue_.push_back(transfer);
  return next_ticket_++;
}

ApbManagerPins ApbDriver::outputs(bool in_reset) const {
  ApbManagerPins pins;
  if (in_reset || queue_.empty()) return pins;
  const ApbTransfer& transfer = queue_.front();
  pins.psel = true;
  pins.penable = access_;
  pins.pwrite = transfer.write;
  pins.paddr = transfer.address;
  pins.pwdata = transfer.write ? transfer.data : 0;
  pins.pstrb = transfer.strobe;
  return pins;
}

bool ApbDriver::clock(const ApbSubordinatePins& subordinate, bool in_reset, uint64_t cycle) {
  if (in_reset) {
    if (subordinate.pready) log_.error("apb: pready high during reset");
    reset();
    return false;
  }
  if (queue_.empty()) return false;
  if (!access_) {
    access_ = true;
    waited_ = 0;
    queue_.front().setup_cycle = cycle;
    return false;
  }
  if (!subordinate.pready) {
    if (++waited_ == wait_limit_)
      log_.error("apb: no pready within %u cycles at address 0x%03x", wait_limit_,
                 queue_.front().address);
    return false;
  }
  ApbTransfer transfer = queue_.front();
  queue_.pop_front();
  transfer.read_data = subordinate.prdata;
  transfer.slverr = subordinate.pslverr;
  transfer.done = true;
  transfer.done_cycle = cycle;
  completed_.push_back(transfer);
  access_ = false;
  return true;
}

void ApbDriver::reset() {
  if (access_ && !queue_.empty()) {
    ApbTransfer transfer = queue_.front();
    queue_.pop_front();
    transfer.done = true;
    transfer.aborted = true;
    completed_.push_back(transfer);
  }
  access_ = false;
  waited_ = 0;
}

}  // namespace kb
