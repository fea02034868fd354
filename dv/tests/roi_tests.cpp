#include <cinttypes>
#include <filesystem>

#include "common.h"
#include "roi_layers.h"
#include "sampler_monitor.h"

using namespace kb;

namespace {

constexpr int32_t kPixel = 65536;

// one channel group, three ROIs of 8 x 2 bins on a 20 x 12 map
RoiShape small_roi(unsigned samples_log2 = 1) {
  RoiShape shape;
  shape.samples_log2 = samples_log2;
  shape.map_w = 20;
  shape.map_h = 12;
  shape.channels = 16;
  shape.out_w = 8;
  shape.out_h = 2;
  shape.rois = 3;
  shape.length_min = 5;
  shape.length_max = 12;
  shape.height_min = 2;
  shape.height_max = 5;
  return shape;
}

// a record for the box, with its bounding window or none
RoiRecord boxed(const Descriptor& d, const RoiBox& box, unsigned width_bins, bool window = true) {
  RoiRecord record = box_record(d, box, width_bins);
  if (window) bounding_window(d, record, 1);
  return record;
}

void set_records(Session& session, const Descriptor& d, const std::vector<RoiRecord>& records) {
  for (unsigned r = 0; r < records.size() && r < d.rois; ++r) session.stimulus.set_roi_record(d, r, records[r]);
}

// the census line of a layer, with an error when a case the test is built for is missing
RoiCensus expect_census(Session& session, const Descriptor& d, const char* label) {
  const RoiCensus census = roi_census(session.expected, d);
  session.log.note("%s: %s", label, describe_census(census).c_str());
  return census;
}

// the layer's inputs and the block's output for the double-precision check of check_roi.py
void dump_for_accuracy(TestContext& context, Session& session, const Descriptor& d, const char* tag) {
  const std::string directory = context.plusarg("attention_out");
  if (directory.empty()) return;
  std::error_code ignored;
  std::filesystem::create_directories(directory, ignored);
  const std::string prefix = directory + "/roi_target_" + tag + "_" + std::to_string(context.options.seed) + "_";
  if (!dump_block_roi(prefix, session, d)) context.log.error("%s: cannot write the layer under %s", tag, prefix.c_str());
}

LayerShape deformable_layer() {
  LayerShape shape;
  shape.mode = Opcode::kDeformable;
  shape.in_w = 10;
  shape.in_h = 7;
  shape.in_c = 16;
  shape.out_c = 32;
  shape.offset_src_mem = true;
  shape.mask_en = true;
  shape.tile_w = 8;
  shape.tile_h = 4;
  shape.margin = 2;
  shape.offset_pixels = 2;
  return shape;
}

AttentionShape small_attention(unsigned levels, unsigned points) {
  AttentionShape shape;
  shape.levels = levels;
  shape.points = points;
  shape.head_size = 16;
  shape.heads = 1;
  shape.out_w = 10;
  shape.tile_w = 4;
  shape.level[0] = {9, 7};
  shape.level[1] = {5, 4};
  shape.level[2] = {3, 3};
  shape.level[3] = {2, 1};
  return shape;
}

}  // namespace

// s = 1, 2 and 4 in one ring, with rotated boxes and every ROI's window its bounding rectangle
KB_TEST(roi_samples_per_bin, "ci roi sampler") {
  Session session(context);
  session.start(4);
  std::vector<Descriptor> ring;
  for (unsigned samples_log2 = 0; samples_log2 < 3; ++samples_log2) {
    RoiShape shape = small_roi(samples_log2);
    shape.angle_max = 45;
    ring.push_back(session.stimulus.build_roi(shape));
  }
  run_roi_ring(session, ring, "samples per bin");
}

// out_w 128 with tile_h 1, out_h 32 in one tile, and a last tile shorter than tile_h
KB_TEST(roi_out_limits, "ci roi") {
  Session session(context);
  session.start(4);
  RoiShape wide = small_roi(0);
  wide.rois = 1;
  wide.out_w = 128;
  wide.out_h = 2;
  wide.tile_h = 1;
  wide.length_min = wide.length_max = 18;
  RoiShape tall = small_roi(1);
  tall.rois = 2;
  tall.out_w = 4;
  tall.out_h = 32;
  tall.tile_h = 32;
  tall.angle_max = 90;
  RoiShape ragged = small_roi(1);
  ragged.out_w = 5;
  ragged.out_h = 7;
  ragged.tile_h = 3;
  run_roi_ring(session,
               {session.stimulus.build_roi(wide), session.stimulus.build_roi(tall), session.stimulus.build_roi(ragged)},
               "bin grid limits");
}

