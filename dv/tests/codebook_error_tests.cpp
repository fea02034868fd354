#include <cinttypes>
#include <functional>

#include "codebook_layers.h"
#include "common.h"
#include "roi_layers.h"

using namespace kb;

namespace {

constexpr uint32_t kFieldMask = 3u << kCodebookShift;

LayerShape tiny() {
  LayerShape shape;
  shape.in_w = 4;
  shape.in_h = 3;
  shape.in_c = 16;
  shape.out_c = 27;
  shape.tile_w = 4;
  shape.tile_h = 4;
  shape.irq_en = false;
  return shape;
}

AttentionShape tiny_attention() {
  AttentionShape shape;
  shape.levels = 1;
  shape.points = 2;
  shape.head_size = 16;
  shape.heads = 1;
  shape.level[0] = {6, 5};
  shape.out_w = 5;
  shape.out_h = 2;
  shape.tile_w = 4;
  shape.irq_en = false;
  return shape;
}

RoiShape tiny_roi() {
  RoiShape shape;
  shape.map_w = 12;
  shape.map_h = 8;
  shape.out_w = 4;
  shape.out_h = 2;
  shape.rois = 2;
  shape.length_max = 8;
  shape.irq_en = false;
  return shape;
}

// the codebook field and the base words of a descriptor
void set_codebook(DescriptorWords& w, unsigned field, uint64_t base) {
  w[0] = (w[0] & ~kFieldMask) | (field << kCodebookShift);
  w[30] = static_cast<uint32_t>(base);
  w[31] = static_cast<uint32_t>(base >> 32) & 0xff;
}

enum class Family { kLayer, kAttention, kRoi };

// A case edits a valid plain descriptor, given a declared 16-byte codebook. reads says whether
// the block must read the codebook's beat, which it does for opcodes 0 to 3 with field 1 or 2,
// whatever the rules find.
struct BadCodebook {
  const char* name;
  unsigned code;
  Family family;
  std::function<void(LayerShape&)> shape;
  std::function<void(DescriptorWords&, uint64_t)> words;
  bool reads;
};

std::vector<BadCodebook> bad_codebooks() {
  auto plain = [](LayerShape&) {};
  auto int4 = [](LayerShape& s) { s.int4 = true; };
  auto depthwise = [](LayerShape& s) {
    s.mode = Opcode::kDepthwise;
    s.out_c = s.in_c;
  };
  auto matmul = [](LayerShape& s) {
    s.mode = Opcode::kMatmul;
    s.kernel_h = s.kernel_w = 1;
    s.pad_top = s.pad_left = 0;
  };
  auto deformable = [](LayerShape& s) {
    s.mode = Opcode::kDeformable;
    s.offset_src_mem = true;
    s.mask_en = true;
  };
  auto field = [](unsigned value, int64_t offset = 0) {
    return [value, offset](DescriptorWords& w, uint64_t base) { set_codebook(w, value, base + offset); };
  };
  auto field_and = [](unsigned value, int64_t offset, unsigned word, uint32_t bits) {
    return [value, offset, word, bits](DescriptorWords& w, uint64_t base) {
      set_codebook(w, value, base + offset);
      w[word] |= bits;
    };
  };
  auto only = [](unsigned word, uint32_t value) {
    return [word, value](DescriptorWords& w, uint64_t) { w[word] = value; };
  };
  auto bits = [](unsigned word, uint32_t value) {
    return [word, value](DescriptorWords& w, uint64_t) { w[word] |= value; };
  };
  const Family layer = Family::kLayer;
  const Family attention = Family::kAttention;
  const Family roi = Family::kRoi;
  return {
      // reserved bits keep their code and place, with or without a codebook
      {"convolution word 31 = 0x80000000", kErrReserved, layer, plain, only(31, 0x80000000u), false},
      {"convolution ctrl bit 24", kErrReserved, layer, plain, bits(0, 1u << 24), false},
      {"convolution word 30 = 1", kErrReserved, layer, plain, bits(30, 1u), false},
      {"ROI word 30 = 1", kErrReserved, roi, plain, only(30, 1u), false},
      {"attention word 31 = 1", kErrReserved, attention, plain, only(31, 1u), false},
      {"4-bit with word 31 bit 8", kErrReserved, layer, plain, field_and(1, 0, 31, 1u << 8), true},
      {"2-bit with ctrl bit 24", kErrReserved, layer, plain, field_and(2, 0, 0, 1u << 24), true},
      {"4-bit with ctrl bit 27", kErrReserved, layer, matmul, field_and(1, 0, 0, 1u << 27), true},
      {"field 3 with word 31 bit 31", kErrReserved, layer, plain, field_and(3, 0, 31, 1u << 31), false},
      {"attention 4-bit with word 31 bit 9", kErrReserved, attention, plain, field_and(1, 0, 31, 1u << 9), false},
      {"opcode 6 with 4-bit", kErrOpcode, layer, plain, field_and(1, 0, 0, 6u), false},

      // field 3
      {"field 3", kErrCodebookField, layer, plain, field(3), false},
      {"field 3 with INT4", kErrCodebookField, layer, int4, field(3), false},
      {"field 3 with base off 8", kErrCodebookField, layer, plain, field(3, 8), false},
      {"depthwise field 3", kErrCodebookField, layer, depthwise, field(3), false},
      {"attention field 3", kErrCodebookField, attention, plain, field(3), false},
      {"ROI field 3", kErrCodebookField, roi, plain, field(3), false},

      // a codebook with INT4 weights
      {"4-bit with INT4", kErrCodebookWidth, layer, int4, field(1), true},
      {"2-bit matmul with INT4 and base off 8", kErrCodebookWidth, layer,
       [=](LayerShape& s) { matmul(s); s.int4 = true; }, field(2, 8), true},
      {"depthwise 4-bit with INT4", kErrCodebookWidth, layer, depthwise, field_and(1, 0, 0, 1u << 4), true},
      {"deformable 2-bit with INT4", kErrCodebookWidth, layer, [=](LayerShape& s) { deformable(s); s.int4 = true; },
       field(2), true},
      {"attention 2-bit with INT4", kErrCodebookWidth, attention, plain, field_and(2, 0, 0, 1u << 4), false},
      {"ROI 4-bit with INT4", kErrCodebookWidth, roi, plain, field_and(1, 0, 0, 1u << 4), false},

      // a codebook in a mode without weights
      {"attention 4-bit", kErrCodebookMode, attention, plain, field(1), false},
      {"attention 4-bit with base off 8", kErrCodebookMode, attention, plain, field(1, 8), false},
      {"attention 2-bit with a mask", kErrCodebookMode, attention, plain, field_and(2, 0, 0, 1u << 8), false},
      {"ROI 2-bit", kErrCodebookMode, roi, plain, field(2), false},
      {"ROI 4-bit with base off 4", kErrCodebookMode, roi, plain, field(1, 4), false},
      {"ROI 2-bit with geometry", kErrCodebookMode, roi, plain, field_and(2, 0, 1, 1u), false},

      // a base off 16-byte alignment, before every later rule
      {"4-bit base off 8", kErrCodebookAlign, layer, plain, field(1, 8), true},
      {"2-bit matmul base off 1", kErrCodebookAlign, layer, matmul, field(2, 1), true},
      {"depthwise 4-bit base off 4", kErrCodebookAlign, layer, depthwise, field(1, 4), true},
      {"deformable 2-bit base off 12", kErrCodebookAlign, layer, deformable, field(2, 12), true},
      {"base off 8 before kernel 0", kErrCodebookAlign, layer, plain,
       [](DescriptorWords& w, uint64_t base) { set_codebook(w, 1, base + 8); w[1] &= ~(7u << 3); }, true},
      {"base off 8 before weight base off 16", kErrCodebookAlign, layer, plain,
       [](DescriptorWords& w, uint64_t base) { set_codebook(w, 2, base + 8); w[18] += 16; }, true},
  };
}

DescriptorWords valid_words(Session& session, Family family, unsigned codebook = kCodebookPlain) {
  if (family == Family::kAttention) return encode(session.stimulus.build_attention(tiny_attention()));
  if (family == Family::kRoi) return encode(session.stimulus.build_roi(tiny_roi()));
  LayerShape shape = tiny();
  shape.codebook = codebook;
  return encode(session.build(shape));
}

}  // namespace

