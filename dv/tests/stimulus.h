#pragma once

#include <cstdint>
#include <vector>

#include "descriptor.h"
#include "memory.h"
#include "random.h"

namespace kb {

enum class Layout { kPlanar, kInterleaved, kPadded };

// a layer as a test asks for it; the session fills in tensors and strides
struct LayerShape {
  Opcode mode = Opcode::kConv;
  bool int4 = false;
  unsigned in_w = 8;
  unsigned in_h = 8;
  unsigned in_c = 16;
  unsigned out_c = 32;
  unsigned kernel_h = 3;
  unsigned kernel_w = 3;
  unsigned stride_h = 1;
  unsigned stride_w = 1;
  unsigned dil_h = 1;
  unsigned dil_w = 1;
  unsigned pad_top = 1;
  unsigned pad_left = 1;
  // 0 gives the size with as much padding below and right as above and left
  unsigned out_w = 0;
  unsigned out_h = 0;
  unsigned tile_w = 8;
  unsigned tile_h = 8;
  int pad_value = 0;
  bool relu = false;
  unsigned pool = kPoolNone;
  int zero_point = 0;
  int clip_min = -128;
  int clip_max = 127;
  unsigned groups_log2 = 0;
  bool mask_en = false;
  bool offset_src_mem = false;
  unsigned margin = 5;
  bool out_offsets = false;
  bool irq_en = true;
  bool fence = false;
  Layout in_layout = Layout::kPlanar;
  Layout out_layout = Layout::kPlanar;
  bool unaligned = false;
  // memory offsets within this many pixels
  unsigned offset_pixels = 4;
  // output standard deviation the parameters aim at, in LSB
  double output_spread = 40.0;
};

// random tensors, weights and parameters for a layer, written into every image
class Stimulus {
 public:
  Stimulus(Random& random, std::vector<Memory*> images) : random_(random), images_(std::move(images)) {}

  void poke(uint64_t address, const void* data, uint64_t bytes);
  uint64_t allocate(uint64_t bytes, uint64_t align, uint64_t offset = 0);
  Descriptor build(const LayerShape& shape);

  // unit multiplier and shift with the given bias for every channel of a group
  void uniform_parameters(uint64_t base, unsigned out_c, int32_t bias, uint16_t multiplier, uint8_t shift);

 private:
  void fill_tensor(uint64_t base, unsigned width, unsigned height, unsigned channels,
                   uint32_t pixel_stride, uint32_t row_stride, uint32_t group_stride);
  void write_weights(uint64_t base, const Descriptor& d, unsigned out_c, double* weight_rms);
  void write_parameters(uint64_t base, unsigned out_c, double accumulator_rms, double spread,
                        bool small_bias);
  void strides(Layout layout, unsigned width, unsigned height, unsigned channels, bool unaligned,
               uint32_t* pixel, uint32_t* row, uint32_t* group, uint64_t* bytes);

  Random& random_;
  std::vector<Memory*> images_;
  uint64_t next_address_ = 0x8a'0010'0000ull;
};

}  // namespace kb