// w_r of 0, 1, out_w and between, so bins past w_r are single steps beside sampled bins
KB_TEST(roi_widths, "ci roi") {
  Session session(context);
  session.start(4);
  RoiShape shape = small_roi(2);
  shape.rois = 5;
  shape.relu = true;
  shape.zero_point = -9;
  const Descriptor d = session.stimulus.build_roi(shape);
  const unsigned widths[] = {0, 1, d.out_w, 3, d.out_w - 1};
  for (unsigned r = 0; r < d.rois; ++r) {
    const RoiBox box{9.5, 5.0 + 0.3 * r, 10, 4, 7.0 * r};
    session.stimulus.set_roi_record(d, r, boxed(d, box, widths[r]));
  }
  const RoiCensus census = expect_census(session, d, "widths");
  if (census.width_zero != 1 || census.width_full != 1) session.log.error("widths: w_r 0 and out_w are not both drawn");
  run_roi_ring(session, {d}, "widths");
}

// boxes at 0, 90 and 180 degrees and at angles whose steps are negative on both axes
KB_TEST(roi_angles, "ci roi sampler") {
  Session session(context);
  session.start(4);
  RoiShape shape = small_roi(1);
  shape.map_w = 24;
  shape.map_h = 20;
  shape.rois = 6;
  shape.out_w = 6;
  shape.out_h = 3;
  const Descriptor d = session.stimulus.build_roi(shape);
  const double angles[] = {0, 90, 180, -90, 135, -160};
  for (unsigned r = 0; r < d.rois; ++r)
    session.stimulus.set_roi_record(d, r, boxed(d, RoiBox{11.3, 9.7, 12, 5, angles[r]}, d.out_w));
  run_roi_ring(session, {d}, "angles");
}

// samples through -1, across [-1, 0] and [size - 1, size], exactly at -1 and at size, and just
// beyond, on each side; a zero fraction at x = W - 1; far outside each side and steps at the ends
// of their range; every other window empty
KB_TEST(roi_borders, "ci roi sampler") {
  Session session(context);
  session.start(4);
  RoiShape shape = small_roi(1);
  shape.map_w = 23;
  shape.map_h = 14;
  shape.channels = 32;
  shape.out_w = 8;
  shape.out_h = 3;
  shape.rois = kBorderRecords;
  const Descriptor d = session.stimulus.build_roi(shape);
  set_records(session, d, border_records(d, 0xaaaaa));
  const RoiCensus census = expect_census(session, d, "borders");
  for (unsigned side = 0; side < 4; ++side)
    if (census.border[side] == 0) session.log.error("borders: no sample moved by the border rule on side %u", side);
  if (census.border_limit == 0 || census.just_beyond == 0 || census.far == 0)
    session.log.error("borders: a border case is missing");
  run_roi_ring(session, {d}, "borders");
}

// ROIs partly outside, wholly outside and far outside the map on every side, among them the
// record of P0 = (-16,300, 40) on a 160 x 96 map with an empty window
KB_TEST(roi_outside, "ci roi") {
  Session session(context);
  session.start(4);
  RoiShape shape = small_roi(1);
  shape.map_w = 160;
  shape.map_h = 96;
  shape.rois = 9;
  shape.out_w = 4;
  shape.out_h = 2;
  const Descriptor d = session.stimulus.build_roi(shape);
  RoiRecord review = box_record(d, RoiBox{0, 0, 8, 4, 0}, d.out_w);
  review.p0_x = -16300 * kPixel;
  review.p0_y = 40 * kPixel;
  const RoiBox partly[] = {{-1.5, 30, 8, 4, 10}, {159.5, 50, 9, 5, -30}, {70, -1.2, 8, 3, 80}, {20, 96.4, 10, 4, 170}};
  std::vector<RoiRecord> records = {review};
  for (const RoiBox& box : partly) records.push_back(boxed(d, box, d.out_w));
  const RoiBox wholly[] = {{-10, 40, 6, 3, 0}, {175, 40, 6, 3, 45}, {80, -9, 6, 3, 90}, {80, 104, 6, 3, 0}};
  for (const RoiBox& box : wholly) records.push_back(boxed(d, box, d.out_w));
  set_records(session, d, records);

  // far outside each side and steps of the largest magnitude, from the border records
  shape.rois = 6;
  const Descriptor far = session.stimulus.build_roi(shape);
  const std::vector<RoiRecord> border = border_records(far);
  set_records(session, far, {border[10], border[11], border[12], border[13], border[18], border[19]});
  const RoiCensus census = expect_census(session, d, "outside");
  if (census.outside == 0) session.log.error("outside: no sample wholly outside");
  run_roi_ring(session, {d, far}, "outside");
}

