#include <cinttypes>
#include <functional>

#include "attention_layers.h"
#include "common.h"

using namespace kb;

namespace {

LayerShape small_layer(unsigned width, unsigned height) {
  LayerShape shape;
  shape.in_w = width;
  shape.in_h = height;
  shape.in_c = 16;
  shape.out_c = 32;
  return shape;
}

LayerShape deformable(unsigned in_c, unsigned groups_log2, bool memory_offsets, bool mask) {
  LayerShape shape;
  shape.mode = Opcode::kDeformable;
  shape.in_w = 10;
  shape.in_h = 8;
  shape.in_c = in_c;
  shape.out_c = 32;
  shape.groups_log2 = groups_log2;
  shape.offset_src_mem = memory_offsets;
  shape.mask_en = mask;
  shape.tile_w = 8;
  shape.tile_h = 8 >> groups_log2;
  shape.margin = 1;
  shape.offset_pixels = 2;
  return shape;
}

// the model runs what the block completed before the abort, then takes the abort itself
bool settle_abort(Session& session, uint64_t abort_cycle, const char* label) {
  if (!session.wait_idle()) return false;
  if (!session.tb.axi.idle()) session.log.error("%s: memory still has transactions after the abort", label);
  expect_no_read_after(session, abort_cycle, "the abort", label);
  const unsigned head = session.tb.read(reg::kRingHead);
  const unsigned entries = session.model.entries();
  session.model.run((head + entries - session.model.head()) % entries);
  session.model.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.model.set_auto_run(true);
  return session.check(label);
}

// the block runs a layer after the abort
void layer_after(Session& session) {
  session.write(reg::kIntStatus, reg::kIntAborted);
  run_layers(session, {small_layer(6, 5)}, "layer after the abort");
}

uint64_t abort_now(Session& session) {
  session.tb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  return session.tb.cycle();
}

AxiMemoryConfig slow_writes() {
  AxiMemoryConfig config;
  config.write_latency_min = 3000;
  config.write_latency_max = 3000;
  return config;
}

// write bursts with data sent and no response yet; an address alone may go out ahead of its data
bool stores(const AxiMemory& axi) { return axi.writes_in_flight() > axi.writes_without_data(); }

// steps until condition holds or limit cycles pass, without failing the test
bool reach(Session& session, const std::function<bool()>& condition, uint64_t limit) {
  for (uint64_t cycle = 0; cycle < limit && !session.tb.halted(); ++cycle) {
    if (condition()) return true;
    session.tb.step();
  }
  return condition();
}

}  // namespace

// the offset-group, offset-source and mask combinations that the deformable tests leave out
KB_TEST(deform_group_modes, "ci deform") {
  Session session(context);
  session.start();
  run_layers(session,
             {deformable(32, 1, true, false), deformable(32, 1, false, true), deformable(64, 2, true, true)},
             "deformable group modes");
}

// SLVERR on an offset record of a later tile; the layer reruns once the error is cleared
KB_TEST(axi_error_offset_load, "ci deform") {
  Session session(context);
  session.start(2);
  const Descriptor first = session.build(small_layer(5, 4));
  LayerShape shape = deformable(32, 0, true, true);
  shape.in_w = 16;
  shape.in_h = 12;
  shape.tile_w = 8;
  shape.tile_h = 6;
  shape.fence = true;
  const Descriptor d = session.build(shape);
  const uint64_t low = d.ofs_base + 11ull * d.ofs_pixel_stride + 8ull * d.ofs_row_stride + 4;
  session.tb.axi.add_error_range(low, low + 4, true, false, kAxiSlverr);
  session.model.add_error_range(low, low + 4, true, false);
  session.submit({encode(first), encode(d)});
  if (!session.wait_idle()) return;
  session.check("after the offset load error");
  if (!session.tb.axi.idle()) context.log.error("memory still has transactions after the drain");
  if (session.model.read(reg::kErrCode) != kErrAxiRead)
    context.log.error("model: the layer does not read the faulty record, the test is wrong");

  session.tb.axi.clear_error_ranges();
  session.model.clear_error_ranges();
  session.write(reg::kIntStatus, reg::kIntError);
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  if (!session.wait_idle()) return;
  session.model.clear_undefined();
  session.check("rerun");
}

