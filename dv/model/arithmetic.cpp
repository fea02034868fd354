#include "arithmetic.h"

namespace kb {

namespace {

const uint8_t kSigmoidKnots[65] = {
    0,   0,   0,   0,   0,   0,   0,   0,   1,   1,   1,   1,   2,   2,   3,   4,   5,
    6,   8,   10,  12,  15,  19,  24,  31,  38,  47,  57,  69,  82,  97,  112, 128, 144,
    159, 174, 187, 199, 209, 218, 225, 232, 237, 241, 244, 246, 248, 250, 251, 252, 253,
    254, 254, 255, 255, 255, 255, 255, 255, 255, 255, 255, 255, 255, 255};

}  // namespace

uint8_t sigmoid(int32_t value) {
  if (value < -512) return 0;
  if (value >= 512) return 255;
  const int32_t position = value + 512;
  const int32_t index = position >> 4;
  const int32_t within = position - 16 * index;
  const int32_t low = kSigmoidKnots[index];
  const int32_t high = kSigmoidKnots[index + 1];
  return static_cast<uint8_t>(low + (((high - low) * within + 8) >> 4));
}

BilinearCorners bilinear_corners(const BilinearInput& input, unsigned width, unsigned height) {
  BilinearCorners corners;
  corners.y0 = input.py_fixed >> 6;
  corners.x0 = input.px_fixed >> 6;
  corners.fy = static_cast<unsigned>(input.py_fixed - 64 * corners.y0);
  corners.fx = static_cast<unsigned>(input.px_fixed - 64 * corners.x0);
  const unsigned fy = corners.fy;
  const unsigned fx = corners.fx;
  const unsigned raw[4] = {(64 - fx) * (64 - fy), fx * (64 - fy), (64 - fx) * fy, fx * fy};
  for (unsigned corner = 0; corner < 4; ++corner) {
    const int y = corners.y0 + static_cast<int>(corner >> 1);
    const int x = corners.x0 + static_cast<int>(corner & 1);
    const bool inside = x >= 0 && y >= 0 && x < static_cast<int>(width) && y < static_cast<int>(height);
    const unsigned weight = inside ? raw[corner] : 0;
    corners.weight[corner] = (weight * input.scale + 128) >> 8;
  }
  return corners;
}

}  // namespace kb
