#include <algorithm>
#include <array>
#include <cinttypes>

#include "codebook_layers.h"
#include "common.h"

using namespace kb;

namespace {

LayerShape convolution(unsigned codebook, unsigned kernel_h, unsigned kernel_w, unsigned in_w, unsigned in_h,
                       unsigned in_c, unsigned out_c) {
  LayerShape shape;
  shape.codebook = codebook;
  shape.kernel_h = kernel_h;
  shape.kernel_w = kernel_w;
  shape.pad_top = (kernel_h - 1) / 2;
  shape.pad_left = (kernel_w - 1) / 2;
  shape.in_w = in_w;
  shape.in_h = in_h;
  shape.in_c = in_c;
  shape.out_c = out_c;
  shape.irq_en = false;
  return shape;
}

LayerShape depthwise(unsigned codebook, unsigned kernel, unsigned in_w, unsigned in_h, unsigned channels) {
  LayerShape shape = convolution(codebook, kernel, kernel, in_w, in_h, channels, channels);
  shape.mode = Opcode::kDepthwise;
  return shape;
}

// M rows of K columns to N columns, rows as pixels of one image row
LayerShape matmul(unsigned codebook, unsigned rows, unsigned columns, unsigned outputs) {
  LayerShape shape = convolution(codebook, 1, 1, rows, 1, columns, outputs);
  shape.mode = Opcode::kMatmul;
  shape.tile_w = std::min(rows, 128u);
  shape.tile_h = 1;
  shape.in_layout = Layout::kInterleaved;
  shape.out_layout = Layout::kInterleaved;
  return shape;
}

LayerShape deformable(unsigned codebook, unsigned groups_log2, unsigned in_c, unsigned out_c) {
  LayerShape shape = convolution(codebook, 3, 3, 12, 10, in_c, out_c);
  shape.mode = Opcode::kDeformable;
  shape.groups_log2 = groups_log2;
  shape.mask_en = true;
  shape.offset_pixels = 3;
  shape.margin = 2;
  shape.tile_w = 8;
  shape.tile_h = 8 >> groups_log2;
  return shape;
}

// builds every shape, the last one with the interrupt, and logs each codebook's use
std::vector<Descriptor> build_all(Session& session, std::vector<LayerShape> shapes, const char* label) {
  std::vector<Descriptor> layers;
  shapes.back().irq_en = true;
  for (const LayerShape& shape : shapes) {
    layers.push_back(session.build(shape));
    if (shape.codebook != kCodebookPlain)
      session.log.note("%s, layer %zu: %s", label, layers.size() - 1,
                       describe_codebook(session.stimulus.last_codebook()).c_str());
  }
  return layers;
}

bool run_shapes(Session& session, const std::vector<LayerShape>& shapes, const char* label) {
  return run_weight_ring(session, build_all(session, shapes, label), label);
}

// channel groups of one input slice, from the scratchpad mapping of the microarchitecture
unsigned input_slices(const Descriptor& d) {
  unsigned width = 0;
  unsigned height = 0;
  tile_window(d, &width, &height);
  const unsigned plane = (width + 1) / 2 * ((height + 1) / 2);
  const unsigned per_slice = std::max(1u, kBufferWords / plane);
  return ((d.in_c + 15) / 16 + per_slice - 1) / per_slice;
}

// the index of entry value in the codebook the stimulus wrote last, or 16
unsigned entry_index(const CodebookUse& use, int value) {
  for (unsigned index = 0; index < use.usable; ++index)
    if (use.entries[index] == value) return index;
  return kCodebookEntries;
}

// every weight byte of the layer selects entry index in each of its fields
void fill_indices(Session& session, const Descriptor& d, unsigned index) {
  const unsigned bits = d.codebook == kCodebookIndex2 ? 2 : 4;
  uint8_t byte = 0;
  for (unsigned field = 0; field < 8 / bits; ++field) byte |= static_cast<uint8_t>(index << (bits * field));
  for (uint64_t offset = 0; offset < stored_weight_bytes(d); ++offset) session.poke8(d.wgt_base + offset, byte);
}

void fill_input(Session& session, const Descriptor& d, uint8_t value) {
  for (unsigned y = 0; y < d.in_h; ++y)
    for (unsigned x = 0; x < d.in_w; ++x)
      for (unsigned g = 0; g < (d.in_c + 15) / 16; ++g)
        for (unsigned lane = 0; lane < 16 && 16 * g + lane < d.in_c; ++lane)
          session.poke8(d.in_base + uint64_t{x} * d.in_pixel_stride + uint64_t{y} * d.in_row_stride +
                            uint64_t{g} * d.in_group_stride + lane,
                        value);
}

}  // namespace

