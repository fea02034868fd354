#include <algorithm>
#include <cinttypes>
#include <functional>

#include "codebook_layers.h"
#include "common.h"

using namespace kb;

namespace {

using LayerMaker = std::function<Descriptor(Session&)>;

// a one-tile convolution that follows the layer under test in client 0's ring
Descriptor follower(Session& session) {
  LayerShape shape;
  shape.in_w = 6;
  shape.in_h = 5;
  shape.in_c = 12;
  shape.out_c = 20;
  shape.irq_en = true;
  return session.build(shape);
}

// the high-priority client's layer: two tiles, so that it has a boundary of its own
Descriptor urgent(Session& session) {
  LayerShape shape;
  shape.in_w = 8;
  shape.in_h = 6;
  shape.in_c = 16;
  shape.out_c = 24;
  shape.tile_w = 4;
  shape.tile_h = 6;
  shape.irq_en = true;
  return session.build(shape);
}

LayerShape convolution(bool int4) {
  LayerShape shape;
  shape.in_w = 16;
  shape.in_h = 12;
  shape.in_c = 20;
  shape.out_c = 40;
  shape.int4 = int4;
  shape.tile_w = int4 ? 8 : 4;
  shape.tile_h = 4;
  shape.irq_en = true;
  return shape;
}

LayerShape deformable(bool memory_offsets) {
  LayerShape shape;
  shape.mode = Opcode::kDeformable;
  shape.in_w = 12;
  shape.in_h = 10;
  shape.in_c = 16;
  shape.out_c = 32;
  shape.mask_en = true;
  shape.offset_src_mem = memory_offsets;
  shape.offset_pixels = 3;
  shape.margin = 2;
  shape.tile_w = 4;
  shape.tile_h = 4;
  return shape;
}

// client 0 at normal priority runs the layer and a one-tile follower; client 1 at high priority
// rings a layer of its own at a number of points, half by cycle and half by output burst, after
// one run of the layer alone that measures its length and bursts
void preempt_mode(TestContext& context, const LayerMaker& make, unsigned cuts, const char* label,
                  const std::function<DoorbellPoint(Session&, unsigned, unsigned, uint64_t)>& choose = nullptr) {
  Session session(context);
  session.start_clients(4, 4);
  session.client_control(false, true, true);

  const Descriptor alone = make(session);
  const ByteRange span = output_span(session, alone);
  session.submit(alone, 0);
  const uint64_t start = session.doorbell_cycle(0);
  const size_t before = session.write_bursts().size();
  if (!session.wait_idle() || !session.check("alone")) return;
  unsigned bursts = 0;
  uint64_t last = start;
  for (size_t index = before; index < session.write_bursts().size(); ++index) {
    const BusEvent& event = session.write_bursts()[index];
    if (event.address < span.low || event.address >= span.high) continue;
    ++bursts;
    last = event.cycle;
  }
  const uint64_t length = last - start;
  context.log.note("%s: alone %" PRIu64 " cycles to the last store, %u output bursts", label, length, bursts);
  if (bursts < 2) {
    context.log.error("%s: the layer stored %u bursts, too few to cut", label, bursts);
    return;
  }

  unsigned seen = 0;
  uint64_t worst = 0;
  for (unsigned cut = 0; cut < cuts && !session.tb.halted(); ++cut) {
    DoorbellPoint point;
    if (choose)
      point = choose(session, cut, bursts, length);
    else if (cut % 2 == 0)
      point.cycles = 1 + session.random.below(length);
    else
      point.bursts = 1 + session.random.below(bursts - 1);
    char text[120];
    std::snprintf(text, sizeof text, "%s cut %u", label, cut);
    const DoorbellOutcome outcome =
        ring_during(session, 0, {make(session), follower(session)}, {urgent(session)}, point, text);
    const uint64_t latency = outcome.first_fetch_cycle - outcome.doorbell_cycle;
    worst = std::max(worst, latency);
    seen += outcome.cut;
    context.log.note("%s: doorbell after %" PRIu64 " cycles / burst %u, %u bursts before it, first fetch %" PRIu64
                     " cycles later, %s",
                     text, point.cycles, point.bursts, outcome.bursts_before, latency,
                     outcome.cut ? "cut and resumed" : "not cut");
  }
  context.log.note("%s: %u of %u doorbells cut the layer, the worst fetch latency %" PRIu64 " cycles", label, seen,
                   cuts, worst);
  if (seen == 0) context.log.error("%s: no doorbell cut the layer", label);
}

}  // namespace

