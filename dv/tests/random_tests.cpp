#include <algorithm>
#include <cinttypes>
#include <string>

#include "attention_layers.h"
#include "common.h"
#include "ecc_upsets.h"
#include "roi_layers.h"
#include "sampler_monitor.h"

using namespace kb;

namespace {

bool window_fits(const LayerShape& shape) {
  const unsigned margin = shape.mode == Opcode::kDeformable ? 2 * shape.margin : 0;
  const unsigned width = (shape.tile_w - 1) * shape.stride_w + (shape.kernel_w - 1) * shape.dil_w + 1 + margin;
  const unsigned height = (shape.tile_h - 1) * shape.stride_h + (shape.kernel_h - 1) * shape.dil_h + 1 + margin;
  return ((width + 1) / 2) * ((height + 1) / 2) <= (shape.int4 ? 512u : 1024u);
}

// tile sides within the pixel limit, shrunk until the window fits
void random_tile(Random& random, LayerShape& shape, unsigned pixels) {
  shape.tile_w = 1 + random.below(16);
  shape.tile_h = 1 + random.below(std::max(1u, pixels / shape.tile_w));
  shape.tile_h = std::min(shape.tile_h, 16u);
  while (!window_fits(shape)) {
    if (shape.tile_h > 1) --shape.tile_h;
    else if (shape.tile_w > 1) --shape.tile_w;
    else break;
  }
}

LayerShape random_depthwise(Random& random) {
  LayerShape shape;
  shape.mode = Opcode::kDepthwise;
  shape.kernel_h = shape.kernel_w = random.chance(50) ? 3 : 5;
  shape.stride_h = 1 + random.below(2);
  shape.stride_w = 1 + random.below(2);
  shape.dil_h = 1 + random.below(3);
  shape.dil_w = 1 + random.below(3);
  shape.pad_top = random.below(shape.dil_h * (shape.kernel_h - 1) + 1);
  shape.pad_left = random.below(shape.dil_w * (shape.kernel_w - 1) + 1);
  shape.in_w = 2 + random.below(18);
  shape.in_h = 2 + random.below(12);
  shape.in_c = shape.out_c = 1 + random.below(48);
  shape.pad_value = static_cast<int8_t>(random.byte());
  shape.relu = random.chance(30);
  shape.zero_point = static_cast<int>(random.range(-20, 20));
  shape.in_layout = static_cast<Layout>(random.below(3));
  shape.out_layout = static_cast<Layout>(random.below(3));
  shape.unaligned = random.chance(50);
  random_tile(random, shape, 128);
  return shape;
}

LayerShape random_deformable(Random& random) {
  LayerShape shape;
  shape.mode = Opcode::kDeformable;
  shape.groups_log2 = random.below(3);
  const unsigned groups = 1u << shape.groups_log2;
  shape.in_c = 16 * groups * (1 + random.below(groups == 4 ? 2 : 3));
  shape.out_c = 1 + random.below(72);
  shape.int4 = random.chance(35);
  shape.mask_en = random.chance(50);
  shape.offset_src_mem = random.chance(50);
  shape.stride_h = shape.stride_w = 1 + random.below(2);
  shape.dil_h = 1 + random.below(2);
  shape.dil_w = 1 + random.below(2);
  shape.pad_top = random.below(shape.dil_h + 1);
  shape.pad_left = random.below(shape.dil_w + 1);
  shape.in_w = 5 + random.below(14);
  shape.in_h = 4 + random.below(10);
  shape.margin = random.below(5);
  shape.offset_pixels = 1 + random.below(4);
  shape.relu = random.chance(30);
  shape.zero_point = static_cast<int>(random.range(-20, 20));
  shape.unaligned = random.chance(50);
  random_tile(random, shape, 128 / groups);
  return shape;
}

LayerShape random_matmul(Random& random) {
  LayerShape shape;
  shape.mode = Opcode::kMatmul;
  shape.kernel_h = shape.kernel_w = 1;
  shape.pad_top = shape.pad_left = 0;
  shape.in_w = 1 + random.below(64);
  shape.in_h = random.chance(75) ? 1 : 1 + random.below(4);
  shape.in_c = 1 + random.below(300);
  shape.out_c = 1 + random.below(80);
  shape.int4 = random.chance(30);
  shape.relu = random.chance(30);
  shape.zero_point = static_cast<int>(random.range(-20, 20));
  shape.in_layout = random.chance(70) ? Layout::kInterleaved : static_cast<Layout>(random.below(3));
  shape.out_layout = random.chance(70) ? Layout::kInterleaved : static_cast<Layout>(random.below(3));
  shape.unaligned = random.chance(30);
  shape.tile_h = std::min(shape.in_h, 1 + random.below(4));
  shape.tile_w = 1 + random.below(128 / shape.tile_h);
  return shape;
}

LayerShape random_pooled(Random& random) {
  LayerShape shape = random_convolution(random, true);
  shape.pool = 1 + random.below(3);
  shape.in_w = std::max(shape.in_w, 2u);
  shape.in_h = std::max(shape.in_h, 2u);
  const bool pool_x = shape.pool == kPool1x2 || shape.pool == kPool2x2;
  const bool pool_y = shape.pool == kPool2x1 || shape.pool == kPool2x2;
  if (pool_x && shape.tile_w % 2) shape.tile_w += shape.tile_w > 1 ? -1 : 1;
  if (pool_y && shape.tile_h % 2) shape.tile_h += shape.tile_h > 1 ? -1 : 1;
  while (shape.tile_w * shape.tile_h > 128 || !window_fits(shape)) {
    if (shape.tile_h > 2 || (!pool_y && shape.tile_h > 1)) shape.tile_h -= pool_y ? 2 : 1;
    else if (shape.tile_w > 2 || (!pool_x && shape.tile_w > 1)) shape.tile_w -= pool_x ? 2 : 1;
    else break;
  }
  return shape;
}

// a convolution that writes offset records, and a deformable layer behind a fence that reads them
std::vector<LayerShape> offset_chain(Random& random, bool record_limit) {
  LayerShape offsets;
  offsets.out_offsets = true;
  offsets.groups_log2 = random.below(3);
  offsets.out_c = 27u << offsets.groups_log2;
  offsets.in_c = 1 + random.below(48);
  offsets.int4 = random.chance(30);
  offsets.stride_h = offsets.stride_w = 1 + random.below(2);
  offsets.in_w = 5 + random.below(12);
  offsets.in_h = 4 + random.below(9);
  offsets.pad_value = static_cast<int8_t>(random.byte());
  offsets.in_layout = static_cast<Layout>(random.below(3));
  offsets.unaligned = random.chance(50);
  random_tile(random, offsets, record_limit ? 128u >> offsets.groups_log2 : 128u);

  LayerShape deformable = random_deformable(random);
  deformable.groups_log2 = offsets.groups_log2;
  const unsigned groups = 1u << deformable.groups_log2;
  deformable.in_c = 16 * groups * (1 + random.below(2));
  deformable.offset_src_mem = true;
  deformable.stride_h = deformable.stride_w = offsets.stride_h;
  deformable.dil_h = deformable.dil_w = 1;
  deformable.pad_top = deformable.pad_left = 1;
  deformable.in_w = offsets.in_w;
  deformable.in_h = offsets.in_h;
  deformable.fence = true;
  random_tile(random, deformable, 128 / groups);
  return {offsets, deformable};
}

AttentionShape random_attention(Random& random) {
  AttentionShape shape;
  shape.levels = 1 + random.below(4);
  shape.points = 1 + random.below(4);
  shape.head_size = 16 * (1 + random.below(4));
  shape.heads = 1 + random.below(shape.head_size == 16 ? 4 : 2);
  const bool windows = random.chance(40);
  for (unsigned level = 0; level < shape.levels; ++level) {
    LevelShape& entry = shape.level[level];
    entry = {1 + random.below(20), 1 + random.below(14)};
    if (!windows) continue;
    if (random.chance(25)) {
      entry.window_w = entry.window_h = 0;
      continue;
    }
    entry.window_w = 1 + random.below(entry.width);
    entry.window_h = 1 + random.below(entry.height);
    entry.window_x = random.below(entry.width - entry.window_w + 1);
    entry.window_y = random.below(entry.height - entry.window_h + 1);
  }
  shape.out_w = 1 + random.below(24);
  shape.out_h = 1 + random.below(3);
  shape.tile_w = 1 + random.below(std::min(largest_tile(shape.levels * shape.points), 40u));
  shape.offset_pixels = 1.0 + random.below(6);
  shape.weights = random.chance(50) ? AttentionWeights::kSoftmax : AttentionWeights::kRandom;
  shape.relu = random.chance(30);
  shape.zero_point = static_cast<int>(random.range(-20, 20));
  shape.unaligned = random.chance(50);
  shape.out_layout = static_cast<Layout>(random.below(3));
  return shape;
}

// an ROI layer: boxes inside the map or with their centres beyond it, windows that cover the
// box, a part of it, the whole map or nothing, and any w_r
RoiShape random_roi(Random& random) {
  RoiShape shape;
  shape.map_w = 2 + random.below(30);
  shape.map_h = 2 + random.below(20);
  shape.channels = 16 * (1 + random.below(4));
  shape.samples_log2 = random.below(3);
  shape.out_w = 1 + random.below(16);
  shape.out_h = 1 + random.below(6);
  shape.tile_h = random.chance(30) ? 0 : 1 + random.below(std::min(shape.out_h + 1, 128 / shape.out_w));
  shape.rois = 1 + random.below(5);
  shape.length_min = 1;
  shape.length_max = 1 + random.below(std::max(2u, shape.map_w));
  shape.height_min = 1;
  shape.height_max = 1 + random.below(std::max(2u, shape.map_h / 2));
  shape.angle_max = random.chance(50) ? 20 : 180;
  const double outside[] = {0, 0, 2, 20};
  shape.centre_outside = outside[random.below(4)];
  const RoiWindows windows[] = {RoiWindows::kBounding, RoiWindows::kHalf, RoiWindows::kEmpty, RoiWindows::kWholeMap};
  shape.windows = windows[random.below(4)];
  const RoiWidths widths[] = {RoiWidths::kFull, RoiWidths::kHalfLength, RoiWidths::kRandom};
  shape.widths = widths[random.below(3)];
  shape.roi_gap = random.chance(50) ? random.below(40) : 0;
  shape.relu = random.chance(30);
  shape.zero_point = static_cast<int>(random.range(-20, 20));
  shape.out_layout = static_cast<Layout>(random.below(3));
  shape.unaligned = random.chance(50);
  return shape;
}

// some ROIs of the layer with a window of another kind than the rest: empty, or a part of their own
void mix_windows(Session& session, const Descriptor& d) {
  Random& random = session.random;
  for (unsigned roi = 0; roi < d.rois; ++roi) {
    if (!random.chance(25)) continue;
    RoiRecord record = read_roi_record(session.expected, d, roi);
    if (record.window_empty() || random.chance(50)) {
      record.window_x = record.window_y = record.window_w = record.window_h = 0;
    } else {
      const RoiRecord whole = record;
      const unsigned left = random.below(whole.window_w);
      const unsigned top = random.below(whole.window_h);
      record.window_x = whole.window_x + left;
      record.window_y = whole.window_y + top;
      record.window_w = 1 + random.below(whole.window_w - left);
      record.window_h = 1 + random.below(whole.window_h - top);
    }
    session.stimulus.set_roi_record(d, roi, record);
  }
}

// one ROI of the layer far outside the map, with large steps, so nothing of it may wrap back in
void far_roi(Session& session, const Descriptor& d) {
  Random& random = session.random;
  RoiRecord record;
  const int64_t far = (random.chance(50) ? -16300 : 16300 + static_cast<int64_t>(d.in_w)) * 65536;
  record.p0_x = static_cast<int32_t>(random.chance(50) ? far : random.range(-16300 * 65536ll, 16300 * 65536ll));
  record.p0_y = static_cast<int32_t>(record.p0_x == far ? random.range(-16300 * 65536ll, 16300 * 65536ll) : far);
  record.u_x = static_cast<int32_t>(random.range(-2000000, 2000000));
  record.u_y = static_cast<int32_t>(random.range(-2000000, 2000000));
  record.v_x = static_cast<int32_t>(random.range(-2000000, 2000000));
  record.v_y = static_cast<int32_t>(random.range(-2000000, 2000000));
  record.width_bins = random.below(d.out_w + 1);
  session.stimulus.set_roi_record(d, random.below(d.rois), record);
}

// one item of a ring: a layer of the other modes, an attention layer or an ROI layer
struct Item {
  bool attention = false;
  bool roi = false;
  LayerShape shape;
  AttentionShape attention_shape;
  RoiShape roi_shape;
};

// one to three layers of a mode drawn at random
std::vector<Item> random_item(Random& random, bool record_limit) {
  std::vector<LayerShape> shapes;
  switch (random.below(9)) {
    case 0:
    case 1: shapes = {random_convolution(random, true)}; break;
    case 2: shapes = {random_depthwise(random)}; break;
    case 3: shapes = {random_deformable(random), random_deformable(random)}; break;
    case 4: shapes = {random_matmul(random)}; break;
    case 5: shapes = {random_pooled(random)}; break;
    case 6: shapes = offset_chain(random, record_limit); break;
    case 7: {
      Item item;
      item.roi = true;
      item.roi_shape = random_roi(random);
      return {item};
    }
    default: {
      Item item;
      item.attention = true;
      item.attention_shape = random_attention(random);
      return {item};
    }
  }
  std::vector<Item> items(shapes.size());
  for (size_t index = 0; index < shapes.size(); ++index) items[index].shape = shapes[index];
  return items;
}

AxiMemoryConfig random_memory(Random& random) {
  AxiMemoryConfig config;
  config.read_latency_min = 20 + random.below(120);
  config.read_latency_max = config.read_latency_min + random.below(300);
  config.write_latency_min = 20 + random.below(120);
  config.write_latency_max = config.write_latency_min + random.below(300);
  config.ar_ready_percent = 40 + random.below(61);
  config.aw_ready_percent = 40 + random.below(61);
  config.w_ready_percent = 40 + random.below(61);
  config.r_gap_percent = random.below(40);
  config.b_gap_percent = random.below(40);
  return config;
}

const char* mode_name(const Descriptor& d) {
  switch (d.mode()) {
    case Opcode::kConv: return d.out_offsets ? "offset output" : (d.pool != kPoolNone ? "pooled conv" : "conv");
    case Opcode::kDepthwise: return "depthwise";
    case Opcode::kDeformable: return "deformable";
    case Opcode::kMatmul: return "matmul";
    default: break;
  }
  return "unknown";
}

const char* weight_name(const Descriptor& d) {
  if (d.codebook == kCodebookIndex4) return "4-bit indices";
  if (d.codebook == kCodebookIndex2) return "2-bit indices";
  return d.wgt_int4 ? "INT4" : "INT8";
}

std::string describe(const Descriptor& d) {
  char text[240];
  std::snprintf(text, sizeof text, "%s %s k%ux%u s%u/%u d%u/%u in %ux%ux%u out %ux%ux%u tile %ux%u G %u%s%s%s%s",
                mode_name(d), weight_name(d), d.kernel_h, d.kernel_w, d.stride_h, d.stride_w, d.dil_h,
                d.dil_w, d.in_w, d.in_h, d.in_c, d.out_w, d.out_h, d.out_c, d.tile_w, d.tile_h, d.groups(),
                d.mode() == Opcode::kDeformable ? (d.offset_src_mem ? " memory offsets" : " fused offsets") : "",
                d.mask_en ? " mask" : "", d.fence ? " fence" : "", d.irq_en ? " irq" : "");
  return text;
}

// a layer of a ring and whether it is an attention layer
struct RingLayer {
  Descriptor d;
  bool attention = false;
};

// builds a ring of up to limit layers; a chained deformable layer takes its offsets from the
// record tensor of the layer before it. With with_roi set, the ring holds at least one ROI layer.
// A layer with INT8 weights becomes a codebook layer by draws of its own stream, so the other
// draws of a seed stay as they were before codebook layers were drawn.
std::vector<RingLayer> build_ring(Session& session, Random& codebook_random, unsigned items, unsigned limit,
                                  bool record_limit, bool with_roi) {
  std::vector<RingLayer> ring;
  const unsigned roi_item = with_roi ? session.random.below(items) : items;
  for (unsigned item = 0; item < items; ++item) {
    std::vector<Item> drawn = random_item(session.random, record_limit);
    if (item == roi_item && !(drawn.size() == 1 && drawn.front().roi)) {
      Item roi;
      roi.roi = true;
      roi.roi_shape = random_roi(session.random);
      drawn = {roi};
    }
    if (ring.size() + drawn.size() > limit) break;
    for (Item& entry : drawn) {
      RingLayer next;
      if (entry.roi) {
        entry.roi_shape.irq_en = session.random.chance(50);
        entry.roi_shape.fence = session.random.chance(20);
        next.d = session.stimulus.build_roi(entry.roi_shape);
        if (session.random.chance(50)) mix_windows(session, next.d);
        if (session.random.chance(10)) far_roi(session, next.d);
        ring.push_back(next);
        continue;
      }
      if (entry.attention) {
        entry.attention_shape.irq_en = session.random.chance(50);
        entry.attention_shape.fence = session.random.chance(20);
        next.attention = true;
        next.d = session.stimulus.build_attention(entry.attention_shape);
        ring.push_back(next);
        continue;
      }
      LayerShape& shape = entry.shape;
      shape.irq_en = session.random.chance(50);
      shape.fence = shape.fence || session.random.chance(20);
      if (!shape.int4 && codebook_random.chance(30))
        shape.codebook = codebook_random.chance(50) ? kCodebookIndex4 : kCodebookIndex2;
      next.d = session.build(shape);
      if (shape.mode == Opcode::kDeformable && !ring.empty() && !ring.back().attention && ring.back().d.out_offsets &&
          shape.offset_src_mem && shape.fence) {
        const Descriptor& source = ring.back().d;
        next.d.ofs_base = source.ofs_base;
        next.d.ofs_pixel_stride = source.ofs_pixel_stride;
        next.d.ofs_row_stride = source.ofs_row_stride;
      }
      ring.push_back(next);
    }
  }
  ring.back().d.irq_en = true;
  return ring;
}

bool submit_ring(Session& session, const std::vector<RingLayer>& ring, const char* label) {
  std::vector<DescriptorWords> words;
  for (const RingLayer& entry : ring) {
    words.push_back(encode(entry.d));
    if (entry.d.roi()) {
      session.log.note("%s, layer %zu: %s, %s", label, words.size() - 1,
                       describe_roi(session.expected, entry.d).c_str(),
                       describe_census(roi_census(session.expected, entry.d)).c_str());
    } else if (entry.attention) {
      session.log.note("%s, layer %zu: %s", label, words.size() - 1,
                       describe_attention(session.expected, entry.d).c_str());
      continue;
    }
    const ErrorCode code = validate(words.back());
    if (entry.d.roi()) {
      if (code != kErrNone) {
        session.log.error("%s: test built an invalid ROI descriptor (%s)", label, error_name(code));
        return false;
      }
      continue;
    }
    session.log.note("%s, layer %zu: %s", label, words.size() - 1, describe(entry.d).c_str());
    if (code != kErrNone) {
      session.log.error("%s: test built an invalid descriptor (%s)", label, error_name(code));
      return false;
    }
  }
  session.submit(words);
  return true;
}

void report_refusal(Session& session) {
  const uint32_t code = session.tb.read(reg::kErrCode);
  if (code != 0 && session.model.read(reg::kErrCode) != code)
    session.log.error("block refused descriptor %u with %s (0x%02x)", session.tb.read(reg::kErrIndex),
                      error_name(code), code);
}

// the model checks an attention layer's level table only when it runs it
void report_model_refusal(Session& session, const char* label) {
  const uint32_t code = session.model.read(reg::kErrCode);
  if (code != 0 && code != kErrAxiRead && code != kErrAxiWrite)
    session.log.error("%s: model refuses descriptor %u with %s (0x%02x), the test built it wrong", label,
                      session.model.read(reg::kErrIndex), error_name(code), code);
}

// a double-bit upset that was read halts the ring, which ERR_CLR then resumes
bool run_ring(Session& session, RandomUpsets& upsets, const std::vector<RingLayer>& ring, const char* label) {
  if (!submit_ring(session, ring, label) || !upsets.wait_idle()) return false;
  upsets.check(label);
  if (upsets.halted_by_double()) {
    if (!session.check("halted by an uncorrectable word")) return false;
    session.write(reg::kIntStatus, reg::kIntError);
    session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
    if (!session.wait_idle()) return false;
    session.model.clear_undefined();
  }
  report_refusal(session);
  report_model_refusal(session, label);
  return session.check(label);
}

void new_ring(Session& session) {
  session.write(reg::kCtrl, 0);
  const uint64_t base = session.allocate(kDescriptorBytes * 16, 128, 0, "descriptor ring");
  session.setup_ring(base, 4);
  session.write(reg::kCtrl, reg::kCtrlEnable);
}

// a byte that an attention layer certainly reads: of its level table, a window, a record, a
// reference point or its parameters, or one that it certainly writes. The level table is read
// ahead with its descriptor and its error recorded against the oldest descriptor not completed,
// so only the first layer of a ring takes a fault there.
void pick_attention_fault(Session& session, Random& random, const Descriptor& d, bool first, uint64_t* low,
                          bool* writes) {
  const LevelTable table = level_table(session.expected, d);
  std::vector<std::pair<uint64_t, bool>> candidates;
  if (first) candidates.push_back({d.level_table_base() + random.below(kLevelTableBytes), false});
  for (unsigned level = 0; level < d.levels; ++level) {
    const LevelEntry& entry = table[level];
    if (entry.window_empty()) continue;
    candidates.push_back({entry.pixel_address(entry.window_x + random.below(entry.window_w),
                                              entry.window_y + random.below(entry.window_h),
                                              random.below(d.channel_groups())) +
                              random.below(16),
                          false});
  }
  candidates.push_back(
      {d.record_address(random.below(d.queries()), random.below(d.heads), random.below(d.level_points())) +
           random.below(5),
       false});
  candidates.push_back({d.reference_address(random.below(d.queries())) + random.below(kReferenceBytes), false});
  candidates.push_back({d.par_base + kParameterBytes * random.below(d.out_c), false});
  const unsigned query = random.below(d.queries());
  candidates.push_back({d.out_base + uint64_t{query % d.out_w} * d.out_pixel_stride +
                            uint64_t{query / d.out_w} * d.out_row_stride +
                            uint64_t{random.below(d.channel_groups())} * d.out_group_stride + random.below(16),
                        true});
  const auto& [address, write] = candidates[random.below(static_cast<uint32_t>(candidates.size()))];
  *low = address;
  *writes = write;
}

// a byte that an ROI layer certainly reads or writes: of a record, a window, its parameters or an
// output element
void pick_roi_fault(Session& session, Random& random, const Descriptor& d, uint64_t* low, bool* writes) {
  std::vector<std::pair<uint64_t, bool>> candidates;
  const unsigned roi = random.below(d.rois);
  candidates.push_back({d.record_address(roi) + random.below(kRoiRecordBytes), false});
  const RoiRecord record = read_roi_record(session.expected, d, roi);
  if (!record.window_empty())
    candidates.push_back({d.in_base + 16ull * (record.window_x + random.below(record.window_w)) +
                              uint64_t{record.window_y + random.below(record.window_h)} * d.in_row_stride +
                              uint64_t{random.below(d.channel_groups())} * d.in_group_stride + random.below(16),
                          false});
  candidates.push_back({d.par_base + kParameterBytes * random.below(d.out_c), false});
  candidates.push_back({d.roi_output_address(roi, random.below(d.out_w), random.below(d.out_h),
                                             random.below(d.channel_groups())) +
                            random.below(16),
                        true});
  const auto& [address, write] = candidates[random.below(static_cast<uint32_t>(candidates.size()))];
  *low = address;
  *writes = write;
}

// a byte range of the layer that the model says the layer certainly reads (or writes)
bool pick_fault(Session& session, Random& random, const Descriptor& d, bool chained, bool first_of_ring,
                uint64_t* low, bool* writes) {
  const Layer layer(d, session.expected);
  std::vector<std::pair<uint64_t, bool>> candidates;
  const unsigned x = random.below(d.in_w);
  const unsigned y = random.below(d.in_h);
  const unsigned group = random.below((d.in_c + 15) / 16);
  if (!chained) {
    candidates.push_back({d.in_base + uint64_t{x} * d.in_pixel_stride + uint64_t{y} * d.in_row_stride +
                              uint64_t{group} * d.in_group_stride, false});
    const uint64_t output = d.out_offsets ? d.ofs_base : d.out_base;
    candidates.push_back({output, true});
  }
  candidates.push_back({d.wgt_base + uint64_t{d.block_bytes()} * random.below(d.taps()), false});
  candidates.push_back({d.par_base, false});
  // the codebook is read ahead with its descriptor, so only the first layer of a ring takes a fault there
  if (d.coded() && first_of_ring) candidates.push_back({d.codebook_base + random.below(kCodebookBytes), false});
  const unsigned first = random.below(static_cast<uint32_t>(candidates.size()));
  for (size_t index = 0; index < candidates.size(); ++index) {
    const auto& [address, write] = candidates[(first + index) % candidates.size()];
    if (write ? layer.writes(address, address + 1) : layer.reads(address, address + 1)) {
      *low = address;
      *writes = write;
      return true;
    }
  }
  return false;
}

// an AXI error on a fenced layer of the ring, then ERR_CLR reruns the ring from that layer
bool run_with_error(Session& session, RandomUpsets& upsets, Random& random, std::vector<RingLayer>& ring,
                    const char* label) {
  const unsigned faulty = random.below(static_cast<uint32_t>(ring.size()));
  Descriptor& d = ring[faulty].d;
  const bool chained = faulty > 0 && !ring[faulty - 1].attention && ring[faulty - 1].d.out_offsets &&
                       d.mode() == Opcode::kDeformable && d.offset_src_mem;
  d.fence = true;
  uint64_t low = 0;
  bool writes = false;
  if (d.roi()) {
    pick_roi_fault(session, random, d, &low, &writes);
  } else if (ring[faulty].attention) {
    pick_attention_fault(session, random, d, faulty == 0, &low, &writes);
  } else if (!pick_fault(session, random, d, chained, faulty == 0, &low, &writes)) {
    session.log.note("%s: no byte of layer %u is certainly read, the ring runs without a fault", label, faulty);
    return run_ring(session, upsets, ring, label);
  }
  const AxiResponse response = random.chance(50) ? kAxiSlverr : kAxiDecerr;
  session.log.note("%s: %s on the %s of 0x%010" PRIx64 " in layer %u", label,
                   response == kAxiSlverr ? "SLVERR" : "DECERR", writes ? "write" : "read", low, faulty);
  session.tb.axi.add_error_range(low, low + 1, !writes, writes, response);
  session.model.add_error_range(low, low + 1, !writes, writes);
  if (!submit_ring(session, ring, label) || !upsets.wait_idle()) return false;
  report_refusal(session);
  upsets.check(label);
  if (!session.check("after the error")) return false;
  if (!session.tb.axi.idle()) session.log.error("%s: memory still has transactions after the drain", label);
  const uint32_t expected_code = writes ? kErrAxiWrite : kErrAxiRead;
  if (session.model.read(reg::kErrCode) != expected_code)
    session.log.error("%s: model records 0x%02x, the fault was not taken", label, session.model.read(reg::kErrCode));

  session.tb.axi.clear_error_ranges();
  session.model.clear_error_ranges();
  session.write(reg::kIntStatus, reg::kIntError);
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  if (!session.wait_idle()) return false;
  report_refusal(session);
  session.model.clear_undefined();
  return session.check("rerun after the error");
}

// an abort at a random point of a random layer; the model then runs the layers the block completed
bool run_with_abort(Session& session, RandomUpsets& upsets, Random& random, const std::vector<RingLayer>& ring,
                    const char* label) {
  const unsigned target = random.below(static_cast<uint32_t>(ring.size()));
  const uint64_t delay = random.below(4000);
  session.model.set_auto_run(false);
  const unsigned start_head = session.model.head();
  if (!submit_ring(session, ring, label)) return false;
  const uint64_t start = session.tb.cycle();
  while (!session.tb.halted() && session.tb.cycle() - start < 2000000) {
    session.tb.step(32);
    upsets.poll();
    const unsigned done = (session.tb.read(reg::kRingHead) + session.model.entries() - start_head) %
                          session.model.entries();
    if (done >= target || !(session.tb.read(reg::kStatus) & reg::kStatusBusy)) break;
  }
  session.tb.step(delay);
  session.log.note("%s: abort %" PRIu64 " cycles after layer %u became the oldest", label, delay, target);
  session.tb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  if (!session.wait_idle()) return false;
  if (!session.tb.axi.idle()) session.log.error("%s: memory still has transactions after the abort", label);

  // the bins of the layers the block completed have left already, so the model's catch-up adds
  // none for the sampler monitor to wait for
  const unsigned head = session.tb.read(reg::kRingHead);
  session.model.run((head + session.model.entries() - session.model.head()) % session.model.entries());
  SamplerMonitor::instance().forget_roi();
  session.model.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.model.set_auto_run(true);
  report_refusal(session);
  upsets.check(label);
  if (!session.check("after the abort")) return false;
  if (!(session.tb.read(reg::kIntStatus) & reg::kIntAborted)) session.log.error("%s: INT_STATUS.ABORTED not set", label);
  session.write(reg::kIntStatus, reg::kIntAborted);
  return true;
}

enum class Fault { kNone, kError, kAbort };

// rings of random layers on a random memory; one ring of the seed may take a fault
void random_regression(TestContext& context, unsigned rings) {
  Random draw(context.options.seed * 0x9e3779b97f4a7c15ull + 3);
  const AxiMemoryConfig memory = random_memory(draw);
  Fault fault = static_cast<Fault>(draw.below(3));
  // diagnosis only: offset-output tiles of at most 128 records, as deformable tiles are
  const bool record_limit = context.plusarg_number("random_record_limit", 0) != 0;
  const std::string forced = context.plusarg("random_fault");
  if (forced == "none") fault = Fault::kNone;
  if (forced == "error") fault = Fault::kError;
  if (forced == "abort") fault = Fault::kAbort;
  const unsigned faulty_ring = draw.below(rings > 1 ? rings - 1 : 1);
  Random fault_random = draw.fork(1);
  Random codebook_random = draw.fork(2);
  Random upset_random = draw.fork(3);
  Session session(context, &memory);
  context.log.note("memory: read latency %u to %u, write latency %u to %u, ready AR %u%% AW %u%% W %u%%, gaps R %u%% "
                   "B %u%%",
                   memory.read_latency_min, memory.read_latency_max, memory.write_latency_min,
                   memory.write_latency_max, memory.ar_ready_percent, memory.aw_ready_percent,
                   memory.w_ready_percent, memory.r_gap_percent, memory.b_gap_percent);
  session.start(4);
  // single-bit upsets in every ring, and a double-bit upset in one ring without a fault in half the seeds
  RandomUpsets upsets(session, upset_random);
  const unsigned double_ring = upset_random.below(2 * rings);
  for (unsigned index = 0; index < rings && !context.log.failed(); ++index) {
    std::vector<RingLayer> ring =
        build_ring(session, codebook_random, 2 + session.random.below(3), 8, record_limit, index == 0);
    char label[64];
    std::snprintf(label, sizeof label, "ring %u", index);
    bool good = false;
    const bool faulty = fault != Fault::kNone && index == faulty_ring;
    // the double goes into the first weight word of the ring's first layer with weights
    WordTarget weights;
    bool weighted = false;
    for (const RingLayer& layer : ring)
      if (!weighted && !layer.attention && !layer.d.roi()) {
        weights = first_weight_target(session, layer.d);
        weighted = true;
      }
    upsets.arm(!faulty && index == double_ring, weighted ? &weights : nullptr);
    if (fault == Fault::kError && faulty) good = run_with_error(session, upsets, fault_random, ring, label);
    else if (fault == Fault::kAbort && faulty) good = run_with_abort(session, upsets, fault_random, ring, label);
    else good = run_ring(session, upsets, ring, label);
    if (!good) return;
    // the fault draws have a stream of their own, so a seed builds the same layers with any fault
    if (index == faulty_ring) new_ring(session);
  }
}

// a list of seeds, each in a context of its own, so a failing seed reruns with +test=random_rings +seed=N
void over_seeds(TestContext& context, const std::vector<uint64_t>& seeds, unsigned rings) {
  std::vector<uint64_t> failed;
  for (uint64_t seed : seeds) {
    TestContext one;
    one.options = context.options;
    one.options.name = "random_rings";
    one.options.seed = seed;
    SamplerMonitor::instance().begin(&one.log);
    random_regression(one, rings);
    SamplerMonitor::instance().begin(&context.log);
    context.log.note("random_rings seed %" PRIu64 ": %s%s", seed, one.log.failed() ? "FAIL " : "pass",
                     one.log.failed() ? one.log.first_error().c_str() : "");
    if (one.log.failed()) failed.push_back(seed);
  }
  std::string list;
  for (uint64_t seed : failed) list += " " + std::to_string(seed);
  context.log.note("random_rings: %zu of %zu seeds passed", seeds.size() - failed.size(), seeds.size());
  if (!failed.empty()) context.log.error("random_rings: seeds failed:%s", list.c_str());
}

}  // namespace

// one seed, from +seed or the name
KB_TEST(random_rings, "random") { random_regression(context, 3); }

// the CI seeds, one test each, so a failing seed is named on its own
KB_TEST(random_rings_ci_1, "ci") { over_seeds(context, {1}, 3); }
KB_TEST(random_rings_ci_2, "ci") { over_seeds(context, {2}, 3); }
KB_TEST(random_rings_ci_5, "ci") { over_seeds(context, {5}, 3); }
KB_TEST(random_rings_ci_10, "ci") { over_seeds(context, {10}, 3); }

// +random_first and +random_seeds choose the seeds
KB_TEST(random_rings_long, "long") {
  const uint64_t first = context.plusarg_number("random_first", 1000);
  const uint64_t count = context.plusarg_number("random_seeds", 40);
  std::vector<uint64_t> seeds;
  for (uint64_t seed = first; seed < first + count; ++seed) seeds.push_back(seed);
  over_seeds(context, seeds, 3);
}