// the stimulus's index layout against the model's decode, on every mode and both widths; no RTL
KB_TEST(cb_model_decode, "ci") {
  Session session(context);
  const std::vector<LayerShape> shapes = {
      convolution(kCodebookIndex4, 3, 2, 5, 4, 21, 45), convolution(kCodebookIndex2, 1, 3, 4, 3, 40, 70),
      depthwise(kCodebookIndex4, 3, 5, 4, 37),          depthwise(kCodebookIndex2, 5, 6, 6, 20),
      matmul(kCodebookIndex2, 3, 50, 33),               deformable(kCodebookIndex4, 1, 32, 20)};
  for (const LayerShape& shape : shapes) {
    const Descriptor d = session.build(shape);
    const CodebookUse use = session.stimulus.last_codebook();
    const Layer layer(d, session.expected);
    const std::vector<int8_t>& weights = layer.data().weights;
    const unsigned bits = d.codebook == kCodebookIndex2 ? 2 : 4;
    const bool depthwise_layer = d.mode() == Opcode::kDepthwise;
    const uint64_t count = depthwise_layer ? uint64_t{d.taps()} * d.in_c : uint64_t{d.taps()} * d.in_c * d.out_c;
    if (weights.size() != count) {
      context.log.error("%s: model holds %zu weights, expected %" PRIu64, describe_weights(d).c_str(),
                        weights.size(), count);
      continue;
    }

    // the field of weight (t, c, n) read back by the rule of the memory layout
    auto field = [&](uint64_t base, unsigned n) {
      const unsigned per_byte = 8 / bits;
      const uint8_t byte = session.expected.read8(base + n / per_byte);
      return (byte >> (bits * (n % per_byte))) & ((1u << bits) - 1);
    };
    unsigned wrong = 0;
    for (unsigned t = 0; t < d.taps(); ++t)
      for (unsigned c = 0; c < d.in_c; ++c) {
        if (depthwise_layer) {
          const uint64_t element = d.wgt_base + uint64_t{2 * bits} * ((c / 16) * d.taps() + t);
          const int wanted = use.entries[field(element, c % 16)];
          wrong += weights[uint64_t{t} * d.in_c + c] != wanted;
          continue;
        }
        for (unsigned n = 0; n < d.out_c; ++n) {
          const uint64_t block =
              d.wgt_base + uint64_t{64 * bits} * ((uint64_t{n / 32} * ((d.in_c + 15) / 16) + c / 16) * d.taps() + t);
          const int wanted = use.entries[field(block, 32 * (c % 16) + n % 32)];
          wrong += weights[(uint64_t{t} * d.in_c + c) * d.out_c + n] != wanted;
        }
      }
    context.log.note("%s: %s, %u weights differ", describe_weights(d).c_str(), describe_codebook(use).c_str(), wrong);
    if (wrong) context.log.error("%s: model decodes %u weights differently", describe_weights(d).c_str(), wrong);
  }
}

