#include "common.h"

namespace {

using namespace kb;

const uint16_t kAllRegisters[] = {reg::kId,         reg::kCtrl,       reg::kStatus,    reg::kIntStatus,
                                  reg::kIntEnable,  reg::kRingBaseLo, reg::kRingBaseHi, reg::kRingSize,
                                  reg::kRingHead,   reg::kRingTail,   reg::kErrCode,   reg::kErrIndex,
                                  reg::kPerfCycles, reg::kPerfMac,    reg::kPerfCtrl};

}  // namespace

KB_TEST(reg_reset_values, "ci") {
  Session session(context);
  session.tb.reset();
  session.model.reset();
  for (uint16_t address : kAllRegisters) session.read(address);

  // unmapped offsets and the ignored low address bits
  for (uint16_t address : {0x03c, 0x040, 0x0fc, 0x100, 0x800, 0xffc}) session.read(static_cast<uint16_t>(address));
  for (uint16_t address : {0x001, 0x002, 0x003, 0x027}) session.read(static_cast<uint16_t>(address));
  if (session.tb.irq()) context.log.error("irq_o high after reset");
}

KB_TEST(reg_access, "ci") {
  Session session(context);
  session.tb.reset();
  session.model.reset();

  // read-only registers refuse writes and keep their values
  for (uint16_t address : {reg::kId, reg::kStatus, reg::kRingHead, reg::kErrCode, reg::kErrIndex,
                           reg::kPerfCycles, reg::kPerfMac}) {
    session.write(address, 0xffffffff);
    session.read(address);
  }
  for (uint16_t address : {0x03c, 0x200, 0xffc}) session.write(static_cast<uint16_t>(address), 0x12345678);

  // writable fields and bits that read as zero
  session.write(reg::kIntEnable, 0xffffffff);
  session.read(reg::kIntEnable);
  session.write(reg::kIntEnable, 0);
  session.write(reg::kRingBaseLo, 0xffffffff);
  session.read(reg::kRingBaseLo);
  session.write(reg::kRingBaseHi, 0xffffffff);
  session.read(reg::kRingBaseHi);
  session.write(reg::kRingBaseLo, 0x89abcdef);
  session.write(reg::kRingBaseHi, 0x0000005a);
  for (uint32_t size : {0u, 1u, 7u, 12u, 13u, 15u, 16u}) {
    session.write(reg::kRingSize, size);
    session.read(reg::kRingSize);
  }
  session.write(reg::kPerfCtrl, 1);
  session.read(reg::kPerfCtrl);
  session.write(reg::kCtrl, 0xfffffff8);
  session.read(reg::kCtrl);

  // byte strobes
  session.write(reg::kRingBaseLo, 0x11223380, 0x2);
  session.read(reg::kRingBaseLo);
  session.write(reg::kRingBaseLo, 0xaabbccdd, 0x9);
  session.read(reg::kRingBaseLo);
  session.write(reg::kIntEnable, 0x7, 0x0);
  session.read(reg::kIntEnable);
  session.write(reg::kIntEnable, 0x5, 0x1);
  session.read(reg::kIntEnable);

  // tail range: refused, recorded once, not halting
  session.write(reg::kRingSize, 3);
  session.write(reg::kRingTail, 5);
  session.read(reg::kRingTail);
  session.write(reg::kRingTail, 8);
  session.write(reg::kRingTail, 0x123);
  for (uint16_t address : {reg::kRingTail, reg::kErrCode, reg::kErrIndex, reg::kIntStatus, reg::kStatus})
    session.read(address);
  if (!session.tb.irq() && session.model.irq()) context.log.error("irq_o low with ERROR enabled");
  session.write(reg::kIntStatus, reg::kIntError);
  session.read(reg::kIntStatus);
  session.write(reg::kCtrl, reg::kCtrlErrClr);
  for (uint16_t address : {reg::kErrCode, reg::kErrIndex, reg::kStatus, reg::kCtrl}) session.read(address);

  // a base or size write clears both pointers
  session.write(reg::kRingTail, 6);
  session.write(reg::kRingBaseHi, 0x11);
  session.read(reg::kRingTail);
  session.read(reg::kRingHead);

  // interrupt status is write-one-to-clear and drives irq_o through INT_ENABLE
  session.write(reg::kRingTail, 9);
  session.write(reg::kIntEnable, 0);
  session.tb.step(3);
  if (session.tb.irq()) context.log.error("irq_o high with every enable clear");
  session.write(reg::kIntEnable, reg::kIntError);
  session.tb.step(3);
  if (!session.tb.irq()) context.log.error("irq_o low with ERROR set and enabled");
  session.write(reg::kIntStatus, reg::kIntDone | reg::kIntAborted);
  session.read(reg::kIntStatus);
  session.write(reg::kIntStatus, reg::kIntError, 0x0);
  session.read(reg::kIntStatus);
  session.write(reg::kIntStatus, reg::kIntError);
  session.read(reg::kIntStatus);
  session.tb.step(3);
  if (session.tb.irq()) context.log.error("irq_o high after the status was cleared");

  for (uint16_t address : kAllRegisters) session.read(address);
}

