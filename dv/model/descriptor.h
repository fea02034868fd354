#pragma once

#include <array>
#include <cstdint>

namespace kb {

enum class Opcode : uint8_t { kConv = 0, kDepthwise = 1, kDeformable = 2, kMatmul = 3, kAttention = 4, kRoi = 5 };

enum Pool : uint8_t { kPoolNone = 0, kPool1x2 = 1, kPool2x1 = 2, kPool2x2 = 3 };

// codebook field of word 0; value 3 is invalid
enum Codebook : uint8_t { kCodebookPlain = 0, kCodebookIndex4 = 1, kCodebookIndex2 = 2 };

enum ErrorCode : uint8_t {
  kErrNone = 0x00,
  kErrOpcode = 0x01,
  kErrReserved = 0x02,
  kErrKernel = 0x03,
  kErrStride = 0x04,
  kErrDilation = 0x05,
  kErrSize = 0x06,
  kErrTileShape = 0x07,
  kErrTileFit = 0x08,
  kErrOffsetGroups = 0x09,
  kErrAlign = 0x0a,
  kErrDeformLayout = 0x0b,
  kErrDeformPad = 0x0c,
  kErrChannels = 0x0d,
  kErrPool = 0x0e,
  kErrClip = 0x0f,
  kErrWeightWidth = 0x10,
  kErrOutputMode = 0x11,
  kErrAttnField = 0x12,
  kErrAttnShape = 0x13,
  kErrAttnChannels = 0x14,
  kErrAttnLayout = 0x15,
  kErrAttnWindow = 0x16,
  kErrAttnWindowFit = 0x17,
  kErrAttnRecords = 0x18,
  kErrRoiField = 0x19,
  kErrRoiShape = 0x1a,
  kErrRoiLayout = 0x1b,
  kErrRoiRecord = 0x1c,
  kErrCodebookField = 0x1d,
  kErrCodebookWidth = 0x1e,
  kErrCodebookMode = 0x1f,
  kErrAxiRead = 0x20,
  kErrAxiWrite = 0x21,
  kErrCodebookAlign = 0x22,
  kErrEccAct = 0x23,
  kErrEccWgt = 0x24,
  kErrTailRange = 0x30,
};

constexpr unsigned kDescriptorBytes = 128;
constexpr unsigned kDescriptorWords = 32;
constexpr unsigned kWeightBlockBytes = 512;
constexpr unsigned kParameterBytes = 8;
constexpr unsigned kOffsetRecordBytes = 48;

// codebook weights
constexpr unsigned kCodebookShift = 25;
constexpr unsigned kCodebookEntries = 16;
constexpr unsigned kCodebookBytes = 16;
constexpr unsigned kCodebookAlign = 16;

// attention sampling
constexpr unsigned kMaxLevels = 4;
constexpr unsigned kMaxPoints = 4;
constexpr unsigned kMaxHeads = 16;
constexpr unsigned kLevelTableBytes = 128;
constexpr unsigned kLevelTableWords = 32;
constexpr unsigned kLevelEntryWords = 8;
constexpr unsigned kAttentionPointBytes = 8;
constexpr unsigned kReferenceBytes = 4;
constexpr unsigned kMaxWindow = 256;

// ROI alignment
constexpr unsigned kMaxRois = 1024;
constexpr unsigned kRoiOutWMax = 128;
constexpr unsigned kRoiOutHMax = 32;
constexpr unsigned kRoiChannelsMax = 256;
constexpr unsigned kRoiRecordBytes = 32;
constexpr unsigned kRoiRecordWords = 8;
// scratchpad words of one activation buffer
constexpr unsigned kBufferWords = 1024;

// every field of one layer descriptor, decoded
struct Descriptor {
  unsigned opcode = 0;
  bool wgt_int4 = false;
  bool irq_en = false;
  bool fence = false;
  bool mask_en = false;
  bool offset_src_mem = false;
  unsigned offset_groups_log2 = 0;
  bool relu = false;
  unsigned pool = kPoolNone;
  bool out_offsets = false;
  int pad_value = 0;
  // word 0 bits 26:25 and the base in words 30 and 31, which are reserved in a plain layer
  unsigned codebook = kCodebookPlain;
  uint64_t codebook_base = 0;

