#include <algorithm>

#include "common.h"

using namespace kb;

namespace {

// an activation buffer holds 1024 words per bank and channel group
constexpr unsigned kBufferWords = 1024;

struct SliceLayer {
  unsigned groups_log2;
  unsigned in_c;
  unsigned out_c;
  unsigned tile_w;
  unsigned tile_h;
  unsigned margin;
  unsigned in_w;
  unsigned in_h;
  bool memory_offsets;
  bool mask;
  bool int4;
  unsigned offset_pixels;
};

LayerShape slice_shape(const SliceLayer& layer) {
  LayerShape shape;
  shape.mode = Opcode::kDeformable;
  shape.groups_log2 = layer.groups_log2;
  shape.in_c = layer.in_c;
  shape.out_c = layer.out_c;
  shape.tile_w = layer.tile_w;
  shape.tile_h = layer.tile_h;
  shape.margin = layer.margin;
  shape.in_w = layer.in_w;
  shape.in_h = layer.in_h;
  shape.offset_src_mem = layer.memory_offsets;
  shape.mask_en = layer.mask;
  shape.int4 = layer.int4;
  shape.offset_pixels = layer.offset_pixels;
  return shape;
}

// channel groups of one slice, from the scratchpad mapping of the microarchitecture
unsigned groups_per_slice(const Descriptor& d) {
  unsigned width = 0;
  unsigned height = 0;
  tile_window(d, &width, &height);
  const unsigned plane = (width + 1) / 2 * ((height + 1) / 2);
  return std::max(1u, kBufferWords / plane);
}

// samples whose corners of nonzero weight leave the tile's window but stay in the image
double miss_share(const Descriptor& d, const std::vector<OffsetRecord>& offsets) {
  unsigned window_w = 0;
  unsigned window_h = 0;
  tile_window(d, &window_w, &window_h);
  uint64_t samples = 0;
  uint64_t misses = 0;
  for (unsigned oy = 0; oy < d.out_h; ++oy)
    for (unsigned ox = 0; ox < d.out_w; ++ox) {
      const int window_x = static_cast<int>(ox / d.tile_w * d.tile_w * d.stride_w) - static_cast<int>(d.pad_left) -
                           static_cast<int>(d.margin);
      const int window_y = static_cast<int>(oy / d.tile_h * d.tile_h * d.stride_h) - static_cast<int>(d.pad_top) -
                           static_cast<int>(d.margin);
      for (unsigned g = 0; g < d.groups(); ++g)
        for (unsigned t = 0; t < 9; ++t) {
          const OffsetRecord& record = offsets[(static_cast<size_t>(oy) * d.out_w + ox) * d.groups() + g];
          const int py = static_cast<int>(oy * d.stride_h + t / 3 * d.dil_h) - static_cast<int>(d.pad_top);
          const int px = static_cast<int>(ox * d.stride_w + t % 3 * d.dil_w) - static_cast<int>(d.pad_left);
          const BilinearCorners corners =
              bilinear_corners({64 * py + record.dy[t], 64 * px + record.dx[t], d.mask_en ? record.mask[t] : 256u},
                               d.in_w, d.in_h);
          bool miss = false;
          for (unsigned corner = 0; corner < 4; ++corner) {
            const int x = corners.x0 + static_cast<int>(corner & 1) - window_x;
            const int y = corners.y0 + static_cast<int>(corner >> 1) - window_y;
            miss = miss || (corners.weight[corner] != 0 && (x < 0 || y < 0 || x >= static_cast<int>(window_w) ||
                                                             y >= static_cast<int>(window_h)));
          }
          ++samples;
          misses += miss;
        }
    }
  return samples ? double(misses) / double(samples) : 0;
}

// one ring of layers whose windows each need at least two input-channel slices
void run_sliced(Session& session, const std::vector<SliceLayer>& layers, const char* label) {
  std::vector<DescriptorWords> ring;
  std::vector<Descriptor> built;
  for (const SliceLayer& layer : layers) {
    const Descriptor d = session.build(slice_shape(layer));
    const DescriptorWords words = encode(d);
    const ErrorCode code = validate(words);
    if (code != kErrNone) {
      session.log.error("%s: test built an invalid descriptor (%s)", label, error_name(code));
      return;
    }
    const unsigned channel_groups = (d.in_c + 15) / 16;
    const unsigned per_slice = groups_per_slice(d);
    const unsigned slices = (channel_groups + per_slice - 1) / per_slice;
    const double share = miss_share(d, Layer(d, session.expected).data().offsets);
    session.log.note("%s, layer %zu: G %u, %s, %s, %s offsets, %u channel groups, %u per slice, %u slices, "
                     "%.1f%% of samples outside the window",
                     label, ring.size(), d.groups(), d.wgt_int4 ? "INT4" : "INT8", d.mask_en ? "mask" : "no mask",
                     d.offset_src_mem ? "memory" : "fused", channel_groups, per_slice, slices, 100.0 * share);
    if (slices < 2) session.log.error("%s: layer %zu needs one slice only, the test is wrong", label, ring.size());
    ring.push_back(words);
    built.push_back(d);
  }
  session.tb.trace_bus(true);
  session.submit(ring);
  if (!session.wait_idle()) return;

  // input bytes fetched against the tensor, as a sign of the window loads per slice
  const Memory& memory = session.tb.memory;
  for (size_t index = 0; index < built.size(); ++index) {
    const Descriptor& d = built[index];
    const int region = memory.region_of(d.in_base);
    uint64_t bytes = 0;
    for (const BusEvent& event : session.tb.bus_trace())
      if (event.kind == BusEvent::kReadAddress && memory.region_of(event.address) == region)
        bytes += 16ull * event.beats;
    const uint64_t tensor = uint64_t{d.in_w} * d.in_h * ((d.in_c + 15) / 16) * 16;
    session.log.note("%s, layer %zu: %.2f times the input tensor read", label, index, double(bytes) / double(tensor));
  }
  session.tb.trace_bus(false);
  const uint32_t code = session.tb.read(reg::kErrCode);
  if (code != 0 && session.model.read(reg::kErrCode) != code)
    session.log.error("block refused descriptor %u with %s (0x%02x)", session.tb.read(reg::kErrIndex),
                      error_name(code), code);
  session.check(label);
}

}  // namespace

