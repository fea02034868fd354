#include <cinttypes>
#include <functional>

#include "attention_layers.h"
#include "common.h"

using namespace kb;

namespace {

AttentionShape tiny_attention() {
  AttentionShape shape;
  shape.levels = 2;
  shape.points = 2;
  shape.head_size = 16;
  shape.heads = 2;
  shape.level[0] = {6, 5};
  shape.level[1] = {3, 3};
  shape.out_w = 5;
  shape.out_h = 2;
  shape.tile_w = 4;
  shape.irq_en = false;
  return shape;
}

// level 0 as large as one channel group's activation buffer holds
void full_buffer(AttentionShape& shape) {
  shape.level[0] = {64, 64};
  shape.level[1] = {4, 4};
}

void set_attention(DescriptorWords& words, unsigned levels, unsigned points, unsigned head_size, unsigned heads) {
  words[7] = (levels & 7) | ((points & 7) << 4) | ((head_size & 0x7f) << 8) | ((heads & 0x1f) << 16);
}

uint32_t pair(unsigned low, unsigned high) { return (low & 0xfff) | ((high & 0xfff) << 16); }

// a built attention layer with its level table, both edited by a case before they are written
struct Attention {
  Session* session;
  Descriptor d;
  LevelTable table;
};

Attention build(Session& session, const AttentionShape& shape) {
  Attention layer;
  layer.session = &session;
  layer.d = session.stimulus.build_attention(shape);
  layer.table = level_table(session.expected, layer.d);
  return layer;
}

DescriptorWords attention_words(Session& session, const AttentionShape& shape) {
  return encode(session.stimulus.build_attention(shape));
}

struct BadAttention {
  const char* name;
  unsigned code;
  std::function<void(AttentionShape&)> shape;
  std::function<void(Attention&)> layer;
  std::function<void(DescriptorWords&)> words;
  // a raw edit of the level table in memory: entry, word, bits to set
  int entry = -1;
  unsigned entry_word = 0;
  uint32_t entry_bits = 0;
};

std::vector<BadAttention> bad_attention() {
  constexpr unsigned kField = kErrAttnField;
  constexpr unsigned kShape = kErrAttnShape;
  constexpr unsigned kChannels = kErrAttnChannels;
  constexpr unsigned kLayout = kErrAttnLayout;
  constexpr unsigned kWindow = kErrAttnWindow;
  constexpr unsigned kWindowFit = kErrAttnWindowFit;
  constexpr unsigned kRecords = kErrAttnRecords;
  auto none_shape = [](AttentionShape&) {};
  auto none_layer = [](Attention&) {};
  auto none_words = [](DescriptorWords&) {};
  auto word = [](unsigned index, uint32_t bits) { return [index, bits](DescriptorWords& w) { w[index] |= bits; }; };
  auto level = [](unsigned index, std::function<void(LevelEntry&)> edit) {
    return [index, edit](Attention& layer) { edit(layer.table[index]); };
  };
  std::vector<BadAttention> cases = {
      // reserved bits of the attention word, and of the words reserved in every mode
      {"attention word bit 3", kErrReserved, none_shape, none_layer, word(7, 1u << 3)},
      {"attention word bit 7", kErrReserved, none_shape, none_layer, word(7, 1u << 7)},
      {"attention word bit 15", kErrReserved, none_shape, none_layer, word(7, 1u << 15)},
      {"attention word bit 21", kErrReserved, none_shape, none_layer, word(7, 1u << 21)},
      {"attention word bit 31", kErrReserved, none_shape, none_layer, word(7, 1u << 31)},
      {"attention word 30", kErrReserved, none_shape, none_layer, word(30, 1u)},
      {"weight base bit 40", kErrReserved, none_shape, none_layer, word(19, 1u << 8)},
      {"offset parameter base bit 40", kErrReserved, none_shape, none_layer, word(29, 1u << 8)},

      // fields of other modes
      {"int4 weights", kField, none_shape, none_layer, word(0, 1u << 4)},
      {"mask", kField, none_shape, none_layer, word(0, 1u << 8)},
      {"memory offsets", kField, none_shape, none_layer, word(0, 1u << 9)},
      {"offset groups", kField, none_shape, none_layer, word(0, 1u << 10)},
      {"pool", kField, none_shape, none_layer, word(0, 1u << 13)},
      {"offset output", kField, none_shape, none_layer, word(0, 1u << 15)},
      {"pad value", kField, none_shape, none_layer, word(0, 0x05u << 16)},
      {"geometry", kField, none_shape, none_layer, word(1, 1u)},
      {"geometry margin", kField, none_shape, none_layer, word(1, 1u << 26)},
      {"input size", kField, none_shape, none_layer, word(2, pair(4, 4))},
      {"input pixel stride", kField, none_shape, none_layer, word(10, 16)},
      {"input row stride", kField, none_shape, none_layer, word(11, 256)},
      {"input group stride", kField, none_shape, none_layer, word(12, 4096)},
      {"weight base", kField, none_shape, none_layer, word(18, 0x1000)},
      {"weight base high", kField, none_shape, none_layer, word(19, 1)},
      {"record row stride", kField, none_shape, none_layer, word(25, 64)},
      {"offset parameter base", kField, none_shape, none_layer, word(28, 0x100)},
      {"offset parameter base high", kField, none_shape, none_layer, word(29, 1)},

      // levels, points, head size and heads in range
      {"levels 0", kShape, none_shape, none_layer, [](DescriptorWords& w) { set_attention(w, 0, 2, 16, 2); }},
      {"levels 5", kShape, none_shape, none_layer, [](DescriptorWords& w) { set_attention(w, 5, 2, 16, 2); }},
      {"levels 7", kShape, none_shape, none_layer, [](DescriptorWords& w) { set_attention(w, 7, 2, 16, 2); }},
      {"points 0", kShape, none_shape, none_layer, [](DescriptorWords& w) { set_attention(w, 2, 0, 16, 2); }},
      {"points 5", kShape, none_shape, none_layer, [](DescriptorWords& w) { set_attention(w, 2, 5, 16, 2); }},
      {"head size 0", kShape, none_shape, none_layer, [](DescriptorWords& w) { set_attention(w, 2, 2, 0, 2); }},
      {"head size 8", kShape, none_shape, none_layer, [](DescriptorWords& w) { set_attention(w, 2, 2, 8, 4); }},
      {"head size 24", kShape, none_shape, none_layer, [](DescriptorWords& w) { set_attention(w, 2, 2, 24, 1); }},
      {"head size 80", kShape, none_shape, none_layer, [](DescriptorWords& w) { set_attention(w, 2, 2, 80, 1); }},
      {"heads 0", kShape, none_shape, none_layer, [](DescriptorWords& w) { set_attention(w, 2, 2, 16, 0); }},
      {"heads 17", kShape, none_shape, none_layer, [](DescriptorWords& w) { set_attention(w, 2, 2, 16, 17); }},

      // sizes, then channels against H x D
      {"out_w 0", kErrSize, none_shape, [](Attention& l) { l.d.out_w = 0; }, none_words},
      {"out_h 0", kErrSize, none_shape, [](Attention& l) { l.d.out_h = 0; }, none_words},
      {"in_c 0", kErrSize, none_shape, [](Attention& l) { l.d.in_c = 0; }, none_words},
      {"out_c 0", kErrSize, none_shape, [](Attention& l) { l.d.out_c = 0; }, none_words},
      {"in_c above H x D", kChannels, none_shape, [](Attention& l) { l.d.in_c += 16; }, none_words},
      {"out_c below H x D", kChannels, none_shape, [](Attention& l) { l.d.out_c -= 16; }, none_words},
      {"out_c not a group multiple", kChannels, none_shape, [](Attention& l) { l.d.out_c += 1; }, none_words},

      // tile, clip, alignment
      {"tile_w 0", kErrTileShape, none_shape, [](Attention& l) { l.d.tile_w = 0; }, none_words},
      {"tile_w 129", kErrTileShape, none_shape, [](Attention& l) { l.d.tile_w = 129; }, none_words},
      {"tile_h 0", kErrTileShape, none_shape, [](Attention& l) { l.d.tile_h = 0; }, none_words},
      {"tile_h 2", kErrTileShape, none_shape, [](Attention& l) { l.d.tile_h = 2; }, none_words},
      {"clip", kErrClip, none_shape, [](Attention& l) { l.d.clip_min = 10; l.d.clip_max = -10; }, none_words},
      {"parameter base", kErrAlign, none_shape, [](Attention& l) { l.d.par_base += 8; }, none_words},
      {"level table base off 16 bytes", kErrAlign, none_shape, [](Attention& l) { l.d.in_base += 8; }, none_words},
      // a region that holds 128 bytes from the base whichever way the block rounds it
      {"level table base off 128 bytes", kErrAlign, none_shape,
       [](Attention& l) { l.d.in_base = l.session->allocate(2 * kLevelTableBytes, kLevelTableBytes) + 64; },
       none_words},
      {"record base", kErrAlign, none_shape, [](Attention& l) { l.d.ofs_base += 4; }, none_words},
      {"record head stride", kErrAlign, none_shape, [](Attention& l) { l.d.ofs_pixel_stride += 4; }, none_words},
      {"reference base", kErrAlign, none_shape, [](Attention& l) { l.d.ofs_wgt_base += 2; }, none_words},

      // the used level entries
      {"level base", kLayout, none_shape, level(1, [](LevelEntry& v) { v.base += 8; }), none_words},
      {"level row stride", kLayout, none_shape, level(1, [](LevelEntry& v) { v.row_stride += 8; }), none_words},
      {"level group stride", kLayout, none_shape, level(0, [](LevelEntry& v) { v.group_stride -= 8; }),
       none_words},
      {"level width 0", kLayout, none_shape,
       level(1, [](LevelEntry& v) { v.width = 0; v.window_x = v.window_y = v.window_w = v.window_h = 0; }),
       none_words},
      {"level height 0", kLayout, none_shape,
       level(0, [](LevelEntry& v) { v.height = 0; v.window_x = v.window_y = v.window_w = v.window_h = 0; }),
       none_words},
      {"level base bit 40", kLayout, none_shape, none_layer, none_words, 1, 1, 1u << 8},
      {"level base bit 63", kLayout, none_shape, none_layer, none_words, 0, 1, 1u << 31},
      {"level width bit 12", kLayout, none_shape, none_layer, none_words, 1, 4, 1u << 12},
      {"level height bit 28", kLayout, none_shape, none_layer, none_words, 0, 4, 1u << 28},
      {"window origin bit 15", kLayout, none_shape, none_layer, none_words, 1, 5, 1u << 15},
      {"window size bit 31", kLayout, none_shape, none_layer, none_words, 0, 6, 1u << 31},
      {"level word 7", kLayout, none_shape, none_layer, none_words, 1, 7, 1u},

      // windows inside their levels, empty windows all zero
      {"window right of level", kWindow, none_shape, level(0, [](LevelEntry& v) { v.window_x = 1; }), none_words},
      {"window below level", kWindow, none_shape,
       level(1, [](LevelEntry& v) { v.window_y = 2; v.window_h = 2; }), none_words},
      {"window wider than level", kWindow, none_shape, level(1, [](LevelEntry& v) { v.window_w = 4; }),
       none_words},
      {"window of 257 columns", kWindow, [](AttentionShape& s) { s.level[0] = {300, 2, 0, 0, 257, 2}; }, none_layer,
       none_words},
      {"empty window with height", kWindow, none_shape, level(0, [](LevelEntry& v) { v.window_w = 0; }),
       none_words},
      {"empty window with origin", kWindow, none_shape,
       level(1, [](LevelEntry& v) { v.window_w = v.window_h = 0; v.window_x = 1; v.window_y = 0; }), none_words},

      // windows of one group within one activation buffer
      {"windows of 1,025 words", kWindowFit, full_buffer, level(1, [](LevelEntry& v) { v.window_w = 2; v.window_h = 2; }),
       none_words},
      {"windows of 1,028 words", kWindowFit, full_buffer, none_layer, none_words},

      // records and reference points of a tile within half the offset buffer
      {"tile of 114 queries at 4 points", kRecords, none_shape, [](Attention& l) { l.d.tile_w = 114; },
       none_words},
      {"tile of 128 queries at 4 points", kRecords, none_shape, [](Attention& l) { l.d.tile_w = 128; },
       none_words},
      {"tile of 32 queries at 16 points", kRecords,
       [](AttentionShape& s) { s.levels = 4; s.points = 4; s.level[2] = {2, 2}; s.level[3] = {1, 1}; },
       [](Attention& l) { l.d.tile_w = 32; }, none_words},

      // with a fault of a later rule present, the earlier rule is reported
      {"reserved before field", kErrReserved, none_shape, none_layer,
       [](DescriptorWords& w) { w[7] |= 1u << 3; w[1] = 1; }},
      {"field before shape", kField, none_shape, none_layer,
       [](DescriptorWords& w) { w[0] |= 1u << 8; set_attention(w, 0, 2, 16, 2); }},
      {"shape before size", kShape, none_shape, [](Attention& l) { l.d.out_w = 0; },
       [](DescriptorWords& w) { set_attention(w, 2, 0, 16, 2); }},
      {"size before channels", kErrSize, none_shape, [](Attention& l) { l.d.out_h = 0; l.d.in_c += 16; },
       none_words},
      {"channels before tile", kChannels, none_shape, [](Attention& l) { l.d.out_c += 16; l.d.tile_h = 2; },
       none_words},
      {"tile before clip", kErrTileShape, none_shape,
       [](Attention& l) { l.d.tile_w = 0; l.d.clip_min = 1; l.d.clip_max = 0; }, none_words},
      {"clip before alignment", kErrClip, none_shape,
       [](Attention& l) { l.d.clip_min = 1; l.d.clip_max = 0; l.d.par_base += 8; }, none_words},
      {"alignment before layout", kErrAlign, none_shape,
       [](Attention& l) { l.d.ofs_base += 4; l.table[1].row_stride += 8; }, none_words},
      {"layout before window", kLayout, none_shape,
       [](Attention& l) { l.table[0].base += 8; l.table[1].window_x = 2; }, none_words},
      {"window before fit", kWindow, full_buffer,
       [](Attention& l) { l.table[1].window_w = 2; l.table[1].window_h = 2; l.table[1].window_x = 3; },
       none_words},
      {"fit before records", kWindowFit, full_buffer, [](Attention& l) { l.d.tile_w = 128; }, none_words},
  };
  return cases;
}

// the valid layers at the limits of the rules, run after the faults
std::vector<AttentionShape> limit_layers() {
  AttentionShape fit = tiny_attention();
  full_buffer(fit);
  fit.level[1].window_w = fit.level[1].window_h = 0;
  fit.out_w = 6;
  AttentionShape tile = tiny_attention();
  tile.out_w = 120;
  tile.out_h = 2;
  tile.tile_w = largest_tile(4);
  AttentionShape columns = tiny_attention();
  columns.level[0] = {256, 2};
  AttentionShape wide = tiny_attention();
  wide.levels = 4;
  wide.points = 4;
  wide.level[2] = {2, 2};
  wide.level[3] = {1, 1};
  wide.out_w = 40;
  wide.tile_w = largest_tile(16);
  return {fit, tile, columns, wide};
}

}  // namespace

