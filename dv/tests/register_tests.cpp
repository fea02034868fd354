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
  for (uint16_t address : {0x054, 0x058, 0x0fc, 0x100, 0x800, 0xffc}) session.read(static_cast<uint16_t>(address));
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
  for (uint16_t address : {0x054, 0x200, 0xffc}) session.write(static_cast<uint16_t>(address), 0x12345678);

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

namespace {

const uint16_t kStallRegisters[] = {reg::kPerfStallEmpty, reg::kPerfStallMiss,  reg::kPerfStallWeight,
                                    reg::kPerfStallHazard, reg::kPerfReadsPeak, reg::kPerfReadsSum};

struct Counters {
  uint32_t cycles;
  uint32_t steps;
  uint32_t stall[4];
  uint32_t reads_peak;
  uint32_t reads_sum;
};

Counters read_counters(Session& session) {
  Counters counters;
  counters.cycles = session.read(reg::kPerfCycles, false);
  counters.steps = session.read(reg::kPerfMac, false);
  for (unsigned index = 0; index < 4; ++index) counters.stall[index] = session.read(kStallRegisters[index], false);
  counters.reads_peak = session.read(reg::kPerfReadsPeak, false);
  counters.reads_sum = session.read(reg::kPerfReadsSum, false);
  return counters;
}

uint64_t stall_sum(const Counters& counters) {
  uint64_t stalled = 0;
  for (uint32_t stall : counters.stall) stalled += stall;
  return stalled;
}

bool same_counters(const Counters& a, const Counters& b) {
  bool same = a.cycles == b.cycles && a.steps == b.steps && a.reads_peak == b.reads_peak && a.reads_sum == b.reads_sum;
  for (unsigned index = 0; index < 4; ++index) same = same && a.stall[index] == b.stall[index];
  return same;
}

void note_counters(TestContext& context, const Counters& counters, const char* label) {
  context.log.note("%s: PERF_CYCLES %u PERF_MAC %u stalls empty %u miss %u weight %u hazard %u, reads peak %u sum %u",
                   label, counters.cycles, counters.steps, counters.stall[0], counters.stall[1], counters.stall[2],
                   counters.stall[3], counters.reads_peak, counters.reads_sum);
}

// Stall and read counters after layers run from cleared counters and memory statistics. Every
// counted cycle is a step or one stall, except that an INT4 deformable layer's staged samples
// leave the queue without a step of their own, so there the sum may fall short.
void check_counters(TestContext& context, Session& session, const char* label, bool exact = true) {
  const Counters counters = read_counters(session);
  const AxiStatistics& statistics = session.tb.axi.statistics();
  note_counters(context, counters, label);
  const uint64_t stalled = stall_sum(counters);
  if (counters.cycles == 0 || stalled + counters.steps > counters.cycles)
    context.log.error("%s: %llu stall cycles and %u steps exceed PERF_CYCLES %u", label,
                      static_cast<unsigned long long>(stalled), counters.steps, counters.cycles);
  if (exact && stalled + counters.steps != counters.cycles)
    context.log.error("%s: %llu stall cycles and %u steps do not add up to PERF_CYCLES %u", label,
                      static_cast<unsigned long long>(stalled), counters.steps, counters.cycles);
  if (counters.stall[0] == 0) context.log.error("%s: PERF_STALL_EMPTY is 0, but the first loads keep the queue empty", label);
  if (counters.reads_peak == 0 || counters.reads_peak > 16 || counters.reads_peak > statistics.max_reads_in_flight)
    context.log.error("%s: PERF_READS_PEAK %u, the memory saw at most %u reads in flight", label,
                      counters.reads_peak, statistics.max_reads_in_flight);
  if (counters.reads_sum < counters.reads_peak || counters.reads_sum > statistics.reads_in_flight_sum ||
      uint64_t{counters.reads_sum} > uint64_t{counters.reads_peak} * counters.cycles)
    context.log.error("%s: PERF_READS_SUM %u against a peak of %u over %u cycles, the memory counted %llu", label,
                      counters.reads_sum, counters.reads_peak, counters.cycles,
                      static_cast<unsigned long long>(statistics.reads_in_flight_sum));
}

void clear_counters(Session& session) {
  session.tb.axi.clear_statistics();
  session.write(reg::kPerfCtrl, 1);
  for (uint16_t address : kStallRegisters) session.read(address);
}

}  // namespace