// windows smaller than their ROIs send samples to the gather buffer, and empty windows leave
// whole ROIs to line reads
KB_TEST(roi_window_misses, "ci roi sampler") {
  Session session(context);
  session.start(4);
  RoiShape half = small_roi(1);
  half.channels = 32;
  half.rois = 4;
  half.windows = RoiWindows::kHalf;
  half.unaligned = true;
  RoiShape empty = small_roi(2);
  empty.rois = 2;
  empty.windows = RoiWindows::kEmpty;
  const Descriptor first = session.stimulus.build_roi(half);
  const Descriptor second = session.stimulus.build_roi(empty);
  if (expect_census(session, first, "half windows").misses == 0) session.log.error("half windows: no sample misses");
  if (expect_census(session, second, "empty windows").empty_windows != 2)
    session.log.error("empty windows: the windows are not empty");
  run_roi_ring(session, {first, second}, "window misses");
}

// every window empty and a long memory latency, so every sample waits for its lines and the 32
// gather slots fill
KB_TEST(roi_gather_slots_full, "ci roi sampler") {
  AxiMemoryConfig config;
  config.read_latency_min = 300;
  config.read_latency_max = 400;
  Session session(context, &config);
  session.start(4);
  RoiShape shape = small_roi(1);
  shape.rois = 2;
  shape.out_w = 10;
  shape.out_h = 3;
  shape.windows = RoiWindows::kEmpty;
  run_roi_ring(session, {session.stimulus.build_roi(shape)}, "gather slots");
}

// C = 64 with windows whose four groups fit one buffer and windows that load group by group, then
// C = 16 and C = 256
KB_TEST(roi_channels, "ci roi") {
  Session session(context);
  session.start(4);
  RoiShape four = small_roi(1);
  four.map_w = 70;
  four.map_h = 40;
  four.channels = 64;
  four.rois = 4;
  four.out_w = 6;
  four.out_h = 2;
  const Descriptor mixed = session.stimulus.build_roi(four);
  std::vector<RoiRecord> records;
  records.push_back(boxed(mixed, RoiBox{10, 10, 12, 4, 10}, 6));
  records.push_back(boxed(mixed, RoiBox{35, 20, 60, 8, 20}, 6));
  records.push_back(boxed(mixed, RoiBox{50, 30, 8, 3, -15}, 6));
  records.push_back(boxed(mixed, RoiBox{35, 18, 66, 30, 30}, 6));
  set_records(session, mixed, records);
  const RoiCensus census = expect_census(session, mixed, "C 64");
  if (census.one_load == 0 || census.group_by_group == 0)
    session.log.error("C 64: the windows do not take both loads (%u in one, %u group by group)", census.one_load,
                      census.group_by_group);

  RoiShape narrow = small_roi(1);
  narrow.channels = 16;
  RoiShape widest = small_roi(0);
  widest.channels = 256;
  widest.map_w = 12;
  widest.map_h = 8;
  widest.rois = 2;
  widest.out_w = 4;
  run_roi_ring(session, {mixed, session.stimulus.build_roi(narrow), session.stimulus.build_roi(widest)}, "channels");
}

// one ROI, and the most ROIs of a layer on a small grid
KB_TEST(roi_count_one, "ci roi") {
  Session session(context);
  session.start(4);
  RoiShape shape = small_roi(1);
  shape.rois = 1;
  run_roi_ring(session, {session.stimulus.build_roi(shape)}, "one ROI");
}

KB_TEST(roi_count_most, "long roi") {
  Session session(context);
  session.start(4);
  RoiShape shape = small_roi(0);
  shape.rois = kMaxRois;
  shape.out_w = 3;
  shape.out_h = 2;
  shape.length_min = 2;
  shape.length_max = 6;
  shape.widths = RoiWidths::kRandom;
  shape.centre_outside = 2;
  run_roi_ring(session, {session.stimulus.build_roi(shape)}, "1,024 ROIs");
}

