#include "common.h"

using namespace kb;

namespace {

LayerShape matrix(unsigned rows, unsigned depth, unsigned columns, bool int4) {
  LayerShape shape;
  shape.mode = Opcode::kMatmul;
  shape.int4 = int4;
  shape.kernel_h = 1;
  shape.kernel_w = 1;
  shape.pad_top = 0;
  shape.pad_left = 0;
  shape.in_w = rows;
  shape.in_h = 1;
  shape.in_c = depth;
  shape.out_c = columns;
  shape.tile_w = 32;
  shape.tile_h = 1;
  shape.in_layout = Layout::kInterleaved;
  shape.out_layout = Layout::kInterleaved;
  return shape;
}

}  // namespace

KB_TEST(matmul_basic, "ci") {
  Session session(context);
  session.start();
  LayerShape odd = matrix(37, 100, 50, false);
  odd.tile_w = 13;
  LayerShape tall = matrix(200, 16, 32, false);
  tall.tile_w = 128;
  LayerShape planar = matrix(9, 48, 7, false);
  planar.in_h = 3;
  planar.in_layout = Layout::kPlanar;
  planar.unaligned = true;
  planar.tile_w = 9;
  planar.tile_h = 3;
  run_layers(session, {odd, tall, planar}, "matrix multiplies");
}

KB_TEST(matmul_k2048, "ci") {
  Session session(context);
  session.start();
  LayerShape shape = matrix(20, 2048, 64, false);
  shape.tile_w = 20;
  run_layers(session, {shape}, "K = 2048");
}

KB_TEST(matmul_int4, "ci") {
  Session session(context);
  session.start();
  LayerShape shape = matrix(24, 544, 40, true);
  shape.unaligned = true;
  run_layers(session, {shape}, "int4 matrix multiply");
}
