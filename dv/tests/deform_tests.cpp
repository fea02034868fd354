#include <algorithm>
#include <cinttypes>

#include "common.h"
#include "sampler_monitor.h"

using namespace kb;

namespace {

// several tiles and output-channel groups, so buffers and accumulator pairs are reused
LayerShape deformable(unsigned in_c, unsigned out_c, unsigned groups_log2, bool memory_offsets, bool mask,
                      bool int4) {
  LayerShape shape;
  shape.mode = Opcode::kDeformable;
  shape.int4 = int4;
  shape.in_w = 13;
  shape.in_h = 11;
  shape.in_c = in_c;
  shape.out_c = out_c;
  shape.groups_log2 = groups_log2;
  shape.mask_en = mask;
  shape.offset_src_mem = memory_offsets;
  shape.tile_w = 8;
  shape.tile_h = 8 >> groups_log2;
  shape.margin = 1;
  shape.offset_pixels = 3;
  return shape;
}

// the layer for the directed cases: small random offsets that stay inside a margin of two
LayerShape directed(bool mask, bool int4 = false) {
  LayerShape shape = deformable(int4 ? 32 : 16, 32, 0, true, mask, int4);
  shape.in_w = 24;
  shape.in_h = 12;
  shape.tile_w = 8;
  shape.tile_h = 8;
  shape.offset_pixels = 1;
  shape.margin = 2;
  return shape;
}

uint64_t record_address(const Descriptor& d, unsigned x, unsigned y, unsigned group) {
  return d.ofs_base + uint64_t{x} * d.ofs_pixel_stride + uint64_t{y} * d.ofs_row_stride +
         kOffsetRecordBytes * group;
}

void set_offset(Session& session, const Descriptor& d, unsigned x, unsigned y, unsigned group, unsigned tap, int dy,
                int dx, uint8_t mask) {
  const uint64_t record = record_address(d, x, y, group);
  const uint8_t offsets[4] = {static_cast<uint8_t>(dy), static_cast<uint8_t>(dy >> 8), static_cast<uint8_t>(dx),
                              static_cast<uint8_t>(dx >> 8)};
  session.poke(record + 4 * tap, offsets, 4);
  session.poke(record + 36 + tap, &mask, 1);
}

// share of samples with a corner of nonzero weight in the image but outside the tile's receptive
// field widened by the margin, which is the window the stimulus aims its offsets at
double window_miss_share(const Descriptor& d, const std::vector<OffsetRecord>& offsets) {
  unsigned window_w = 0;
  unsigned window_h = 0;
  tile_window(d, &window_w, &window_h);
  const unsigned groups = d.groups();
  uint64_t samples = 0;
  uint64_t misses = 0;
  for (unsigned oy = 0; oy < d.out_h; ++oy)
    for (unsigned ox = 0; ox < d.out_w; ++ox) {
      const int window_x = static_cast<int>(ox / d.tile_w * d.tile_w * d.stride_w) - static_cast<int>(d.pad_left) -
                           static_cast<int>(d.margin);
      const int window_y = static_cast<int>(oy / d.tile_h * d.tile_h * d.stride_h) - static_cast<int>(d.pad_top) -
                           static_cast<int>(d.margin);
      for (unsigned t = 0; t < 9; ++t)
        for (unsigned g = 0; g < groups; ++g) {
          const OffsetRecord& record = offsets[(static_cast<size_t>(oy) * d.out_w + ox) * groups + g];
          const int py = static_cast<int>(oy * d.stride_h + t / 3 * d.dil_h) - static_cast<int>(d.pad_top);
          const int px = static_cast<int>(ox * d.stride_w + t % 3 * d.dil_w) - static_cast<int>(d.pad_left);
          const BilinearCorners corners =
              bilinear_corners({64 * py + record.dy[t], 64 * px + record.dx[t], d.mask_en ? record.mask[t] : 256u},
                               d.in_w, d.in_h);
          bool miss = false;
          for (unsigned corner = 0; corner < 4; ++corner) {
            const int x = corners.x0 + static_cast<int>(corner & 1) - window_x;
            const int y = corners.y0 + static_cast<int>(corner >> 1) - window_y;
            if (corners.weight[corner] != 0 &&
                (x < 0 || y < 0 || x >= static_cast<int>(window_w) || y >= static_cast<int>(window_h)))
              miss = true;
          }
          ++samples;
          misses += miss;
        }
    }
  return samples ? double(misses) / double(samples) : 0;
}

// a descriptor that the block refused is named before the full comparison
void report_refusal(Session& session) {
  const uint32_t code = session.tb.read(reg::kErrCode);
  if (code != 0 && session.model.read(reg::kErrCode) != code)
    session.log.error("block refused descriptor %u with %s (0x%02x)", session.tb.read(reg::kErrIndex),
                      error_name(code), code);
}

bool finish(Session& session, const char* label) {
  if (!session.wait_idle()) return false;
  report_refusal(session);
  return session.check(label);
}

// one ring of built descriptors, each of which must send at least the given share of its
// samples outside the window
bool run_ring(Session& session, const std::vector<Descriptor>& layers, const char* label, double least_misses) {
  std::vector<DescriptorWords> ring;
  for (const Descriptor& d : layers) {
    const DescriptorWords words = encode(d);
    const ErrorCode code = validate(words);
    if (code != kErrNone) {
      session.log.error("%s: test built an invalid descriptor (%s)", label, error_name(code));
      return false;
    }
    if (d.mode() == Opcode::kDeformable) {
      const Layer layer(d, session.expected);
      const double share = window_miss_share(d, layer.data().offsets);
      session.log.note("%s, layer %zu: G %u, %s, %s, %s offsets, %.1f%% of samples outside the window", label,
                       ring.size(), d.groups(), d.wgt_int4 ? "INT4" : "INT8", d.mask_en ? "mask" : "no mask",
                       d.offset_src_mem ? "memory" : "fused", 100.0 * share);
      if (share < least_misses)
        session.log.error("%s: stimulus sends only %.1f%% of samples outside the window, below %.1f%%", label,
                          100.0 * share, 100.0 * least_misses);
    }
    ring.push_back(words);
  }
  session.submit(ring);
  return finish(session, label);
}

bool run_shapes(Session& session, const std::vector<LayerShape>& shapes, const char* label,
                double least_misses = 0.02) {
  std::vector<Descriptor> layers;
  for (const LayerShape& shape : shapes) layers.push_back(session.build(shape));
  return run_ring(session, layers, label, least_misses);
}

int fraction(Random& random) { return 1 + static_cast<int>(random.below(63)); }

struct Variant {
  bool mask;
  bool int4;
};

const Variant kVariants[] = {{true, false}, {false, false}, {true, true}, {false, true}};

}  // namespace