KB_TEST(preempt_conv_int8, "ci") {
  preempt_mode(context, [](Session& s) { return s.build(convolution(false)); }, 4, "int8 convolution");
}

KB_TEST(preempt_conv_int4, "ci") {
  preempt_mode(context, [](Session& s) { return s.build(convolution(true)); }, 4, "int4 convolution");
}

KB_TEST(preempt_depthwise, "ci") {
  preempt_mode(
      context,
      [](Session& s) {
        LayerShape shape = convolution(false);
        shape.mode = Opcode::kDepthwise;
        shape.in_w = 12;
        shape.in_c = 32;
        shape.out_c = 32;
        return s.build(shape);
      },
      4, "depthwise");
}

KB_TEST(preempt_deform_fused, "ci") {
  preempt_mode(context, [](Session& s) { return s.build(deformable(false)); }, 4, "deformable, fused offsets");
}

KB_TEST(preempt_deform_memory, "ci") {
  preempt_mode(context, [](Session& s) { return s.build(deformable(true)); }, 4, "deformable, memory offsets");
}

KB_TEST(preempt_offset_output, "ci") {
  preempt_mode(
      context,
      [](Session& s) {
        LayerShape shape;
        shape.out_offsets = true;
        shape.groups_log2 = 1;
        shape.out_c = 54;
        shape.in_c = 24;
        shape.in_w = 12;
        shape.in_h = 10;
        shape.tile_w = 4;
        shape.tile_h = 4;
        return s.build(shape);
      },
      4, "offset output");
}

KB_TEST(preempt_matmul, "ci") {
  preempt_mode(
      context,
      [](Session& s) {
        LayerShape shape;
        shape.mode = Opcode::kMatmul;
        shape.kernel_h = 1;
        shape.kernel_w = 1;
        shape.pad_top = 0;
        shape.pad_left = 0;
        shape.in_w = 48;
        shape.in_h = 1;
        shape.in_c = 64;
        shape.out_c = 40;
        shape.tile_w = 8;
        shape.tile_h = 1;
        shape.in_layout = Layout::kInterleaved;
        shape.out_layout = Layout::kInterleaved;
        return s.build(shape);
      },
      4, "matrix multiply");
}

// 4-bit indices in the layer under test, and the resumed layer reads its codebook again
KB_TEST(preempt_codebook, "ci") {
  preempt_mode(
      context,
      [](Session& s) {
        LayerShape shape = convolution(false);
        shape.in_w = 12;
        shape.codebook = s.random.chance(50) ? kCodebookIndex4 : kCodebookIndex2;
        return s.build(shape);
      },
      4, "codebook weights");
}

// two channel groups of four query tiles: doorbells aimed at the group change and inside a group
KB_TEST(preempt_attention, "ci") {
  auto make = [](Session& s) {
    AttentionShape shape;
    shape.levels = 2;
    shape.points = 2;
    shape.head_size = 16;
    shape.heads = 2;
    shape.out_w = 16;
    shape.out_h = 1;
    shape.tile_w = 4;
    shape.level[0] = {9, 7};
    shape.level[1] = {5, 4};
    return s.stimulus.build_attention(shape);
  };
  auto choose = [](Session& s, unsigned cut, unsigned bursts, uint64_t) {
    // the walker may run a unit ahead, so the points around the change are spread over it
    const unsigned half = bursts / 2;
    DoorbellPoint point;
    if (cut < 3)
      point.bursts = std::max(1u, half - 1 + cut);
    else
      point.bursts = 1 + s.random.below(std::max(1u, half / 2));
    return point;
  };
  preempt_mode(context, make, 5, "attention", choose);
}

