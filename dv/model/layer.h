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

// an ROI-alignment layer: its records up to the first failing one, and the map values
struct RoiData {
  std::vector<RoiRecord> records;
  // index of the first record that fails its rules, or R
  unsigned failing = 0;
  std::vector<int8_t> map;      // H x W x C, read when the layer runs
  std::vector<int8_t> reduced;  // R x out_h x out_w x C, the bin value before requantization
};

// one sample of an ROI: the exact position in Q16.16 pixels and the position in 1/64 pixel
// after rounding and the border rule
struct RoiPosition {
  int64_t x_exact = 0;
  int64_t y_exact = 0;
  int64_t px = 0;
  int64_t py = 0;
};

// sample (a, b) of bin (column, row)
RoiPosition roi_position(const Descriptor& d, const RoiRecord& record, unsigned column, unsigned row, unsigned a,
                         unsigned b);
// its corners and weights, scaled by 256 / s^2
BilinearCorners roi_corners(const Descriptor& d, const RoiPosition& position);
// point steps of one ROI and channel group: s^2 per sampled bin, one per bin past w_r
uint64_t roi_pair_steps(const Descriptor& d, const RoiRecord& record);

struct ByteRange {
  uint64_t low;
  uint64_t high;
};

// the integer results of one layer, kept for the vector dump
struct LayerData {
  std::vector<int8_t> input;           // in_h x in_w x in_c
  std::vector<int8_t> weights;         // taps x in_c x out_c, or taps x in_c for depthwise
  std::vector<int8_t> codebook;        // the 16 entries of a codebook layer, else empty
  std::vector<uint8_t> packed;         // a codebook layer's main weights as they sit in memory
  std::vector<ChannelParameters> parameters;
  std::vector<int32_t> accumulators;   // out_h x out_w x out_c
  std::vector<int8_t> output;          // out_h x out_w x out_c, before pooling
  std::vector<OffsetRecord> offsets;   // out_h x out_w x groups, deformable layers
  AttentionData attention;             // attention layers
  RoiData roi;                         // ROI-alignment layers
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
  // point samples of an attention layer, queries x H x D / 16 x L x P, or the point steps of the
  // ROIs of an ROI-alignment layer that come before a failing record
  uint64_t point_samples() const;

  // the ROI whose record fails, where the layer stops, or R; 0 for other modes
  unsigned roi_failing() const { return d_.roi() ? data_.roi.failing : 0; }
  bool roi_record_error() const { return d_.roi() && data_.roi.failing < d_.rois; }

  // output bytes the layer writes, element by element
  std::vector<ByteRange> output_ranges() const;
  // whether the layer certainly reads or writes a byte in [low, high)
  bool reads(uint64_t low, uint64_t high) const;
  bool writes(uint64_t low, uint64_t high) const;
  // whether the layer may read a byte in [low, high) that the specification leaves to the block:
  // the records of the two ROIs after a failing one
  bool optional_reads(uint64_t low, uint64_t high) const { return d_.roi() && roi_optional_reads(low, high); }

  void set_sample_hook(std::function<void(const SampleRecord&)> hook) { sample_hook_ = std::move(hook); }
  const LayerData& data() const { return data_; }

  // .npy files of input, weights, parameters and output under prefix, and of a codebook layer's
  // packed weights and codebook
  bool dump(const std::string& prefix) const;

 private:
  struct Convolution {
    unsigned out_c;
    uint64_t weight_base;
    uint64_t parameter_base;
    int pad_value;
    bool coded;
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

  void load_roi(const Memory& memory);
  std::vector<int32_t> sample_roi(const Memory& memory);
  void write_roi(Memory& memory) const;
  std::vector<ByteRange> roi_output_ranges() const;
  bool roi_reads(uint64_t low, uint64_t high) const;
  bool roi_optional_reads(uint64_t low, uint64_t high) const;
  bool dump_roi(const std::string& prefix) const;

  uint64_t input_address(unsigned x, unsigned y, unsigned group) const;
  uint64_t output_address(unsigned x, unsigned y, unsigned group) const;
  uint64_t offset_address(unsigned x, unsigned y, unsigned group) const;

  Descriptor d_;
  LayerData data_;
  std::function<void(const SampleRecord&)> sample_hook_;
};

}  // namespace kb