KB_TEST(deform_memory_offsets, "ci deform sampler") {
  Session session(context);
  session.start();
  LayerShape strided = deformable(32, 48, 0, true, true, false);
  strided.stride_h = strided.stride_w = 2;
  strided.dil_h = strided.dil_w = 2;
  strided.pad_top = strided.pad_left = 2;
  strided.tile_w = 4;
  strided.tile_h = 3;
  run_shapes(session,
             {deformable(32, 80, 0, true, true, false), deformable(16, 32, 0, true, false, false),
              deformable(64, 40, 0, true, true, true), deformable(32, 32, 0, true, false, true), strided},
             "deformable, offsets from memory");
}

KB_TEST(deform_fused_offsets, "ci deform sampler") {
  Session session(context);
  session.start();
  run_shapes(session,
             {deformable(32, 64, 0, false, true, false), deformable(16, 40, 0, false, false, false),
              deformable(32, 32, 0, false, true, true), deformable(64, 16, 0, false, false, true)},
             "deformable, fused offsets");
}

KB_TEST(deform_groups, "ci deform sampler") {
  Session session(context);
  session.start();
  run_shapes(session,
             {deformable(32, 32, 1, true, true, false), deformable(64, 20, 2, true, false, false),
              deformable(32, 16, 1, false, false, false), deformable(64, 40, 2, false, true, false),
              deformable(64, 32, 1, true, true, true), deformable(64, 32, 2, false, false, true)},
             "deformable, 1, 2 and 4 groups");
}

