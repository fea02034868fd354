#include "descriptor.h"

namespace kb {

namespace {

uint32_t field(uint32_t word, unsigned shift, unsigned width) {
  return (word >> shift) & ((1u << width) - 1);
}

int signed8(uint32_t value) { return static_cast<int8_t>(static_cast<uint8_t>(value)); }

uint64_t address(const DescriptorWords& words, unsigned low) {
  return uint64_t{words[low]} | (uint64_t{words[low + 1] & 0xff} << 32);
}

void put_address(DescriptorWords& words, unsigned low, uint64_t value) {
  words[low] = static_cast<uint32_t>(value);
  words[low + 1] = static_cast<uint32_t>(value >> 32) & 0xff;
}

uint32_t pair(unsigned low, unsigned high) { return (low & 0xfff) | ((high & 0xfff) << 16); }

unsigned half_up(unsigned value) { return (value + 1) / 2; }

// word 7 of an attention layer: levels, points, head size and heads
constexpr uint32_t kAttentionShapeBits = 0x001f7f77;

// word 7 of an ROI-alignment layer: samples_log2 and R
constexpr uint32_t kRoiShapeBits = 0x07ff0003;

// level-table words that name no field: base high bits, the nibbles above each 12-bit size
// and origin, and the last word
constexpr uint32_t kLevelReserved[kLevelEntryWords] = {0,          0xffffff00, 0,          0,
                                                       0xf000f000, 0xf000f000, 0xf000f000, 0xffffffff};

ErrorCode validate_words(const DescriptorWords& words);
ErrorCode validate_attention(const Descriptor& d, const DescriptorWords& words);
ErrorCode validate_roi(const Descriptor& d, const DescriptorWords& words);
ErrorCode validate_levels(const Descriptor& d, const LevelTableWords& table);

}  // namespace

DescriptorWords encode(const Descriptor& d) {
  DescriptorWords words{};
  words[0] = (d.opcode & 0xf) | (uint32_t{d.wgt_int4} << 4) | (uint32_t{d.irq_en} << 5) |
             (uint32_t{d.fence} << 6) | (uint32_t{d.mask_en} << 8) |
             (uint32_t{d.offset_src_mem} << 9) | ((d.offset_groups_log2 & 3) << 10) |
             (uint32_t{d.relu} << 12) | ((d.pool & 3) << 13) | (uint32_t{d.out_offsets} << 15) |
             ((static_cast<uint32_t>(d.pad_value) & 0xff) << 16) | ((d.codebook & 3) << kCodebookShift);
  words[1] = (d.kernel_h & 7) | ((d.kernel_w & 7) << 3) | ((d.stride_h & 3) << 6) |
             ((d.stride_w & 3) << 8) | ((d.dil_h & 7) << 10) | ((d.dil_w & 7) << 13) |
             ((d.pad_top & 31) << 16) | ((d.pad_left & 31) << 21) | ((d.margin & 15) << 26);
  words[2] = pair(d.in_w, d.in_h);
  words[3] = pair(d.in_c, d.out_c);
  words[4] = pair(d.out_w, d.out_h);
  words[5] = (d.tile_w & 0xff) | ((d.tile_h & 0xff) << 8) |
             ((static_cast<uint32_t>(d.out_zero_point) & 0xff) << 16);
  words[6] = (static_cast<uint32_t>(d.clip_min) & 0xff) |
             ((static_cast<uint32_t>(d.clip_max) & 0xff) << 8);
  if (d.roi())
    words[7] = (d.samples_log2 & 3) | ((d.rois & 0x7ff) << 16);
  else
    words[7] = (d.levels & 7) | ((d.points & 7) << 4) | ((d.head_size & 0x7f) << 8) | ((d.heads & 0x1f) << 16);
  put_address(words, 8, d.in_base);
  words[10] = d.in_pixel_stride;
  words[11] = d.in_row_stride;
  words[12] = d.in_group_stride;
  put_address(words, 13, d.out_base);
  words[15] = d.out_pixel_stride;
  words[16] = d.out_row_stride;
  words[17] = d.out_group_stride;
  put_address(words, 18, d.wgt_base);
  put_address(words, 20, d.par_base);
  put_address(words, 22, d.ofs_base);
  words[24] = d.ofs_pixel_stride;
  words[25] = d.ofs_row_stride;
  put_address(words, 26, d.ofs_wgt_base);
  put_address(words, 28, d.ofs_par_base);
  put_address(words, 30, d.codebook_base);
  return words;
}

Descriptor decode(const DescriptorWords& words) {
  Descriptor d;
  const uint32_t ctrl = words[0];
  d.opcode = field(ctrl, 0, 4);
  d.wgt_int4 = field(ctrl, 4, 1);
  d.irq_en = field(ctrl, 5, 1);
  d.fence = field(ctrl, 6, 1);
  d.mask_en = field(ctrl, 8, 1);
  d.offset_src_mem = field(ctrl, 9, 1);
  d.offset_groups_log2 = field(ctrl, 10, 2);
  d.relu = field(ctrl, 12, 1);
  d.pool = field(ctrl, 13, 2);
  d.out_offsets = field(ctrl, 15, 1);
  d.pad_value = signed8(field(ctrl, 16, 8));
  d.codebook = field(ctrl, kCodebookShift, 2);

  const uint32_t geom = words[1];
  d.kernel_h = field(geom, 0, 3);
  d.kernel_w = field(geom, 3, 3);
  d.stride_h = field(geom, 6, 2);
  d.stride_w = field(geom, 8, 2);
  d.dil_h = field(geom, 10, 3);
  d.dil_w = field(geom, 13, 3);
  d.pad_top = field(geom, 16, 5);
  d.pad_left = field(geom, 21, 5);
  d.margin = field(geom, 26, 4);

  d.in_w = field(words[2], 0, 12);
  d.in_h = field(words[2], 16, 12);
  d.in_c = field(words[3], 0, 12);
  d.out_c = field(words[3], 16, 12);
  d.out_w = field(words[4], 0, 12);
  d.out_h = field(words[4], 16, 12);
  d.tile_w = field(words[5], 0, 8);
  d.tile_h = field(words[5], 8, 8);
  d.out_zero_point = signed8(field(words[5], 16, 8));
  d.clip_min = signed8(field(words[6], 0, 8));
  d.clip_max = signed8(field(words[6], 8, 8));
  d.levels = field(words[7], 0, 3);
  d.points = field(words[7], 4, 3);
  d.head_size = field(words[7], 8, 7);
  d.heads = field(words[7], 16, 5);
  d.samples_log2 = field(words[7], 0, 2);
  d.rois = field(words[7], 16, 11);

  d.in_base = address(words, 8);
  d.in_pixel_stride = words[10];
  d.in_row_stride = words[11];
  d.in_group_stride = words[12];
  d.out_base = address(words, 13);
  d.out_pixel_stride = words[15];
  d.out_row_stride = words[16];
  d.out_group_stride = words[17];
  d.wgt_base = address(words, 18);
  d.par_base = address(words, 20);
  d.ofs_base = address(words, 22);
  d.ofs_pixel_stride = words[24];
  d.ofs_row_stride = words[25];
  d.ofs_wgt_base = address(words, 26);
  d.ofs_par_base = address(words, 28);
  d.codebook_base = address(words, 30);
  return d;
}

void tile_window(const Descriptor& d, unsigned* width, unsigned* height) {
  const unsigned extra = d.mode() == Opcode::kDeformable ? 2 * d.margin : 0;
  *width = (d.tile_w - 1) * d.stride_w + (d.kernel_w - 1) * d.dil_w + 1 + extra;
  *height = (d.tile_h - 1) * d.stride_h + (d.kernel_h - 1) * d.dil_h + 1 + extra;
}

namespace {

ErrorCode validate_words(const DescriptorWords& words) {
  const Descriptor d = decode(words);
  const Opcode mode = d.mode();
  const bool conv = mode == Opcode::kConv;
  const bool depthwise = mode == Opcode::kDepthwise;
  const bool deformable = mode == Opcode::kDeformable;
  const bool matmul = mode == Opcode::kMatmul;
  const unsigned groups = d.groups();

  if (d.opcode > 5) return kErrOpcode;

  // word 5 bits 31:24 and word 6 bits 31:16 name no field, so they count as reserved
  static const uint32_t kReserved[kDescriptorWords] = {
      0xf9000080, 0xc0000000, 0xf000f000, 0xf000f000, 0xf000f000, 0xff000000, 0xffff0000,
      0xffffffff, 0,          0xffffff00, 0,          0,          0,          0,
      0xffffff00, 0,          0,          0,          0,          0xffffff00, 0,
      0xffffff00, 0,          0xffffff00, 0,          0,          0,          0xffffff00,
      0,          0xffffff00, 0xffffffff, 0xffffffff};
  for (unsigned index = 0; index < kDescriptorWords; ++index) {
    uint32_t reserved = kReserved[index];
    if (index == 7 && d.attention()) reserved = ~kAttentionShapeBits;
    if (index == 7 && d.roi()) reserved = ~kRoiShapeBits;
    // the codebook base takes words 30 and 31 whenever the field is not 0, value 3 included
    if (index == 30 && d.codebook != kCodebookPlain) reserved = 0;
    if (index == 31 && d.codebook != kCodebookPlain) reserved = 0xffffff00;
    if (words[index] & reserved) return kErrReserved;
  }

  if (d.codebook == 3) return kErrCodebookField;
  if (d.coded() && d.wgt_int4) return kErrCodebookWidth;
  if (d.coded() && (d.attention() || d.roi())) return kErrCodebookMode;
  if (d.coded() && d.codebook_base % kCodebookAlign) return kErrCodebookAlign;
  if (d.attention()) return validate_attention(d, words);
  if (d.roi()) return validate_roi(d, words);

  if (d.kernel_h == 0 || d.kernel_w == 0) return kErrKernel;
  if (depthwise && !((d.kernel_h == 3 && d.kernel_w == 3) || (d.kernel_h == 5 && d.kernel_w == 5)))
    return kErrKernel;
  if (deformable && !(d.kernel_h == 3 && d.kernel_w == 3)) return kErrKernel;
  if (matmul && !(d.kernel_h == 1 && d.kernel_w == 1)) return kErrKernel;

  if (d.stride_h == 0 || d.stride_h > 2 || d.stride_w == 0 || d.stride_w > 2) return kErrStride;
  if (matmul && (d.stride_h != 1 || d.stride_w != 1)) return kErrStride;

  if (d.dil_h == 0 || d.dil_h > 4 || d.dil_w == 0 || d.dil_w > 4) return kErrDilation;
  if (matmul && (d.dil_h != 1 || d.dil_w != 1)) return kErrDilation;

  if (d.in_w == 0 || d.in_h == 0 || d.in_c == 0 || d.out_c == 0 || d.out_w == 0 || d.out_h == 0)
    return kErrSize;
  if (matmul && (d.pad_top != 0 || d.pad_left != 0 || d.out_w != d.in_w || d.out_h != d.in_h))
    return kErrSize;

  if (depthwise && d.out_c != d.in_c) return kErrChannels;
  if (depthwise && d.wgt_int4) return kErrWeightWidth;

  if (d.offset_groups_log2 == 3) return kErrOffsetGroups;
  if (deformable && d.in_c % (16 * groups) != 0) return kErrOffsetGroups;
  if (!deformable && (d.mask_en || d.offset_src_mem)) return kErrOffsetGroups;
  if (!deformable && !(conv && d.out_offsets) && d.offset_groups_log2 != 0)
    return kErrOffsetGroups;

  if (d.tile_w == 0 || d.tile_h == 0 || d.tile_w * d.tile_h > 128) return kErrTileShape;
  if (deformable && d.tile_w * d.tile_h * groups > 128) return kErrTileShape;
  const bool pool_x = d.pool == kPool1x2 || d.pool == kPool2x2;
  const bool pool_y = d.pool == kPool2x1 || d.pool == kPool2x2;
  if ((pool_x && d.tile_w % 2) || (pool_y && d.tile_h % 2)) return kErrTileShape;

  if ((pool_x && d.out_w % 2) || (pool_y && d.out_h % 2)) return kErrPool;
  if (d.pool != kPoolNone && d.out_offsets) return kErrPool;

  if (d.clip_min > d.clip_max) return kErrClip;

  if (d.out_offsets && (!conv || d.out_c != 27 * groups)) return kErrOutputMode;

  if (d.wgt_base % 32 || d.par_base % 16) return kErrAlign;
  if (deformable && !d.offset_src_mem && (d.ofs_wgt_base % 32 || d.ofs_par_base % 16))
    return kErrAlign;

  if (deformable && (d.in_pixel_stride != 16 || d.in_base % 16 || d.in_row_stride % 16 ||
                     d.in_group_stride % 16))
    return kErrDeformLayout;

  if (deformable && d.pad_value != 0) return kErrDeformPad;

  unsigned width = 0;
  unsigned height = 0;
  tile_window(d, &width, &height);
  const unsigned limit = d.wgt_int4 ? 512 : 1024;
  if (half_up(height) * half_up(width) > limit) return kErrTileFit;

  return kErrNone;
}

ErrorCode validate_attention(const Descriptor& d, const DescriptorWords& words) {
  if (d.wgt_int4 || d.mask_en || d.offset_src_mem || d.offset_groups_log2 != 0 || d.pool != kPoolNone ||
      d.out_offsets || d.pad_value != 0)
    return kErrAttnField;
  for (unsigned index : {1u, 2u, 10u, 11u, 12u, 18u, 19u, 25u, 28u, 29u})
    if (words[index] != 0) return kErrAttnField;

  const bool head_size_legal = d.head_size == 16 || d.head_size == 32 || d.head_size == 48 || d.head_size == 64;
  if (d.levels < 1 || d.levels > kMaxLevels || d.points < 1 || d.points > kMaxPoints || !head_size_legal ||
      d.heads < 1 || d.heads > kMaxHeads)
    return kErrAttnShape;

  if (d.in_c == 0 || d.out_c == 0 || d.out_w == 0 || d.out_h == 0) return kErrSize;
  if (d.in_c != d.heads * d.head_size || d.out_c != d.heads * d.head_size) return kErrAttnChannels;
  if (d.tile_w == 0 || d.tile_w > 128 || d.tile_h != 1) return kErrTileShape;
  if (d.clip_min > d.clip_max) return kErrClip;
  if (d.par_base % 16 || d.level_table_base() % kLevelTableBytes || d.record_base() % 8 || d.record_head_stride() % 8 ||
      d.reference_base() % 4)
    return kErrAlign;
  return kErrNone;
}

// the rules in the order of the table, each read for opcode 5; the rules of other modes that
// opcode 5 cannot reach once ErrRoiField has passed are left out
ErrorCode validate_roi(const Descriptor& d, const DescriptorWords& words) {
  if (d.wgt_int4 || d.mask_en || d.offset_src_mem || d.offset_groups_log2 != 0 || d.pool != kPoolNone ||
      d.out_offsets || d.pad_value != 0 || d.tile_w != 0)
    return kErrRoiField;
  for (unsigned index : {1u, 18u, 25u, 26u, 28u})
    if (words[index] != 0) return kErrRoiField;
  for (unsigned index : {19u, 27u, 29u})
    if (words[index] & 0xff) return kErrRoiField;

  if (d.samples_log2 == 3 || d.rois < 1 || d.rois > kMaxRois || d.out_w > kRoiOutWMax || d.out_h > kRoiOutHMax ||
      d.in_c % 16 != 0 || d.in_c > kRoiChannelsMax || d.out_c != d.in_c)
    return kErrRoiShape;

  if (d.in_c == 0 || d.out_c == 0 || d.out_w == 0 || d.out_h == 0 || d.in_w == 0 || d.in_h == 0) return kErrSize;
  if (d.tile_h == 0 || d.tile_h * d.out_w > 128) return kErrTileShape;
  if (d.clip_min > d.clip_max) return kErrClip;
  if (d.par_base % 16 || d.roi_table_base() % kRoiRecordBytes) return kErrAlign;
  if (d.in_pixel_stride != 16 || d.in_base % 16 || d.in_row_stride % 16 || d.in_group_stride % 16)
    return kErrRoiLayout;
  return kErrNone;
}

ErrorCode validate_levels(const Descriptor& d, const LevelTableWords& table) {
  const LevelTable levels = decode_levels(table);
  for (unsigned l = 0; l < d.levels; ++l) {
    const LevelEntry& level = levels[l];
    bool reserved = false;
    for (unsigned word = 0; word < kLevelEntryWords; ++word)
      reserved |= (table[kLevelEntryWords * l + word] & kLevelReserved[word]) != 0;
    if (reserved || level.base % 16 || level.row_stride % 16 || level.group_stride % 16 || level.width == 0 ||
        level.height == 0)
      return kErrAttnLayout;
  }
  for (unsigned l = 0; l < d.levels; ++l) {
    const LevelEntry& level = levels[l];
    if (level.window_empty()) {
      if (level.window_x || level.window_y || level.window_w || level.window_h) return kErrAttnWindow;
    } else if (level.window_x + level.window_w > level.width || level.window_y + level.window_h > level.height ||
               level.window_w > kMaxWindow || level.window_h > kMaxWindow) {
      return kErrAttnWindow;
    }
  }
  unsigned words = 0;
  for (unsigned l = 0; l < d.levels; ++l) words += levels[l].window_words();
  if (words > 1024) return kErrAttnWindowFit;

  if (half_up(d.tile_w * d.level_points()) + (d.tile_w + 3) / 4 > 256) return kErrAttnRecords;
  return kErrNone;
}

}  // namespace

ErrorCode validate(const DescriptorWords& words) { return validate_words(words); }

bool fetches_level_table(const DescriptorWords& words) { return decode(words).attention(); }

bool fetches_codebook(const DescriptorWords& words) {
  const Descriptor d = decode(words);
  return d.opcode <= static_cast<unsigned>(Opcode::kMatmul) && d.coded();
}

uint64_t codebook_address(const DescriptorWords& words) { return decode(words).codebook_base & ~uint64_t{15}; }

uint64_t Descriptor::weight_bytes() const {
  if (mode() == Opcode::kDepthwise) return uint64_t{depthwise_bytes()} * ((in_c + 15) / 16) * taps();
  return uint64_t{block_bytes()} * output_groups() * input_blocks() * taps();
}

ErrorCode validate(const DescriptorWords& words, const LevelTableWords& table) {
  const ErrorCode code = validate_words(words);
  if (code != kErrNone || !decode(words).attention()) return code;
  return validate_levels(decode(words), table);
}

RoiRecordWords encode_record(const RoiRecord& record) {
  RoiRecordWords words{};
  words[0] = static_cast<uint32_t>(record.p0_x);
  words[1] = static_cast<uint32_t>(record.p0_y);
  words[2] = static_cast<uint32_t>(record.u_x);
  words[3] = static_cast<uint32_t>(record.u_y);
  words[4] = static_cast<uint32_t>(record.v_x);
  words[5] = static_cast<uint32_t>(record.v_y);
  words[6] = (record.window_x & 0xfff) | ((record.window_y & 0xfff) << 12) | ((record.width_bins & 0xff) << 24);
  words[7] = (record.window_w & 0xfff) | ((record.window_h & 0xfff) << 12) | ((record.reserved & 0xff) << 24);
  return words;
}

RoiRecord decode_record(const RoiRecordWords& words) {
  RoiRecord record;
  record.p0_x = static_cast<int32_t>(words[0]);
  record.p0_y = static_cast<int32_t>(words[1]);
  record.u_x = static_cast<int32_t>(words[2]);
  record.u_y = static_cast<int32_t>(words[3]);
  record.v_x = static_cast<int32_t>(words[4]);
  record.v_y = static_cast<int32_t>(words[5]);
  record.window_x = field(words[6], 0, 12);
  record.window_y = field(words[6], 12, 12);
  record.width_bins = field(words[6], 24, 8);
  record.window_w = field(words[7], 0, 12);
  record.window_h = field(words[7], 12, 12);
  record.reserved = field(words[7], 24, 8);
  return record;
}

bool record_valid(const Descriptor& d, const RoiRecord& record) {
  if (record.reserved != 0) return false;
  if (record.width_bins > d.out_w) return false;
  if (!record.window_empty()) {
    if (record.window_x + record.window_w > d.in_w || record.window_y + record.window_h > d.in_h ||
        record.window_w > kMaxWindow || record.window_h > kMaxWindow)
      return false;
  } else if (record.window_x || record.window_y || record.window_w || record.window_h) {
    return false;
  }
  return half_up(record.window_h) * half_up(record.window_w) <= kBufferWords;
}

LevelTableWords encode_levels(const LevelTable& table) {
  LevelTableWords words{};
  for (unsigned l = 0; l < kMaxLevels; ++l) {
    const LevelEntry& level = table[l];
    uint32_t* entry = &words[kLevelEntryWords * l];
    entry[0] = static_cast<uint32_t>(level.base);
    entry[1] = static_cast<uint32_t>(level.base >> 32) & 0xff;
    entry[2] = level.row_stride;
    entry[3] = level.group_stride;
    entry[4] = pair(level.width, level.height);
    entry[5] = pair(level.window_x, level.window_y);
    entry[6] = pair(level.window_w, level.window_h);
  }
  return words;
}

LevelTable decode_levels(const LevelTableWords& words) {
  LevelTable table;
  for (unsigned l = 0; l < kMaxLevels; ++l) {
    const uint32_t* entry = &words[kLevelEntryWords * l];
    LevelEntry& level = table[l];
    level.base = uint64_t{entry[0]} | (uint64_t{entry[1] & 0xff} << 32);
    level.row_stride = entry[2];
    level.group_stride = entry[3];
    level.width = field(entry[4], 0, 12);
    level.height = field(entry[4], 16, 12);
    level.window_x = field(entry[5], 0, 12);
    level.window_y = field(entry[5], 16, 12);
    level.window_w = field(entry[6], 0, 12);
    level.window_h = field(entry[6], 16, 12);
  }
  return table;
}

const char* error_name(unsigned code) {
  switch (code) {
    case kErrNone: return "none";
    case kErrOpcode: return "ErrOpcode";
    case kErrReserved: return "ErrReserved";
    case kErrKernel: return "ErrKernel";
    case kErrStride: return "ErrStride";
    case kErrDilation: return "ErrDilation";
    case kErrSize: return "ErrSize";
    case kErrTileShape: return "ErrTileShape";
    case kErrTileFit: return "ErrTileFit";
    case kErrOffsetGroups: return "ErrOffsetGroups";
    case kErrAlign: return "ErrAlign";
    case kErrDeformLayout: return "ErrDeformLayout";
    case kErrDeformPad: return "ErrDeformPad";
    case kErrChannels: return "ErrChannels";
    case kErrPool: return "ErrPool";
    case kErrClip: return "ErrClip";
    case kErrWeightWidth: return "ErrWeightWidth";
    case kErrOutputMode: return "ErrOutputMode";
    case kErrAttnField: return "ErrAttnField";
    case kErrAttnShape: return "ErrAttnShape";
    case kErrAttnChannels: return "ErrAttnChannels";
    case kErrAttnLayout: return "ErrAttnLayout";
    case kErrAttnWindow: return "ErrAttnWindow";
    case kErrAttnWindowFit: return "ErrAttnWindowFit";
    case kErrAttnRecords: return "ErrAttnRecords";
    case kErrRoiField: return "ErrRoiField";
    case kErrRoiShape: return "ErrRoiShape";
    case kErrRoiLayout: return "ErrRoiLayout";
    case kErrRoiRecord: return "ErrRoiRecord";
    case kErrCodebookField: return "ErrCodebookField";
    case kErrCodebookWidth: return "ErrCodebookWidth";
    case kErrCodebookMode: return "ErrCodebookMode";
    case kErrCodebookAlign: return "ErrCodebookAlign";
    case kErrEccAct: return "ErrEccAct";
    case kErrEccWgt: return "ErrEccWgt";
    case kErrAxiRead: return "ErrAxiRead";
    case kErrAxiWrite: return "ErrAxiWrite";
    case kErrTailRange: return "ErrTailRange";
    default: return "unknown";
  }
}

}  // namespace kb
