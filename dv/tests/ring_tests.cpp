#include "common.h"

using namespace kb;

namespace {

LayerShape small_layer(Random& random) {
  LayerShape shape;
  shape.in_w = 3 + random.below(6);
  shape.in_h = 2 + random.below(5);
  shape.in_c = 1 + random.below(20);
  shape.out_c = 1 + random.below(40);
  shape.kernel_h = 1 + 2 * random.below(2);
  shape.kernel_w = 1 + 2 * random.below(2);
  shape.pad_top = shape.kernel_h / 2;
  shape.pad_left = shape.kernel_w / 2;
  shape.pad_value = static_cast<int8_t>(random.byte());
  shape.irq_en = false;
  shape.tile_w = 4;
  shape.tile_h = 4;
  return shape;
}

}  // namespace

// a 4-entry ring filled three times over, the interrupt only from the last layer
KB_TEST(ring_wrap_irq, "ci") {
  Session session(context);
  session.start(2);
  for (unsigned round = 0; round < 3 && !session.tb.halted(); ++round) {
    std::vector<LayerShape> shapes;
    for (unsigned index = 0; index < 3; ++index) shapes.push_back(small_layer(session.random));
    shapes.back().irq_en = true;
    run_layers(session, shapes, "ring round");
    if (!session.tb.irq()) context.log.error("irq_o low after the last layer");
    session.write(reg::kIntStatus, reg::kIntDone);
    session.tb.step(3);
    if (session.tb.irq()) context.log.error("irq_o high after DONE was cleared");
  }
}

// a chain of layers, each reading the previous output behind a fence
KB_TEST(ring_fence_chain, "ci") {
  Session session(context);
  session.start(3);
  std::vector<DescriptorWords> ring;
  LayerShape first;
  first.in_w = 9;
  first.in_h = 7;
  first.in_c = 20;
  first.out_c = 24;
  first.irq_en = false;
  Descriptor previous = session.build(first);
  ring.push_back(encode(previous));
  for (unsigned step = 0; step < 3; ++step) {
    LayerShape next;
    next.in_w = previous.out_w;
    next.in_h = previous.out_h;
    next.in_c = previous.out_c;
    next.out_c = 8 + 12 * step;
    next.kernel_h = 1 + 2 * (step % 2);
    next.kernel_w = 3;
    next.pad_top = next.kernel_h / 2;
    next.fence = true;
    next.irq_en = step == 2;
    next.out_layout = step == 1 ? Layout::kInterleaved : Layout::kPlanar;
    Descriptor current = session.build(next);
    current.in_base = previous.out_base;
    current.in_pixel_stride = previous.out_pixel_stride;
    current.in_row_stride = previous.out_row_stride;
    current.in_group_stride = previous.out_group_stride;
    ring.push_back(encode(current));
    previous = current;
  }
  session.submit(ring);
  if (session.wait_idle()) session.check("fenced chain");
}

// independent layers without fences, then a doorbell while they run
KB_TEST(ring_no_fence_doorbell_busy, "ci") {
  Session session(context);
  session.start(3);
  std::vector<DescriptorWords> ring;
  for (unsigned index = 0; index < 3; ++index) {
    LayerShape shape = small_layer(session.random);
    shape.in_w = 12;
    shape.in_h = 10;
    shape.out_c = 48;
    ring.push_back(encode(session.build(shape)));
  }
  session.submit(ring);
  session.tb.step(300);
  std::vector<DescriptorWords> more;
  for (unsigned index = 0; index < 3; ++index) more.push_back(encode(session.build(small_layer(session.random))));
  session.submit(more);
  if (session.wait_idle()) session.check("doorbell while busy");
}

// with ENABLE clear nothing starts; setting it runs the ring
KB_TEST(ring_enable, "ci") {
  Session session(context);
  session.start(3);
  session.write(reg::kCtrl, 0);
  std::vector<DescriptorWords> ring;
  for (unsigned index = 0; index < 4; ++index) ring.push_back(encode(session.build(small_layer(session.random))));
  session.submit(ring);
  session.tb.step(2000);
  session.check("disabled");
  session.write(reg::kCtrl, reg::kCtrlEnable);
  if (session.wait_idle()) session.check("enabled");

  // cleared in mid-run: started layers finish, the rest wait for ENABLE
  session.model.set_auto_run(false);
  ring.clear();
  for (unsigned index = 0; index < 5; ++index) {
    LayerShape shape = small_layer(session.random);
    shape.in_w = 16;
    shape.in_h = 12;
    ring.push_back(encode(session.build(shape)));
  }
  const uint64_t stores_before = session.tb.axi.statistics().write_beats;
  session.submit(ring);
  session.tb.wait_until([&] { return session.tb.axi.statistics().write_beats > stores_before; }, 100000,
                        "first store");
  session.tb.write(reg::kCtrl, 0);
  session.wait_idle();
  const unsigned head = session.tb.read(reg::kRingHead);
  const unsigned done = (head + session.model.entries() - session.model.head()) % session.model.entries();
  context.log.note("%u of 5 layers ran before ENABLE was cleared", done);
  if (done == 0 || done > 5) context.log.error("%u layers completed, the started one must", done);
  session.model.run(done);
  session.model.write(reg::kCtrl, 0);
  session.check("stopped");
  session.model.set_auto_run(true);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  if (session.wait_idle()) session.check("resumed");
}