// odd channel-group counts leave the second half of an INT4 pair empty, and with two groups
// the two halves of a pair belong to different offset groups
KB_TEST(deform_int4, "ci deform sampler") {
  Session session(context);
  session.start();
  run_shapes(session,
             {deformable(48, 32, 0, true, true, true), deformable(16, 32, 0, false, false, true),
              deformable(32, 40, 1, true, true, true), deformable(32, 96, 0, true, false, true)},
             "deformable int4");
}

// one- and two-pixel tiles, where a replay step follows its live step closely and a pass
// follows the previous pass of its buffer closely
KB_TEST(deform_short_passes, "ci deform sampler") {
  Session session(context);
  session.start();
  LayerShape corner_int4 = deformable(48, 64, 0, true, true, true);
  corner_int4.in_w = 9;
  corner_int4.in_h = 9;
  LayerShape narrow_int8 = deformable(16, 64, 0, true, false, false);
  narrow_int8.in_w = 6;
  narrow_int8.in_h = 3;
  narrow_int8.tile_w = 2;
  narrow_int8.tile_h = 1;
  LayerShape narrow_alone = narrow_int8;
  narrow_alone.out_c = 32;
  run_shapes(session, {corner_int4, narrow_int8, narrow_alone}, "deformable, short passes");
}

// the sampler's corner cases placed by hand in the offset records
KB_TEST(deform_corner_cases, "ci deform sampler") {
  Session session(context);
  session.start();
  const Descriptor d = session.build(directed(true));

  // first sample of the first tile inside the image but far outside the window
  set_offset(session, d, 0, 0, 0, 0, 64 * 9 + 13, 64 * 17 + 50, 200);
  // all nine taps of one pixel miss while its neighbors hit
  for (unsigned tap = 0; tap < 9; ++tap) set_offset(session, d, 3, 2, 0, tap, 96 + 5, 64 * 12 + 1, 255);
  // zero fraction exactly on x = W-1, and samples with -1 < x < 0
  set_offset(session, d, d.out_w - 1, 4, 0, 4, 0, 0, 255);
  set_offset(session, d, d.out_w - 2, 4, 0, 5, 0, 0, 128);
  set_offset(session, d, 0, 5, 0, 3, 7, 33, 255);
  set_offset(session, d, 0, 6, 0, 0, -64 + 1, 64 + 33, 0);
  // wholly outside the image: every corner contributes zero
  set_offset(session, d, 1, 1, 0, 0, -64 * 9, 0, 255);
  run_ring(session, {d}, "deformable corner cases", 0);
}

// x lands exactly on the last column with a zero fraction, so corner 01 lies outside the image
KB_TEST(deform_zero_fraction_right_edge, "ci deform sampler") {
  Session session(context);
  session.start();
  std::vector<Descriptor> layers;
  for (const Variant& variant : kVariants) {
    const Descriptor d = session.build(directed(variant.mask, variant.int4));
    const int last = static_cast<int>(d.in_w) - 1;
    for (unsigned y = 0; y < d.out_h; ++y)
      for (unsigned x = d.out_w - 2; x < d.out_w; ++x)
        for (unsigned tap = 0; tap < 9; ++tap) {
          const int px = static_cast<int>(x) + static_cast<int>(tap % 3) - 1;
          const int dy = (y + tap) % 3 == 0 ? 0 : fraction(session.random);
          set_offset(session, d, x, y, 0, tap, dy, 64 * (last - px), static_cast<uint8_t>(128 + 16 * tap));
        }
    layers.push_back(d);
  }
  run_ring(session, layers, "zero fraction at x = W-1", 0);
}

// -1 < x < 0: the two left corners lie outside the image and the right ones inside
KB_TEST(deform_negative_x, "ci deform sampler") {
  Session session(context);
  session.start();
  std::vector<Descriptor> layers;
  for (const Variant& variant : kVariants) {
    const Descriptor d = session.build(directed(variant.mask, variant.int4));
    for (unsigned y = 0; y < d.out_h; ++y)
      for (unsigned x = 0; x < 2; ++x)
        for (unsigned tap = 0; tap < 9; ++tap) {
          const int px = static_cast<int>(x) + static_cast<int>(tap % 3) - 1;
          set_offset(session, d, x, y, 0, tap, (tap & 1) ? fraction(session.random) : 0,
                     -64 * px - fraction(session.random), static_cast<uint8_t>(session.random.byte() | 1));
        }
    layers.push_back(d);
  }
  run_ring(session, layers, "-1 < x < 0", 0);
}