// kernels 1 to 7, strides, dilations, input-channel slices and output-channel groups of two or
// more chunks, with 4-bit and with 2-bit indices
KB_TEST(cb_conv_kernels, "ci") {
  Session session(context);
  session.start(4);
  for (unsigned codebook : {kCodebookIndex4, kCodebookIndex2}) {
    const bool four = codebook == kCodebookIndex4;
    std::vector<LayerShape> shapes;

    LayerShape pointwise = convolution(codebook, 1, 1, 12, 6, four ? 40 : 600, four ? 50 : 20);
    pointwise.tile_w = 6;
    pointwise.tile_h = 6;
    shapes.push_back(pointwise);

    LayerShape strided = convolution(codebook, 3, 3, 13, 9, 64, 40);
    strided.stride_h = strided.stride_w = 2;
    strided.dil_w = four ? 1 : 3;
    strided.pad_left = four ? 1 : 3;
    strided.tile_w = 7;
    strided.tile_h = 5;
    strided.pad_value = -37;
    shapes.push_back(strided);

    LayerShape wide = convolution(codebook, four ? 5 : 4, four ? 5 : 4, 10, 8, 24, 36);
    wide.dil_h = wide.dil_w = 2;
    wide.pad_top = wide.pad_left = four ? 4 : 3;
    wide.relu = true;
    wide.zero_point = -6;
    shapes.push_back(wide);

    LayerShape odd = convolution(codebook, four ? 2 : 6, four ? 4 : 3, 11, 9, 17, 33);
    odd.stride_w = 2;
    odd.dil_h = four ? 3 : 1;
    odd.pad_value = 77;
    shapes.push_back(odd);

    // kernel 7 at dilation 4: three channel groups fill a buffer, so 64 channels take two slices
    LayerShape sliced = convolution(codebook, 7, 7, 12, 8, 64, four ? 20 : 24);
    sliced.dil_h = sliced.dil_w = 4;
    sliced.pad_top = sliced.pad_left = 12;
    sliced.tile_w = 12;
    sliced.tile_h = 8;
    shapes.push_back(sliced);

    const char* label = four ? "kernels, 4-bit indices" : "kernels, 2-bit indices";
    const std::vector<Descriptor> layers = build_all(session, shapes, label);
    for (size_t index = 0; index < layers.size(); ++index) {
      const Descriptor& d = layers[index];
      const unsigned blocks = d.input_blocks() * d.taps();
      session.log.note("%s, layer %zu: %u blocks per output-channel group, %u input slices", label, index, blocks,
                       input_slices(d));
    }
    if (input_slices(layers.back()) < 2) session.log.error("%s: the last layer needs one slice only", label);
    if (!run_weight_ring(session, layers, label)) return;
  }
}

// 3 x 3 and 5 x 5 with strides, dilations and pad values, one to four channel groups
KB_TEST(cb_depthwise, "ci") {
  Session session(context);
  session.start(4);
  LayerShape small = depthwise(kCodebookIndex4, 3, 12, 9, 40);
  LayerShape strided = depthwise(kCodebookIndex2, 5, 11, 8, 64);
  strided.stride_h = strided.stride_w = 2;
  strided.pad_value = -90;
  strided.in_layout = Layout::kInterleaved;
  LayerShape dilated = depthwise(kCodebookIndex2, 3, 10, 7, 48);
  dilated.dil_h = dilated.dil_w = 2;
  dilated.pad_top = dilated.pad_left = 2;
  dilated.tile_w = 5;
  dilated.tile_h = 4;
  LayerShape narrow = depthwise(kCodebookIndex4, 5, 9, 6, 20);
  narrow.pad_value = 51;
  narrow.relu = true;
  run_shapes(session, {small, strided, dilated, narrow}, "depthwise");
}

// long rows split into two or three chunks per output-channel group, several groups
KB_TEST(cb_matmul, "ci") {
  Session session(context);
  session.start(4);
  LayerShape four = matmul(kCodebookIndex4, 20, 544, 70);
  LayerShape two = matmul(kCodebookIndex2, 33, 1100, 40);
  two.tile_w = 17;
  LayerShape rows = matmul(kCodebookIndex4, 9, 130, 96);
  rows.in_h = 2;
  rows.tile_h = 2;
  rows.tile_w = 9;
  rows.in_layout = Layout::kPlanar;
  run_shapes(session, {four, two, rows}, "matmul");
}