// every validity rule of opcode 4, alone and against the rule checked after it; each is
// recorded once the layer before it completes, then repaired and cleared
KB_TEST(attention_decode_errors, "ci attention") {
  Session session(context);
  session.start(3);
  const std::vector<BadAttention> cases = bad_attention();
  for (size_t index = 0; index < cases.size() && !session.tb.halted(); ++index) {
    const BadAttention& bad = cases[index];
    AttentionShape shape = tiny_attention();
    bad.shape(shape);
    Attention layer = build(session, shape);
    bad.layer(layer);
    LevelTableWords table = encode_levels(layer.table);
    for (unsigned word = kLevelEntryWords * layer.d.levels; word < kLevelTableWords; ++word)
      table[word] = session.expected.read32(layer.d.level_table_base() + 4 * word);
    if (bad.entry >= 0) table[kLevelEntryWords * bad.entry + bad.entry_word] |= bad.entry_bits;
    // a misaligned table base names a table the case leaves where it was
    if (layer.d.level_table_base() % kLevelTableBytes == 0) session.stimulus.write_level_table(layer.d, table);
    DescriptorWords words = encode(layer.d);
    bad.words(words);
    const ErrorCode wanted = validate(words, session.expected);
    if (wanted != bad.code) {
      context.log.error("%s: model gives %s, the case wants %s", bad.name, error_name(wanted), error_name(bad.code));
      continue;
    }

    const unsigned bad_index = (session.model.tail() + 1) % session.model.entries();
    session.submit({attention_words(session, tiny_attention()), words});
    if (!session.wait_idle()) break;
    const unsigned errors = context.log.errors();
    session.check(bad.name);
    if (context.log.errors() != errors) context.log.note("case %s (%s)", bad.name, error_name(bad.code));

    session.place(bad_index, attention_words(session, tiny_attention()));
    session.write(reg::kIntStatus, reg::kIntError);
    session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
    if (!session.wait_idle()) break;
    session.check("repaired");
  }

  // the limits themselves are legal
  std::vector<DescriptorWords> ring;
  for (const AttentionShape& shape : limit_layers()) ring.push_back(attention_words(session, shape));
  ring.back()[0] |= 1u << 5;
  session.submit(ring);
  if (session.wait_idle()) session.check("layers at the limits");
  if (session.model.read(reg::kErrCode) != 0)
    context.log.error("model refuses a layer at the limits with %s", error_name(session.model.read(reg::kErrCode)));
}