// a tail outside the ring while a layer runs: refused and recorded, and the block goes on
KB_TEST(error_tail_range, "ci") {
  Session session(context);
  session.start(2);
  const Descriptor d = session.build(small_layer(12, 9));
  session.submit(d);
  session.tb.wait_until([&] { return session.tb.axi.reads_in_flight() > 1; }, 5000, "first load");
  session.write(reg::kRingTail, 4);
  // the range check applies to the value merged under the strobes
  session.write(reg::kRingTail, 0x0300, 0x2);
  if (!session.wait_idle()) return;
  session.check("after the refused tail");
  run_layers(session, {small_layer(5, 4)}, "next layer");
}

// abort while the only read outstanding is the descriptor fetch
KB_TEST(abort_fetch, "ci") {
  Session session(context);
  session.start(3);
  session.model.set_auto_run(false);
  session.tb.axi.pause_reads(true);
  session.tb.axi.clear_read_requests();
  session.submit(session.build(small_layer(8, 6)));
  session.tb.wait_until([&] { return session.tb.axi.reads_in_flight() > 0; }, 2000, "descriptor fetch");
  const uint64_t abort_cycle = abort_now(session);
  session.tb.step(200);
  if (!(session.tb.read(reg::kStatus) & reg::kStatusAborting))
    context.log.error("STATUS.ABORTING clear while the fetch is held");
  session.tb.axi.pause_reads(false);
  if (settle_abort(session, abort_cycle, "aborted in the fetch")) layer_after(session);
}

// abort while the first loads of a layer are outstanding and nothing has been stored
KB_TEST(abort_loads, "ci") {
  Session session(context);
  session.start(3);
  session.model.set_auto_run(false);
  LayerShape shape = small_layer(16, 8);
  shape.in_c = 48;
  session.submit(session.build(shape));
  const AxiMemory& axi = session.tb.axi;
  session.tb.wait_until(
      [&] { return axi.reads_in_flight() > 1 && axi.statistics().read_bursts > 2 && axi.writes_in_flight() == 0; },
      20000, "loads");
  session.tb.axi.clear_read_requests();
  const uint64_t abort_cycle = abort_now(session);
  if (settle_abort(session, abort_cycle, "aborted in the loads")) layer_after(session);
}

// abort with loads and stores outstanding at once
KB_TEST(abort_loads_stores, "ci") {
  Session session(context);
  session.start(3);
  session.model.set_auto_run(false);
  LayerShape shape = small_layer(24, 16);
  shape.tile_w = 8;
  shape.tile_h = 4;
  session.submit(session.build(shape));
  const AxiMemory& axi = session.tb.axi;
  session.tb.wait_until([&] { return axi.reads_in_flight() > 0 && stores(axi); }, 200000, "loads and stores together");
  session.tb.axi.clear_read_requests();
  const uint64_t abort_cycle = abort_now(session);
  if (settle_abort(session, abort_cycle, "aborted with loads and stores")) layer_after(session);
}

// abort while the array works on data held on chip, with nothing outstanding at the port
KB_TEST(abort_compute, "ci") {
  AxiMemoryConfig config;
  config.fixed = true;
  config.fixed_latency = 20;
  Session session(context, &config);
  session.start(3);
  session.model.set_auto_run(false);
  LayerShape shape = small_layer(16, 8);
  shape.tile_w = 16;
  shape.tile_h = 8;
  session.submit(session.build(shape));
  const AxiMemory& axi = session.tb.axi;
  auto quiet = [&] { return axi.reads_in_flight() == 0 && !stores(axi); };
  bool computing = false;
  for (unsigned attempt = 0; attempt < 2000 && !computing && !session.tb.halted(); ++attempt) {
    if (!session.tb.wait_until(
            [&] { return quiet() && axi.statistics().read_bursts > 2 && axi.statistics().write_beats == 0; }, 20000,
            "quiet port after the loads"))
      return;
    const uint32_t before = session.tb.read(reg::kPerfMac);
    const uint32_t after = session.tb.read(reg::kPerfMac);
    computing = after != before && quiet() && axi.statistics().write_beats == 0;
  }
  if (!computing) context.log.error("the array never stepped with the port quiet");
  session.tb.axi.clear_read_requests();
  const uint64_t abort_cycle = abort_now(session);
  if (settle_abort(session, abort_cycle, "aborted in compute")) layer_after(session);
}

