#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "descriptor.h"
#include "memory.h"
#include "random.h"

namespace kb {

enum class Layout { kPlanar, kInterleaved, kPadded };

// where a layer's tensors sit in their regions: kTail ends each one at the last byte of a
// 4 KiB page with nothing declared after it, kRandom picks kTail for one layer in four
enum class Placement { kRandom, kPacked, kTail };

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
  Placement placement = Placement::kRandom;
  // memory offsets within this many pixels
  unsigned offset_pixels = 4;
  // output standard deviation the parameters aim at, in LSB
  double output_spread = 40.0;
};

// random tensors, weights and parameters for a layer, written into every image
class Stimulus {
 public:
  // placement draws come from their own stream, so they leave the data of a seed unchanged
  Stimulus(Random& random, std::vector<Memory*> images, uint64_t placement_seed = 1)
      : random_(random), placement_random_(placement_seed), images_(std::move(images)) {}

  void poke(uint64_t address, const void* data, uint64_t bytes);
  // a new region of bytes at offset past an align boundary, declared in every image
  uint64_t allocate(uint64_t bytes, uint64_t align, uint64_t offset = 0, const std::string& name = "buffer");
  // a new region whose last byte is the last byte of a 4 KiB page, or at most align - 1
  // bytes before it, with the next page left undeclared
  uint64_t allocate_tail(uint64_t bytes, uint64_t align, const std::string& name);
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
  uint64_t place(bool tail, uint64_t bytes, uint64_t align, uint64_t offset, const std::string& name);

  Random& random_;
  Random placement_random_;
  std::vector<Memory*> images_;
  uint64_t next_address_ = 0x8a'0010'0000ull;
};

}  // namespace kb
