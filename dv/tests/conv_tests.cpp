#include <cinttypes>

#include "common.h"

using namespace kb;

KB_TEST(conv_smoke, "ci") {
  Session session(context);
  session.start();
  LayerShape shape;
  shape.in_w = 8;
  shape.in_h = 8;
  shape.in_c = 16;
  shape.out_c = 32;
  run_layers(session, {shape}, "conv 3x3 16 to 32");
}

// every kernel size each way, both strides, every dilation, nonzero pad value
KB_TEST(conv_kernel_sweep, "ci") {
  Session session(context);
  session.start(5);
  std::vector<LayerShape> shapes;
  for (unsigned kernel = 1; kernel <= 7; ++kernel) {
    LayerShape shape;
    shape.kernel_h = kernel;
    shape.kernel_w = 8 - kernel;
    shape.stride_h = 1 + kernel % 2;
    shape.stride_w = 1 + (kernel / 2) % 2;
    shape.dil_h = 1 + kernel % 4;
    shape.dil_w = 1 + (kernel + 2) % 4;
    shape.pad_top = (shape.kernel_h - 1) * shape.dil_h / 2;
    shape.pad_left = (shape.kernel_w - 1) * shape.dil_w / 2 + kernel % 2;
    shape.in_w = 7 + 2 * kernel;
    shape.in_h = 5 + kernel;
    shape.in_c = 5 + 6 * kernel;
    shape.out_c = 3 + 9 * kernel;
    shape.pad_value = kernel % 2 ? -77 + static_cast<int>(kernel) : 93;
    shape.tile_w = 2 + kernel;
    shape.tile_h = 3;
    shape.relu = kernel % 3 == 0;
    shape.zero_point = static_cast<int>(kernel) * 3 - 10;
    shapes.push_back(shape);
  }
  run_layers(session, shapes, "kernel sweep");
}

// random legal layers with odd sizes, layouts, unaligned bases and strides
KB_TEST(conv_random, "ci") {
  Session session(context);
  session.start(5);
  const unsigned count = static_cast<unsigned>(context.plusarg_number("layers", 10));
  for (unsigned batch = 0; batch < count; batch += 5) {
    std::vector<LayerShape> shapes;
    for (unsigned index = batch; index < count && index < batch + 5; ++index)
      shapes.push_back(random_convolution(session.random, false));
    if (!run_layers(session, shapes, "random layers")) break;
  }
}

KB_TEST(conv_random_long, "long") {
  Session session(context);
  session.start(6);
  const unsigned count = static_cast<unsigned>(context.plusarg_number("layers", 120));
  for (unsigned batch = 0; batch < count; batch += 8) {
    std::vector<LayerShape> shapes;
    for (unsigned index = batch; index < count && index < batch + 8; ++index)
      shapes.push_back(random_convolution(session.random, true));
    if (!run_layers(session, shapes, "random layers")) break;
  }
}

// one-pixel tiles, odd pass lengths, a single output pixel, an image smaller than the kernel
KB_TEST(conv_edge_tiles, "ci") {
  Session session(context);
  session.start(4);
  std::vector<LayerShape> shapes;
  LayerShape one_pixel;
  one_pixel.in_w = 3;
  one_pixel.in_h = 2;
  one_pixel.tile_w = 1;
  one_pixel.tile_h = 1;
  one_pixel.out_c = 17;
  shapes.push_back(one_pixel);
  LayerShape odd;
  odd.in_w = 13;
  odd.in_h = 11;
  odd.tile_w = 9;
  odd.tile_h = 7;
  odd.in_c = 33;
  odd.out_c = 33;
  shapes.push_back(odd);
  LayerShape single;
  single.in_w = 1;
  single.in_h = 1;
  single.kernel_h = 5;
  single.kernel_w = 5;
  single.pad_top = 2;
  single.pad_left = 2;
  single.pad_value = -128;
  single.in_c = 3;
  single.out_c = 8;
  shapes.push_back(single);
  LayerShape wide;
  wide.in_w = 127;
  wide.in_h = 2;
  wide.kernel_h = 1;
  wide.kernel_w = 3;
  wide.pad_top = 0;
  wide.tile_w = 127;
  wide.tile_h = 1;
  wide.in_c = 7;
  wide.out_c = 5;
  shapes.push_back(wide);
  LayerShape tall;
  tall.in_w = 1;
  tall.in_h = 40;
  tall.kernel_w = 1;
  tall.pad_left = 0;
  tall.tile_w = 1;
  tall.tile_h = 128;
  tall.out_c = 64;
  shapes.push_back(tall);
  run_layers(session, shapes, "edge tiles");
}

