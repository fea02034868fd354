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
