#include <algorithm>
#include <cinttypes>

#include "common.h"
#include "sampler_monitor.h"

using namespace kb;

namespace {

// two levels, one head of 16 channels, ten queries in tiles of four
AttentionShape small_attention(unsigned levels, unsigned points) {
  AttentionShape shape;
  shape.levels = levels;
  shape.points = points;
  shape.head_size = 16;
  shape.heads = 1;
  shape.out_w = 10;
  shape.out_h = 1;
  shape.tile_w = 4;
  shape.level[0] = {9, 7};
  shape.level[1] = {5, 4};
  shape.level[2] = {3, 3};
  shape.level[3] = {2, 1};
  return shape;
}

LevelTable table_of(Session& session, const Descriptor& d) {
  return decode_levels(read_level_table(session.expected, d.level_table_base()));
}

uint16_t reference_x(Session& session, const Descriptor& d, unsigned query) {
  return session.expected.read16(d.reference_address(query));
}

uint16_t reference_y(Session& session, const Descriptor& d, unsigned query) {
  return session.expected.read16(d.reference_address(query) + 2);
}

void set_weight(Session& session, const Descriptor& d, unsigned query, unsigned head, unsigned point,
                uint8_t weight) {
  session.poke8(d.record_address(query, head, point) + 4, weight);
}

// a point at position (Px, Py) in 1/64 pixel of its level, for the query's reference point
void place_point(Session& session, const Descriptor& d, unsigned query, unsigned head, unsigned level,
                 unsigned point, int px, int py, uint8_t weight) {
  const LevelEntry entry = table_of(session, d)[level];
  const int dx = px - attention_base(reference_x(session, d, query), entry.width);
  const int dy = py - attention_base(reference_y(session, d, query), entry.height);
  session.stimulus.set_attention_point(d, query, head, level, point, dy, dx, weight);
}

// a descriptor that the block refused is named before the full comparison
void report_refusal(Session& session) {
  const uint32_t code = session.tb.read(reg::kErrCode);
  if (code != 0 && session.model.read(reg::kErrCode) != code)
    session.log.error("block refused descriptor %u with %s (0x%02x), expected %s", session.tb.read(reg::kErrIndex),
                      error_name(code), code, error_name(session.model.read(reg::kErrCode)));
}

bool run_ring(Session& session, const std::vector<Descriptor>& layers, const char* label) {
  std::vector<DescriptorWords> ring;
  for (const Descriptor& d : layers) {
    const DescriptorWords words = encode(d);
    const ErrorCode code = validate(words, session.expected);
    if (code != kErrNone) {
      session.log.error("%s: test built an invalid descriptor (%s)", label, error_name(code));
      return false;
    }
    if (d.attention())
      session.log.note("%s, layer %zu: L %u, P %u, D %u, H %u, %u queries in tiles of %u", label, ring.size(),
                       d.levels, d.points, d.head_size, d.heads, d.queries(), d.tile_w);
    ring.push_back(words);
  }
  session.submit(ring);
  if (!session.wait_idle()) return false;
  report_refusal(session);
  return session.check(label);
}

bool run_shapes(Session& session, const std::vector<AttentionShape>& shapes, const char* label) {
  std::vector<Descriptor> layers;
  for (const AttentionShape& shape : shapes) layers.push_back(session.stimulus.build_attention(shape));
  return run_ring(session, layers, label);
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

}  // namespace

// every number of levels with every number of points, one ring of sixteen layers
KB_TEST(attn_levels_points, "ci attention sampler") {
  Session session(context);
  session.start(5);
  std::vector<AttentionShape> shapes;
  for (unsigned levels = 1; levels <= kMaxLevels; ++levels)
    for (unsigned points = 1; points <= kMaxPoints; ++points) {
      AttentionShape shape = small_attention(levels, points);
      shape.head_size = 16 * (1 + (levels + points) % 2);
      shape.heads = 1 + points % 2;
      shape.out_w = 5 + session.random.below(6);
      shape.tile_w = 1 + session.random.below(5);
      for (unsigned l = 0; l < levels; ++l) shape.level[l] = {2 + session.random.below(10), 1 + session.random.below(8)};
      shapes.push_back(shape);
    }
  run_shapes(session, shapes, "levels and points");
}

// head sizes 16, 32, 48 and 64, one to sixteen heads, a query grid, the widest tile
KB_TEST(attn_head_sizes, "ci attention sampler") {
  Session session(context);
  session.start(4);
  const unsigned heads[][2] = {{16, 16}, {32, 5}, {48, 3}, {64, 2}, {64, 1}, {16, 1}};
  std::vector<AttentionShape> shapes;
  for (const auto& choice : heads) {
    AttentionShape shape = small_attention(2, 2);
    shape.head_size = choice[0];
    shape.heads = choice[1];
    shape.out_w = 3;
    shape.out_h = 2;
    shape.tile_w = 2;
    shapes.push_back(shape);
  }
  AttentionShape wide = small_attention(1, 3);
  wide.out_w = 130;
  wide.tile_w = 128;
  shapes.push_back(wide);
  run_shapes(session, shapes, "head sizes");
}

// reference points at pixel centres of every level and at random, with the extremes 0 and 65535
KB_TEST(attn_reference_points, "ci attention sampler") {
  Session session(context);
  session.start(4);
  AttentionShape centres = small_attention(4, 2);
  centres.level[0] = {8, 8};
  centres.level[1] = {4, 4};
  centres.level[2] = {2, 2};
  centres.level[3] = {1, 1};
  centres.out_w = 85;
  centres.tile_w = 17;
  centres.references = References::kPixelCentres;
  AttentionShape random = small_attention(3, 3);
  random.out_w = 12;
  random.out_h = 2;
  random.tile_w = 5;
  Descriptor extremes = session.stimulus.build_attention(random);
  const Descriptor first = session.stimulus.build_attention(centres);
  const uint16_t edges[] = {0, 1, 0x7fff, 0x8000, 0xfffe, 0xffff};
  for (unsigned q = 0; q < 12; ++q) session.stimulus.set_reference(extremes, q, edges[q % 6], edges[(q / 2) % 6]);
  run_ring(session, {first, extremes, session.stimulus.build_attention(random)}, "reference points");
}

// offsets of zero with reference points at pixel centres put every point on an integer position
// of every level; the second layer reaches integer positions on levels of different sizes
KB_TEST(attn_integer_positions, "ci attention sampler") {
  Session session(context);
  session.start(4);
  AttentionShape equal = small_attention(3, 2);
  for (unsigned l = 0; l < 3; ++l) equal.level[l] = {7, 5};
  equal.out_w = 35;
  equal.tile_w = 8;
  equal.references = References::kPixelCentres;
  equal.offset_pixels = 0;
  equal.heads = 2;
  const Descriptor zero = session.stimulus.build_attention(equal);

  AttentionShape sizes = small_attention(4, 3);
  sizes.heads = 2;
  sizes.out_w = 9;
  const Descriptor integer = session.stimulus.build_attention(sizes);
  const LevelTable levels = table_of(session, integer);
  for (unsigned q = 0; q < integer.queries(); ++q)
    for (unsigned h = 0; h < integer.heads; ++h)
      for (unsigned l = 0; l < integer.levels; ++l)
        for (unsigned p = 0; p < integer.points; ++p) {
          const int x = static_cast<int>(session.random.range(-1, levels[l].width));
          const int y = static_cast<int>(session.random.range(-1, levels[l].height));
          place_point(session, integer, q, h, l, p, 64 * x, 64 * y, static_cast<uint8_t>(session.random.range(1, 200)));
        }
  run_ring(session, {zero, integer}, "integer positions");
}

// a point with -1 < x < 0, a zero fraction at x = W - 1, right and bottom corners outside, and a
// last point wholly outside its level; query 5 has every point of head 1 outside
KB_TEST(attn_edge_points, "ci attention sampler") {
  Session session(context);
  session.start(4);
  AttentionShape shape = small_attention(2, 4);
  shape.heads = 2;
  shape.out_w = 6;
  shape.tile_w = 3;
  const Descriptor d = session.stimulus.build_attention(shape);
  const LevelTable levels = table_of(session, d);
  const int w0 = static_cast<int>(levels[0].width);
  const int h0 = static_cast<int>(levels[0].height);
  const int w1 = static_cast<int>(levels[1].width);
  const int h1 = static_cast<int>(levels[1].height);
  for (unsigned q = 0; q < 6; ++q)
    for (unsigned h = 0; h < 2; ++h) {
      const uint8_t weight = static_cast<uint8_t>(40 + 30 * q + h);
      place_point(session, d, q, h, 0, 0, -1 - static_cast<int>(5 * q), 64 * (q % 3), weight);
      place_point(session, d, q, h, 0, 1, 64 * (w0 - 1), 64 * (h0 - 1) - 7 * static_cast<int>(q), weight);
      place_point(session, d, q, h, 0, 2, 64 * (w0 - 1) + 1 + 9 * static_cast<int>(q), 64 * (h0 - 1) + 33, weight);
      place_point(session, d, q, h, 0, 3, 64 * static_cast<int>(q), -63 + static_cast<int>(q), weight);
      place_point(session, d, q, h, 1, 0, -64 + static_cast<int>(q) + 1, -64 + 2 * static_cast<int>(q) + 1, weight);
      place_point(session, d, q, h, 1, 1, 64 * (w1 - 1), 64 * (h1 - 1), weight);
      place_point(session, d, q, h, 1, 2, 64 * w1 - 1, 64 * h1 - 1, weight);
      place_point(session, d, q, h, 1, 3, 64 * (w1 + 1 + static_cast<int>(q)), 64 * (h1 + 3), 255);
    }
  for (unsigned l = 0; l < 2; ++l)
    for (unsigned p = 0; p < 4; ++p)
      place_point(session, d, 5, 1, l, p, -64 * static_cast<int>(2 + p), 64 * (2 + static_cast<int>(l)), 255);
  run_ring(session, {d}, "edge points");
}

// weights of 0 and 255, and weights that sum above 256 on values at the extremes, so the single
// rounding clamps both ways
KB_TEST(attn_weights, "ci attention sampler") {
  Session session(context);
  session.start(4);
  AttentionShape full = small_attention(4, 4);
  full.head_size = 32;
  full.values = AttentionValues::kExtremes;
  full.weights = AttentionWeights::kFull;
  full.out_w = 6;
  AttentionShape zero = small_attention(2, 3);
  zero.weights = AttentionWeights::kZero;
  AttentionShape mixed = small_attention(3, 4);
  mixed.weights = AttentionWeights::kRandom;
  mixed.heads = 2;
  const Descriptor mixed_layer = session.stimulus.build_attention(mixed);
  for (unsigned q = 0; q < mixed_layer.queries(); ++q)
    for (unsigned h = 0; h < mixed_layer.heads; ++h)
      for (unsigned k = 0; k < mixed_layer.level_points(); ++k)
        if (session.random.chance(50)) set_weight(session, mixed_layer, q, h, k, session.random.chance(50) ? 0 : 255);
  run_ring(session,
           {session.stimulus.build_attention(full), session.stimulus.build_attention(zero), mixed_layer},
           "weights");
}

// windows smaller than their levels send points to the gather buffer, and an empty window leaves
// its level to line reads alone
KB_TEST(attn_window_misses, "ci attention sampler") {
  Session session(context);
  session.start(4);
  AttentionShape shape = small_attention(4, 3);
  shape.heads = 2;
  shape.head_size = 32;
  shape.out_w = 16;
  shape.out_h = 2;
  shape.tile_w = 6;
  shape.offset_pixels = 5;
  shape.level[0] = {24, 16, 4, 4, 8, 6};
  shape.level[1] = {12, 8, 2, 1, 5, 4};
  shape.level[2] = {6, 4, 0, 0, 0, 0};
  shape.level[3] = {3, 2};
  shape.unaligned = true;
  AttentionShape band = shape;
  band.level[0] = {24, 16, 0, 9, 24, 7};
  band.level[3] = {3, 2, 0, 0, 0, 0};
  run_shapes(session, {shape, band}, "window misses");
}

// every window empty and a long memory latency, so every point waits for its lines and the 32
// gather slots fill
KB_TEST(attn_gather_slots_full, "ci attention sampler") {
  AxiMemoryConfig config;
  config.read_latency_min = 300;
  config.read_latency_max = 400;
  Session session(context, &config);
  session.start(4);
  AttentionShape shape = small_attention(4, 4);
  shape.out_w = 40;
  shape.tile_w = 15;
  shape.offset_pixels = 6;
  for (unsigned l = 0; l < kMaxLevels; ++l) shape.level[l] = {16, 12, 0, 0, 0, 0};
  run_shapes(session, {shape}, "gather slots");
}

// two descriptors on the same value maps with different windows and no fence between them, as two
// bands of one encoder layer are issued
KB_TEST(attn_back_to_back, "ci attention sampler") {
  Session session(context);
  session.start(4);
  AttentionShape shape = small_attention(2, 4);
  shape.heads = 2;
  shape.out_w = 12;
  shape.tile_w = 6;
  shape.offset_pixels = 4;
  shape.level[0] = {20, 16, 0, 0, 20, 9};
  shape.level[1] = {10, 8, 0, 0, 10, 5};
  const Descriptor top = session.stimulus.build_attention(shape);
  Descriptor bottom = session.stimulus.build_attention(shape);
  LevelTable table = table_of(session, top);
  table[0].window_y = 7;
  table[1].window_y = 3;
  session.stimulus.write_level_table(bottom, encode_levels(table));
  bottom.fence = false;
  run_ring(session, {top, bottom}, "back to back");
}

// attention before and after deformable, convolution, depthwise and matrix-multiply layers
KB_TEST(attn_mixed_ring, "ci attention sampler") {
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
  std::vector<Descriptor> ring;
  ring.push_back(session.stimulus.build_attention(small_attention(2, 2)));
  ring.push_back(session.build(deformable_layer()));
  ring.push_back(session.stimulus.build_attention(small_attention(3, 1)));
  ring.push_back(session.build(convolution));
  ring.push_back(session.stimulus.build_attention(small_attention(1, 4)));
  ring.push_back(session.build(depthwise));
  ring.push_back(session.stimulus.build_attention(small_attention(4, 2)));
  ring.push_back(session.build(matmul));
  ring.push_back(session.stimulus.build_attention(small_attention(2, 3)));
  run_ring(session, ring, "mixed ring");
}

namespace {

constexpr uint32_t kTagAttention = 1u << 18;
constexpr uint32_t kTagPointLast = 1u << 19;

SamplerMonitor::Input attention_input(Random& random, uint32_t tag, unsigned frac_y, unsigned frac_x, unsigned weight,
                                      unsigned corner_valid) {
  SamplerMonitor::Input input;
  input.tag = tag | kTagAttention;
  for (auto& corner : input.corner)
    for (auto& value : corner) value = random.byte();
  input.corner_valid = corner_valid;
  input.frac_y = frac_y;
  input.frac_x = frac_x;
  input.mask = weight;
  input.mask_en = true;
  return input;
}

// the reduced value of a query's points, from the model's corner weights
SamplerMonitor::Output reduced_output(const std::vector<SamplerMonitor::Input>& points) {
  int64_t sums[SamplerMonitor::kChannels] = {};
  for (const SamplerMonitor::Input& point : points) {
    const BilinearCorners corners = bilinear_corners(
        {static_cast<int32_t>(point.frac_y), static_cast<int32_t>(point.frac_x), point.mask}, 2, 2);
    for (unsigned corner = 0; corner < 4; ++corner) {
      const unsigned weight = (point.corner_valid >> corner) & 1 ? corners.weight[corner] : 0;
      for (unsigned channel = 0; channel < SamplerMonitor::kChannels; ++channel)
        sums[channel] += int64_t{static_cast<int8_t>(point.corner[corner][channel])} * weight;
    }
  }
  SamplerMonitor::Output output;
  output.tag = points.back().tag;
  for (unsigned channel = 0; channel < SamplerMonitor::kChannels; ++channel)
    output.data[channel] = static_cast<uint8_t>(clamp((sums[channel] + 2048) >> 12, -128, 127));
  return output;
}

}  // namespace

// the monitor on made-up attention traffic: a query of three points and one of two pass, then an
// output for a point that is not last, a wrong reduced value and a last point that does not leave,
// which must be the only three errors
KB_TEST(attn_monitor_self, "ci attention") {
  SamplerMonitor monitor;
  Log scratch;
  scratch.set_print_limit(0);
  monitor.begin(&scratch);
  Random random(context.options.seed);
  const SamplerMonitor::Input none;
  const SamplerMonitor::Output nothing;

  // each point enters one cycle after the other and leaves two cycles after it entered
  auto run_query = [&](const std::vector<SamplerMonitor::Input>& points, const SamplerMonitor::Output* last,
                       int early_output) {
    const size_t count = points.size();
    for (size_t cycle = 0; cycle < count + 2; ++cycle) {
      const bool in_valid = cycle < count;
      const bool due = cycle >= 2;
      const size_t leaving = cycle - 2;
      bool out_valid = false;
      SamplerMonitor::Output output = nothing;
      if (due && leaving + 1 == count && last != nullptr) {
        out_valid = true;
        output = *last;
      } else if (due && static_cast<int>(leaving) == early_output) {
        out_valid = true;
        output.tag = points[leaving].tag;
      }
      monitor.edge(false, false, in_valid, in_valid ? points[cycle] : none, out_valid, output);
    }
  };

  const std::vector<SamplerMonitor::Input> first = {attention_input(random, 4, 17, 40, 200, 0xf),
                                                    attention_input(random, 4, 0, 0, 255, 0xf),
                                                    attention_input(random, 4 | kTagPointLast, 63, 1, 90, 0x5)};
  SamplerMonitor::Output first_output = reduced_output(first);
  run_query(first, &first_output, -1);
  const std::vector<SamplerMonitor::Input> second = {attention_input(random, 5, 31, 32, 0, 0xf),
                                                     attention_input(random, 5 | kTagPointLast, 8, 0, 128, 0x3)};
  SamplerMonitor::Output second_output = reduced_output(second);
  run_query(second, &second_output, -1);
  const unsigned good_errors = monitor.errors();

  const std::vector<SamplerMonitor::Input> bubble = {attention_input(random, 6, 10, 20, 30, 0xf),
                                                     attention_input(random, 6 | kTagPointLast, 11, 21, 31, 0xf)};
  SamplerMonitor::Output bubble_output = reduced_output(bubble);
  run_query(bubble, &bubble_output, 0);
  const std::vector<SamplerMonitor::Input> wrong = {attention_input(random, 7, 40, 3, 255, 0xf),
                                                    attention_input(random, 7 | kTagPointLast, 2, 50, 255, 0xe)};
  SamplerMonitor::Output wrong_output = reduced_output(wrong);
  wrong_output.data[9] ^= 1;
  run_query(wrong, &wrong_output, -1);
  const std::vector<SamplerMonitor::Input> lost = {attention_input(random, 8 | kTagPointLast, 1, 1, 1, 0xf)};
  run_query(lost, nullptr, -1);

  if (good_errors != 0) context.log.error("monitor: %u errors on correct traffic", good_errors);
  if (monitor.errors() != 3) context.log.error("monitor: %u errors, expected 3", monitor.errors());
  if (monitor.reduced() != 4)
    context.log.error("monitor: %llu reduced values checked, expected 4",
                      static_cast<unsigned long long>(monitor.reduced()));
  if (monitor.attention_recorded() != 3 * SamplerMonitor::kChannels)
    context.log.error("monitor: %llu reduced channels kept, expected %u",
                      static_cast<unsigned long long>(monitor.attention_recorded()), 3 * SamplerMonitor::kChannels);
}

namespace {

struct RuleCase {
  const char* name;
  ErrorCode code;
  void (*descriptor)(Descriptor&);
  void (*words)(DescriptorWords&);
  void (*table)(LevelTable&, LevelTableWords&);
};

void no_descriptor(Descriptor&) {}
void no_words(DescriptorWords&) {}
void no_table(LevelTable&, LevelTableWords&) {}

// a legal layer of two levels, then one broken field per case
const RuleCase kRuleCases[] = {
    {"opcode 6", kErrOpcode, [](Descriptor& d) { d.opcode = 6; }, no_words, no_table},
    {"word 7 bit 3", kErrReserved, no_descriptor, [](DescriptorWords& w) { w[7] |= 1u << 3; }, no_table},
    {"word 7 bit 21", kErrReserved, no_descriptor, [](DescriptorWords& w) { w[7] |= 1u << 21; }, no_table},
    {"word 29 bit 8", kErrReserved, no_descriptor, [](DescriptorWords& w) { w[29] |= 1u << 8; }, no_table},
    {"reserved before field", kErrReserved, [](Descriptor& d) { d.mask_en = true; },
     [](DescriptorWords& w) { w[31] = 1; }, no_table},
    {"mask", kErrAttnField, [](Descriptor& d) { d.mask_en = true; }, no_words, no_table},
    {"pool", kErrAttnField, [](Descriptor& d) { d.pool = kPool2x2; }, no_words, no_table},
    {"pad value", kErrAttnField, [](Descriptor& d) { d.pad_value = -1; }, no_words, no_table},
    {"geom", kErrAttnField, [](Descriptor& d) { d.kernel_h = 3; }, no_words, no_table},
    {"in_size", kErrAttnField, [](Descriptor& d) { d.in_w = 1; }, no_words, no_table},
    {"in_row_stride", kErrAttnField, [](Descriptor& d) { d.in_row_stride = 16; }, no_words, no_table},
    {"wgt_base", kErrAttnField, [](Descriptor& d) { d.wgt_base = 1ull << 32; }, no_words, no_table},
    {"ofs_row_stride", kErrAttnField, [](Descriptor& d) { d.ofs_row_stride = 8; }, no_words, no_table},
    {"ofs_par_base", kErrAttnField, [](Descriptor& d) { d.ofs_par_base = 16; }, no_words, no_table},
    {"field before shape", kErrAttnField, [](Descriptor& d) { d.relu = true; d.out_offsets = true; d.levels = 0; },
     no_words, no_table},
    {"levels 0", kErrAttnShape, [](Descriptor& d) { d.levels = 0; }, no_words, no_table},
    {"levels 5", kErrAttnShape, [](Descriptor& d) { d.levels = 5; }, no_words, no_table},
    {"points 0", kErrAttnShape, [](Descriptor& d) { d.points = 0; }, no_words, no_table},
    {"head size 24", kErrAttnShape, [](Descriptor& d) { d.head_size = 24; }, no_words, no_table},
    {"heads 17", kErrAttnShape, [](Descriptor& d) { d.heads = 17; }, no_words, no_table},
    {"shape before size", kErrAttnShape, [](Descriptor& d) { d.heads = 0; d.out_w = 0; }, no_words, no_table},
    {"out_w 0", kErrSize, [](Descriptor& d) { d.out_w = 0; }, no_words, no_table},
    {"in_c 0", kErrSize, [](Descriptor& d) { d.in_c = 0; }, no_words, no_table},
    {"in_c", kErrAttnChannels, [](Descriptor& d) { d.in_c = 48; }, no_words, no_table},
    {"out_c", kErrAttnChannels, [](Descriptor& d) { d.out_c = 16; }, no_words, no_table},
    {"tile_h 2", kErrTileShape, [](Descriptor& d) { d.tile_h = 2; }, no_words, no_table},
    {"tile_w 129", kErrTileShape, [](Descriptor& d) { d.tile_w = 129; }, no_words, no_table},
    {"clip", kErrClip, [](Descriptor& d) { d.clip_min = 5; d.clip_max = 4; }, no_words, no_table},
    {"level table base", kErrAlign, [](Descriptor& d) { d.in_base += 64; }, no_words, no_table},
    {"record base", kErrAlign, [](Descriptor& d) { d.ofs_base += 4; }, no_words, no_table},
    {"record head stride", kErrAlign, [](Descriptor& d) { d.ofs_pixel_stride += 4; }, no_words, no_table},
    {"reference base", kErrAlign, [](Descriptor& d) { d.ofs_wgt_base += 2; }, no_words, no_table},
    {"par_base", kErrAlign, [](Descriptor& d) { d.par_base += 8; }, no_words, no_table},
    {"level base", kErrAttnLayout, no_descriptor, no_words, [](LevelTable& t, LevelTableWords&) { t[1].base += 8; }},
    {"level row stride", kErrAttnLayout, no_descriptor, no_words,
     [](LevelTable& t, LevelTableWords&) { t[0].row_stride += 4; }},
    {"level width 0", kErrAttnLayout, no_descriptor, no_words,
     [](LevelTable& t, LevelTableWords&) { t[1].width = 0; t[1].window_w = 0; }},
    {"level word 7", kErrAttnLayout, no_descriptor, no_words,
     [](LevelTable&, LevelTableWords& w) { w[kLevelEntryWords + 7] = 1; }},
    {"level base bit 40", kErrAttnLayout, no_descriptor, no_words,
     [](LevelTable&, LevelTableWords& w) { w[1] |= 1u << 8; }},
    {"level width bit 12", kErrAttnLayout, no_descriptor, no_words,
     [](LevelTable&, LevelTableWords& w) { w[4] |= 1u << 12; }},
    {"layout before window", kErrAttnLayout, no_descriptor, no_words,
     [](LevelTable& t, LevelTableWords&) { t[1].group_stride += 1; t[0].window_w = 99; }},
    {"window past width", kErrAttnWindow, no_descriptor, no_words,
     [](LevelTable& t, LevelTableWords&) { t[0].window_x = 1; }},
    {"empty window with origin", kErrAttnWindow, no_descriptor, no_words,
     [](LevelTable& t, LevelTableWords&) { t[1].window_w = 0; t[1].window_y = 0; t[1].window_x = 1; }},
    {"empty window with height", kErrAttnWindow, no_descriptor, no_words,
     [](LevelTable& t, LevelTableWords&) { t[1].window_w = 0; }},
    {"window wider than 256", kErrAttnWindow, no_descriptor, no_words,
     [](LevelTable& t, LevelTableWords&) { t[0].width = 300; t[0].window_w = 257; t[0].window_h = 1; }},
    {"windows too large", kErrAttnWindowFit, no_descriptor, no_words,
     [](LevelTable& t, LevelTableWords&) {
       t[0].width = t[0].window_w = 64;
       t[0].height = t[0].window_h = 63;
       t[1].width = t[1].window_w = 3;
       t[1].height = t[1].window_h = 3;
     }},
    {"records", kErrAttnRecords, [](Descriptor& d) { d.tile_w = 128; d.points = 2; }, no_words, no_table},
};

}  // namespace

// the model's validity rules for attention layers, one broken field at a time, in the order of
// the specification; no RTL
KB_TEST(attn_model_rules, "ci attention") {
  Memory memory;
  Random random(context.options.seed);
  Stimulus stimulus(random, {&memory});
  AttentionShape shape = small_attention(2, 2);
  shape.head_size = 32;
  shape.level[0] = {64, 62};
  shape.level[1] = {5, 4};
  const Descriptor legal = stimulus.build_attention(shape);
  const LevelTableWords legal_table = read_level_table(memory, legal.level_table_base());
  if (validate(encode(legal), legal_table) != kErrNone) context.log.error("rules: the legal layer is refused");

  Descriptor fit = legal;
  fit.tile_w = 128;
  fit.points = 1;
  if (validate(encode(fit), legal_table) != kErrNone) context.log.error("rules: 128 queries of 2 points are refused");
  LevelTable unused = decode_levels(legal_table);
  unused[2].width = 0;
  unused[3].base = 1;
  LevelTableWords unused_words = encode_levels(unused);
  unused_words[3 * kLevelEntryWords + 7] = ~0u;
  if (validate(encode(legal), unused_words) != kErrNone) context.log.error("rules: an unused level entry is checked");

  for (const RuleCase& rule : kRuleCases) {
    Descriptor d = legal;
    rule.descriptor(d);
    DescriptorWords words = encode(d);
    rule.words(words);
    LevelTable table = decode_levels(legal_table);
    LevelTableWords table_words = encode_levels(table);
    rule.table(table, table_words);
    LevelTableWords edited = encode_levels(table);
    for (unsigned word = 0; word < kLevelTableWords; ++word)
      if (table_words[word] != encode_levels(decode_levels(legal_table))[word]) edited[word] = table_words[word];
    const ErrorCode code = validate(words, edited);
    if (code != rule.code)
      context.log.error("rules: %s gave %s, expected %s", rule.name, error_name(code), error_name(rule.code));
  }
}