  unsigned kernel_h = 1;
  unsigned kernel_w = 1;
  unsigned stride_h = 1;
  unsigned stride_w = 1;
  unsigned dil_h = 1;
  unsigned dil_w = 1;
  unsigned pad_top = 0;
  unsigned pad_left = 0;
  unsigned margin = 0;

  unsigned in_w = 1;
  unsigned in_h = 1;
  unsigned in_c = 1;
  unsigned out_c = 1;
  unsigned out_w = 1;
  unsigned out_h = 1;
  unsigned tile_w = 1;
  unsigned tile_h = 1;
  int out_zero_point = 0;
  int clip_min = -128;
  int clip_max = 127;

  uint64_t in_base = 0;
  uint32_t in_pixel_stride = 0;
  uint32_t in_row_stride = 0;
  uint32_t in_group_stride = 0;
  uint64_t out_base = 0;
  uint32_t out_pixel_stride = 0;
  uint32_t out_row_stride = 0;
  uint32_t out_group_stride = 0;
  uint64_t wgt_base = 0;
  uint64_t par_base = 0;
  uint64_t ofs_base = 0;
  uint32_t ofs_pixel_stride = 0;
  uint32_t ofs_row_stride = 0;
  uint64_t ofs_wgt_base = 0;
  uint64_t ofs_par_base = 0;

  // word 7 of an attention layer
  unsigned levels = 0;
  unsigned points = 0;
  unsigned head_size = 0;
  unsigned heads = 0;
  // word 7 of an ROI-alignment layer
  unsigned samples_log2 = 0;
  unsigned rois = 0;

  Opcode mode() const { return static_cast<Opcode>(opcode); }
  unsigned groups() const { return 1u << offset_groups_log2; }
  unsigned taps() const { return kernel_h * kernel_w; }
  unsigned input_blocks() const { return wgt_int4 ? (in_c + 31) / 32 : (in_c + 15) / 16; }
  unsigned output_groups() const { return (out_c + 31) / 32; }

  // codebook weights
  bool coded() const { return codebook == kCodebookIndex4 || codebook == kCodebookIndex2; }
  unsigned index_bits() const { return codebook == kCodebookIndex2 ? 2 : codebook == kCodebookIndex4 ? 4 : 8; }
  // bytes of one main-weight block, and of one depthwise channel group and tap
  unsigned block_bytes() const { return kWeightBlockBytes * index_bits() / 8; }
  unsigned depthwise_bytes() const { return 16 * index_bits() / 8; }
  // bytes of all main weights (blocks, or depthwise groups and taps)
  uint64_t weight_bytes() const;
  void set_codebook(unsigned field, uint64_t base) {
    codebook = field;
    codebook_base = base;
  }

  // attention layers read these words under other names
  bool attention() const { return opcode == static_cast<unsigned>(Opcode::kAttention); }
  uint64_t level_table_base() const { return in_base; }
  uint64_t record_base() const { return ofs_base; }
  uint32_t record_head_stride() const { return ofs_pixel_stride; }
  uint64_t reference_base() const { return ofs_wgt_base; }
  unsigned queries() const { return out_w * out_h; }
  unsigned level_points() const { return levels * points; }
  unsigned channel_groups() const { return (out_c + 15) / 16; }
  unsigned head_of_group(unsigned group) const { return group / (head_size / 16); }
  uint64_t record_address(unsigned query, unsigned head, unsigned point) const {
    return record_base() + uint64_t{head} * record_head_stride() +
           (uint64_t{query} * level_points() + point) * kAttentionPointBytes;
  }
  uint64_t reference_address(unsigned query) const {
    return reference_base() + uint64_t{kReferenceBytes} * query;
  }