// codebook main weights beside a plain fused offset convolution, input slices and chunks of a
// pair, one and two offset groups, and main weights with offsets from memory
KB_TEST(cb_deform, "ci deform") {
  Session session(context);
  session.start(4);

  // a margin of 13 leaves room for three channel groups per slice, 15 for two
  LayerShape four = deformable(kCodebookIndex4, 0, 64, 64);
  four.in_w = 10;
  four.in_h = 8;
  four.margin = 13;
  LayerShape two = deformable(kCodebookIndex2, 1, 96, 40);
  two.in_w = 8;
  two.in_h = 8;
  two.mask_en = false;
  two.margin = 15;
  LayerShape memory = deformable(kCodebookIndex2, 0, 32, 50);
  memory.in_w = 10;
  memory.in_h = 8;
  memory.offset_src_mem = true;
  memory.margin = 1;
  LayerShape fused = deformable(kCodebookIndex4, 1, 32, 24);
  fused.stride_h = fused.stride_w = 2;
  fused.in_w = 14;

  const char* label = "deformable";
  const std::vector<Descriptor> layers = build_all(session, {four, two, memory, fused}, label);
  for (size_t index = 0; index < 2; ++index)
    if (input_slices(layers[index]) < 2)
      session.log.error("%s: layer %zu needs one slice only, the test is wrong", label, index);
  run_weight_ring(session, layers, label);
}

// every entry in use, among them -128 and 127, then products of -128 with the entries -128 and
// 127 under unit scale, so any wrong entry or sign shows
KB_TEST(cb_entries, "ci") {
  Session session(context);
  session.start(4);
  std::vector<Descriptor> layers;
  const LayerShape shapes[] = {convolution(kCodebookIndex4, 3, 3, 9, 7, 32, 64),
                               convolution(kCodebookIndex2, 3, 3, 9, 7, 32, 64),
                               depthwise(kCodebookIndex4, 5, 8, 6, 48)};
  for (LayerShape shape : shapes) {
    shape.codebook_table = CodebookTable::kExtremes;
    shape.pad_value = -128;
    layers.push_back(session.build(shape));
    const CodebookUse& use = session.stimulus.last_codebook();
    session.log.note("entries, layer %zu: %s", layers.size() - 1, describe_codebook(use).c_str());
    for (unsigned index = 0; index < use.usable; ++index)
      if (use.uses[index] == 0) session.log.error("entries: layer %zu leaves entry %u unused", layers.size() - 1, index);
  }

  struct Extreme {
    unsigned codebook;
    int entry;
  };
  for (const Extreme& extreme : {Extreme{kCodebookIndex4, -128}, Extreme{kCodebookIndex2, 127}}) {
    LayerShape shape = convolution(extreme.codebook, 3, 3, 6, 5, 64, 32);
    shape.codebook_table = CodebookTable::kExtremes;
    shape.pad_value = -128;
    const Descriptor d = session.build(shape);
    fill_input(session, d, 0x80);
    fill_indices(session, d, entry_index(session.stimulus.last_codebook(), extreme.entry));
    // each output is 9 x 64 products of -128 and the entry, which the bias takes back to 50
    const int32_t sum = 9 * 64 * -128 * extreme.entry;
    session.stimulus.uniform_parameters(d.par_base, d.out_c, 50 - sum, 1, 0);
    layers.push_back(d);
  }
  layers.back().irq_en = true;
  run_weight_ring(session, layers, "entries");
}

// channel counts off 16 and 32, with a zero entry away from index 0, so padding weights must
// select it
KB_TEST(cb_padding, "ci") {
  Session session(context);
  session.start(4);
  const std::array<int8_t, kCodebookEntries> four = {37, -5, 90, -128, 14, 127, -66, 3, 8, -19, 55, 0, -101, 72, -3, 0};
  const std::array<int8_t, kCodebookEntries> two = {-44, 19, 101, 0, 90, 90, 90, 90, -1, -1, -1, -1, 7, 7, 7, 7};
  std::vector<LayerShape> shapes = {convolution(kCodebookIndex4, 3, 3, 7, 6, 21, 45),
                                    convolution(kCodebookIndex2, 1, 1, 8, 5, 7, 33),
                                    matmul(kCodebookIndex2, 11, 37, 50),
                                    depthwise(kCodebookIndex4, 3, 7, 5, 21),
                                    depthwise(kCodebookIndex2, 5, 7, 6, 13),
                                    deformable(kCodebookIndex4, 0, 16, 45)};
  shapes.back().in_w = 8;
  shapes.back().in_h = 6;
  for (LayerShape& shape : shapes) {
    shape.codebook_table = CodebookTable::kGiven;
    shape.codebook_entries = shape.codebook == kCodebookIndex4 ? four : two;
  }
  const std::vector<Descriptor> layers = build_all(session, shapes, "padding");
  run_weight_ring(session, layers, "padding");
}

