#include <cinttypes>

#include "axi_memory.h"
#include "registry.h"

// reads held until all 16 IDs are in use, then every beat delivered; no RTL
KB_TEST(harness_axi_hold, "ci") {
  kb::Log& log = context.log;
  kb::Memory memory;
  kb::AxiMemory axi(memory, log, context.options.seed);
  kb::AxiMemoryConfig config;
  config.fixed = true;
  config.fixed_latency = 5;
  axi.configure(config);
  axi.reset();
  axi.hold_reads_until([&] { return axi.read_ids_in_use() == 0xffff; });

  kb::AxiManagerPins pins;
  pins.rready = true;
  pins.arsize = 4;
  pins.arburst = 1;
  pins.arcache = 3;
  pins.arlen = 1;
  unsigned beats = 0;
  uint64_t first_beat_cycle = 0;
  for (uint64_t cycle = 0; cycle < 200; ++cycle) {
    const kb::AxiSubordinatePins& out = axi.outputs();
    if (out.rvalid && pins.rready && beats++ == 0) first_beat_cycle = cycle;

    // the first cycle is idle, as arready rises only after it
    const unsigned issued = static_cast<unsigned>(axi.read_requests().size());
    pins.arvalid = cycle > 0 && issued < 16 && cycle % 3 != 2;
    pins.arid = static_cast<uint8_t>(issued);
    pins.araddr = 0x40'0000ull + 0x100ull * issued;
    axi.clock(pins, false, cycle);
  }

  const kb::AxiStatistics& statistics = axi.statistics();
  if (axi.read_requests().size() != 16) log.error("selftest: %zu reads accepted", axi.read_requests().size());
  if (axi.reads_held() || axi.hold_released_cycle() == 0) log.error("selftest: the hold was not released");
  if (first_beat_cycle <= axi.hold_released_cycle())
    log.error("selftest: a beat in cycle %" PRIu64 ", before the release in cycle %" PRIu64, first_beat_cycle,
              axi.hold_released_cycle());
  if (beats != 32 || statistics.read_beats != statistics.requested_read_beats || !axi.idle())
    log.error("selftest: %u beats taken, %" PRIu64 " counted of %" PRIu64 " requested", beats, statistics.read_beats,
              statistics.requested_read_beats);
  for (const kb::AxiReadRequest& request : axi.read_requests())
    if (request.request_cycle != request.accept_cycle)
      log.error("selftest: request cycle %" PRIu64 " against accept cycle %" PRIu64, request.request_cycle,
                request.accept_cycle);
}
