#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "layer.h"
#include "model_checks.h"
#include "npy.h"
#include "stimulus.h"

using namespace kb;

namespace {

LayerShape convolution(unsigned kernel_h, unsigned kernel_w, unsigned stride, unsigned dilation,
                       unsigned pad, int pad_value, unsigned in_c, unsigned out_c, bool int4) {
  LayerShape shape;
  shape.kernel_h = kernel_h;
  shape.kernel_w = kernel_w;
  shape.stride_h = stride;
  shape.stride_w = stride;
  shape.dil_h = dilation;
  shape.dil_w = dilation;
  shape.pad_top = pad;
  shape.pad_left = pad;
  shape.pad_value = pad_value;
  shape.in_w = 11;
  shape.in_h = 9;
  shape.in_c = in_c;
  shape.out_c = out_c;
  shape.int4 = int4;
  shape.zero_point = 3;
  shape.tile_w = 4;
  shape.tile_h = 4;
  return shape;
}

void add_sample(std::vector<int32_t>& table, const SampleRecord& sample) {
  table.push_back(sample.py_fixed);
  table.push_back(sample.px_fixed);
  table.push_back(sample.scale);
  for (int value : sample.values) table.push_back(value);
  for (int inside : sample.inside) table.push_back(inside);
  table.push_back(sample.result);
}

// samples placed on the cases the sampler gets wrong most easily
void edge_samples(Random& random, std::vector<int32_t>& table, unsigned* count) {
  const unsigned width = 7;
  const unsigned height = 5;
  const int positions[][2] = {
      {64 * 2, 64 * (width - 1)},       // zero fraction at x = W-1
      {64 * 2, 64 * (width - 1) + 17},  // right corners outside
      {64 * 1, -20},                    // -1 < x < 0
      {-1, 64 * 3},                     // just above the image
      {64 * (height - 1) + 63, 64 * 2 + 63},
      {-64, -64},                       // only the 11 corner touches the image
      {64 * height, 64 * width},        // wholly outside
      {5, 5},
  };
  for (const auto& position : positions)
    for (unsigned scale : {0u, 1u, 128u, 255u, 256u}) {
      BilinearInput input{position[0], position[1], scale};
      const BilinearCorners corners = bilinear_corners(input, width, height);
      SampleRecord sample;
      sample.py_fixed = input.py_fixed;
      sample.px_fixed = input.px_fixed;
      sample.scale = static_cast<uint16_t>(scale);
      int values[4];
      for (unsigned corner = 0; corner < 4; ++corner) {
        const int y = corners.y0 + static_cast<int>(corner >> 1);
        const int x = corners.x0 + static_cast<int>(corner & 1);
        const bool inside = x >= 0 && y >= 0 && x < static_cast<int>(width) && y < static_cast<int>(height);
        values[corner] = inside ? static_cast<int8_t>(random.byte()) : 0;
        if (random.chance(20) && inside) values[corner] = random.chance(50) ? -128 : 127;
        sample.values[corner] = static_cast<int16_t>(values[corner]);
        sample.inside[corner] = inside;
      }
      sample.result = bilinear_value(corners, values);
      add_sample(table, sample);
      ++*count;
    }
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s OUTPUT_FOLDER [SEED]\n", argv[0]);
    return 2;
  }
  const std::string folder = argv[1];
  const uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  std::printf("vectors seed %llu\n", static_cast<unsigned long long>(seed));
  Random random(seed);
  Memory memory;
  Stimulus stimulus(random, {&memory});
  bool good = true;