KB_TEST(reg_first_cycle_after_reset, "ci") {
  Session session(context);
  session.tb.assert_reset();
  session.tb.step(5);
  session.model.reset();

  // both transfers are queued so the first setup phase is the first cycle after reset
  const uint64_t read_ticket = session.tb.issue_read(reg::kId);
  const uint64_t write_ticket = session.tb.issue_write(reg::kIntEnable, 0x6);
  session.tb.release_reset();
  session.tb.wait_until([&] { return session.tb.apb_done(write_ticket); }, 50, "APB after reset");
  if (session.tb.apb_done(read_ticket)) {
    const ApbTransfer& transfer = session.tb.apb_result(read_ticket);
    if (transfer.read_data != reg::kIdValue || transfer.slverr)
      context.log.error("first read after reset gave 0x%08x slverr %d", transfer.read_data, transfer.slverr);
    // setup in reset, access from the last reset cycle, one wait state after the release
    if (transfer.done_cycle - transfer.issue_cycle != 3)
      context.log.error("first read after reset took %llu cycles, expected 3",
                        static_cast<unsigned long long>(transfer.done_cycle - transfer.issue_cycle));
  }
  session.model.write(reg::kIntEnable, 0x6);
  session.read(reg::kIntEnable);

  // set up in the first cycle out of reset, it has no wait state
  session.tb.assert_reset();
  session.tb.step(3);
  session.model.reset();
  session.tb.release_reset();
  session.tb.step(2);
  const uint64_t late_ticket = session.tb.issue_read(reg::kId);
  session.tb.wait_until([&] { return session.tb.apb_done(late_ticket); }, 20, "APB out of reset");
  if (session.tb.apb_done(late_ticket)) {
    const ApbTransfer& transfer = session.tb.apb_result(late_ticket);
    if (transfer.read_data != reg::kIdValue || transfer.done_cycle - transfer.issue_cycle != 1)
      context.log.error("read set up out of reset gave 0x%08x after %llu cycles", transfer.read_data,
                        static_cast<unsigned long long>(transfer.done_cycle - transfer.issue_cycle));
  }

  // and a layer runs after it
  session.write(reg::kIntEnable, 7);
  const uint64_t base = session.allocate(kDescriptorBytes * 4, 128);
  session.setup_ring(base, 2);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  LayerShape shape;
  shape.in_w = 5;
  shape.in_h = 4;
  shape.out_c = 20;
  run_layers(session, {shape}, "layer after reset");
}

KB_TEST(reg_perf_counters, "ci") {
  Session session(context);
  session.start();
  LayerShape shape;
  shape.in_w = 9;
  shape.in_h = 7;
  shape.in_c = 24;
  shape.out_c = 40;
  run_layers(session, {shape}, "layer");
  const uint32_t cycles = session.read(reg::kPerfCycles, false);
  const uint32_t steps = session.read(reg::kPerfMac, false);
  context.log.note("PERF_CYCLES %u PERF_MAC %u", cycles, steps);
  if (cycles == 0 || steps == 0 || steps > cycles) context.log.error("counters implausible");
  const uint64_t lower = session.model.needed_macs() / 512;
  if (steps < lower) context.log.error("PERF_MAC %u below the %llu steps the layer needs", steps,
                                       static_cast<unsigned long long>(lower));
  session.write(reg::kPerfCtrl, 1);
  session.read(reg::kPerfCycles);
  session.read(reg::kPerfMac);
}