// abort with only write responses outstanding
KB_TEST(abort_stores, "ci") {
  const AxiMemoryConfig config = slow_writes();
  Session session(context, &config);
  session.start(3);
  session.model.set_auto_run(false);
  LayerShape shape = small_layer(8, 6);
  shape.tile_w = 8;
  shape.tile_h = 6;
  session.submit(session.build(shape));
  const AxiMemory& axi = session.tb.axi;
  session.tb.wait_until([&] { return stores(axi) && axi.reads_in_flight() == 0; }, 100000, "stores alone");
  session.tb.axi.clear_read_requests();
  const uint64_t abort_cycle = abort_now(session);
  if (settle_abort(session, abort_cycle, "aborted in the stores")) layer_after(session);
}

// abort while a fenced descriptor waits for the stores of the one before it
KB_TEST(abort_fence, "ci") {
  const AxiMemoryConfig config = slow_writes();
  Session session(context, &config);
  session.start(3);
  session.model.set_auto_run(false);
  LayerShape first = small_layer(8, 6);
  first.tile_w = 8;
  first.tile_h = 6;
  LayerShape second = small_layer(6, 5);
  second.fence = true;
  const uint64_t second_entry = session.model.ring_base() + uint64_t{kDescriptorBytes} * 1;
  session.tb.axi.clear_read_requests();
  session.submit({encode(session.build(first)), encode(session.build(second))});
  const AxiMemory& axi = session.tb.axi;
  auto fetched = [&] {
    for (const AxiReadRequest& request : axi.read_requests())
      if (request.address <= second_entry && second_entry < request.address + 16ull * (request.length + 1)) return true;
    return false;
  };
  if (!reach(session, [&] { return fetched() && stores(axi) && axi.reads_in_flight() == 0; }, 20000))
    context.log.note("the fenced descriptor was not fetched while the first layer stored");
  session.tb.axi.clear_read_requests();
  const uint64_t abort_cycle = abort_now(session);
  if (settle_abort(session, abort_cycle, "aborted at the fence")) layer_after(session);
}

// abort while halted on an invalid descriptor keeps the error; clearing it lets a new layer run
KB_TEST(abort_halted, "ci") {
  Session session(context);
  session.start(3);
  Descriptor bad = session.build(small_layer(6, 5));
  bad.opcode = 6;
  session.submit({encode(session.build(small_layer(5, 4))), encode(bad)});
  if (!session.wait_idle()) return;
  session.check("halted");
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  if (!session.wait_idle()) return;
  session.check("aborted while halted");
  session.write(reg::kIntStatus, reg::kIntError | reg::kIntAborted);
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  run_layers(session, {small_layer(6, 5)}, "layer after the abort");
}

// abort while an error drain waits for held reads: one drain, the error stays recorded
KB_TEST(abort_error_drain, "ci") {
  Session session(context);
  session.start(3);
  LayerShape shape = small_layer(24, 16);
  shape.in_c = 48;
  shape.tile_w = 8;
  shape.tile_h = 4;
  const Descriptor d = session.build(shape);
  // the first beat of a row, so the rest of its burst is still to come
  const uint64_t low = d.in_base + 9ull * d.in_row_stride;
  session.tb.axi.add_error_range(low, low + 4, true, false, kAxiSlverr);
  session.model.add_error_range(low, low + 4, true, false);
  session.submit(d);
  const AxiMemory& axi = session.tb.axi;
  if (!session.tb.wait_until([&] { return axi.statistics().read_error_beats > 0; }, 200000, "the error response"))
    return;
  session.tb.axi.pause_reads(true);
  if (axi.idle()) context.log.note("nothing outstanding after the error response");
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.tb.step(300);
  const uint32_t status = session.tb.read(reg::kStatus);
  if (!axi.idle() && !(status & reg::kStatusAborting)) context.log.error("STATUS.ABORTING clear while reads are held");
  session.tb.axi.pause_reads(false);
  if (!session.wait_idle()) return;
  if (!axi.idle()) context.log.error("memory still has transactions after the drain");
  session.check("aborted in the drain");

  session.tb.axi.clear_error_ranges();
  session.model.clear_error_ranges();
  session.write(reg::kIntStatus, reg::kIntError | reg::kIntAborted);
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  run_layers(session, {small_layer(6, 5)}, "layer after the drain");
}

namespace {

AttentionShape small_attention(unsigned levels, unsigned points, unsigned head_size, unsigned heads) {
  AttentionShape shape;
  shape.levels = levels;
  shape.points = points;
  shape.head_size = head_size;
  shape.heads = heads;
  shape.level[0] = {9, 7};
  shape.level[1] = {5, 4};
  shape.level[2] = {3, 2};
  shape.level[3] = {1, 1};
  shape.out_w = 7;
  shape.out_h = 2;
  shape.tile_w = 5;
  shape.offset_pixels = 3.0;
  shape.weights = AttentionWeights::kRandom;
  shape.irq_en = false;
  return shape;
}

}  // namespace