  // ROI-alignment layers read these words under other names
  bool roi() const { return opcode == static_cast<unsigned>(Opcode::kRoi); }
  unsigned samples() const { return 1u << samples_log2; }
  uint64_t roi_table_base() const { return ofs_base; }
  uint32_t roi_stride() const { return ofs_pixel_stride; }
  uint64_t record_address(unsigned roi) const { return roi_table_base() + uint64_t{kRoiRecordBytes} * roi; }
  // the 16 bytes of bin (j, i) of ROI r in channel group g
  uint64_t roi_output_address(unsigned roi, unsigned column, unsigned row, unsigned group) const {
    return out_base + uint64_t{roi} * roi_stride() + uint64_t{column} * out_pixel_stride +
           uint64_t{row} * out_row_stride + uint64_t{group} * out_group_stride;
  }
};

// one ROI record as it sits in memory
struct RoiRecord {
  int32_t p0_x = 0;
  int32_t p0_y = 0;
  int32_t u_x = 0;
  int32_t u_y = 0;
  int32_t v_x = 0;
  int32_t v_y = 0;
  unsigned window_x = 0;
  unsigned window_y = 0;
  unsigned width_bins = 0;
  unsigned window_w = 0;
  unsigned window_h = 0;
  // bits 31:24 of the last word
  unsigned reserved = 0;

  bool window_empty() const { return window_w == 0 || window_h == 0; }
  unsigned half_width() const { return (window_w + 1) / 2; }
  // scratchpad words of one channel group's window
  unsigned window_words() const { return (window_w + 1) / 2 * ((window_h + 1) / 2); }
  bool in_window(int64_t x, int64_t y) const {
    return !window_empty() && x >= window_x && y >= window_y && x < int64_t{window_x} + window_w &&
           y < int64_t{window_y} + window_h;
  }
};

using RoiRecordWords = std::array<uint32_t, kRoiRecordWords>;

RoiRecordWords encode_record(const RoiRecord& record);
RoiRecord decode_record(const RoiRecordWords& words);
// the record rules of an ROI-alignment layer, in the order of the specification
bool record_valid(const Descriptor& descriptor, const RoiRecord& record);

// one level of an attention layer's level table
struct LevelEntry {
  uint64_t base = 0;
  uint32_t row_stride = 0;
  uint32_t group_stride = 0;
  unsigned width = 0;
  unsigned height = 0;
  unsigned window_x = 0;
  unsigned window_y = 0;
  unsigned window_w = 0;
  unsigned window_h = 0;

  bool window_empty() const { return window_w == 0 || window_h == 0; }
  // scratchpad words of one channel group's window
  unsigned window_words() const { return (window_w + 1) / 2 * ((window_h + 1) / 2); }
  uint64_t pixel_address(unsigned x, unsigned y, unsigned group) const {
    return base + 16ull * x + uint64_t{y} * row_stride + uint64_t{group} * group_stride;
  }
  bool in_window(int x, int y) const {
    return x >= static_cast<int>(window_x) && y >= static_cast<int>(window_y) &&
           x < static_cast<int>(window_x + window_w) && y < static_cast<int>(window_y + window_h);
  }
};

using DescriptorWords = std::array<uint32_t, kDescriptorWords>;
using LevelTableWords = std::array<uint32_t, kLevelTableWords>;
using LevelTable = std::array<LevelEntry, kMaxLevels>;

DescriptorWords encode(const Descriptor& descriptor);
Descriptor decode(const DescriptorWords& words);

LevelTableWords encode_levels(const LevelTable& table);
LevelTable decode_levels(const LevelTableWords& words);

// first failing validity rule, in the order the rules are checked; an attention layer
// is checked up to its level table, whose rules need the table itself
ErrorCode validate(const DescriptorWords& words);
// every rule, with the level table that an attention layer names
ErrorCode validate(const DescriptorWords& words, const LevelTableWords& table);
// whether the block reads a level table with the descriptor, which it does before any check
bool fetches_level_table(const DescriptorWords& words);
// whether the block reads a codebook with the descriptor (opcode 0 to 3, field 1 or 2), also before
// any check; the read is the one 16-byte beat at codebook_address
bool fetches_codebook(const DescriptorWords& words);
uint64_t codebook_address(const DescriptorWords& words);

// columns and rows of one tile's input window, margins included
void tile_window(const Descriptor& descriptor, unsigned* width, unsigned* height);

const char* error_name(unsigned code);

}  // namespace kb
