#pragma once

#include <cstdint>

namespace kb {

inline int64_t clamp(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : (value > high ? high : value);
}

inline int32_t wrap32(int64_t value) { return static_cast<int32_t>(static_cast<uint32_t>(value)); }

// r of the requantization: (v x M + 2^(s-1)) >> s, arithmetic shift
inline int64_t scale_round(int32_t value, uint16_t multiplier, unsigned shift) {
  const __int128 product = static_cast<__int128>(value) * multiplier;
  if (shift == 0) return static_cast<int64_t>(product);
  const __int128 rounded = (product + (static_cast<__int128>(1) << (shift - 1))) >> shift;
  return static_cast<int64_t>(rounded);
}

struct ChannelParameters {
  int32_t bias = 0;
  uint16_t multiplier = 0;
  uint8_t shift = 0;
};

struct OutputStage {
  int zero_point = 0;
  bool relu = false;
  int clip_min = -128;
  int clip_max = 127;
};

inline int8_t requantize(int32_t accumulator, const ChannelParameters& parameters,
                         const OutputStage& stage) {
  const int32_t value = wrap32(int64_t{accumulator} + parameters.bias);
  const int64_t rounded = scale_round(value, parameters.multiplier, parameters.shift);
  const int64_t shifted = rounded + stage.zero_point;
  const int64_t low = stage.relu ? (stage.clip_min > stage.zero_point ? stage.clip_min
                                                                     : stage.zero_point)
                                 : stage.clip_min;
  return static_cast<int8_t>(clamp(shifted, low, stage.clip_max));
}

// offset-mode value: r without zero point, ReLU or clip, saturated to 16 bits
inline int16_t offset_value(int32_t accumulator, const ChannelParameters& parameters) {
  const int32_t value = wrap32(int64_t{accumulator} + parameters.bias);
  return static_cast<int16_t>(clamp(scale_round(value, parameters.multiplier, parameters.shift),
                                    -32768, 32767));
}

uint8_t sigmoid(int32_t value);

// field n of packed codebook indices of 4 or 2 bits, low bits first
inline unsigned codebook_index(const uint8_t* packed, unsigned n, unsigned bits) {
  const unsigned per_byte = 8 / bits;
  return (packed[n / per_byte] >> (bits * (n % per_byte))) & ((1u << bits) - 1);
}

inline void put_codebook_index(uint8_t* packed, unsigned n, unsigned bits, unsigned index) {
  const unsigned per_byte = 8 / bits;
  const unsigned shift = bits * (n % per_byte);
  const unsigned mask = ((1u << bits) - 1) << shift;
  packed[n / per_byte] = static_cast<uint8_t>((packed[n / per_byte] & ~mask) | ((index << shift) & mask));
}

// one bilinear sample; corners in order 00, 01, 10, 11, inside flags per corner
struct BilinearInput {
  int32_t py_fixed;  // 64 x py + dy
  int32_t px_fixed;  // 64 x px + dx
  unsigned scale;    // mask m, or 256 without mask
};

struct BilinearCorners {
  int y0;
  int x0;
  unsigned fy;
  unsigned fx;
  unsigned weight[4];  // after the out-of-image rule and the mask scale
};

BilinearCorners bilinear_corners(const BilinearInput& input, unsigned width, unsigned height);

// an attention point's position before its offset, in 1/64 pixel: r x size rounded to the nearest
// 1/64 pixel, ties upward, less half a pixel
inline int32_t attention_base(uint16_t reference, unsigned size) {
  return static_cast<int32_t>((uint32_t{reference} * size + 512) >> 10) - 32;
}

inline int8_t bilinear_value(const BilinearCorners& corners, const int values[4]) {
  int64_t sum = 0;
  for (unsigned corner = 0; corner < 4; ++corner) sum += int64_t{values[corner]} * corners.weight[corner];
  return static_cast<int8_t>(clamp((sum + 2048) >> 12, -128, 127));
}

}  // namespace kb
