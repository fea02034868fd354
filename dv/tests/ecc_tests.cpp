#include <algorithm>
#include <string>

#include "attention_layers.h"
#include "common.h"
#include "ecc_upsets.h"
#include "roi_layers.h"

using namespace kb;

namespace {

// a session whose layers each run alone, so every word the test flips is read by one known layer
struct EccSession {
  explicit EccSession(TestContext& context) : session(context) {
    session.start(4);
    baseline = fault_pulses(session);
  }

  Session session;
  FaultPulses baseline;
};

bool valid(Session& session, const Descriptor& d, const char* label) {
  const ErrorCode code = validate(encode(d));
  if (code == kErrNone) return true;
  session.log.error("%s: test built an invalid descriptor (%s)", label, error_name(code));
  return false;
}

// one layer with one bit flipped in the target after its load; the layer must run exactly as
// without it and the registers must name the word
bool run_upset(EccSession& run, const Descriptor& d, WordTarget target, const std::vector<ByteRange>& held,
               bool check_bit, const std::string& label) {
  Session& session = run.session;
  if (!valid(session, d, label.c_str())) return false;
  target.upsets = {draw_single(session.random, target.spad, check_bit)};
  target.reader = session.model.tail();
  std::vector<WordTarget> targets = {target};
  if (!submit_with_upsets(session, {encode(d)}, held, targets)) return false;
  session.model.set_auto_run(true);
  session.model.run();
  if (!session.wait_idle()) return false;
  bool good = session.check(label.c_str());
  good = check_ecc(session, corrected(targets.front()), run.baseline, label.c_str()) && good;
  return good;
}

// an input word read by a hit, while the weights are held back
bool upset_input(EccSession& run, const Descriptor& d, bool check_bit, const std::string& label) {
  WordTarget target;
  if (!certain_input_target(run.session, d, &target)) {
    run.session.log.error("%s: no input word of the layer is certainly read", label.c_str());
    return false;
  }
  return run_upset(run, d, target, weight_ranges(d), check_bit, label + ", activation upset");
}

// the first weight word, while the input is held back
bool upset_weight(EccSession& run, const Descriptor& d, bool check_bit, const std::string& label) {
  return run_upset(run, d, first_weight_target(run.session, d), input_ranges(d), check_bit,
                   label + ", weight upset");
}

// one layer in each scratchpad, data bit in one and check bit in the other
bool upset_both(EccSession& run, const LayerShape& shape, const std::string& label) {
  const bool check_first = run.session.random.chance(50);
  if (!upset_input(run, run.session.build(shape), check_first, label)) return false;
  return upset_weight(run, run.session.build(shape), !check_first, label);
}

// a run without an upset reads no corrupted word: every count zero, nothing flagged
bool run_clean(EccSession& run, const LayerShape& shape, const char* label) {
  Session& session = run.session;
  const Descriptor d = session.build(shape);
  if (!valid(session, d, label)) return false;
  session.submit(d);
  if (!session.wait_idle()) return false;
  bool good = session.check(label);
  return check_ecc(session, EccExpected{}, run.baseline, label) && good;
}

// output tiles as large as the layer, so each input word sits in one activation buffer
LayerShape whole_tile(LayerShape shape) {
  shape.tile_w = 16;
  shape.tile_h = 8;
  return shape;
}

}  // namespace