// reset values, read-only access and PERF_CTRL of the stall and read counters, and plausible
// values after a standard layer
KB_TEST(reg_perf_stalls, "ci") {
  Session session(context);
  session.tb.reset();
  session.model.reset();
  for (uint16_t address : kStallRegisters) {
    session.read(address);
    session.write(address, 0xffffffff);
    session.read(address);
  }

  session.start();
  clear_counters(session);
  LayerShape shape;
  shape.in_w = 12;
  shape.in_h = 9;
  shape.in_c = 40;
  shape.out_c = 40;
  shape.tile_w = 7;
  shape.tile_h = 5;
  run_layers(session, {shape}, "layer");
  check_counters(context, session, "standard layer");
  clear_counters(session);
}

// the same after deformable layers whose samples miss the window, so gather lines are read
KB_TEST(reg_perf_stalls_deformable, "ci deform") {
  Session session(context);
  session.start();
  clear_counters(session);
  LayerShape shape;
  shape.mode = Opcode::kDeformable;
  shape.in_w = 14;
  shape.in_h = 10;
  shape.in_c = 32;
  shape.out_c = 64;
  shape.mask_en = true;
  shape.offset_src_mem = true;
  shape.offset_pixels = 4;
  shape.margin = 1;
  shape.tile_w = 7;
  shape.tile_h = 5;
  LayerShape fused = shape;
  fused.offset_src_mem = false;
  fused.int4 = true;
  run_layers(session, {shape, fused}, "deformable layers");
  check_counters(context, session, "deformable layers", false);
  clear_counters(session);
}

// An abort in mid-layer, with the memory holding reads back so that the drain lasts, and then
// an AXI error drain. The counters stand still while a drain runs, and every counted cycle is a
// step or exactly one stall.
KB_TEST(reg_perf_drain, "ci") {
  Session session(context);
  session.start(3);
  session.model.set_auto_run(false);
  clear_counters(session);
  LayerShape shape;
  shape.in_w = 30;
  shape.in_h = 16;
  shape.in_c = 64;
  shape.out_c = 64;
  shape.tile_w = 16;
  shape.tile_h = 8;
  session.submit(session.build(shape));
  if (!session.tb.wait_until(
          [&] { return session.tb.axi.statistics().write_beats > 0 && session.tb.axi.reads_in_flight() > 0; },
          400000, "stores and reads in flight"))
    return;

  session.tb.axi.pause_reads(true);
  session.tb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  // the steps of samples that left the queue before the drain reach the array first
  session.tb.step(8);
  if (!(session.tb.read(reg::kStatus) & reg::kStatusAborting)) context.log.error("the drain ended with reads held");
  const Counters drain_start = read_counters(session);
  note_counters(context, drain_start, "early in the abort drain");
  session.tb.step(500);
  const Counters drain_late = read_counters(session);
  if (!same_counters(drain_start, drain_late)) {
    note_counters(context, drain_late, "500 cycles later");
    context.log.error("the counters moved while the abort drain ran");
  }
  session.tb.axi.pause_reads(false);
  if (!session.wait_idle()) return;
  const Counters aborted = read_counters(session);
  if (!same_counters(drain_start, aborted)) {
    note_counters(context, aborted, "after the abort");
    context.log.error("the counters moved in the abort drain");
  }
  if (aborted.steps == 0 || stall_sum(aborted) + aborted.steps != aborted.cycles)
    context.log.error("after the abort: %llu stall cycles and %u steps against PERF_CYCLES %u",
                      static_cast<unsigned long long>(stall_sum(aborted)), aborted.steps, aborted.cycles);

  const unsigned head = session.tb.read(reg::kRingHead);
  session.model.run((head + session.model.entries() - session.model.head()) % session.model.entries());
  session.model.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.model.set_auto_run(true);
  session.check("aborted");
  session.write(reg::kIntStatus, reg::kIntAborted);

  // an error drain with the layer's weights partly read
  clear_counters(session);
  LayerShape failing = shape;
  failing.in_w = 20;
  const Descriptor d = session.build(failing);
  const uint64_t low = d.wgt_base + kWeightBlockBytes * 40;
  session.tb.axi.add_error_range(low, low + 4, true, false, kAxiSlverr);
  session.model.add_error_range(low, low + 4, true, false);
  session.submit(d);
  if (!session.wait_idle()) return;
  session.check("after the error");
  check_counters(context, session, "error drain");

  session.tb.axi.clear_error_ranges();
  session.model.clear_error_ranges();
  session.write(reg::kIntStatus, reg::kIntError);
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  if (!session.wait_idle()) return;
  session.model.clear_undefined();
  session.check("rerun");
}