// two ROI descriptors back to back without a fence, on different maps and bin grids
KB_TEST(roi_back_to_back, "ci roi") {
  Session session(context);
  session.start(4);
  RoiShape first = small_roi(1);
  first.rois = 2;
  RoiShape second = small_roi(2);
  second.map_w = 15;
  second.map_h = 17;
  second.channels = 32;
  second.rois = 3;
  second.out_w = 5;
  second.out_h = 3;
  second.windows = RoiWindows::kHalf;
  Descriptor later = session.stimulus.build_roi(second);
  later.fence = false;
  run_roi_ring(session, {session.stimulus.build_roi(first), later}, "back to back");
}

// ROI alignment before and after attention, deformable, convolution, depthwise and
// matrix-multiply layers
KB_TEST(roi_mixed_ring, "ci roi") {
  Session session(context);
  session.start(4);
  LayerShape convolution;
  convolution.in_w = 9;
  convolution.in_h = 6;
  LayerShape depthwise;
  depthwise.mode = Opcode::kDepthwise;
  depthwise.in_c = 32;
  depthwise.out_c = 32;
  LayerShape matmul;
  matmul.mode = Opcode::kMatmul;
  matmul.kernel_h = matmul.kernel_w = 1;
  matmul.pad_top = matmul.pad_left = 0;
  matmul.in_w = 20;
  matmul.in_h = 1;
  matmul.in_c = 64;
  matmul.out_c = 48;
  matmul.in_layout = Layout::kInterleaved;
  matmul.tile_w = 16;
  matmul.tile_h = 1;
  RoiShape roi = small_roi(1);
  roi.rois = 2;
  std::vector<Descriptor> ring;
  ring.push_back(session.stimulus.build_roi(roi));
  ring.push_back(session.stimulus.build_attention(small_attention(2, 2)));
  ring.push_back(session.stimulus.build_roi(roi));
  ring.push_back(session.build(deformable_layer()));
  ring.push_back(session.stimulus.build_roi(small_roi(2)));
  ring.push_back(session.build(convolution));
  ring.push_back(session.stimulus.build_roi(small_roi(0)));
  ring.push_back(session.build(depthwise));
  ring.push_back(session.stimulus.build_roi(roi));
  ring.push_back(session.build(matmul));
  ring.push_back(session.stimulus.build_roi(roi));
  run_roi_ring(session, ring, "mixed ring");
}

// a layer with misses and every border case, with unit parameters so that the output is the bin
// value, for the double-precision check
KB_TEST(roi_accuracy, "ci roi sampler") {
  Session session(context);
  session.start(4);
  RoiShape shape = small_roi(1);
  shape.map_w = 21;
  shape.map_h = 13;
  shape.out_w = 8;
  shape.out_h = 3;
  shape.rois = kBorderRecords + 4;
  shape.angle_max = 30;
  shape.windows = RoiWindows::kHalf;
  const Descriptor d = session.stimulus.build_roi(shape);
  session.stimulus.uniform_parameters(d.par_base, d.out_c, 0, 1, 0);
  set_records(session, d, border_records(d, 0x33333));
  const RoiCensus census = expect_census(session, d, "accuracy");
  if (census.misses == 0 || census.empty_windows == 0) session.log.error("accuracy: no misses or no empty window");
  if (!run_roi_ring(session, {d}, "accuracy")) return;
  dump_for_accuracy(context, session, d, "borders");
}