// kernels 1 to 7 each way, both strides and every dilation, alternating scratchpads and data and
// check bits
KB_TEST(ecc_single_conv, "ci") {
  EccSession run(context);
  LayerShape first = whole_tile(LayerShape{});
  if (!run_clean(run, first, "no upset")) return;
  for (unsigned kernel = 1; kernel <= 7; ++kernel) {
    LayerShape shape;
    shape.kernel_h = kernel;
    shape.kernel_w = 8 - kernel;
    shape.stride_h = 1 + kernel % 2;
    shape.stride_w = 1 + (kernel / 2) % 2;
    shape.dil_h = 1 + kernel % 4;
    shape.dil_w = 1 + (kernel + 2) % 4;
    shape.pad_top = (shape.kernel_h - 1) * shape.dil_h / 2;
    shape.pad_left = (shape.kernel_w - 1) * shape.dil_w / 2;
    shape.in_w = 5 + kernel;
    shape.in_h = 4 + kernel % 3;
    shape.in_c = kernel % 2 ? 16 : 16 + kernel;
    shape.out_c = 12 + 3 * kernel;
    shape.pad_value = 11 * static_cast<int>(kernel) - 40;
    shape = whole_tile(shape);
    const std::string label = "kernel " + std::to_string(shape.kernel_h) + "x" + std::to_string(shape.kernel_w);
    const Descriptor d = run.session.build(shape);
    const bool check_bit = (kernel / 2) % 2 != 0;
    const bool good = kernel % 2 ? upset_input(run, d, check_bit, label) : upset_weight(run, d, check_bit, label);
    if (!good) return;
  }
}

KB_TEST(ecc_single_depthwise, "ci") {
  EccSession run(context);
  LayerShape three;
  three.mode = Opcode::kDepthwise;
  three.in_w = 9;
  three.in_h = 6;
  three.in_c = three.out_c = 24;
  three.pad_value = 21;
  three = whole_tile(three);
  LayerShape five = three;
  five.kernel_h = five.kernel_w = 5;
  five.stride_h = five.stride_w = 2;
  five.dil_w = 2;
  five.pad_top = 2;
  five.pad_left = 4;
  five.in_c = five.out_c = 16;
  if (!upset_both(run, three, "depthwise 3x3")) return;
  upset_both(run, five, "depthwise 5x5");
}

KB_TEST(ecc_single_deform, "ci") {
  EccSession run(context);
  LayerShape fused;
  fused.mode = Opcode::kDeformable;
  fused.in_w = 7;
  fused.in_h = 6;
  fused.in_c = 16;
  fused.out_c = 24;
  fused.mask_en = true;
  fused.tile_w = 7;
  fused.tile_h = 6;
  LayerShape memory = fused;
  memory.offset_src_mem = true;
  memory.mask_en = false;
  memory.in_c = 32;
  memory.groups_log2 = 1;
  memory.tile_w = 6;
  memory.tile_h = 6;
  memory.in_w = 6;
  if (!upset_both(run, fused, "deformable, fused offsets")) return;
  upset_both(run, memory, "deformable, memory offsets");
}

KB_TEST(ecc_single_matmul, "ci") {
  EccSession run(context);
  LayerShape shape;
  shape.mode = Opcode::kMatmul;
  shape.kernel_h = shape.kernel_w = 1;
  shape.pad_top = shape.pad_left = 0;
  shape.in_w = 24;
  shape.in_h = 1;
  shape.in_c = 72;
  shape.out_c = 40;
  shape.tile_w = 24;
  shape.tile_h = 1;
  shape.in_layout = Layout::kInterleaved;
  shape.out_layout = Layout::kInterleaved;
  upset_both(run, shape, "matrix multiply");
}

KB_TEST(ecc_single_int4, "ci") {
  EccSession run(context);
  LayerShape conv = whole_tile(LayerShape{});
  conv.int4 = true;
  conv.in_w = 8;
  conv.in_h = 5;
  conv.in_c = 36;
  conv.out_c = 28;
  LayerShape matmul;
  matmul.mode = Opcode::kMatmul;
  matmul.int4 = true;
  matmul.kernel_h = matmul.kernel_w = 1;
  matmul.pad_top = matmul.pad_left = 0;
  matmul.in_w = 20;
  matmul.in_h = 1;
  matmul.in_c = 80;
  matmul.out_c = 32;
  matmul.tile_w = 20;
  matmul.tile_h = 1;
  matmul.in_layout = Layout::kInterleaved;
  matmul.out_layout = Layout::kInterleaved;
  if (!upset_both(run, conv, "INT4 convolution")) return;
  upset_both(run, matmul, "INT4 matrix multiply");
}