// 64 to 64 channels 3x3: 36 weight blocks per output-channel group, two chunks
KB_TEST(conv_two_chunks, "ci") {
  Session session(context);
  session.start();
  LayerShape shape;
  shape.in_w = 12;
  shape.in_h = 10;
  shape.in_c = 64;
  shape.out_c = 64;
  shape.tile_w = 12;
  shape.tile_h = 5;
  shape.pad_value = 11;
  run_layers(session, {shape}, "64 to 64 3x3");
}

// kernel 7 with dilation 4 and 128 input channels needs input-channel slices
KB_TEST(conv_k7_d4_slices, "ci") {
  Session session(context);
  session.start();
  LayerShape shape;
  shape.kernel_h = 7;
  shape.kernel_w = 7;
  shape.dil_h = 4;
  shape.dil_w = 4;
  shape.pad_top = 12;
  shape.pad_left = 12;
  shape.in_w = 20;
  shape.in_h = 9;
  shape.in_c = 128;
  shape.out_c = 32;
  shape.tile_w = 16;
  shape.tile_h = 8;
  shape.pad_value = -3;
  run_layers(session, {shape}, "k7 d4 128 channels");
}

KB_TEST(conv_int4, "ci") {
  Session session(context);
  session.start();
  LayerShape shape;
  shape.int4 = true;
  shape.in_w = 9;
  shape.in_h = 6;
  shape.in_c = 45;
  shape.out_c = 40;
  shape.tile_w = 5;
  shape.tile_h = 6;
  shape.pad_value = 7;
  LayerShape pointwise = shape;
  pointwise.kernel_h = 1;
  pointwise.kernel_w = 1;
  pointwise.pad_top = 0;
  pointwise.pad_left = 0;
  pointwise.in_c = 64;
  run_layers(session, {shape, pointwise}, "int4");
}

// INT4 weight -8 against activation -128 everywhere, with a pad of -128
KB_TEST(conv_int4_extremes, "ci") {
  Session session(context);
  session.start();
  LayerShape shape;
  shape.int4 = true;
  shape.in_w = 6;
  shape.in_h = 5;
  shape.in_c = 64;
  shape.out_c = 32;
  shape.pad_value = -128;
  shape.output_spread = 100;
  const Descriptor d = session.build(shape);

  const unsigned groups = (d.in_c + 15) / 16;
  for (unsigned y = 0; y < d.in_h; ++y)
    for (unsigned x = 0; x < d.in_w; ++x)
      for (unsigned g = 0; g < groups; ++g)
        for (unsigned lane = 0; lane < 16; ++lane)
          session.poke8(d.in_base + uint64_t{x} * d.in_pixel_stride + uint64_t{y} * d.in_row_stride +
                            uint64_t{g} * d.in_group_stride + lane,
                        0x80);
  const uint64_t weight_bytes = uint64_t{kWeightBlockBytes} * d.output_groups() * d.input_blocks() * d.taps();
  for (uint64_t offset = 0; offset < weight_bytes; ++offset) session.poke8(d.wgt_base + offset, 0x88);

  // every output is 9 x 64 x 1024, so a unit scale and an offsetting bias show any wrong product
  session.stimulus.uniform_parameters(d.par_base, d.out_c, 50 - 9 * 64 * 1024, 1, 0);
  session.submit(d);
  if (session.wait_idle()) session.check("int4 extremes");
}

// an unaligned input base and odd pixel strides on both sides, nothing else unusual
KB_TEST(conv_unaligned, "ci") {
  Session session(context);
  session.start();
  LayerShape shape;
  shape.in_w = 5;
  shape.in_h = 4;
  shape.in_c = 20;
  shape.out_c = 24;
  shape.kernel_h = 1;
  shape.kernel_w = 1;
  shape.pad_top = 0;
  shape.pad_left = 0;
  shape.in_layout = Layout::kPadded;
  shape.out_layout = Layout::kInterleaved;
  shape.unaligned = true;
  run_layers(session, {shape}, "unaligned tensors");
}