// -1 < y < 0: the two upper corners lie outside the image
KB_TEST(deform_negative_y, "ci deform sampler") {
  Session session(context);
  session.start();
  std::vector<Descriptor> layers;
  for (const Variant& variant : kVariants) {
    const Descriptor d = session.build(directed(variant.mask, variant.int4));
    for (unsigned y = 0; y < 2; ++y)
      for (unsigned x = 0; x < d.out_w; ++x)
        for (unsigned tap = 0; tap < 9; ++tap) {
          const int py = static_cast<int>(y) + static_cast<int>(tap / 3) - 1;
          set_offset(session, d, x, y, 0, tap, -64 * py - fraction(session.random),
                     (tap & 1) ? 0 : fraction(session.random), static_cast<uint8_t>(session.random.byte() | 1));
        }
    layers.push_back(d);
  }
  run_ring(session, layers, "-1 < y < 0", 0);
}

// every tap of two pixels misses the window while all their neighbors hit
KB_TEST(deform_nine_taps_miss, "ci deform sampler") {
  Session session(context);
  session.start();
  std::vector<Descriptor> layers;
  for (const Variant& variant : kVariants) {
    const Descriptor d = session.build(directed(variant.mask, variant.int4));
    for (unsigned tap = 0; tap < 9; ++tap) {
      set_offset(session, d, 3, 2, 0, tap, fraction(session.random), 64 * 12 + fraction(session.random), 255);
      set_offset(session, d, 12, 9, 0, tap, -64 * 9 + fraction(session.random), fraction(session.random), 77);
    }
    layers.push_back(d);
  }
  run_ring(session, layers, "nine taps of one pixel miss", 0);
}

// the first sample of every tile misses, so its pass waits for memory while later ones are ready
KB_TEST(deform_first_sample_miss, "ci deform sampler") {
  Session session(context);
  session.start();
  std::vector<Descriptor> layers;
  for (bool int4 : {false, true}) {
    const Descriptor d = session.build(directed(true, int4));
    for (unsigned ty = 0; ty < d.out_h; ty += d.tile_h)
      for (unsigned tx = 0; tx < d.out_w; tx += d.tile_w) {
        const int far = tx + 16 < d.in_w ? 14 : -14;
        set_offset(session, d, tx, ty, 0, 0, 64 * 2 + fraction(session.random), 64 * far + fraction(session.random),
                   230);
      }
    layers.push_back(d);
  }
  run_ring(session, layers, "miss on the first sample of each tile", 0);
}

// INT4 weight -8 against activation -128: every sample is exactly -128 and each output channel
// takes one product per tap, so a wrong product moves the result by eight or more
KB_TEST(deform_int4_extremes, "ci deform sampler") {
  Session session(context);
  session.start();
  LayerShape shape = deformable(32, 32, 0, true, false, true);
  shape.in_w = 12;
  shape.in_h = 12;
  shape.pad_top = shape.pad_left = 0;
  shape.out_w = shape.out_h = 8;
  shape.tile_w = shape.tile_h = 8;
  const Descriptor d = session.build(shape);

  const std::vector<uint8_t> element(16, 0x80);
  for (unsigned y = 0; y < d.in_h; ++y)
    for (unsigned x = 0; x < d.in_w; ++x)
      for (unsigned g = 0; g < 2; ++g)
        session.poke(d.in_base + uint64_t{x} * d.in_pixel_stride + uint64_t{y} * d.in_row_stride +
                         uint64_t{g} * d.in_group_stride,
                     element.data(), element.size());

  std::vector<uint8_t> weights(kWeightBlockBytes * 9, 0);
  for (unsigned t = 0; t < 9; ++t)
    for (unsigned n = 0; n < 32; ++n) {
      const unsigned c = (n + t) % 32;
      uint8_t& byte = weights[kWeightBlockBytes * t + 32 * (c % 16) + n];
      byte = static_cast<uint8_t>(c < 16 ? (byte & 0xf0) | 0x8 : (byte & 0x0f) | 0x80);
    }
  session.poke(d.wgt_base, weights.data(), weights.size());
  session.stimulus.uniform_parameters(d.par_base, d.out_c, 0, 1, 7);

  // fractions only, so all four corners stay inside the image
  for (unsigned y = 0; y < d.out_h; ++y)
    for (unsigned x = 0; x < d.out_w; ++x)
      for (unsigned tap = 0; tap < 9; ++tap)
        set_offset(session, d, x, y, 0, tap, static_cast<int>(session.random.below(64)),
                   static_cast<int>(session.random.below(64)), 0);
  run_ring(session, {d}, "INT4 -8 against -128", 0);
}