// codebook A, codebook B, a deformable layer with codebook main weights and plain offset weights,
// plain INT8, INT4, then codebooks again, all without fences, so each layer's first weights follow
// the last of the layer before in the weight feeder
KB_TEST(cb_back_to_back, "ci") {
  Session session(context);
  session.start(4);
  LayerShape first = convolution(kCodebookIndex4, 3, 3, 10, 8, 32, 48);
  first.tile_w = 5;
  first.tile_h = 4;
  LayerShape second = convolution(kCodebookIndex4, 3, 3, 9, 7, 48, 40);
  second.tile_w = 9;
  second.tile_h = 3;
  LayerShape third = convolution(kCodebookIndex2, 1, 1, 8, 8, 40, 64);
  LayerShape warped = deformable(kCodebookIndex2, 0, 32, 40);
  warped.in_w = 10;
  warped.in_h = 8;
  LayerShape plain = convolution(kCodebookPlain, 3, 3, 8, 6, 40, 64);
  LayerShape narrow = convolution(kCodebookPlain, 3, 3, 8, 6, 64, 32);
  narrow.int4 = true;
  LayerShape again = depthwise(kCodebookIndex4, 3, 9, 7, 48);
  LayerShape last = matmul(kCodebookIndex2, 24, 200, 70);
  run_shapes(session, {first, second, third, warped, plain, narrow, again, last}, "back to back");
}