// Every codebook rule in its place, for convolution, depthwise, deformable, matrix-multiply,
// attention and ROI layers, and the reserved bits of the shipped validity tests; each case is
// recorded once the valid layer before it completes, then repaired and cleared. The codebook's
// beat must be read exactly for opcodes 0 to 3 with field 1 or 2.
KB_TEST(cb_validity, "ci") {
  Session session(context);
  session.start(3);
  const std::vector<BadCodebook> cases = bad_codebooks();
  for (size_t index = 0; index < cases.size() && !session.tb.halted(); ++index) {
    const BadCodebook& bad = cases[index];
    DescriptorWords words{};
    if (bad.family == Family::kLayer) {
      LayerShape shape = tiny();
      bad.shape(shape);
      words = encode(session.build(shape));
    } else {
      words = valid_words(session, bad.family);
    }
    const uint64_t codebook = session.allocate(kCodebookBytes, kCodebookAlign, 0, "codebook");
    for (unsigned entry = 0; entry < kCodebookBytes; ++entry) session.poke8(codebook + entry, session.random.byte());
    bad.words(words, codebook);
    const ErrorCode code = validate(words, session.expected);
    if (code != bad.code) {
      context.log.error("%s: model gives %s, the case wants %s", bad.name, error_name(code), error_name(bad.code));
      continue;
    }
    if (fetches_codebook(words) != bad.reads)
      context.log.error("%s: model %s the codebook, the case says the block %s", bad.name,
                        fetches_codebook(words) ? "reads" : "does not read", bad.reads ? "reads it" : "does not");

    const unsigned counter = session.tb.axi.count_reads(codebook, codebook + kCodebookBytes);
    const unsigned bad_index = (session.model.tail() + 1) % session.model.entries();
    session.submit({valid_words(session, bad.family), words});
    if (!session.wait_idle()) break;
    const unsigned errors = context.log.errors();
    session.check(bad.name);
    const uint64_t beats = session.tb.axi.read_counter(counter).beats;
    if (beats != (bad.reads ? 1u : 0u))
      context.log.error("%s: codebook beat read %" PRIu64 " times, expected %u", bad.name, beats, bad.reads ? 1 : 0);
    if (context.log.errors() != errors) context.log.note("case %s (%s)", bad.name, error_name(bad.code));
    session.tb.axi.clear_read_counters();

    // repaired in memory and cleared, it runs, with a codebook where the mode takes one
    const unsigned repaired = bad.family == Family::kLayer ? kCodebookIndex2 : kCodebookPlain;
    session.place(bad_index, valid_words(session, bad.family, repaired));
    session.write(reg::kIntStatus, reg::kIntError);
    session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
    if (!session.wait_idle()) break;
    session.check("repaired");
  }

  // a valid ring of every mode after the last clear
  LayerShape convolution = tiny();
  convolution.codebook = kCodebookIndex4;
  LayerShape depthwise = tiny();
  depthwise.mode = Opcode::kDepthwise;
  depthwise.out_c = depthwise.in_c = 20;
  depthwise.codebook = kCodebookIndex2;
  LayerShape warped = tiny();
  warped.mode = Opcode::kDeformable;
  warped.codebook = kCodebookIndex4;
  warped.mask_en = true;
  LayerShape matrix = tiny();
  matrix.mode = Opcode::kMatmul;
  matrix.kernel_h = matrix.kernel_w = 1;
  matrix.pad_top = matrix.pad_left = 0;
  matrix.codebook = kCodebookIndex2;
  std::vector<Descriptor> ring = {session.build(convolution), session.build(depthwise), session.build(warped),
                                  session.stimulus.build_attention(tiny_attention()), session.build(matrix),
                                  session.stimulus.build_roi(tiny_roi())};
  ring.back().irq_en = true;
  run_weight_ring(session, ring, "valid ring after the cases");
}