  // standard convolutions for the onnxruntime check
  const std::vector<LayerShape> convolutions = {
      convolution(3, 3, 1, 1, 1, 0, 16, 32, false),
      convolution(3, 3, 2, 1, 1, -5, 20, 40, false),
      convolution(5, 3, 1, 2, 2, 17, 33, 7, false),
      convolution(7, 7, 1, 1, 3, -128, 3, 16, false),
      convolution(1, 1, 2, 1, 0, 0, 64, 64, false),
      convolution(3, 3, 1, 3, 4, 100, 24, 19, true),
      convolution(3, 5, 2, 4, 1, -1, 40, 35, true),
  };
  std::vector<LayerShape> layers = convolutions;
  for (unsigned count = 0; count < 16; ++count) {
    LayerShape shape = convolution(1 + random.below(7), 1 + random.below(7), 1 + random.below(2),
                                   1 + random.below(4), random.below(9), static_cast<int8_t>(random.byte()),
                                   1 + random.below(48), 1 + random.below(70), random.chance(30));
    shape.stride_w = 1 + random.below(2);
    shape.dil_w = 1 + random.below(4);
    shape.pad_left = random.below(9);
    shape.in_w = 1 + random.below(20);
    shape.in_h = 1 + random.below(14);
    shape.in_layout = static_cast<Layout>(random.below(3));
    shape.unaligned = random.chance(50);
    shape.zero_point = static_cast<int>(random.range(-30, 30));
    layers.push_back(shape);
  }
  unsigned index = 0;
  for (const LayerShape& shape : layers) {
    const Descriptor d = stimulus.build(shape);
    Layer layer(d, memory);
    layer.execute(memory);
    good &= layer.dump(folder + "/conv" + std::to_string(index++) + "_");
  }

  // matrix multiplies share one scale and no bias, as QLinearMatMul has
  const unsigned shapes[][3] = {{16, 2048, 40}, {37, 100, 64}, {5, 16, 1}};
  index = 0;
  for (const auto& dims : shapes) {
    LayerShape shape;
    shape.mode = Opcode::kMatmul;
    shape.kernel_h = shape.kernel_w = 1;
    shape.pad_top = shape.pad_left = 0;
    shape.in_w = dims[0];
    shape.in_h = 1;
    shape.in_c = dims[1];
    shape.out_c = dims[2];
    shape.in_layout = Layout::kInterleaved;
    shape.tile_w = 16;
    shape.tile_h = 1;
    shape.zero_point = -7;
    const Descriptor d = stimulus.build(shape);
    const double rms = 74.0 * 74.0 * __builtin_sqrt(double(dims[1]));
    const unsigned shift = 24;
    const uint16_t multiplier = static_cast<uint16_t>(40.0 / rms * (1 << shift));
    stimulus.uniform_parameters(d.par_base, d.out_c, 0, multiplier, shift);
    Layer layer(d, memory);
    layer.execute(memory);
    good &= layer.dump(folder + "/matmul" + std::to_string(index++) + "_");
  }

  // deformable samples from a layer with memory offsets, plus the edge cases
  std::vector<int32_t> samples;
  unsigned count = 0;
  LayerShape deformable;
  deformable.mode = Opcode::kDeformable;
  deformable.in_w = 12;
  deformable.in_h = 9;
  deformable.in_c = 32;
  deformable.out_c = 16;
  deformable.groups_log2 = 1;
  deformable.mask_en = true;
  deformable.offset_src_mem = true;
  deformable.offset_pixels = 4;
  deformable.tile_w = 8;
  deformable.tile_h = 8;
  const Descriptor d = stimulus.build(deformable);
  Layer layer(d, memory);
  layer.set_sample_hook([&](const SampleRecord& sample) {
    add_sample(samples, sample);
    ++count;
  });
  layer.execute(memory);
  edge_samples(random, samples, &count);
  good &= write_npy(folder + "/samples.npy", samples, {count, 12});

  // attention layers for the double-precision model: the encoder layer, one with misses and
  // values at the extremes, and small layers of every level and point count
  std::vector<std::pair<std::string, AttentionShape>> attention_layers = {{"target_encoder", encoder_layer()}};
  AttentionShape misses = encoder_layer();
  misses.out_w = 200;
  misses.offset_pixels = 12.0;
  misses.level[0].window_w = misses.level[0].window_h = 12;
  misses.level[1].window_w = misses.level[1].window_h = 0;
  attention_layers.push_back({"target_misses", misses});
  AttentionShape extremes;
  extremes.levels = 4;
  extremes.points = 4;
  extremes.head_size = 64;
  extremes.heads = 1;
  extremes.values = AttentionValues::kExtremes;
  extremes.weights = AttentionWeights::kRandom;
  attention_layers.push_back({"extremes", extremes});
  for (unsigned levels = 1; levels <= kMaxLevels; ++levels)
    for (unsigned points = 1; points <= kMaxPoints; ++points) {
      AttentionShape shape;
      shape.levels = levels;
      shape.points = points;
      shape.head_size = 16 * (1 + random.below(4));
      shape.heads = 1 + random.below(4);
      shape.out_w = 1 + random.below(12);
      shape.out_h = 1 + random.below(3);
      shape.offset_pixels = 1.0 + random.below(6);
      shape.weights = random.chance(50) ? AttentionWeights::kSoftmax : AttentionWeights::kRandom;
      for (unsigned l = 0; l < levels; ++l) shape.level[l] = {1 + random.below(20), 1 + random.below(14)};
      attention_layers.push_back({"l" + std::to_string(levels) + "p" + std::to_string(points), shape});
    }
  for (const auto& [name, shape] : attention_layers) {
    const Descriptor attention = stimulus.build_attention(shape);
    const ErrorCode code = validate(encode(attention), memory);
    if (code != kErrNone) {
      std::printf("FAIL attention layer %s: invalid descriptor (%s)\n", name.c_str(), error_name(code));
      good = false;
      continue;
    }
    Layer layer(attention, memory);
    layer.execute(memory);
    good &= layer.dump(folder + "/attention_" + name + "_");
  }