// The specification lets a pass of 16 or more pixels wait for its weight block only when the chunk
// that holds the block was not yet loaded when the previous pass started. PERF_MAC and
// PERF_STALL_WEIGHT are polled during the layer, and each stall cycle is given to the pass at
// whose start it was counted; a stall of a pass whose chunk was loaded in time fails. The first
// pass of the layer has no previous pass and may wait.
KB_TEST(cb_pass16, "ci") {
  Session session(context);
  session.start(4);
  struct Mode {
    const char* name;
    unsigned codebook;
    bool int4;
    bool matrix;
  };
  const Mode modes[] = {{"conv INT8", kCodebookPlain, false, false},
                        {"conv INT4", kCodebookPlain, true, false},
                        {"conv 4-bit indices", kCodebookIndex4, false, false},
                        {"conv 2-bit indices", kCodebookIndex2, false, false},
                        {"matmul 4-bit indices", kCodebookIndex4, false, true},
                        {"matmul 2-bit indices", kCodebookIndex2, false, true}};
  for (const Mode& mode : modes) {
    // one chunk of 18 or 32 blocks per output-channel group, two groups, tiles of one 16-pixel row
    LayerShape shape = mode.matrix ? matmul(mode.codebook, 16, 512, 64)
                                   : convolution(mode.codebook, 3, 3, 16, 3, mode.int4 ? 64 : 32, 64);
    shape.int4 = mode.int4;
    shape.tile_w = 16;
    shape.tile_h = 1;
    shape.irq_en = true;
    const Descriptor d = session.build(shape);
    const unsigned groups = d.output_groups();
    const unsigned blocks = d.input_blocks() * d.taps();
    const uint64_t chunk_bytes = stored_weight_bytes(d) / groups;
    const uint64_t computes = layer_tiles(d) * groups;
    const uint64_t passes = computes * blocks;
    if (blocks > 32 || d.out_w % 16 != 0) {
      context.log.error("%s: the layer does not have one chunk per group and passes of 16 pixels", mode.name);
      return;
    }

    struct Poll {
      uint64_t cycle;
      uint32_t mac;
      uint32_t stall;
    };
    std::vector<Poll> polls;
    session.write(reg::kPerfCtrl, 1);
    session.tb.trace_bus(true);
    const std::vector<WeightWatch> watches = watch_weights(session, {d});
    session.submit(d);
    const uint64_t start = session.tb.cycle();
    while (!session.tb.halted() && session.tb.cycle() - start < 400000) {
      const uint32_t stall = session.tb.read(reg::kPerfStallWeight);
      const uint32_t mac = session.tb.read(reg::kPerfMac);
      polls.push_back({session.tb.cycle(), mac, stall});
      if (!(session.tb.read(reg::kStatus) & reg::kStatusBusy)) break;
    }
    if (!session.wait_idle()) return;
    const std::vector<BusEvent> bus = session.tb.bus_trace();
    session.tb.trace_bus(false);
    const bool passed = session.check(mode.name);
    const bool traffic = check_weight_reads(session, watches, mode.name);
    session.tb.axi.clear_read_counters();
    if (!passed || !traffic) return;

    // the cycle in which the chunk of each COMPUTE had all its beats, tile by tile and group by group
    std::vector<std::vector<uint64_t>> loaded(groups);
    std::vector<uint64_t> beats(groups, 0);
    for (const BusEvent& event : bus) {
      if (event.kind != BusEvent::kReadDone || event.address < d.wgt_base) continue;
      const uint64_t group = (event.address - d.wgt_base) / chunk_bytes;
      if (group >= groups) continue;
      beats[group] += event.beats;
      if (beats[group] % (chunk_bytes / 16) == 0) loaded[group].push_back(event.cycle);
    }

    // a stall cycle counted while PERF_MAC is within six steps of 16p belongs to pass p, since a
    // step is counted up to four cycles after its pop and a read takes two
    constexpr uint32_t kLag = 6;
    std::vector<uint64_t> stalls(passes + 1, 0);
    for (size_t index = 0; index < polls.size(); ++index) {
      const uint32_t previous = index ? polls[index - 1].stall : 0;
      stalls[std::min<uint64_t>((polls[index].mac + kLag) / 16, passes)] += polls[index].stall - previous;
    }
    // the last poll before each pass's first step was counted
    std::vector<uint64_t> before(passes + 1, start);
    uint64_t last = start;
    size_t next = 0;
    for (uint64_t pass = 0; pass <= passes; ++pass) {
      while (next < polls.size() && polls[next].mac <= 16 * pass) last = polls[next++].cycle;
      before[pass] = last;
    }

    uint64_t first = stalls[0];
    uint64_t late = 0;
    uint64_t forbidden = 0;
    unsigned in_time = 0;
    for (uint64_t pass = 1; pass < passes; ++pass) {
      const uint64_t compute = pass / blocks;
      bool allowed = false;
      if (pass % blocks == 0) {
        const uint64_t tile = compute / groups;
        const std::vector<uint64_t>& done = loaded[compute % groups];
        // the previous pass started no earlier than the last poll that had not yet counted its first step
        const uint64_t previous_start = before[pass - 1] > kLag ? before[pass - 1] - kLag : 0;
        allowed = tile >= done.size() || done[tile] + 8 >= previous_start;
        if (!allowed) ++in_time;
      }
      if (stalls[pass] == 0) continue;
      if (allowed) {
        late += stalls[pass];
      } else {
        forbidden += stalls[pass];
        context.log.error("%s: pass %" PRIu64 " of %" PRIu64 " waited %" PRIu64 " cycles for its weights, with its "
                          "chunk loaded before the previous pass started",
                          mode.name, pass, passes, stalls[pass]);
      }
    }
    const uint32_t cycles = session.tb.read(reg::kPerfCycles);
    const uint32_t mac = session.tb.read(reg::kPerfMac);
    const uint32_t weight = session.tb.read(reg::kPerfStallWeight);
    context.log.note("%s: %" PRIu64 " passes of 16 pixels in %" PRIu64 " COMPUTEs, PERF_CYCLES %u, PERF_MAC %u "
                     "(%.1f%% of the cycles), PERF_STALL_WEIGHT %u: %" PRIu64 " at the first pass, %" PRIu64
                     " at COMPUTE starts whose chunk came late, %" PRIu64 " elsewhere; %u of %" PRIu64
                     " later COMPUTEs had their chunk before the previous pass started",
                     mode.name, passes, computes, cycles, mac, cycles ? 100.0 * mac / cycles : 0.0, weight, first, late,
                     forbidden, in_time, computes - 1);
    if (mac != passes * 16) context.log.error("%s: PERF_MAC %u, expected %" PRIu64 " steps", mode.name, mac, passes * 16);
  }
}
