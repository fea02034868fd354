#include <cinttypes>
#include <deque>
#include <algorithm>
#include <map>

#include "axi_memory.h"
#include "registry.h"

namespace {

struct PendingRead {
  uint64_t address;
  unsigned length;
  unsigned beat;
};

// random manager traffic straight into the memory model, no RTL
void run_traffic(kb::TestContext& context, const kb::AxiMemoryConfig& config, uint64_t cycles,
                 kb::AxiStatistics* statistics) {
  kb::Log& log = context.log;
  kb::Memory memory;
  kb::Memory expected;
  kb::AxiMemory axi(memory, log, context.options.seed);
  kb::Random random(context.options.seed + 7);
  axi.configure(config);
  axi.reset();

  std::map<unsigned, std::deque<PendingRead>> reads;
  kb::AxiManagerPins pins;
  std::deque<kb::AxiBeat> write_beats;
  std::deque<uint16_t> write_strobes;
  unsigned write_length = 0;
  unsigned write_sent = 0;
  bool write_active = false;
  const uint64_t base = 0x12'3456'0000ull;

  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    const kb::AxiSubordinatePins& out = axi.outputs();
    pins.rready = random.chance(80);
    pins.bready = random.chance(80);

    if (out.rvalid && pins.rready) {
      auto& queue = reads[out.rid];
      if (queue.empty()) {
        log.error("selftest: beat on idle ID %u", out.rid);
      } else {
        PendingRead& read = queue.front();
        const uint64_t aligned = (read.address & ~uint64_t{15}) + read.beat * 16ull;
        for (unsigned lane = 0; lane < 16; ++lane) {
          if (out.rdata[lane] != expected.read8(aligned + lane)) {
            log.error("selftest: read data 0x%010" PRIx64 " lane %u", aligned, lane);
            break;
          }
        }
        if (out.rlast != (read.beat == read.length)) log.error("selftest: rlast misplaced");
        if (++read.beat > read.length) queue.pop_front();
      }
    }

    // requests, never crossing 4 KiB
    unsigned free_id = random.below(16);
    while (!reads[free_id].empty() && axi.reads_in_flight() < 16) free_id = (free_id + 1) % 16;
    if (!pins.arvalid && axi.reads_in_flight() < 16 && random.chance(30)) {
      pins.arvalid = true;
      pins.arid = static_cast<uint8_t>(free_id);
      const uint64_t page = base + random.below(8) * 4096ull;
      const unsigned first = random.below(256);
      pins.araddr = page + first * 16;
      pins.arlen = static_cast<uint8_t>(random.below(256 - first));
      pins.arsize = 4;
      pins.arburst = 1;
      pins.arcache = 3;
    }
    if (!write_active && !pins.awvalid && cycle + 2000 < cycles && random.chance(10)) {
      pins.awvalid = true;
      pins.awid = 0;
      const uint64_t page = base + 0x10'0000 + random.below(8) * 4096ull;
      const unsigned first = random.below(256);
      const unsigned length = random.below(std::min(16u, 256 - first));
      pins.awaddr = page + first * 16;
      pins.awlen = static_cast<uint8_t>(length);
      pins.awsize = 4;
      pins.awburst = 1;
      pins.awcache = 3;
      write_active = true;
      write_length = length;
      write_sent = 0;
      for (unsigned beat = 0; beat <= length; ++beat) {
        kb::AxiBeat data;
        for (auto& byte : data) byte = random.byte();
        const uint16_t strobe = static_cast<uint16_t>(random.next());
        for (unsigned lane = 0; lane < 16; ++lane)
          if (strobe >> lane & 1) expected.write8(pins.awaddr + beat * 16 + lane, data[lane]);
        write_beats.push_back(data);
        write_strobes.push_back(strobe);
      }
    }
    if (!pins.wvalid && !write_beats.empty() && random.chance(70)) {
      pins.wvalid = true;
      pins.wdata = write_beats.front();
      pins.wstrb = write_strobes.front();
      pins.wlast = write_sent == write_length;
    }

    const bool ar_done = pins.arvalid && out.arready;
    const bool aw_done = pins.awvalid && out.awready;
    const bool w_done = pins.wvalid && out.wready;
    if (ar_done) reads[pins.arid].push_back({pins.araddr, pins.arlen, 0});
    axi.clock(pins, false, cycle);
    if (ar_done) pins.arvalid = false;
    if (aw_done) pins.awvalid = false;
    if (w_done) {
      pins.wvalid = false;
      write_beats.pop_front();
      write_strobes.pop_front();
      if (write_sent++ == write_length) write_active = false;
    }
  }
  uint64_t address = 0;
  if (memory.first_difference(expected, &address) && axi.writes_in_flight() == 0)
    log.error("selftest: memory differs at 0x%010" PRIx64, address);
  *statistics = axi.statistics();
}

}  // namespace

KB_TEST(harness_axi_memory, "ci") {
  kb::AxiStatistics statistics;
  kb::AxiMemoryConfig config;
  run_traffic(context, config, 60000, &statistics);
  context.log.note("random: %" PRIu64 " read bursts, %" PRIu64 " beats, %" PRIu64
                   " interleaved, %u reads in flight at most",
                   statistics.read_bursts, statistics.read_beats, statistics.interleaved_beats,
                   statistics.max_reads_in_flight);
  if (statistics.interleaved_beats == 0) context.log.error("selftest: no interleaving seen");

  kb::AxiMemoryConfig fixed;
  fixed.fixed = true;
  run_traffic(context, fixed, 20000, &statistics);
  context.log.note("fixed: %" PRIu64 " read bursts, %" PRIu64 " late first beats",
                   statistics.read_bursts, statistics.late_first_beats);

  // a crossing burst must be reported
  kb::Log crossing_log;
  crossing_log.set_print_limit(0);
  kb::Memory memory;
  kb::AxiMemory axi(memory, crossing_log, 3);
  kb::AxiMemoryConfig always;
  always.fixed = true;
  axi.configure(always);
  axi.reset();
  kb::AxiManagerPins pins;
  axi.clock(pins, false, 0);
  pins.arvalid = true;
  pins.araddr = 0x1ff0;
  pins.arlen = 1;
  pins.arsize = 4;
  pins.arburst = 1;
  pins.arcache = 3;
  axi.clock(pins, false, 1);
  if (!crossing_log.failed()) context.log.error("selftest: 4 KiB crossing not reported");
}