namespace {

struct RoiRuleCase {
  const char* name;
  ErrorCode code;
  void (*descriptor)(Descriptor&);
  void (*words)(DescriptorWords&);
};

void no_words(DescriptorWords&) {}

// a legal layer, then one broken field per case; the cases that break two fields check the order
const RoiRuleCase kRoiRuleCases[] = {
    {"opcode 6", kErrOpcode, [](Descriptor& d) { d.opcode = 6; }, no_words},
    {"word 7 bit 2", kErrReserved, [](Descriptor&) {}, [](DescriptorWords& w) { w[7] |= 1u << 2; }},
    {"word 7 bit 27", kErrReserved, [](Descriptor&) {}, [](DescriptorWords& w) { w[7] |= 1u << 27; }},
    {"word 19 bit 8", kErrReserved, [](Descriptor&) {}, [](DescriptorWords& w) { w[19] |= 1u << 8; }},
    {"word 30", kErrReserved, [](Descriptor& d) { d.pool = kPool2x2; }, [](DescriptorWords& w) { w[30] = 1; }},
    {"int4", kErrRoiField, [](Descriptor& d) { d.wgt_int4 = true; }, no_words},
    {"mask", kErrRoiField, [](Descriptor& d) { d.mask_en = true; }, no_words},
    {"offsets from memory", kErrRoiField, [](Descriptor& d) { d.offset_src_mem = true; }, no_words},
    {"offset groups 3", kErrRoiField, [](Descriptor& d) { d.offset_groups_log2 = 3; }, no_words},
    {"pool", kErrRoiField, [](Descriptor& d) { d.pool = kPool1x2; }, no_words},
    {"offset output", kErrRoiField, [](Descriptor& d) { d.out_offsets = true; }, no_words},
    {"pad value", kErrRoiField, [](Descriptor& d) { d.pad_value = 3; }, no_words},
    {"geom", kErrRoiField, [](Descriptor& d) { d.margin = 1; }, no_words},
    {"tile_w", kErrRoiField, [](Descriptor& d) { d.tile_w = 1; }, no_words},
    {"wgt_base", kErrRoiField, [](Descriptor& d) { d.wgt_base = 32; }, no_words},
    {"wgt_base high", kErrRoiField, [](Descriptor& d) { d.wgt_base = 1ull << 32; }, no_words},
    {"ofs_row_stride", kErrRoiField, [](Descriptor& d) { d.ofs_row_stride = 16; }, no_words},
    {"ofs_wgt_base", kErrRoiField, [](Descriptor& d) { d.ofs_wgt_base = 4; }, no_words},
    {"ofs_wgt_base high", kErrRoiField, [](Descriptor& d) { d.ofs_wgt_base = 1ull << 33; }, no_words},
    {"ofs_par_base", kErrRoiField, [](Descriptor& d) { d.ofs_par_base = 16; }, no_words},
    {"ofs_par_base high", kErrRoiField, [](Descriptor& d) { d.ofs_par_base = 1ull << 39; }, no_words},
    {"field before shape", kErrRoiField, [](Descriptor& d) { d.relu = true; d.pool = kPool2x1; d.rois = 0; }, no_words},
    {"samples 3", kErrRoiShape, [](Descriptor& d) { d.samples_log2 = 3; }, no_words},
    {"R 0", kErrRoiShape, [](Descriptor& d) { d.rois = 0; }, no_words},
    {"R 1025", kErrRoiShape, [](Descriptor& d) { d.rois = 1025; }, no_words},
    {"out_w 129", kErrRoiShape, [](Descriptor& d) { d.out_w = 129; d.tile_h = 0; }, no_words},
    {"out_h 33", kErrRoiShape, [](Descriptor& d) { d.out_h = 33; }, no_words},
    {"C 24", kErrRoiShape, [](Descriptor& d) { d.in_c = d.out_c = 24; }, no_words},
    {"C 272", kErrRoiShape, [](Descriptor& d) { d.in_c = d.out_c = 272; }, no_words},
    {"out_c", kErrRoiShape, [](Descriptor& d) { d.out_c = 48; }, no_words},
    {"out_c 0", kErrRoiShape, [](Descriptor& d) { d.out_c = 0; }, no_words},
    {"in_c 0", kErrRoiShape, [](Descriptor& d) { d.in_c = 0; }, no_words},
    {"shape before size", kErrRoiShape, [](Descriptor& d) { d.rois = 2000; d.out_w = 0; }, no_words},
    {"C 0", kErrSize, [](Descriptor& d) { d.in_c = d.out_c = 0; }, no_words},
    {"out_w 0", kErrSize, [](Descriptor& d) { d.out_w = 0; }, no_words},
    {"out_h 0", kErrSize, [](Descriptor& d) { d.out_h = 0; }, no_words},
    {"W 0", kErrSize, [](Descriptor& d) { d.in_w = 0; }, no_words},
    {"H 0", kErrSize, [](Descriptor& d) { d.in_h = 0; }, no_words},
    {"size before tile", kErrSize, [](Descriptor& d) { d.in_h = 0; d.tile_h = 0; }, no_words},
    {"tile_h 0", kErrTileShape, [](Descriptor& d) { d.tile_h = 0; }, no_words},
    {"tile above 128", kErrTileShape, [](Descriptor& d) { d.out_w = 43; d.tile_h = 3; }, no_words},
    {"clip", kErrClip, [](Descriptor& d) { d.clip_min = 1; d.clip_max = 0; }, no_words},
    {"par_base", kErrAlign, [](Descriptor& d) { d.par_base += 8; }, no_words},
    {"ROI table base", kErrAlign, [](Descriptor& d) { d.ofs_base += 16; }, no_words},
    {"align before layout", kErrAlign, [](Descriptor& d) { d.ofs_base += 16; d.in_pixel_stride = 32; }, no_words},
    {"pixel stride", kErrRoiLayout, [](Descriptor& d) { d.in_pixel_stride = 32; }, no_words},
    {"map base", kErrRoiLayout, [](Descriptor& d) { d.in_base += 8; }, no_words},
    {"row stride", kErrRoiLayout, [](Descriptor& d) { d.in_row_stride += 4; }, no_words},
    {"group stride", kErrRoiLayout, [](Descriptor& d) { d.in_group_stride += 1; }, no_words},
};

}  // namespace