// every level count, point count and head size, with zero offsets on every level, a point
// exactly on a pixel, a last point wholly outside its level, windows smaller than their levels
// and an empty window
KB_TEST(attention_shapes, "ci attention") {
  Session session(context);
  session.start(3);
  AttentionShape one = small_attention(1, 4, 16, 1);
  AttentionShape two = small_attention(2, 3, 32, 2);
  two.level[0].window_x = 2;
  two.level[0].window_y = 1;
  two.level[0].window_w = 5;
  two.level[0].window_h = 4;
  two.level[1].window_w = two.level[1].window_h = 0;
  AttentionShape three = small_attention(3, 2, 48, 1);
  three.unaligned = true;
  three.out_layout = Layout::kInterleaved;
  three.relu = true;
  three.zero_point = 5;
  AttentionShape four = small_attention(4, 1, 64, 2);
  four.tile_w = 3;
  four.irq_en = true;

  std::vector<DescriptorWords> ring;
  for (const AttentionShape& shape : {one, two, three, four}) {
    const Descriptor d = session.stimulus.build_attention(shape);
    const LevelTable table = level_table(session.expected, d);
    const unsigned last = d.level_points() - 1;
    for (unsigned head = 0; head < d.heads; ++head) {
      for (unsigned point = 0; point <= last; ++point) {
        const AttentionPoint value = read_point(session.expected, d, 0, head, point);
        session.stimulus.set_attention_point(d, 0, head, point / d.points, point % d.points, 0, 0, value.weight);
      }
      const AttentionPoint exact = aim_point(session.expected, d, table, 1, 0, 2, 1, 0, 160);
      session.stimulus.set_attention_point(d, 1, head, 0, 0, exact.dy, exact.dx, exact.weight);
      const AttentionPoint outside = read_point(session.expected, d, 2, head, last);
      session.stimulus.set_attention_point(d, 2, head, last / d.points, last % d.points, outside.dy, 64 * 40, 255);
    }
    const PointCensus points = census(session.expected, d);
    context.log.note("%s: %" PRIu64 " points, %" PRIu64 " hit, %" PRIu64 " miss, %" PRIu64 " outside, %" PRIu64
                     " at integer positions",
                     describe_attention(session.expected, d).c_str(), points.points, points.hits, points.misses,
                     points.outside, points.integer);
    if (points.integer == 0 || points.outside == 0) context.log.error("the test placed its points wrong");
    ring.push_back(encode(d));
  }
  session.submit(ring);
  if (session.wait_idle()) session.check("attention shapes");
}

// one layer split into two descriptors by bands of rows, each with its own window and no fence,
// so the second level table is fetched while the first band still samples
KB_TEST(attention_bands_no_fence, "ci attention") {
  Session session(context);
  session.start(3);
  AttentionShape band = small_attention(2, 4, 32, 1);
  band.level[0] = {16, 12, 0, 0, 16, 6};
  band.level[1] = {8, 6, 0, 0, 8, 3};
  band.out_w = 16;
  band.out_h = 6;
  band.tile_w = 16;
  band.offset_pixels = 2.0;
  band.irq_en = false;
  const Descriptor top = session.stimulus.build_attention(band);
  band.irq_en = true;
  Descriptor bottom = session.stimulus.build_attention(band);

  // the bottom band reads the top band's value maps through a table of its own
  LevelTable table = level_table(session.expected, top);
  for (unsigned level = 0; level < 2; ++level) table[level].window_y = table[level].height / 2;
  session.stimulus.write_level_table(bottom, encode_levels(table));
  for (unsigned query = 0; query < bottom.queries(); ++query) {
    const unsigned x = query % 16;
    const unsigned y = query / 16;
    session.stimulus.set_reference(top, query, static_cast<uint16_t>((2 * x + 1) << 11),
                                   static_cast<uint16_t>(((2 * y + 1) << 15) / 12));
    session.stimulus.set_reference(bottom, query, static_cast<uint16_t>((2 * x + 1) << 11),
                                   static_cast<uint16_t>(((2 * (y + 6) + 1) << 15) / 12));
  }
  const PointCensus points = census(session.expected, top);
  context.log.note("top band: %" PRIu64 " points, %" PRIu64 " miss", points.points, points.misses);
  session.submit({encode(top), encode(bottom)});
  if (session.wait_idle()) session.check("two bands");
}
