#include "common.h"

using namespace kb;

// every pooling shape, with ReLU and a narrow clip
KB_TEST(pool_modes, "ci") {
  Session session(context);
  session.start();
  std::vector<LayerShape> shapes;
  for (unsigned pool : {kPool1x2, kPool2x1, kPool2x2}) {
    LayerShape shape;
    shape.pool = pool;
    shape.in_w = 11;
    shape.in_h = 9;
    shape.in_c = 20;
    shape.out_c = 36;
    shape.tile_w = 6;
    shape.tile_h = 4;
    shape.relu = pool != kPool2x1;
    shape.zero_point = -9;
    shape.clip_min = -100;
    shape.clip_max = 90;
    shape.pad_value = -2;
    shape.out_layout = pool == kPool2x2 ? Layout::kPadded : Layout::kPlanar;
    shapes.push_back(shape);
  }
  run_layers(session, shapes, "pooling");
}

KB_TEST(depthwise, "ci") {
  Session session(context);
  session.start();
  LayerShape three;
  three.mode = Opcode::kDepthwise;
  three.in_w = 13;
  three.in_h = 7;
  three.in_c = 40;
  three.out_c = 40;
  three.pad_value = 21;
  three.tile_w = 7;
  three.tile_h = 4;
  LayerShape five = three;
  five.kernel_h = five.kernel_w = 5;
  five.stride_h = five.stride_w = 2;
  five.dil_w = 2;
  five.pad_top = 2;
  five.pad_left = 4;
  five.in_c = five.out_c = 16;
  five.unaligned = true;
  five.in_layout = Layout::kInterleaved;
  run_layers(session, {three, five}, "depthwise");
}

// a convolution writing offset and mask records, one and two groups
KB_TEST(offset_output, "ci pending") {
  Session session(context);
  session.start();
  LayerShape one;
  one.out_offsets = true;
  one.in_w = 9;
  one.in_h = 6;
  one.in_c = 32;
  one.out_c = 27;
  one.tile_w = 9;
  one.tile_h = 6;
  LayerShape two = one;
  two.groups_log2 = 1;
  two.out_c = 54;
  two.unaligned = true;
  run_layers(session, {one, two}, "offset output");
}

namespace {

LayerShape deformable_layer(unsigned in_c, unsigned out_c, unsigned groups_log2, bool memory_offsets) {
  LayerShape shape;
  shape.mode = Opcode::kDeformable;
  shape.in_w = 12;
  shape.in_h = 10;
  shape.in_c = in_c;
  shape.out_c = out_c;
  shape.groups_log2 = groups_log2;
  shape.mask_en = true;
  shape.offset_src_mem = memory_offsets;
  shape.tile_w = 8;
  shape.tile_h = 16 >> groups_log2;
  shape.margin = 5;
  return shape;
}

void set_offset(Session& session, const Descriptor& d, unsigned x, unsigned y, unsigned group, unsigned tap,
                int dy, int dx, uint8_t mask) {
  const uint64_t record = d.ofs_base + uint64_t{x} * d.ofs_pixel_stride + uint64_t{y} * d.ofs_row_stride +
                          kOffsetRecordBytes * group;
  const uint8_t offsets[4] = {static_cast<uint8_t>(dy), static_cast<uint8_t>(dy >> 8), static_cast<uint8_t>(dx),
                              static_cast<uint8_t>(dx >> 8)};
  session.poke(record + 4 * tap, offsets, 4);
  session.poke(record + 36 + tap, &mask, 1);
}

}  // namespace

KB_TEST(deform_memory_offsets, "ci pending") {
  Session session(context);
  session.start();
  LayerShape shape = deformable_layer(32, 40, 0, true);
  LayerShape no_mask = deformable_layer(16, 16, 0, true);
  no_mask.mask_en = false;
  run_layers(session, {shape, no_mask}, "deformable, offsets from memory");
}

KB_TEST(deform_fused_offsets, "ci pending") {
  Session session(context);
  session.start();
  run_layers(session, {deformable_layer(16, 32, 0, false)}, "deformable, fused offsets");
}

KB_TEST(deform_groups, "ci pending") {
  Session session(context);
  session.start();
  run_layers(session, {deformable_layer(32, 32, 1, true), deformable_layer(64, 20, 2, true),
                       deformable_layer(32, 16, 1, false)},
             "deformable, 2 and 4 groups");
}

KB_TEST(deform_int4, "ci pending") {
  Session session(context);
  session.start();
  LayerShape shape = deformable_layer(64, 32, 0, true);
  shape.int4 = true;
  run_layers(session, {shape}, "deformable int4");
}

// the sampler's corner cases placed by hand in the offset records
KB_TEST(deform_corner_cases, "ci pending") {
  Session session(context);
  session.start();
  LayerShape shape = deformable_layer(16, 32, 0, true);
  shape.in_w = 24;
  shape.in_h = 12;
  shape.tile_w = 8;
  shape.tile_h = 8;
  shape.offset_pixels = 1;
  shape.margin = 2;
  const Descriptor d = session.build(shape);

  // first sample of the first tile inside the image but far outside the window
  set_offset(session, d, 0, 0, 0, 0, 64 * 9 + 13, 64 * 17 + 50, 200);
  // all nine taps of one pixel miss while its neighbors hit
  for (unsigned tap = 0; tap < 9; ++tap) set_offset(session, d, 3, 2, 0, tap, 96 + 5, 64 * 12 + 1, 255);
  // zero fraction exactly on x = W-1, and samples with -1 < x < 0
  set_offset(session, d, d.out_w - 1, 4, 0, 4, 0, 0, 255);
  set_offset(session, d, d.out_w - 2, 4, 0, 5, 0, 0, 128);
  set_offset(session, d, 0, 5, 0, 3, 7, 33, 255);
  set_offset(session, d, 0, 6, 0, 0, -64 + 1, 64 + 33, 0);
  // wholly outside the image: every corner contributes zero
  set_offset(session, d, 1, 1, 0, 0, -64 * 9, 0, 255);
  session.submit(d);
  if (session.wait_idle()) session.check("deformable corner cases");
}