// the model's validity rules for ROI layers, one broken field at a time in the order of the
// specification, the legal corners of each range, the record rules and the record error; no RTL
KB_TEST(roi_model_rules, "ci roi") {
  Memory memory;
  Random random(context.options.seed);
  Stimulus stimulus(random, {&memory});
  RoiShape shape = small_roi(1);
  shape.channels = 32;
  const Descriptor legal = stimulus.build_roi(shape);
  if (validate(encode(legal)) != kErrNone) context.log.error("rules: the legal layer is refused");

  // limits that are legal, and fields of other modes that opcode 5 leaves alone
  auto legal_case = [&](const char* name, void (*edit)(Descriptor&)) {
    Descriptor d = legal;
    edit(d);
    const ErrorCode code = validate(encode(d));
    if (code != kErrNone) context.log.error("rules: %s gave %s, expected none", name, error_name(code));
  };
  legal_case("s 4, R 1024, out_h 32", [](Descriptor& d) { d.samples_log2 = 2; d.rois = 1024; d.out_h = 32; });
  legal_case("out_w 128, tile_h 1", [](Descriptor& d) { d.out_w = 128; d.tile_h = 1; });
  legal_case("tile_h above out_h", [](Descriptor& d) { d.out_w = 1; d.out_h = 3; d.tile_h = 128; });
  legal_case("C 256, W and H 4095", [](Descriptor& d) { d.in_c = d.out_c = 256; d.in_w = d.in_h = 4095; });
  legal_case("roi_stride odd, relu, fence", [](Descriptor& d) { d.ofs_pixel_stride = 7; d.relu = d.fence = true; });

  for (const RoiRuleCase& rule : kRoiRuleCases) {
    Descriptor d = legal;
    rule.descriptor(d);
    DescriptorWords words = encode(d);
    rule.words(words);
    const ErrorCode code = validate(words);
    if (code != rule.code)
      context.log.error("rules: %s gave %s, expected %s", rule.name, error_name(code), error_name(rule.code));
  }

  // record rules
  RoiRecord base = box_record(legal, RoiBox{8, 5, 6, 3, 0}, legal.out_w);
  base.window_x = 2;
  base.window_y = 1;
  base.window_w = 18;
  base.window_h = 11;
  struct RecordCase {
    const char* name;
    bool valid;
    void (*edit)(RoiRecord&);
  };
  const RecordCase record_cases[] = {
      {"legal", true, [](RoiRecord&) {}},
      {"reserved", false, [](RoiRecord& r) { r.reserved = 0x80; }},
      {"w_r 0", true, [](RoiRecord& r) { r.width_bins = 0; }},
      {"w_r above out_w", false, [](RoiRecord& r) { r.width_bins = 9; }},
      {"window to the right edge", true, [](RoiRecord& r) { r.window_w = 18; r.window_x = 2; }},
      {"window past W", false, [](RoiRecord& r) { r.window_x = 3; }},
      {"window past H", false, [](RoiRecord& r) { r.window_y = 2; }},
      {"empty window", true, [](RoiRecord& r) { r.window_x = r.window_y = r.window_w = r.window_h = 0; }},
      {"empty window with origin", false, [](RoiRecord& r) { r.window_w = 0; r.window_h = 0; }},
      {"empty window with height", false, [](RoiRecord& r) { r.window_x = r.window_y = r.window_w = 0; }},
  };
  for (const RecordCase& rule : record_cases) {
    RoiRecord record = base;
    rule.edit(record);
    if (record_valid(legal, record) != rule.valid)
      context.log.error("records: %s is %s", rule.name, rule.valid ? "refused" : "accepted");
    if (!(decode_record(encode_record(record)).reserved == record.reserved &&
          decode_record(encode_record(record)).window_h == record.window_h))
      context.log.error("records: %s does not survive encoding", rule.name);
  }
  Descriptor big = legal;
  big.in_w = big.in_h = 300;
  RoiRecord wide = base;
  wide.window_x = wide.window_y = 0;
  wide.window_w = 257;
  wide.window_h = 2;
  if (record_valid(big, wide)) context.log.error("records: a window 257 wide is accepted");
  wide.window_w = 64;
  wide.window_h = 64;
  if (!record_valid(big, wide)) context.log.error("records: a window of 1,024 words is refused");
  wide.window_h = 65;
  if (record_valid(big, wide)) context.log.error("records: a window of 1,056 words is accepted");

  // a record error at ROI 2 of 4: ROIs 0 and 1 in memory, nothing of 2 and 3, ERR_ROI until ERR_CLR
  Model model(memory);
  model.reset();
  const uint64_t ring = 0x10'0000'0000ull;
  model.write(reg::kRingBaseLo, static_cast<uint32_t>(ring));
  model.write(reg::kRingBaseHi, static_cast<uint32_t>(ring >> 32));
  model.write(reg::kRingSize, 2);
  shape.rois = 4;
  const Descriptor layer = stimulus.build_roi(shape);
  RoiRecordWords failing = encode_record(read_roi_record(memory, layer, 2));
  failing[7] |= 1u << 31;
  stimulus.set_roi_words(layer, 2, failing);
  const DescriptorWords words = encode(layer);
  for (unsigned word = 0; word < kDescriptorWords; ++word) memory.write32(ring + 4 * word, words[word]);
  const Memory before = memory;
  model.write(reg::kCtrl, reg::kCtrlEnable);
  model.write(reg::kRingTail, 1);
  if (model.read(reg::kErrCode) != kErrRoiRecord || model.read(reg::kErrRoi) != 2 || model.read(reg::kErrIndex) != 0 ||
      model.head() != 0 || !model.halted())
    context.log.error("record error: ERR_CODE 0x%02x, ERR_ROI %u, ERR_INDEX %u, head %u, halted %d",
                      model.read(reg::kErrCode), model.read(reg::kErrRoi), model.read(reg::kErrIndex), model.head(),
                      model.halted());
  for (unsigned r = 0; r < 4; ++r) {
    const uint64_t address = layer.roi_output_address(r, 1, 1, 1);
    const bool written = memory.read8(address) != before.read8(address) || memory.read8(address + 5) != before.read8(address + 5);
    if ((r < 2) != written) context.log.error("record error: ROI %u output %s", r, written ? "written" : "not written");
  }
  bool slverr = false;
  model.write(reg::kErrRoi, 1, 0xf, &slverr);
  if (!slverr) context.log.error("record error: a write to ERR_ROI is accepted");
  stimulus.set_roi_record(layer, 2, read_roi_record(memory, layer, 1));
  model.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  if (model.read(reg::kErrRoi) != 0 || model.read(reg::kErrCode) != 0 || model.head() != 1)
    context.log.error("record error: after ERR_CLR ERR_ROI %u, ERR_CODE 0x%02x, head %u", model.read(reg::kErrRoi),
                      model.read(reg::kErrCode), model.head());
}