namespace {

// an input much wider than the output, so samples sent to the far columns can be fetched only
// as gather lines
LayerShape far_layer() {
  LayerShape shape = deformable(32, 64, 0, true, true, false);
  shape.in_w = 40;
  shape.in_h = 12;
  shape.out_w = 16;
  shape.out_h = 8;
  shape.tile_w = 8;
  shape.tile_h = 4;
  shape.offset_pixels = 1;
  return shape;
}

constexpr unsigned kFarColumn = 24;

}  // namespace

// SLVERR on a gather line in the third tile, after other lines of the layer have arrived
KB_TEST(deform_line_error, "ci deform") {
  Session session(context);
  session.start(2);
  LayerShape before;
  before.in_w = 5;
  before.in_h = 4;
  const Descriptor first = session.build(before);
  LayerShape shape = far_layer();
  shape.fence = true;
  const Descriptor d = session.build(shape);
  set_offset(session, d, 2, 1, 0, 0, 64 * 1 + 9, 64 * 25 + 40, 180);
  set_offset(session, d, 9, 2, 0, 8, 64 * 0 + 31, 64 * 20 + 3, 255);
  set_offset(session, d, 3, 5, 0, 4, 5, 64 * 29 + 10, 200);

  // pixel (32, 5) of channel group 0 is a corner of the last sample only
  const uint64_t low = d.in_base + 32ull * d.in_pixel_stride + 5ull * d.in_row_stride;
  session.tb.axi.add_error_range(low, low + 4, true, false, kAxiSlverr);
  session.model.add_error_range(low, low + 4, true, false);
  session.submit({encode(first), encode(d)});
  if (!session.wait_idle()) return;
  report_refusal(session);
  session.check("after the line error");
  if (!session.tb.axi.idle()) context.log.error("memory still has transactions after the drain");
  if (session.model.read(reg::kErrCode) != kErrAxiRead)
    context.log.error("model: the layer does not read the faulty line, the test is wrong");

  // cleared, the failed layer runs again
  session.tb.axi.clear_error_ranges();
  session.model.clear_error_ranges();
  session.write(reg::kIntStatus, reg::kIntError);
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  if (!session.wait_idle()) return;
  report_refusal(session);
  session.model.clear_undefined();
  session.check("rerun");

  // and a new ring runs correctly
  session.write(reg::kCtrl, 0);
  const uint64_t base = session.allocate(kDescriptorBytes * 8, 128);
  session.setup_ring(base, 3);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  run_shapes(session, {far_layer(), before, deformable(16, 32, 0, true, false, false)}, "new ring", 0);
}

