#pragma once

#include <array>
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

// entries of a codebook: kRandom random bytes with one zero among the entries in use and, in about
// a third of the layers, -128 and 127; kExtremes distinct entries in use, among them 0, -128 and
// 127; kGiven the shape's own
enum class CodebookTable { kRandom, kExtremes, kGiven };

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
  // codebook field of word 0 (plain, 4-bit or 2-bit indices) and the table's entries
  unsigned codebook = kCodebookPlain;
  CodebookTable codebook_table = CodebookTable::kRandom;
  std::array<int8_t, kCodebookEntries> codebook_entries{};
};

// the codebook of the layer built last and how often each entry was written: uses counts the
// weights of real channels, padding those of channels at or beyond in_c or out_c
struct CodebookUse {
  unsigned field = kCodebookPlain;
  // 16 with 4-bit indices, 4 with 2-bit indices
  unsigned usable = 0;
  std::array<int8_t, kCodebookEntries> entries{};
  std::array<uint64_t, kCodebookEntries> uses{};
  std::array<uint64_t, kCodebookEntries> padding{};
};

// attention sampling: reference points, attention weights and level values
enum class References { kRandom, kPixelCentres };
enum class AttentionWeights { kRandom, kSoftmax, kZero, kFull };
enum class AttentionValues { kRandom, kExtremes };

// a window size of kWholeLevel takes the whole level, and 0 by 0 at origin 0 is an empty window
constexpr unsigned kWholeLevel = ~0u;

struct LevelShape {
  unsigned width = 8;
  unsigned height = 8;
  unsigned window_x = 0;
  unsigned window_y = 0;
  unsigned window_w = kWholeLevel;
  unsigned window_h = kWholeLevel;
};

struct AttentionShape {
  unsigned levels = 2;
  unsigned points = 2;
  unsigned head_size = 16;
  unsigned heads = 2;
  // queries q = oy x out_w + ox
  unsigned out_w = 16;
  unsigned out_h = 1;
  unsigned tile_w = 8;
  LevelShape level[kMaxLevels] = {{16, 12}, {8, 6}, {4, 3}, {2, 2}};
  References references = References::kRandom;
  // offsets drawn within this many pixels of their level each way; 0 gives zero offsets
  double offset_pixels = 2.0;
  AttentionWeights weights = AttentionWeights::kSoftmax;
  AttentionValues values = AttentionValues::kRandom;
  bool relu = false;
  int zero_point = 0;
  int clip_min = -128;
  int clip_max = 127;
  bool irq_en = true;
  bool fence = false;
  Layout out_layout = Layout::kPlanar;
  // level strides with gaps, records and reference points off 16-byte alignment
  bool unaligned = false;
  // the table entries after the used ones hold random words, which the block must ignore
  bool unused_entries_random = true;
  double output_spread = 40.0;
};

// records whose samples sweep each edge of the map: through -1 and size - 1 to size in steps of
// 1/64 pixel from two steps before, across [-1, 0] and [size - 1, size] in steps of 1/8 pixel, and
// far outside each side; then boxes at 90 and 180 degrees and steps near the ends of their range.
// Every window is the bounding one, or empty when the flag of its index is set in empty_windows.
constexpr unsigned kBorderRecords = 20;
std::vector<RoiRecord> border_records(const Descriptor& d, uint32_t empty_windows = 0);

// the encoder layer of the attention throughput target: levels of 32 x 32 down to 4 x 4, 8 heads
// of 32 channels, 4 points a level, a query at the centre of every pixel of every level
AttentionShape encoder_layer();

// ROI alignment: boxes on one map, each a rectangle of length x height pixels rotated by angle
// degrees about its centre, resampled onto out_w x out_h bins
struct RoiBox {
  double centre_x = 0;
  double centre_y = 0;
  double length = 8;
  double height = 4;
  double angle = 0;
};

// kBounding: the box's bounding rectangle widened by window_margin pixels and clipped to the map,
// cut down to one activation buffer where it is larger; kHalf: the top-left quarter of that;
// kEmpty: no window, every sample from memory; kWholeMap: the whole map, which must fit
enum class RoiWindows { kBounding, kHalf, kEmpty, kWholeMap };
// w_r of each ROI: kFull out_w, kHalfLength the box length in pixels over two (at most out_w),
// kRandom 0 to out_w
enum class RoiWidths { kFull, kHalfLength, kRandom };