// six ROIs of two channel groups
KB_TEST(preempt_roi, "ci") {
  auto make = [](Session& s) {
    RoiShape shape;
    shape.map_w = 20;
    shape.map_h = 12;
    shape.channels = 32;
    shape.out_w = 8;
    shape.out_h = 2;
    shape.rois = 6;
    shape.length_min = 5;
    shape.length_max = 12;
    shape.height_min = 2;
    shape.height_max = 5;
    return s.stimulus.build_roi(shape);
  };
  preempt_mode(context, make, 5, "ROI alignment");
}

// doorbells in the stores of the last tile, when the walker has emitted every unit: the layer ends
// normally and only then does client 1 fetch
KB_TEST(preempt_last_unit, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  session.client_control(false, true, true);
  const LayerShape shape = convolution(false);
  const Descriptor alone = session.build(shape);
  const ByteRange span = output_span(session, alone);
  const size_t before = session.write_bursts().size();
  session.submit(alone, 0);
  if (!session.wait_idle() || !session.check("alone")) return;
  unsigned bursts = 0;
  for (size_t index = before; index < session.write_bursts().size(); ++index)
    bursts += session.write_bursts()[index].address >= span.low && session.write_bursts()[index].address < span.high;
  const unsigned per_tile = std::max<unsigned>(1, bursts / static_cast<unsigned>(layer_tiles(alone)));
  for (unsigned step = 0; step < 3 && !session.tb.halted(); ++step) {
    DoorbellPoint point;
    point.bursts = bursts - per_tile + 1 + std::min(step, per_tile - 1);
    char label[60];
    std::snprintf(label, sizeof label, "last unit %u", step);
    const DoorbellOutcome outcome = ring_during(session, 0, {session.build(shape)}, {urgent(session)}, point, label);
    context.log.note("%s: doorbell at burst %u of %u, first fetch %" PRIu64 " cycles later", label, point.bursts, bursts,
                     outcome.first_fetch_cycle - outcome.doorbell_cycle);
    if (outcome.cut) context.log.error("%s: the layer stored again after client 1 was fetched", label);
  }
}

// doorbells around the cycle in which client 0's second, prefetched descriptor starts its loads;
// with a fixed memory latency each repetition of the ring has the same timing
KB_TEST(preempt_prefetch_start, "ci") {
  AxiMemoryConfig config;
  config.fixed = true;
  config.fixed_latency = 60;
  Session session(context, &config);
  session.start_clients(4, 4);
  session.client_control(false, true, true);
  LayerShape small;
  small.in_w = 4;
  small.in_h = 4;
  small.in_c = 16;
  small.out_c = 16;
  small.irq_en = false;
  const LayerShape large = convolution(false);

  Descriptor first = session.build(small);
  Descriptor second = session.build(large);
  session.tb.axi.clear_read_requests();
  session.submit(std::vector<DescriptorWords>{encode(first), encode(second)}, 0);
  const uint64_t start = session.doorbell_cycle(0);
  if (!session.wait_idle() || !session.check("alone")) return;
  uint64_t second_start = 0;
  for (const AxiReadRequest& request : session.tb.axi.read_requests())
    if (request.address >= (second.in_base & ~uint64_t{15}) && request.address < second.in_base + second.in_group_stride) {
      second_start = request.accept_cycle;
      break;
    }
  if (second_start == 0) {
    context.log.error("the second layer's first input read was not seen");
    return;
  }
  const uint64_t offset = second_start - start;
  context.log.note("second layer's first input read %" PRIu64 " cycles after the doorbell", offset);

  unsigned seen = 0;
  for (int shift = -8; shift <= 4 && !session.tb.halted(); shift += 3) {
    DoorbellPoint point;
    // the ringing write's access phase comes two cycles after the point
    point.cycles = static_cast<uint64_t>(std::max<int64_t>(1, static_cast<int64_t>(offset) + shift - 2));
    char label[60];
    std::snprintf(label, sizeof label, "prefetch start %+d", shift);
    const DoorbellOutcome outcome = ring_during(session, 0, {session.build(small), session.build(large)},
                                                {urgent(session)}, point, label);
    seen += outcome.cut;
    context.log.note("%s: first fetch %" PRIu64 " cycles after the doorbell", label,
                     outcome.first_fetch_cycle - outcome.doorbell_cycle);
  }
  context.log.note("%u doorbells cut a layer", seen);
}