// a wide margin makes the window large, so two or three channel groups fill a buffer; the
// last layer has a narrow margin and many channels, so samples also leave the window
KB_TEST(deform_slices_one_group, "ci deform sampler") {
  Session session(context);
  session.start();
  run_sliced(session,
             {{0, 80, 96, 16, 8, 15, 20, 12, true, true, false, 3},
              {0, 48, 32, 16, 8, 15, 18, 10, false, false, false, 3},
              {0, 96, 32, 16, 8, 11, 18, 10, true, false, true, 3},
              {0, 288, 32, 8, 8, 3, 14, 12, true, true, false, 5}},
             "deformable slices, one offset group");
}

// three channel groups per offset group against two per slice, so a slice starts inside an
// offset group and one holds channels of both
KB_TEST(deform_slices_two_groups, "ci deform sampler") {
  Session session(context);
  session.start();
  run_sliced(session,
             {{1, 96, 32, 8, 8, 15, 12, 12, true, true, false, 3},
              {1, 64, 64, 8, 8, 15, 12, 10, false, true, false, 3},
              {1, 128, 40, 8, 8, 13, 12, 10, true, false, true, 3},
              {1, 288, 32, 8, 8, 3, 14, 12, true, false, false, 5}},
             "deformable slices, two offset groups");
}

// slices of three channel groups against offset groups of two, and of two against one
KB_TEST(deform_slices_four_groups, "ci deform sampler") {
  Session session(context);
  session.start();
  run_sliced(session,
             {{2, 128, 72, 8, 4, 13, 12, 10, true, true, false, 3},
              {2, 64, 48, 8, 4, 15, 12, 8, false, false, false, 3},
              {2, 128, 32, 8, 4, 15, 12, 8, true, true, true, 3},
              {2, 320, 32, 8, 4, 4, 14, 12, true, true, false, 5}},
             "deformable slices, four offset groups");
}
