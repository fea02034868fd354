// Reference arithmetic of the bilinear interpolator, one channel at a time.
#include <cmath>
#include <cstdint>

namespace {

struct Corners {
  int value[4];
  int weight[4];
};

Corners corner_weights(int c00, int c01, int c10, int c11, int valid, int fx, int fy) {
  Corners corners;
  corners.value[0] = c00;
  corners.value[1] = c01;
  corners.value[2] = c10;
  corners.value[3] = c11;
  corners.weight[0] = (64 - fx) * (64 - fy);
  corners.weight[1] = fx * (64 - fy);
  corners.weight[2] = (64 - fx) * fy;
  corners.weight[3] = fx * fy;
  for (int i = 0; i < 4; i++) {
    if (((valid >> i) & 1) == 0) {
      corners.weight[i] = 0;
    }
  }
  return corners;
}

int clamp_int8(int64_t value) {
  if (value > 127) {
    return 127;
  }
  if (value < -128) {
    return -128;
  }
  return static_cast<int>(value);
}

}  // namespace

extern "C" int kb_interp_model_int(int c00, int c01, int c10, int c11, int valid, int fx, int fy,
                                   int mask, int mask_en) {
  const Corners corners = corner_weights(c00, c01, c10, c11, valid, fx, fy);
  const int64_t scale = mask_en ? mask : 256;
  int64_t sum = 0;
  for (int i = 0; i < 4; i++) {
    const int64_t scaled = (corners.weight[i] * scale + 128) >> 8;
    sum += corners.value[i] * scaled;
  }
  // floor division by 4096 after adding half, written without relying on >> of negatives
  const int64_t biased = sum + 2048;
  int64_t quotient = biased / 4096;
  if (biased % 4096 != 0 && biased < 0) {
    quotient -= 1;
  }
  return clamp_int8(quotient);
}

extern "C" double kb_interp_model_real(int c00, int c01, int c10, int c11, int valid, int fx,
                                       int fy, int mask, int mask_en) {
  const double x = fx / 64.0;
  const double y = fy / 64.0;
  const double weight[4] = {(1.0 - x) * (1.0 - y), x * (1.0 - y), (1.0 - x) * y, x * y};
  const int value[4] = {c00, c01, c10, c11};
  const double scale = mask_en ? mask / 256.0 : 1.0;
  double sum = 0.0;
  for (int i = 0; i < 4; i++) {
    if ((valid >> i) & 1) {
      sum += value[i] * weight[i];
    }
  }
  return std::fmin(127.0, std::fmax(-128.0, scale * sum));
}

// unrounded blend of one attention point, in units of 1/4096
extern "C" int kb_interp_model_point(int c00, int c01, int c10, int c11, int valid, int fx, int fy,
                                     int weight) {
  const Corners corners = corner_weights(c00, c01, c10, c11, valid, fx, fy);
  int64_t sum = 0;
  for (int i = 0; i < 4; i++) {
    const int64_t scaled = (corners.weight[i] * static_cast<int64_t>(weight) + 128) >> 8;
    sum += corners.value[i] * scaled;
  }
  return static_cast<int>(sum);
}

extern "C" double kb_interp_model_point_real(int c00, int c01, int c10, int c11, int valid, int fx,
                                             int fy, int weight) {
  const double x = fx / 64.0;
  const double y = fy / 64.0;
  const double corner_weight[4] = {(1.0 - x) * (1.0 - y), x * (1.0 - y), (1.0 - x) * y, x * y};
  const int value[4] = {c00, c01, c10, c11};
  double sum = 0.0;
  for (int i = 0; i < 4; i++) {
    if ((valid >> i) & 1) {
      sum += value[i] * corner_weight[i];
    }
  }
  return weight / 256.0 * sum;
}
