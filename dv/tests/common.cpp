#include "common.h"

#include <algorithm>

namespace kb {

bool run_layers(Session& session, const std::vector<LayerShape>& shapes, const char* label) {
  std::vector<DescriptorWords> ring;
  for (const LayerShape& shape : shapes) {
    const DescriptorWords words = encode(session.build(shape));
    const ErrorCode code = validate(words);
    if (code != kErrNone) {
      session.log.error("%s: test built an invalid descriptor (%s)", label, error_name(code));
      return false;
    }
    ring.push_back(words);
  }
  session.submit(ring);
  if (!session.wait_idle()) return false;
  return session.check(label);
}

LayerShape random_convolution(Random& random, bool allow_int4) {
  LayerShape shape;
  shape.kernel_h = 1 + random.below(7);
  shape.kernel_w = 1 + random.below(7);
  shape.stride_h = 1 + random.below(2);
  shape.stride_w = 1 + random.below(2);
  shape.dil_h = 1 + random.below(4);
  shape.dil_w = 1 + random.below(4);
  shape.pad_top = random.below(shape.dil_h * (shape.kernel_h - 1) + 1);
  shape.pad_left = random.below(shape.dil_w * (shape.kernel_w - 1) + 1);
  shape.in_w = 1 + random.below(23);
  shape.in_h = 1 + random.below(17);
  shape.in_c = 1 + random.below(40);
  shape.out_c = 1 + random.below(70);
  shape.int4 = allow_int4 && random.chance(25);
  shape.pad_value = static_cast<int8_t>(random.byte());
  shape.relu = random.chance(30);
  shape.zero_point = static_cast<int>(random.range(-20, 20));
  shape.tile_w = 1 + random.below(16);
  shape.tile_h = 1 + random.below(std::max(1u, 128 / shape.tile_w));
  shape.tile_h = std::min(shape.tile_h, 16u);
  shape.in_layout = static_cast<Layout>(random.below(3));
  shape.out_layout = static_cast<Layout>(random.below(3));
  shape.unaligned = random.chance(50);

  // keep the tile window within one activation buffer
  for (;;) {
    const unsigned width = (shape.tile_w - 1) * shape.stride_w + (shape.kernel_w - 1) * shape.dil_w + 1;
    const unsigned height = (shape.tile_h - 1) * shape.stride_h + (shape.kernel_h - 1) * shape.dil_h + 1;
    const unsigned limit = shape.int4 ? 512 : 1024;
    if (((width + 1) / 2) * ((height + 1) / 2) <= limit) break;
    if (shape.tile_h > 1) --shape.tile_h; else --shape.tile_w;
  }
  return shape;
}

}  // namespace kb
