#include <cinttypes>

#include "common.h"

using namespace kb;

namespace {

AxiMemoryConfig fixed_latency() {
  AxiMemoryConfig config;
  config.fixed = true;
  config.fixed_latency = 200;
  return config;
}

// utilization from the first descriptor fetch to the rising edge of irq_o, -1 when the run failed
double measure(TestContext& context, Session& session, const std::vector<LayerShape>& shapes, const char* label) {
  session.tb.axi.clear_statistics();
  session.write(reg::kPerfCtrl, 1);
  const uint64_t macs_before = session.model.needed_macs();
  if (!run_layers(session, shapes, label)) return -1;
  const AxiStatistics& statistics = session.tb.axi.statistics();
  const uint64_t macs = session.model.needed_macs() - macs_before;
  const double utilization = session.utilization(macs, statistics.first_ar_cycle, session.tb.irq_rise_cycle());
  const uint32_t cycles = session.read(reg::kPerfCycles, false);
  const uint32_t steps = session.read(reg::kPerfMac, false);
  const double mean_reads = statistics.cycles ? double(statistics.reads_in_flight_sum) / statistics.cycles : 0;
  context.log.note("%s: utilization %.1f%% (%" PRIu64 " MACs in %" PRIu64 " cycles), PERF_MAC/PERF_CYCLES %u/%u, "
                   "%.1f reads in flight on average, %u at most",
                   label, 100.0 * utilization, macs, session.tb.irq_rise_cycle() - statistics.first_ar_cycle, steps,
                   cycles, mean_reads, statistics.max_reads_in_flight);
  return utilization;
}

LayerShape target_shape() {
  LayerShape shape;
  shape.in_w = 64;
  shape.in_h = 32;
  shape.in_c = 64;
  shape.out_c = 64;
  shape.tile_w = 16;
  shape.tile_h = 8;
  return shape;
}

}  // namespace

KB_TEST(perf_conv, "perf long") {
  const AxiMemoryConfig config = fixed_latency();
  Session session(context, &config);
  session.start();
  measure(context, session, {target_shape()}, "conv 3x3 64 to 64 on 64x32");
}

KB_TEST(perf_matmul, "perf long") {
  const AxiMemoryConfig config = fixed_latency();
  Session session(context, &config);
  session.start();
  LayerShape shape;
  shape.mode = Opcode::kMatmul;
  shape.kernel_h = shape.kernel_w = 1;
  shape.pad_top = shape.pad_left = 0;
  shape.in_w = 128;
  shape.in_h = 1;
  shape.in_c = 512;
  shape.out_c = 128;
  shape.tile_w = 128;
  shape.tile_h = 1;
  shape.in_layout = Layout::kInterleaved;
  measure(context, session, {shape}, "matmul 128x512x128");
}

// the deformable targets: 75% with offsets within 4 pixels, 65% with 5% misses
KB_TEST(perf_deformable, "perf long") {
  const AxiMemoryConfig config = fixed_latency();
  Session session(context, &config);
  session.start();
  LayerShape shape = target_shape();
  shape.mode = Opcode::kDeformable;
  shape.mask_en = true;
  shape.offset_pixels = 4;
  shape.margin = 5;
  const double fused = measure(context, session, {shape}, "deformable 64 to 64, fused offsets");
  if (fused >= 0 && fused < 0.75) context.log.error("deformable utilization %.1f%% below 75%%", 100.0 * fused);
}

KB_TEST(perf_deformable_misses, "perf long") {
  const AxiMemoryConfig config = fixed_latency();
  Session session(context, &config);
  session.start();
  LayerShape shape = target_shape();
  shape.mode = Opcode::kDeformable;
  shape.mask_en = true;
  shape.offset_src_mem = true;
  shape.offset_pixels = 4;
  shape.margin = 5;
  const Descriptor d = session.build(shape);

  // one sample in twenty pushed 9 to 12 pixels away, beyond the margin
  for (unsigned y = 0; y < d.out_h; ++y)
    for (unsigned x = 0; x < d.out_w; ++x)
      for (unsigned tap = 0; tap < 9; ++tap) {
        if (!session.random.chance(5)) continue;
        const int sign = session.random.chance(50) ? 1 : -1;
        const int dx = sign * static_cast<int>(session.random.range(64 * 9, 64 * 12));
        const uint64_t record = d.ofs_base + uint64_t{x} * d.ofs_pixel_stride + uint64_t{y} * d.ofs_row_stride;
        const uint8_t bytes[2] = {static_cast<uint8_t>(dx), static_cast<uint8_t>(dx >> 8)};
        session.poke(record + 4 * tap + 2, bytes, 2);
      }
  session.tb.axi.clear_statistics();
  session.write(reg::kPerfCtrl, 1);
  session.submit(d);
  if (!session.wait_idle() || !session.check("deformable with misses")) return;
  const AxiStatistics& statistics = session.tb.axi.statistics();
  const double utilization =
      session.utilization(session.model.needed_macs(), statistics.first_ar_cycle, session.tb.irq_rise_cycle());
  context.log.note("deformable with 5%% misses: utilization %.1f%%, %.1f reads in flight on average",
                   100.0 * utilization,
                   statistics.cycles ? double(statistics.reads_in_flight_sum) / statistics.cycles : 0.0);
  if (utilization < 0.65) context.log.error("utilization %.1f%% below 65%%", 100.0 * utilization);
}