namespace {

enum class AttentionFault { kLevelTable, kWindowLoad, kRecordLoad, kReferenceLoad, kMissLine };

void attention_axi_error(TestContext& context, AttentionFault fault, AxiResponse response) {
  Session session(context);
  session.start(2);
  AttentionShape before = tiny_attention();
  before.irq_en = true;
  const Descriptor first = session.stimulus.build_attention(before);
  AttentionShape shape = tiny_attention();
  shape.irq_en = true;
  shape.fence = true;
  shape.out_w = 9;
  shape.out_h = 3;
  shape.tile_w = 5;
  shape.level[0] = {12, 7};
  shape.level[1] = {6, 4};
  // level 1 without a window, so every point on it is fetched as lines
  if (fault == AttentionFault::kMissLine) shape.level[1].window_w = shape.level[1].window_h = 0;
  const Descriptor d = session.stimulus.build_attention(shape);
  const LevelTable table = level_table(session.expected, d);
  uint64_t low = 0;
  switch (fault) {
    case AttentionFault::kLevelTable: low = d.level_table_base() + 16; break;
    case AttentionFault::kWindowLoad: low = table[1].pixel_address(4, 2, 1); break;
    case AttentionFault::kRecordLoad: low = d.record_address(17, 1, 2); break;
    case AttentionFault::kReferenceLoad: low = d.reference_address(12); break;
    case AttentionFault::kMissLine: {
      // all four corners of the point carry weight, so both lines are fetched
      const AttentionPoint point = aim_point(session.expected, d, table, 11, 1, 2, 1, 32, 200);
      session.stimulus.set_attention_point(d, 11, 0, 1, 0, point.dy, point.dx, point.weight);
      low = table[1].pixel_address(2, 1, 0);
      break;
    }
  }
  const uint64_t high = low + 4;
  session.tb.axi.add_error_range(low, high, true, false, response);
  session.model.add_error_range(low, high, true, false);

  // a level table is read with its descriptor, ahead of the layers before it, and its error is
  // recorded against the oldest descriptor not yet completed, so that fault goes on a ring of one
  const bool alone = fault == AttentionFault::kLevelTable;
  if (alone) session.submit(d);
  else session.submit({encode(first), encode(d)});
  if (!session.wait_idle()) return;
  session.check("after the error");
  if (!session.tb.axi.idle()) context.log.error("memory still has transactions after the drain");
  const unsigned index = alone ? 0 : 1;
  if (session.model.read(reg::kErrCode) != kErrAxiRead || session.model.read(reg::kErrIndex) != index)
    context.log.error("model records 0x%02x at descriptor %u, the case wants an AXI read error at descriptor %u",
                      session.model.read(reg::kErrCode), session.model.read(reg::kErrIndex), index);

  // the failed layer runs again once the fault is gone and the error cleared
  session.tb.axi.clear_error_ranges();
  session.model.clear_error_ranges();
  session.write(reg::kIntStatus, reg::kIntError);
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  if (!session.wait_idle()) return;
  session.model.clear_undefined();
  session.check("rerun");

  // and a new ring of attention and convolution layers runs correctly
  session.write(reg::kCtrl, 0);
  const uint64_t base = session.allocate(kDescriptorBytes * 8, 128);
  session.setup_ring(base, 3);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  LayerShape convolution;
  convolution.in_w = 6;
  convolution.in_h = 5;
  AttentionShape next = shape;
  next.fence = false;
  next.heads = 1;
  next.head_size = 48;
  session.submit({attention_words(session, next), encode(session.build(convolution)),
                  attention_words(session, before)});
  if (session.wait_idle()) session.check("new ring");
}

}  // namespace