struct RoiShape {
  unsigned map_w = 20;
  unsigned map_h = 12;
  unsigned channels = 16;
  unsigned out_w = 8;
  unsigned out_h = 2;
  // 0 takes the most bin rows that fit 128 bins, at most out_h
  unsigned tile_h = 0;
  unsigned samples_log2 = 1;
  unsigned rois = 3;
  // boxes drawn with their centres inside the map, or this many pixels beyond it
  double length_min = 6;
  double length_max = 16;
  double height_min = 3;
  double height_max = 6;
  double angle_max = 20;
  double centre_outside = 0;
  RoiWindows windows = RoiWindows::kBounding;
  unsigned window_margin = 1;
  RoiWidths widths = RoiWidths::kFull;
  // bytes between the outputs of consecutive ROIs beyond the output tensor
  unsigned roi_gap = 0;
  AttentionValues values = AttentionValues::kRandom;
  bool relu = false;
  int zero_point = 0;
  int clip_min = -128;
  int clip_max = 127;
  bool irq_en = true;
  bool fence = false;
  Layout out_layout = Layout::kPlanar;
  // map strides with gaps and the output off 16-byte alignment
  bool unaligned = false;
  double output_spread = 40.0;
};

// the records of the ROI throughput target: 48 text lines on a 160 x 96 map of 64 channels
RoiShape text_line_layer();

// P0, u and v of a box in Q16.16 pixels, samples at the centres of the s x s sub-bins as the
// common frameworks place them; the window is left empty
RoiRecord box_record(const Descriptor& d, const RoiBox& box, unsigned width_bins);
// the bounding rectangle of every sample of the record widened by margin pixels and clipped to the
// map, cut down to one activation buffer for one channel group
void bounding_window(const Descriptor& d, RoiRecord& record, unsigned margin);

// random tensors, weights and parameters for a layer, written into every image
class Stimulus {
 public:
  // placement draws come from their own stream, so they leave the data of a seed unchanged; so do
  // codebook tables, their placement and the indices of padding weights
  Stimulus(Random& random, std::vector<Memory*> images, uint64_t placement_seed = 1)
      : random_(random),
        placement_random_(placement_seed),
        codebook_random_(placement_seed ^ 0x6a09e667f3bcc909ull),
        images_(std::move(images)) {}

  void poke(uint64_t address, const void* data, uint64_t bytes);
  // a new region of bytes at offset past an align boundary, declared in every image
  uint64_t allocate(uint64_t bytes, uint64_t align, uint64_t offset = 0, const std::string& name = "buffer");
  // a new region whose last byte is the last byte of a 4 KiB page, or at most align - 1
  // bytes before it, with the next page left undeclared
  uint64_t allocate_tail(uint64_t bytes, uint64_t align, const std::string& name);
  Descriptor build(const LayerShape& shape);
  const CodebookUse& last_codebook() const { return codebook_; }

  // unit multiplier and shift with the given bias for every channel of a group
  void uniform_parameters(uint64_t base, unsigned out_c, int32_t bias, uint16_t multiplier, uint8_t shift);

  // an attention layer: level table, value maps, reference points, records, parameters and the
  // output region
  Descriptor build_attention(const AttentionShape& shape);
  // rewrites one point of the record of (query, head), or one reference point
  void set_attention_point(const Descriptor& d, unsigned query, unsigned head, unsigned level, unsigned point,
                           int dy, int dx, uint8_t weight);
  void set_reference(const Descriptor& d, unsigned query, uint16_t rx, uint16_t ry);
  // rewrites the level table, for example one entry or a reserved bit
  void write_level_table(const Descriptor& d, const LevelTableWords& table);
  // every channel group of one level pixel
  void set_level_pixel(const Descriptor& d, const LevelEntry& level, unsigned x, unsigned y, int8_t value);

  // an ROI-alignment layer: map, ROI table, parameters and the output of every ROI
  Descriptor build_roi(const RoiShape& shape);
  // rewrites the record of one ROI, or its raw words
  void set_roi_record(const Descriptor& d, unsigned roi, const RoiRecord& record);
  void set_roi_words(const Descriptor& d, unsigned roi, const RoiRecordWords& words);
  // every channel group of one map pixel
  void set_map_pixel(const Descriptor& d, unsigned x, unsigned y, int8_t value);

 private:
  void fill_tensor(uint64_t base, unsigned width, unsigned height, unsigned channels,
                   uint32_t pixel_stride, uint32_t row_stride, uint32_t group_stride);
  void write_weights(uint64_t base, const Descriptor& d, unsigned out_c, double* weight_rms);
  std::array<int8_t, kCodebookEntries> draw_codebook(const LayerShape& shape, unsigned usable);
  unsigned zero_index();
  uint64_t place_quiet(bool tail, uint64_t bytes, uint64_t align, uint64_t offset, const std::string& name);
  void write_parameters(uint64_t base, unsigned out_c, double accumulator_rms, double spread,
                        bool small_bias);
  void strides(Layout layout, unsigned width, unsigned height, unsigned channels, bool unaligned,
               uint32_t* pixel, uint32_t* row, uint32_t* group, uint64_t* bytes);
  uint64_t place(bool tail, uint64_t bytes, uint64_t align, uint64_t offset, const std::string& name);
  RoiBox draw_box(const RoiShape& shape);

  Random& random_;
  Random placement_random_;
  Random codebook_random_;
  CodebookUse codebook_;
  std::vector<Memory*> images_;
  uint64_t next_address_ = 0x8a'0010'0000ull;
};

}  // namespace kb