// client 1 cuts client 0, then the priorities are swapped while client 0 holds its context, so
// client 0 cuts client 1 in turn; then both are made equal
KB_TEST(preempt_priority_change, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  session.client_control(false, true, true);
  const LayerShape shape = convolution(false);
  for (unsigned round = 0; round < 2 && !session.tb.halted(); ++round) {
    const Descriptor low = session.build(shape);
    const Descriptor high = session.build(shape);
    const ByteRange low_span = output_span(session, low);
    const ByteRange high_span = output_span(session, high);
    session.submit(low, 0);
    session.run_until_write_burst(low_span.low, low_span.high, 3 + session.random.below(4));
    session.submit(high, 1);
    session.run_until_write_burst(high_span.low, high_span.high, 1 + session.random.below(3));
    const uint64_t change = session.tb.cycle();
    session.client_control(true, false, true);
    if (round == 1) {
      session.run_until_write_burst(low_span.low, low_span.high, 1);
      session.client_control(false, false, true);
    }
    session.wait_idle();

    // client 0 must store again before client 1's last store, as client 1 had tiles left
    uint64_t low_again = 0;
    uint64_t high_last = 0;
    for (const BusEvent& event : session.write_bursts()) {
      if (event.cycle <= change) continue;
      if (event.address >= low_span.low && event.address < low_span.high && low_again == 0) low_again = event.cycle;
      if (event.address >= high_span.low && event.address < high_span.high) high_last = event.cycle;
    }
    context.log.note("round %u: priority change in cycle %" PRIu64 ", client 0 stored again in %" PRIu64
                     ", client 1's last store in %" PRIu64,
                     round, change, low_again, high_last);
    if (low_again == 0 || low_again > high_last)
      context.log.error("round %u: client 0 did not take the block back from client 1", round);
    session.check(round == 0 ? "priority swapped" : "priority swapped, then equal");
    session.client_control(false, true, true);
  }
}

// client 0 clears ENABLE in tile 3 of a layer and client 1 cuts it in tile 5: the layer resumes
// while disabled, completes once and raises DONE, and the descriptor after it does not start
KB_TEST(preempt_enable_cleared, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  session.client_control(false, true, true);
  session.model.set_auto_run(false);
  const LayerShape shape = convolution(false);
  const Descriptor layer = session.build(shape);
  const Descriptor next = follower(session);
  const ByteRange span = output_span(session, layer);
  session.submit(std::vector<DescriptorWords>{encode(layer), encode(next)}, 0);
  session.model.run(1);
  session.run_until_write_burst(span.low, span.high, 3);
  session.write_client(0, reg::kCtrl, 0);
  session.run_until_write_burst(span.low, span.high, 2);
  session.submit(urgent(session), 1);
  const uint64_t doorbell = session.doorbell_cycle(1);
  session.wait_idle();
  bool resumed = false;
  for (const BusEvent& event : session.write_bursts())
    resumed = resumed || (event.cycle > doorbell + 2 && event.address >= span.low && event.address < span.high &&
                          !session.fetches(1).empty() && event.cycle > session.fetches(1).back().cycle);
  if (!resumed) context.log.error("the layer was not seen to store after client 1's fetch, so it was not cut");
  if (!session.check("disabled and cut")) return;

  session.write_client(0, reg::kCtrl, reg::kCtrlEnable);
  session.model.run();
  session.wait_idle();
  session.check("enabled again");
}