KB_TEST(attention_axi_error_level_table, "ci attention") {
  attention_axi_error(context, AttentionFault::kLevelTable, kAxiSlverr);
}
KB_TEST(attention_axi_error_window_load, "ci attention") {
  attention_axi_error(context, AttentionFault::kWindowLoad, kAxiDecerr);
}
KB_TEST(attention_axi_error_record_load, "ci attention") {
  attention_axi_error(context, AttentionFault::kRecordLoad, kAxiSlverr);
}
KB_TEST(attention_axi_error_reference_load, "ci attention") {
  attention_axi_error(context, AttentionFault::kReferenceLoad, kAxiDecerr);
}
KB_TEST(attention_axi_error_miss_line, "ci attention") {
  attention_axi_error(context, AttentionFault::kMissLine, kAxiSlverr);
}

// line reads of a level without a window fill all 16 read IDs, held by the memory, and the
// block is aborted; a new ring runs after it
KB_TEST(attention_abort_reads_outstanding, "ci attention") {
  Session session(context);
  session.start(3);
  session.model.set_auto_run(false);
  AttentionShape shape;
  shape.levels = 2;
  shape.points = 4;
  shape.head_size = 32;
  shape.heads = 2;
  shape.level[0] = {40, 24};
  shape.level[0].window_w = shape.level[0].window_h = 0;
  shape.level[1] = {8, 6};
  shape.out_w = 60;
  shape.out_h = 1;
  shape.tile_w = 30;
  shape.offset_pixels = 12.0;
  const Descriptor d = session.stimulus.build_attention(shape);
  const LevelEntry level = level_table(session.expected, d)[0];
  const uint64_t level_low = level.base;
  const uint64_t level_high = level.pixel_address(level.width - 1, level.height - 1, d.channel_groups() - 1) + 16;
  auto line_read = [&](const AxiReadRequest& request) {
    return request.address >= level_low && request.address < level_high;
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
                             "the first line read"))
    return;
  if (session.tb.irq()) {
    context.log.error("no line read before the interrupt (ERR_CODE 0x%02x)", session.tb.read(reg::kErrCode));
    return;
  }
  bool released = false;
  session.tb.axi.hold_reads_until([&] { return released; });
  const bool full =
      session.tb.wait_until([&] { return session.tb.axi.read_ids_in_use() == 0xffff; }, 20000, "all 16 read IDs in use");
  context.log.note("abort with %u reads outstanding, %u of them line reads", session.tb.axi.reads_in_flight(),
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
  const uint64_t base = session.allocate(kDescriptorBytes * 4, 128);
  session.setup_ring(base, 2);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  AttentionShape after = tiny_attention();
  after.irq_en = true;
  session.submit({attention_words(session, shape), attention_words(session, after)});
  if (session.wait_idle()) session.check("new ring after the abort");
}