// SLVERR on the codebook read of the first descriptor of a ring, DECERR on that of the first
// descriptor of a second ring, each rerun after ERR_CLR, then a new ring. The block reads the
// codebook ahead with its descriptor and records the error against the oldest descriptor not yet
// completed, which the model gives only for the first descriptor of a ring.
KB_TEST(cb_axi_error, "ci") {
  Session session(context);
  session.start(3);
  LayerShape convolution = tiny();
  convolution.in_w = 12;
  convolution.in_h = 7;
  convolution.in_c = 40;
  convolution.out_c = 50;
  convolution.tile_w = 6;
  convolution.codebook = kCodebookIndex4;
  convolution.irq_en = true;
  LayerShape matrix = tiny();
  matrix.mode = Opcode::kMatmul;
  matrix.kernel_h = matrix.kernel_w = 1;
  matrix.pad_top = matrix.pad_left = 0;
  matrix.in_w = 30;
  matrix.in_h = 1;
  matrix.in_c = 300;
  matrix.out_c = 40;
  matrix.tile_w = 30;
  matrix.tile_h = 1;
  matrix.codebook = kCodebookIndex2;
  LayerShape depthwise = tiny();
  depthwise.mode = Opcode::kDepthwise;
  depthwise.in_w = depthwise.in_h = 8;
  depthwise.in_c = depthwise.out_c = 40;
  depthwise.codebook = kCodebookIndex4;
  LayerShape plain = convolution;
  plain.codebook = kCodebookPlain;

  struct Round {
    std::vector<LayerShape> shapes;
    AxiResponse response;
  };
  const Round rounds[] = {{{convolution}, kAxiSlverr}, {{matrix, depthwise, plain}, kAxiDecerr}};
  for (const Round& round : rounds) {
    std::vector<DescriptorWords> ring;
    std::vector<Descriptor> layers;
    for (const LayerShape& shape : round.shapes) {
      layers.push_back(session.build(shape));
      ring.push_back(encode(layers.back()));
    }
    const uint64_t low = layers.front().codebook_base;
    session.tb.axi.add_error_range(low, low + 4, true, false, round.response);
    session.model.add_error_range(low, low + 4, true, false);
    session.submit(ring);
    if (!session.wait_idle()) return;
    session.check("after the codebook error");
    if (!session.tb.axi.idle()) context.log.error("memory still has transactions after the drain");
    if (session.model.read(reg::kErrCode) != kErrAxiRead || session.model.read(reg::kErrIndex) != 0)
      context.log.error("model records 0x%02x at descriptor %u, the case wants an AXI read error at descriptor 0",
                        session.model.read(reg::kErrCode), session.model.read(reg::kErrIndex));

    // the failed ring runs again once the fault is gone and the error cleared
    session.tb.axi.clear_error_ranges();
    session.model.clear_error_ranges();
    session.write(reg::kIntStatus, reg::kIntError);
    session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
    if (!session.wait_idle()) return;
    session.model.clear_undefined();
    if (!session.check("rerun")) return;

    session.write(reg::kCtrl, 0);
    session.setup_ring(session.allocate(kDescriptorBytes * 8, 128, 0, "descriptor ring"), 3);
    session.write(reg::kCtrl, reg::kCtrlEnable);
  }

  LayerShape last = convolution;
  last.codebook = kCodebookIndex2;
  run_weight_ring(session, {session.build(depthwise), session.build(plain), session.build(last)}, "new ring");
}