namespace {

LayerShape at_tail(LayerShape shape) {
  shape.placement = Placement::kTail;
  return shape;
}

LayerShape bounds_deformable_layer(bool memory_offsets) {
  LayerShape shape;
  shape.mode = Opcode::kDeformable;
  shape.in_w = 12;
  shape.in_h = 9;
  shape.in_c = 32;
  shape.out_c = 24;
  shape.mask_en = true;
  shape.offset_src_mem = memory_offsets;
  shape.offset_pixels = 6;
  shape.margin = 2;
  shape.tile_w = 6;
  shape.tile_h = 5;
  return at_tail(shape);
}

}  // namespace

// every tensor ends at a page end with nothing declared after it, so any access past a
// tensor, parameter block or weight block fails in the testbench
KB_TEST(bounds_standard, "ci") {
  Session session(context);
  session.start();
  LayerShape conv;
  conv.in_w = 11;
  conv.in_h = 7;
  conv.in_c = 21;
  conv.out_c = 37;
  conv.tile_w = 6;
  conv.tile_h = 4;
  conv.pad_value = -5;
  conv.in_layout = Layout::kInterleaved;
  conv.out_layout = Layout::kInterleaved;
  conv.unaligned = true;
  LayerShape int4 = conv;
  int4.int4 = true;
  int4.in_c = 45;
  int4.in_layout = Layout::kPlanar;
  int4.out_layout = Layout::kPadded;
  LayerShape pooled = conv;
  pooled.pool = kPool2x2;
  pooled.in_w = 12;
  pooled.in_h = 8;
  LayerShape matmul;
  matmul.mode = Opcode::kMatmul;
  matmul.kernel_h = matmul.kernel_w = 1;
  matmul.pad_top = matmul.pad_left = 0;
  matmul.in_w = 29;
  matmul.in_h = 1;
  matmul.in_c = 70;
  matmul.out_c = 33;
  matmul.tile_w = 29;
  matmul.tile_h = 1;
  matmul.in_layout = Layout::kInterleaved;
  matmul.out_layout = Layout::kInterleaved;
  matmul.unaligned = true;
  LayerShape matmul_int4 = matmul;
  matmul_int4.int4 = true;
  matmul_int4.in_c = 96;
  LayerShape depthwise;
  depthwise.mode = Opcode::kDepthwise;
  depthwise.in_w = 9;
  depthwise.in_h = 6;
  depthwise.in_c = depthwise.out_c = 32;
  depthwise.tile_w = 5;
  depthwise.tile_h = 3;
  run_layers(session,
             {at_tail(conv), at_tail(int4), at_tail(pooled), at_tail(matmul), at_tail(matmul_int4), at_tail(depthwise)},
             "tensors at page ends");
}

// an odd number of channel groups, 3 x 3 and 5 x 5
KB_TEST(bounds_depthwise_odd_groups, "ci") {
  Session session(context);
  session.start();
  LayerShape three;
  three.mode = Opcode::kDepthwise;
  three.in_w = 10;
  three.in_h = 7;
  three.in_c = three.out_c = 40;
  three.tile_w = 5;
  three.tile_h = 7;
  LayerShape five = three;
  five.kernel_h = five.kernel_w = 5;
  five.pad_top = five.pad_left = 2;
  five.in_c = five.out_c = 16;
  run_layers(session, {at_tail(three), at_tail(five)}, "depthwise at page ends");
}

KB_TEST(bounds_deformable, "ci") {
  Session session(context);
  session.start();
  run_layers(session, {bounds_deformable_layer(true), bounds_deformable_layer(false)}, "deformable at page ends");
}

KB_TEST(bounds_offset_output, "ci") {
  Session session(context);
  session.start();
  LayerShape shape;
  shape.out_offsets = true;
  shape.in_w = 7;
  shape.in_h = 5;
  shape.in_c = 24;
  shape.out_c = 54;
  shape.groups_log2 = 1;
  shape.tile_w = 7;
  shape.tile_h = 5;
  shape.unaligned = true;
  run_layers(session, {at_tail(shape)}, "offset output at page ends");
}