KB_TEST(ecc_single_codebook, "ci") {
  EccSession run(context);
  LayerShape four = whole_tile(LayerShape{});
  four.in_w = 7;
  four.in_h = 6;
  four.in_c = 24;
  four.out_c = 32;
  four.codebook = kCodebookIndex4;
  LayerShape two = four;
  two.codebook = kCodebookIndex2;
  two.kernel_h = two.kernel_w = 5;
  two.pad_top = two.pad_left = 2;
  two.in_c = 20;
  if (!upset_both(run, four, "4-bit indices")) return;
  upset_both(run, two, "2-bit indices");
}

// attention layers read no weights: a point of query 0 is aimed at a pixel of level 0 with full
// weight, and the layer waits for its records while the word is flipped
KB_TEST(ecc_single_attention, "ci") {
  EccSession run(context);
  for (unsigned index = 0; index < 2; ++index) {
    AttentionShape shape;
    shape.levels = 2;
    shape.points = 2;
    shape.heads = 2;
    shape.out_w = 8;
    shape.tile_w = 8;
    Session& session = run.session;
    const Descriptor d = session.stimulus.build_attention(shape);
    const LevelTable table = level_table(session.expected, d);
    const unsigned x = 3 + index * 5;
    const unsigned y = 2 + index * 4;
    const AttentionPoint point = aim_point(session.expected, d, table, 0, 0, x, y, 0, 255);
    session.stimulus.set_attention_point(d, 0, 0, 0, 0, point.dy, point.dx, point.weight);
    WordTarget target;
    target.spad = Spad::Act;
    target.address = table[0].pixel_address(x, y, 0);
    target.bytes.resize(16);
    session.expected.read(target.address, target.bytes.data(), 16);
    target.likely = window_words(0, 0, table[0].width, table[0].height, 0, x, y, 0);
    const std::string label = std::string("attention, ") + (index ? "check bit" : "data bit");
    if (!run_upset(run, d, target, record_ranges(d), index != 0, label)) return;
  }
}

// ROI layers read no weights: a corner of nonzero weight of the first sample of ROI 0 is flipped
// while another row of the ROI's window is held back, so its window is not yet complete
KB_TEST(ecc_single_roi, "ci") {
  EccSession run(context);
  for (unsigned index = 0; index < 2; ++index) {
    RoiShape shape;
    shape.map_w = 24;
    shape.map_h = 14;
    shape.rois = 1;
    shape.samples_log2 = 1 + index;
    shape.length_min = 6;
    shape.length_max = 10;
    shape.height_min = 3;
    shape.height_max = 5;
    shape.unaligned = true;
    Session& session = run.session;
    const Descriptor d = session.stimulus.build_roi(shape);
    const RoiRecord record = read_roi_record(session.expected, d, 0);
    const BilinearCorners corners = roi_corners(d, roi_position(d, record, 0, 0, 0, 0));
    int x = -1;
    int y = -1;
    for (unsigned corner = 0; corner < 4 && x < 0; ++corner) {
      const int cx = corners.x0 + static_cast<int>(corner & 1);
      const int cy = corners.y0 + static_cast<int>(corner >> 1);
      if (corners.weight[corner] != 0 && record.in_window(cx, cy)) {
        x = cx;
        y = cy;
      }
    }
    if (x < 0 || record.window_h < 2) {
      session.log.error("roi: the test drew a box whose first sample reads no window word");
      return;
    }
    WordTarget target = input_target(session, d, static_cast<unsigned>(x), static_cast<unsigned>(y), 0);
    target.likely = window_words(record.window_x, record.window_y, record.window_w, record.window_h, 0,
                                 static_cast<unsigned>(x), static_cast<unsigned>(y), 0);
    const unsigned other = static_cast<unsigned>(y) == record.window_y ? record.window_y + 1 : record.window_y;
    const uint64_t row = d.in_base + 16ull * record.window_x + uint64_t{other} * d.in_row_stride;
    const std::string label = std::string("ROI, ") + (index ? "check bit" : "data bit");
    if (!run_upset(run, d, target, {{row, row + 16ull * record.window_w}}, index != 0, label)) return;
  }
}