// A deformable layer with 4-bit main weights whose samples all lie far right of their windows, so
// they are read as gather lines: once the first line read is out the memory holds every response
// until all 16 read IDs are in use, and the block is aborted. Bulk loads alone never take all 16
// IDs, because some are kept for lines. A new ring of codebook layers runs after it.
KB_TEST(cb_abort, "ci") {
  Session session(context);
  session.start(3);
  session.model.set_auto_run(false);
  LayerShape shape;
  shape.mode = Opcode::kDeformable;
  shape.codebook = kCodebookIndex4;
  shape.offset_src_mem = true;
  shape.mask_en = true;
  shape.in_w = 64;
  shape.in_h = 16;
  shape.in_c = 32;
  shape.out_c = 96;
  shape.out_w = 16;
  shape.out_h = 8;
  shape.tile_w = 8;
  shape.tile_h = 4;
  shape.margin = 0;
  shape.offset_pixels = 1;
  const Descriptor d = session.build(shape);

  // every tap 30 pixels to the right, at a fraction that gives all four corners weight
  constexpr unsigned kFarColumn = 24;
  for (unsigned y = 0; y < d.out_h; ++y)
    for (unsigned x = 0; x < d.out_w; ++x)
      for (unsigned tap = 0; tap < 9; ++tap) {
        const int dy = static_cast<int>(session.random.range(-192, 192));
        const int dx = 64 * 30 + 1 + static_cast<int>(session.random.below(63));
        const uint8_t offsets[4] = {static_cast<uint8_t>(dy), static_cast<uint8_t>(dy >> 8), static_cast<uint8_t>(dx),
                                    static_cast<uint8_t>(dx >> 8)};
        const uint64_t record = d.ofs_base + uint64_t{x} * d.ofs_pixel_stride + uint64_t{y} * d.ofs_row_stride;
        session.poke(record + 4 * tap, offsets, 4);
      }

  const uint64_t tensor_bytes = uint64_t{d.in_group_stride} * ((d.in_c + 15) / 16);
  auto line_read = [&](const AxiReadRequest& request) {
    if (request.address < d.in_base || request.address >= d.in_base + tensor_bytes) return false;
    const uint64_t within_row = (request.address - d.in_base) % d.in_group_stride % d.in_row_stride;
    return within_row / d.in_pixel_stride >= kFarColumn;
  };
  auto lines_outstanding = [&]() {
    const uint16_t in_use = session.tb.axi.read_ids_in_use();
    std::vector<bool> counted(16, false);
    unsigned count = 0;
    const auto& requests = session.tb.axi.read_requests();
    for (auto request = requests.rbegin(); request != requests.rend(); ++request) {
      if (counted[request->id]) continue;
      counted[request->id] = true;
      if ((in_use >> request->id & 1) && line_read(*request)) ++count;
    }
    return count;
  };

  session.tb.axi.clear_read_requests();
  session.submit(d);
  if (!session.tb.wait_until([&] { return lines_outstanding() > 0 || session.tb.irq(); }, 400000,
                             "the first gather line read"))
    return;
  if (session.tb.irq()) {
    context.log.error("no gather line read before the interrupt (ERR_CODE 0x%02x)", session.tb.read(reg::kErrCode));
    return;
  }
  bool released = false;
  session.tb.axi.hold_reads_until([&] { return released; });
  const bool full =
      session.tb.wait_until([&] { return session.tb.axi.read_ids_in_use() == 0xffff; }, 20000, "all 16 read IDs in use");
  context.log.note("abort with %u reads outstanding, %u of them gather lines", session.tb.axi.reads_in_flight(),
                   lines_outstanding());
  if (!full) {
    released = true;
    return;
  }

  session.tb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  const uint64_t abort_cycle = session.tb.cycle();
  session.tb.step(300);
  if (!(session.tb.read(reg::kStatus) & reg::kStatusAborting))
    context.log.error("STATUS.ABORTING clear while reads are still held");
  released = true;
  if (!session.wait_idle()) return;

  // the abort may take two cycles to reach the read side
  expect_no_read_after(session, abort_cycle, "the abort", "abort");
  const AxiStatistics& statistics = session.tb.axi.statistics();
  if (statistics.read_beats != statistics.requested_read_beats || !session.tb.axi.idle())
    context.log.error("%" PRIu64 " of %" PRIu64 " read beats taken after the abort", statistics.read_beats,
                      statistics.requested_read_beats);
  if (!(session.tb.read(reg::kIntStatus) & reg::kIntAborted)) context.log.error("INT_STATUS.ABORTED not set");

  const unsigned head = session.tb.read(reg::kRingHead);
  session.model.run((head + session.model.entries() - session.model.head()) % session.model.entries());
  session.model.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.model.set_auto_run(true);
  session.check("aborted");

  session.write(reg::kIntStatus, reg::kIntAborted);
  session.write(reg::kCtrl, 0);
  session.setup_ring(session.allocate(kDescriptorBytes * 4, 128, 0, "descriptor ring"), 2);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  LayerShape warped = shape;
  warped.in_w = 12;
  warped.in_h = 8;
  warped.out_w = warped.out_h = 0;
  warped.margin = 2;
  warped.codebook = kCodebookIndex2;
  LayerShape convolution = tiny();
  convolution.in_w = 12;
  convolution.in_h = 6;
  convolution.out_c = 40;
  convolution.codebook = kCodebookIndex4;
  convolution.irq_en = true;
  run_weight_ring(session, {session.build(warped), session.build(convolution)}, "new ring after the abort");
}