namespace {

constexpr uint32_t kTagAttention = 1u << 18;
constexpr uint32_t kTagPointLast = 1u << 19;
constexpr uint32_t kTagRoi = 1u << 20;

}  // namespace

// the monitor on made-up ROI traffic against a small layer of the model: every bin of the layer
// passes, then a bin with one point too many and a bin with a wrong value are the only errors
KB_TEST(roi_monitor_self, "ci roi") {
  Memory memory;
  Random random(context.options.seed);
  Stimulus stimulus(random, {&memory});
  RoiShape shape = small_roi(1);
  shape.rois = 2;
  shape.out_w = 3;
  shape.out_h = 2;
  shape.widths = RoiWidths::kRandom;
  const Descriptor d = stimulus.build_roi(shape);
  RoiRecord record = read_roi_record(memory, d, 1);
  record.width_bins = 2;
  stimulus.set_roi_record(d, 1, record);
  Layer layer(d, memory);
  layer.execute(memory);

  SamplerMonitor monitor;
  Log scratch;
  scratch.set_print_limit(0);
  monitor.begin(&scratch);
  monitor.expect_roi(d, layer);
  const SamplerMonitor::Output nothing;

  // each sample of a bin enters one cycle after the other; the last leaves two cycles later
  // with the rounded sum, which is computed here from the model's corners
  std::vector<uint8_t> map(static_cast<size_t>(d.in_w) * d.in_h * d.in_c);
  for (unsigned y = 0; y < d.in_h; ++y)
    for (unsigned x = 0; x < d.in_w; ++x)
      for (unsigned c = 0; c < d.in_c; ++c)
        map[(size_t{y} * d.in_w + x) * d.in_c + c] =
            memory.read8(d.in_base + 16ull * x + uint64_t{y} * d.in_row_stride + uint64_t{c / 16} * d.in_group_stride + c % 16);
  auto run_bin = [&](unsigned roi, unsigned group, unsigned row, unsigned column, unsigned extra_points, int flip) {
    const RoiRecord rec = layer.data().roi.records[roi];
    std::vector<SamplerMonitor::Input> points;
    int64_t sums[SamplerMonitor::kChannels] = {};
    const unsigned samples = column < rec.width_bins ? d.samples() * d.samples() : 1;
    for (unsigned index = 0; index < samples + extra_points; ++index) {
      SamplerMonitor::Input input;
      input.tag = kTagAttention | kTagRoi | (index + 1 == samples + extra_points ? kTagPointLast : 0);
      input.mask_en = true;
      input.mask = 64;
      if (column < rec.width_bins) {
        const unsigned sample = index % samples;
        const BilinearCorners corners =
            roi_corners(d, roi_position(d, rec, column, row, sample / d.samples(), sample % d.samples()));
        input.frac_y = corners.fy;
        input.frac_x = corners.fx;
        for (unsigned corner = 0; corner < 4; ++corner) {
          const int x = corners.x0 + static_cast<int>(corner & 1);
          const int y = corners.y0 + static_cast<int>(corner >> 1);
          const bool inside = x >= 0 && y >= 0 && x < static_cast<int>(d.in_w) && y < static_cast<int>(d.in_h);
          input.corner_valid |= inside ? 1u << corner : 0;
          for (unsigned channel = 0; channel < SamplerMonitor::kChannels; ++channel) {
            input.corner[corner][channel] = inside ? map[(size_t(y) * d.in_w + x) * d.in_c + 16 * group + channel] : 0;
            sums[channel] += int64_t{static_cast<int8_t>(input.corner[corner][channel])} * corners.weight[corner];
          }
        }
      }
      points.push_back(input);
    }
    SamplerMonitor::Output output;
    output.tag = points.back().tag;
    for (unsigned channel = 0; channel < SamplerMonitor::kChannels; ++channel)
      output.data[channel] = static_cast<uint8_t>(clamp((sums[channel] + 2048) >> 12, -128, 127));
    output.data[3] ^= static_cast<uint8_t>(flip);
    for (size_t cycle = 0; cycle < points.size() + 2; ++cycle) {
      const bool in_valid = cycle < points.size();
      const bool out_valid = cycle == points.size() + 1;
      monitor.edge(false, false, in_valid, in_valid ? points[cycle] : SamplerMonitor::Input{}, out_valid,
                   out_valid ? output : nothing);
    }
  };

  for (unsigned roi = 0; roi < d.rois; ++roi)
    for (unsigned group = 0; group < d.channel_groups(); ++group)
      for (unsigned row = 0; row < d.out_h; ++row)
        for (unsigned column = 0; column < d.out_w; ++column) run_bin(roi, group, row, column, 0, 0);
  const unsigned good_errors = monitor.errors();
  const uint64_t good_bins = monitor.roi_checked();
  if (good_errors != 0) context.log.error("monitor: %u errors on correct traffic", good_errors);
  if (good_bins != uint64_t{d.rois} * d.channel_groups() * d.out_h * d.out_w)
    context.log.error("monitor: %" PRIu64 " bins held to the model", good_bins);

  monitor.expect_roi(d, layer);
  run_bin(0, 0, 0, 0, 1, 0);
  run_bin(0, 0, 0, 1, 0, 0x40);
  monitor.end();
  if (monitor.errors() != 4)
    context.log.error("monitor: %u errors, expected 4 (the extra point, the arithmetic and the model value of the "
                      "wrong bin, and the bins left over)", monitor.errors());
}