// the memory holds every read response back until all 16 IDs are in use with gather line reads
// among them, and the block is then aborted
KB_TEST(deform_abort_lines, "ci deform") {
  Session session(context);
  session.start(3);
  session.model.set_auto_run(false);
  LayerShape shape = far_layer();
  shape.in_w = 64;
  shape.in_h = 16;
  shape.out_c = 96;
  shape.margin = 0;
  const Descriptor d = session.build(shape);
  for (unsigned y = 0; y < d.out_h; ++y)
    for (unsigned x = 0; x < d.out_w; ++x)
      for (unsigned tap = 0; tap < 9; ++tap)
        set_offset(session, d, x, y, 0, tap, static_cast<int>(session.random.range(-192, 192)),
                   64 * 30 + fraction(session.random), 200);

  const uint64_t tensor_bytes = uint64_t{d.in_group_stride} * 2;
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
  // the interrupt rises early only when the block refuses the layer
  if (!session.tb.wait_until([&] { return lines_outstanding() > 0 || session.tb.irq(); }, 400000,
                             "the first gather line read"))
    return;
  if (session.tb.irq()) {
    report_refusal(session);
    context.log.error("no gather line read before the interrupt");
    return;
  }
  bool released = false;
  session.tb.axi.hold_reads_until([&] { return released; });
  const bool full = session.tb.wait_until([&] { return session.tb.axi.read_ids_in_use() == 0xffff; }, 20000,
                                          "all 16 read IDs in use");
  const unsigned lines = lines_outstanding();
  context.log.note("abort with %u reads outstanding, %u of them gather lines", session.tb.axi.reads_in_flight(),
                   lines);
  if (full && lines == 0) context.log.error("no gather line read among the 16 outstanding reads");

  session.tb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  const uint64_t abort_cycle = session.tb.cycle();
  if (!(session.tb.read(reg::kStatus) & reg::kStatusAborting))
    context.log.error("STATUS.ABORTING clear while the abort drains");
  session.tb.step(300);
  if (!(session.tb.read(reg::kStatus) & reg::kStatusAborting))
    context.log.error("STATUS.ABORTING clear while reads are still held");
  released = true;
  if (!session.wait_idle()) return;

  // the write takes effect at the end of its access phase, and the abort may take two cycles
  // to reach the read side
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
  report_refusal(session);
  session.check("aborted");

  // a new ring runs correctly
  session.write(reg::kIntStatus, reg::kIntAborted);
  session.write(reg::kCtrl, 0);
  const uint64_t base = session.allocate(kDescriptorBytes * 4, 128);
  session.setup_ring(base, 2);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  LayerShape after;
  after.in_w = 6;
  after.in_h = 5;
  run_shapes(session, {after, far_layer()}, "after the abort", 0);
}

// convolutions writing offset and mask records for one, two and four groups, whole records
// with their three zero bytes at the offset strides
KB_TEST(offset_output, "ci deform") {
  Session session(context);
  session.start();
  LayerShape one;
  one.out_offsets = true;
  one.in_w = 9;
  one.in_h = 6;
  one.in_c = 32;
  one.out_c = 27;
  one.tile_w = 4;
  one.tile_h = 3;
  LayerShape two = one;
  two.groups_log2 = 1;
  two.out_c = 54;
  two.in_w = 11;
  two.in_h = 7;
  two.in_c = 48;
  two.tile_w = 5;
  two.tile_h = 4;
  two.int4 = true;
  two.unaligned = true;
  LayerShape four = one;
  four.groups_log2 = 2;
  four.out_c = 108;
  four.in_c = 16;
  four.stride_h = four.stride_w = 2;
  four.in_w = 17;
  four.in_h = 13;
  four.tile_w = 8;
  four.tile_h = 4;
  four.unaligned = true;
  LayerShape four_int4 = four;
  four_int4.int4 = true;
  four_int4.stride_h = four_int4.stride_w = 1;
  four_int4.in_w = 7;
  four_int4.in_h = 5;
  four_int4.in_c = 40;
  run_shapes(session, {one, two, four, four_int4}, "offset output", 0);
}

namespace {

SamplerMonitor::Input monitor_input(Random& random, uint32_t tag, unsigned frac_y, unsigned frac_x, unsigned mask,
                                    bool mask_en, unsigned corner_valid) {
  SamplerMonitor::Input input;
  input.tag = tag;
  for (auto& corner : input.corner)
    for (auto& value : corner) value = random.byte();
  input.corner_valid = corner_valid;
  input.frac_y = frac_y;
  input.frac_x = frac_x;
  input.mask = mask;
  input.mask_en = mask_en;
  return input;
}

// the model's arithmetic on the same input, with the corner flags as the inside test
void model_sample(const SamplerMonitor::Input& input, uint8_t* data) {
  BilinearCorners corners = bilinear_corners(
      {static_cast<int32_t>(64 * 4 + input.frac_y), static_cast<int32_t>(64 * 4 + input.frac_x),
       input.mask_en ? input.mask : 256u},
      16, 16);
  for (unsigned corner = 0; corner < 4; ++corner)
    if (!(input.corner_valid >> corner & 1)) corners.weight[corner] = 0;
  for (unsigned channel = 0; channel < SamplerMonitor::kChannels; ++channel) {
    int values[4];
    for (unsigned corner = 0; corner < 4; ++corner) values[corner] = static_cast<int8_t>(input.corner[corner][channel]);
    data[channel] = static_cast<uint8_t>(bilinear_value(corners, values));
  }
}

}  // namespace