  // ROI-alignment layers: the text-line layer, one with misses and every border case, and small
  // layers of each sample count
  std::vector<std::pair<std::string, RoiShape>> roi_layers = {{"target_text_lines", text_line_layer()}};
  RoiShape borders;
  borders.map_w = 23;
  borders.map_h = 14;
  borders.channels = 32;
  borders.out_w = 8;
  borders.out_h = 3;
  borders.rois = kBorderRecords;
  roi_layers.push_back({"target_borders", borders});
  for (unsigned samples_log2 = 0; samples_log2 < 3; ++samples_log2) {
    RoiShape shape;
    shape.samples_log2 = samples_log2;
    shape.map_w = 5 + random.below(30);
    shape.map_h = 3 + random.below(20);
    shape.channels = 16 * (1 + random.below(3));
    shape.out_w = 1 + random.below(16);
    shape.out_h = 1 + random.below(6);
    shape.rois = 1 + random.below(6);
    shape.angle_max = 180;
    shape.centre_outside = 3;
    shape.widths = RoiWidths::kRandom;
    shape.windows = RoiWindows::kHalf;
    roi_layers.push_back({"s" + std::to_string(1u << samples_log2), shape});
  }
  for (const auto& [name, shape] : roi_layers) {
    const Descriptor roi = stimulus.build_roi(shape);
    if (name == "target_borders") {
      const std::vector<RoiRecord> records = border_records(roi, 0x55555);
      for (unsigned r = 0; r < roi.rois; ++r) stimulus.set_roi_record(roi, r, records[r]);
    }
    const ErrorCode code = validate(encode(roi));
    if (code != kErrNone) {
      std::printf("FAIL ROI layer %s: invalid descriptor (%s)\n", name.c_str(), error_name(code));
      good = false;
      continue;
    }
    Layer layer(roi, memory);
    layer.execute(memory);
    if (layer.roi_record_error()) {
      std::printf("FAIL ROI layer %s: record %u fails its rules\n", name.c_str(), layer.roi_failing());
      good = false;
      continue;
    }
    good &= layer.dump(folder + "/roi_" + name + "_");
  }

  // codebook convolutions and matrix multiplies for the onnxruntime check
  unsigned codebook_layers = 0;
  good &= dump_codebook_layers(random, memory, stimulus, folder, &codebook_layers);

  // the model's own codebook checks, on a memory of their own; check_vectors.py counts the lines
  Memory check_memory;
  Stimulus check_stimulus(random, {&check_memory});
  const std::vector<std::string> checks = codebook_checks(random, check_memory, check_stimulus);
  FILE* file = std::fopen((folder + "/checks.txt").c_str(), "w");
  good &= file != nullptr;
  for (const std::string& line : checks) {
    std::printf("%s\n", line.c_str());
    if (file != nullptr) std::fprintf(file, "%s\n", line.c_str());
  }
  if (file != nullptr) good &= std::fclose(file) == 0;

  std::printf("vectors written to %s: %zu convolutions, %zu matrix multiplies, %u codebook layers, %u samples, "
              "%zu attention layers, %zu ROI layers, %zu model checks\n",
              folder.c_str(), layers.size(), sizeof(shapes) / sizeof(shapes[0]), codebook_layers, count,
              attention_layers.size(), roi_layers.size(), checks.size());
  return good ? 0 : 1;
}
