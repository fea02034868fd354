#include "common.h"

using namespace kb;

namespace {

// a convolution writing offset records, whose tile holds more than 128 records; the tile limit
// of 128 records applies to deformable layers only
LayerShape record_layer(unsigned groups_log2, unsigned tile_w, unsigned tile_h, bool int4) {
  LayerShape shape;
  shape.out_offsets = true;
  shape.groups_log2 = groups_log2;
  shape.out_c = 27u << groups_log2;
  shape.in_c = 24;
  shape.int4 = int4;
  shape.in_w = tile_w + 3;
  shape.in_h = tile_h + 2;
  shape.tile_w = tile_w;
  shape.tile_h = tile_h;
  return shape;
}

}  // namespace

KB_TEST(offset_output_wide_tiles_two_groups, "ci deform") {
  Session session(context);
  session.start();
  run_layers(session, {record_layer(1, 16, 8, false), record_layer(1, 10, 7, true)},
             "offset output, 256 and 140 records per tile");
}

KB_TEST(offset_output_wide_tiles_four_groups, "ci deform") {
  Session session(context);
  session.start();
  run_layers(session, {record_layer(2, 8, 8, false), record_layer(2, 7, 7, true)},
             "offset output, 256 and 196 records per tile");
}
