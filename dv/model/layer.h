#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "arithmetic.h"
#include "descriptor.h"
#include "memory.h"

namespace kb {

struct OffsetRecord {
  int16_t dy[9] = {};
  int16_t dx[9] = {};
  uint8_t mask[9] = {};
};

// one deformable sample of one channel, for the double-precision check
struct SampleRecord {
  int32_t py_fixed;
  int32_t px_fixed;
  uint16_t scale;
  int16_t values[4];
  uint8_t inside[4];
  int8_t result;
};

// one point of an attention record: offsets in 1/64 pixel of its level and the weight a / 256
struct AttentionPoint {
  int16_t dy = 0;
  int16_t dx = 0;
  uint8_t weight = 0;
};

struct AttentionData {
  LevelTable levels{};
  std::vector<uint16_t> references;         // queries x (rx, ry)
  std::vector<AttentionPoint> points;       // heads x queries x L x P
  std::vector<std::vector<int8_t>> values;  // per used level H_l x W_l x C, read when the layer runs
  std::vector<int8_t> reduced;              // queries x C, the sampled value before requantization
};

struct ByteRange {
  uint64_t low;
  uint64_t high;
};

// the integer results of one layer, kept for the vector dump
struct LayerData {
  std::vector<int8_t> input;           // in_h x in_w x in_c
  std::vector<int8_t> weights;         // taps x in_c x out_c, or taps x in_c for depthwise
  std::vector<ChannelParameters> parameters;
  std::vector<int32_t> accumulators;   // out_h x out_w x out_c
  std::vector<int8_t> output;          // out_h x out_w x out_c, before pooling
  std::vector<OffsetRecord> offsets;   // out_h x out_w x groups, deformable layers
  AttentionData attention;             // attention layers
};

// the 128 bytes of a level table as the block fetches them
LevelTableWords read_level_table(const Memory& memory, uint64_t base);
// every validity rule, an attention layer's level table read from memory
ErrorCode validate(const DescriptorWords& words, const Memory& memory);

class Layer {
 public:
  Layer(const Descriptor& descriptor, const Memory& memory);

  // computes the layer and writes its output bytes into memory
  void execute(Memory& memory);

  // multiply-accumulates on real channels, as counted for utilization; none for attention
  uint64_t needed_macs() const;
  // point samples of an attention layer, queries x H x D / 16 x L x P
  uint64_t point_samples() const;

  // output bytes the layer writes, element by element
  std::vector<ByteRange> output_ranges() const;
  // whether the layer certainly reads or writes a byte in [low, high)
  bool reads(uint64_t low, uint64_t high) const;
  bool writes(uint64_t low, uint64_t high) const;

  void set_sample_hook(std::function<void(const SampleRecord&)> hook) { sample_hook_ = std::move(hook); }
  const LayerData& data() const { return data_; }

  // .npy files of input, weights, parameters and output under prefix
  bool dump(const std::string& prefix) const;

 private:
  struct Convolution {
    unsigned out_c;
    uint64_t weight_base;
    uint64_t parameter_base;
    int pad_value;
  };

  int8_t input_at(unsigned x, unsigned y, unsigned c) const {
    return data_.input[(static_cast<size_t>(y) * d_.in_w + x) * d_.in_c + c];
  }
  void load_input(const Memory& memory);
  std::vector<int8_t> load_weights(const Memory& memory, const Convolution& convolution) const;
  std::vector<ChannelParameters> load_parameters(const Memory& memory, uint64_t base,
                                                 unsigned out_c) const;
  std::vector<int32_t> convolve(const Convolution& convolution, const std::vector<int8_t>& weights) const;
  std::vector<int32_t> convolve_depthwise() const;
  std::vector<int32_t> convolve_deformable() const;
  std::vector<OffsetRecord> offset_records(const std::vector<int32_t>& accumulators,
                                           const std::vector<ChannelParameters>& parameters) const;
  std::vector<OffsetRecord> load_offsets(const Memory& memory) const;
  void mark_input_reads(std::vector<uint8_t>& marks) const;

  void load_attention(const Memory& memory);
  std::vector<int32_t> sample_attention(const Memory& memory);
  bool attention_reads(uint64_t low, uint64_t high) const;
  bool dump_attention(const std::string& prefix) const;
  BilinearCorners attention_corners(unsigned query, unsigned head, unsigned level, unsigned point) const;

  uint64_t input_address(unsigned x, unsigned y, unsigned group) const;
  uint64_t output_address(unsigned x, unsigned y, unsigned group) const;
  uint64_t offset_address(unsigned x, unsigned y, unsigned group) const;

  Descriptor d_;
  LayerData data_;
  std::function<void(const SampleRecord&)> sample_hook_;
};

}  // namespace kb