// the monitor on made-up port traffic: a live sample written for replay, its replay, an INT4
// pair, then a wrong value, an output without input and a lost sample, which must be the only
// three errors
KB_TEST(sampler_monitor_self, "ci deform") {
  SamplerMonitor monitor;
  Log scratch;
  scratch.set_print_limit(0);
  monitor.begin(&scratch);
  Random random(context.options.seed);
  const SamplerMonitor::Input none;
  const SamplerMonitor::Output nothing;
  const uint32_t kReplayWrite = 1u << 12;
  const uint32_t kReplay = 1u << 11;
  const uint32_t kStageLow = 1u << 10;
  const uint32_t kAccMapLow = 1u << 13;

  auto output_of = [](const SamplerMonitor::Input& input, const uint8_t* low, const uint8_t* high) {
    SamplerMonitor::Output output;
    output.tag = input.tag;
    std::copy(low, low + SamplerMonitor::kChannels, output.data);
    if (high != nullptr) std::copy(high, high + SamplerMonitor::kChannels, output.data + SamplerMonitor::kChannels);
    return output;
  };
  auto idle = [&]() { monitor.edge(false, false, false, none, false, nothing); };

  const SamplerMonitor::Input live = monitor_input(random, 3 | kReplayWrite, 17, 40, 200, true, 0xb);
  uint8_t live_data[16];
  model_sample(live, live_data);
  monitor.edge(false, false, true, live, false, nothing);
  idle();
  monitor.edge(false, false, false, none, true, output_of(live, live_data, nullptr));

  const SamplerMonitor::Input replay = monitor_input(random, 3 | kReplay, 0, 0, 0, false, 0);
  monitor.edge(false, false, true, replay, false, nothing);
  idle();
  monitor.edge(false, false, false, none, true, output_of(replay, live_data, nullptr));

  const SamplerMonitor::Input low = monitor_input(random, 5 | kStageLow | kAccMapLow, 63, 1, 0, false, 0xf);
  const SamplerMonitor::Input high = monitor_input(random, 5 | kAccMapLow, 0, 0, 77, true, 0x6);
  uint8_t low_data[16];
  uint8_t high_data[16];
  model_sample(low, low_data);
  model_sample(high, high_data);
  monitor.edge(false, false, true, low, false, nothing);
  monitor.edge(false, false, true, high, false, nothing);
  idle();
  monitor.edge(false, false, false, none, true, output_of(high, low_data, high_data));
  const unsigned good_errors = monitor.errors();

  const SamplerMonitor::Input wrong = monitor_input(random, 9, 31, 32, 255, true, 0xf);
  uint8_t wrong_data[16];
  model_sample(wrong, wrong_data);
  wrong_data[7] ^= 1;
  monitor.edge(false, false, true, wrong, false, nothing);
  idle();
  monitor.edge(false, false, false, none, true, output_of(wrong, wrong_data, nullptr));
  monitor.edge(false, false, false, none, true, output_of(wrong, wrong_data, nullptr));
  monitor.edge(false, false, true, wrong, false, nothing);
  idle();
  idle();

  if (good_errors != 0) context.log.error("monitor: %u errors on correct traffic", good_errors);
  if (monitor.errors() != 3) context.log.error("monitor: %u errors, expected 3", monitor.errors());
  if (monitor.paired() != 4)
    context.log.error("monitor: %llu outputs paired, expected 4", static_cast<unsigned long long>(monitor.paired()));
}
