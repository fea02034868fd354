#include <algorithm>
#include <cinttypes>
#include <string>

#include "attention_layers.h"
#include "client_support.h"
#include "common.h"

using namespace kb;

namespace {

bool window_fits(const LayerShape& shape) {
  const unsigned margin = shape.mode == Opcode::kDeformable ? 2 * shape.margin : 0;
  const unsigned width = (shape.tile_w - 1) * shape.stride_w + (shape.kernel_w - 1) * shape.dil_w + 1 + margin;
  const unsigned height = (shape.tile_h - 1) * shape.stride_h + (shape.kernel_h - 1) * shape.dil_h + 1 + margin;
  return ((width + 1) / 2) * ((height + 1) / 2) <= (shape.int4 ? 512u : 1024u);
}

// small tiles, so that a layer has several units to cut between
void small_tile(Random& random, LayerShape& shape, unsigned pixels) {
  shape.tile_w = 1 + random.below(8);
  shape.tile_h = 1 + random.below(std::max(1u, std::min(8u, pixels / shape.tile_w)));
  while (!window_fits(shape) && (shape.tile_h > 1 || shape.tile_w > 1)) {
    if (shape.tile_h > 1) --shape.tile_h;
    else --shape.tile_w;
  }
}

LayerShape random_convolution_layer(Random& random) {
  LayerShape shape = random_convolution(random, true);
  shape.in_c = std::min(shape.in_c, 32u);
  shape.out_c = std::min(shape.out_c, 40u);
  small_tile(random, shape, 128);
  return shape;
}

LayerShape random_depthwise(Random& random) {
  LayerShape shape;
  shape.mode = Opcode::kDepthwise;
  shape.kernel_h = shape.kernel_w = random.chance(50) ? 3 : 5;
  shape.stride_h = 1 + random.below(2);
  shape.stride_w = 1 + random.below(2);
  shape.pad_top = random.below(shape.kernel_h);
  shape.pad_left = random.below(shape.kernel_w);
  shape.in_w = 4 + random.below(12);
  shape.in_h = 4 + random.below(8);
  shape.in_c = shape.out_c = 1 + random.below(32);
  shape.pad_value = static_cast<int8_t>(random.byte());
  shape.relu = random.chance(30);
  shape.in_layout = static_cast<Layout>(random.below(3));
  shape.out_layout = static_cast<Layout>(random.below(3));
  small_tile(random, shape, 128);
  return shape;
}

LayerShape random_deformable(Random& random) {
  LayerShape shape;
  shape.mode = Opcode::kDeformable;
  shape.groups_log2 = random.below(2);
  const unsigned groups = 1u << shape.groups_log2;
  shape.in_c = 16 * groups;
  shape.out_c = 1 + random.below(40);
  shape.int4 = random.chance(30);
  shape.mask_en = random.chance(50);
  shape.offset_src_mem = random.chance(50);
  shape.in_w = 6 + random.below(8);
  shape.in_h = 5 + random.below(6);
  shape.margin = random.below(4);
  shape.offset_pixels = 1 + random.below(3);
  shape.relu = random.chance(30);
  small_tile(random, shape, 128 / groups);
  return shape;
}

LayerShape random_offset_output(Random& random) {
  LayerShape shape;
  shape.out_offsets = true;
  shape.groups_log2 = random.below(2);
  shape.out_c = 27u << shape.groups_log2;
  shape.in_c = 1 + random.below(32);
  shape.in_w = 5 + random.below(8);
  shape.in_h = 4 + random.below(6);
  small_tile(random, shape, 128 >> shape.groups_log2);
  return shape;
}

LayerShape random_matmul(Random& random) {
  LayerShape shape;
  shape.mode = Opcode::kMatmul;
  shape.kernel_h = shape.kernel_w = 1;
  shape.pad_top = shape.pad_left = 0;
  shape.in_w = 8 + random.below(40);
  shape.in_h = 1;
  shape.in_c = 1 + random.below(96);
  shape.out_c = 1 + random.below(48);
  shape.int4 = random.chance(30);
  shape.in_layout = Layout::kInterleaved;
  shape.out_layout = Layout::kInterleaved;
  shape.tile_h = 1;
  shape.tile_w = 4 + random.below(12);
  return shape;
}

AttentionShape random_attention(Random& random) {
  AttentionShape shape;
  shape.levels = 1 + random.below(3);
  shape.points = 1 + random.below(3);
  shape.head_size = 16 * (1 + random.below(2));
  shape.heads = 1 + random.below(2);
  for (unsigned level = 0; level < shape.levels; ++level) shape.level[level] = {2 + random.below(12), 2 + random.below(8)};
  shape.out_w = 8 + random.below(16);
  shape.out_h = 1;
  shape.tile_w = 1 + random.below(std::min(largest_tile(shape.levels * shape.points), 8u));
  shape.offset_pixels = 1.0 + random.below(3);
  return shape;
}

RoiShape random_roi(Random& random) {
  RoiShape shape;
  shape.map_w = 8 + random.below(16);
  shape.map_h = 6 + random.below(10);
  shape.channels = 16 * (1 + random.below(2));
  shape.samples_log2 = random.below(2);
  shape.out_w = 2 + random.below(6);
  shape.out_h = 1 + random.below(3);
  shape.rois = 2 + random.below(4);
  shape.length_max = 4 + random.below(8);
  shape.height_max = 2 + random.below(3);
  return shape;
}

const char* const kModes[] = {"conv",       "conv int4/codebook", "depthwise", "deformable",
                              "offset out", "matmul",             "attention", "roi"};

// One layer of a mode drawn at random, with its outputs in memory of its own. A layer to be cut
// gets small tiles, short query tiles or several ROIs, so that it has boundaries left when the
// other client rings.
Descriptor random_layer(Session& session, Random& random, std::string* mode, bool many_units) {
  const unsigned kind = random.below(8);
  *mode = kModes[kind];
  if (kind == 6) {
    AttentionShape shape = random_attention(random);
    if (many_units) shape.tile_w = 1 + random.below(3);
    shape.irq_en = random.chance(50);
    return session.stimulus.build_attention(shape);
  }
  if (kind == 7) {
    RoiShape shape = random_roi(random);
    if (many_units) shape.rois = 5;
    shape.irq_en = random.chance(50);
    return session.stimulus.build_roi(shape);
  }
  LayerShape shape;
  switch (kind) {
    case 0: shape = random_convolution_layer(random); break;
    case 1:
      shape = random_convolution_layer(random);
      if (random.chance(50)) {
        shape.int4 = false;
        shape.codebook = random.chance(50) ? kCodebookIndex4 : kCodebookIndex2;
      } else {
        shape.int4 = true;
        small_tile(random, shape, 128);
      }
      break;
    case 2: shape = random_depthwise(random); break;
    case 3: shape = random_deformable(random); break;
    case 4: shape = random_offset_output(random); break;
    default: shape = random_matmul(random); break;
  }
  if (many_units && shape.mode == Opcode::kMatmul) {
    shape.tile_w = 2 + random.below(3);
  } else if (many_units) {
    shape.tile_w = std::min(shape.tile_w, 1 + random.below(3));
    shape.tile_h = std::min(shape.tile_h, 1 + random.below(3));
  }
  shape.irq_en = random.chance(50);
  shape.fence = random.chance(20);
  return session.build(shape);
}

AxiMemoryConfig random_memory(Random& random) {
  AxiMemoryConfig config;
  config.read_latency_min = 20 + random.below(100);
  config.read_latency_max = config.read_latency_min + random.below(250);
  config.write_latency_min = 20 + random.below(100);
  config.write_latency_max = config.write_latency_min + random.below(250);
  config.ar_ready_percent = 50 + random.below(51);
  config.aw_ready_percent = 50 + random.below(51);
  config.w_ready_percent = 50 + random.below(51);
  return config;
}

// Rounds of random work for both clients: random priorities with preemption on or off, each
// client's layers split over one or two doorbells at random times, and in some rounds a priority
// change while the layers run. Each round ends with both rings idle and checked.
void random_clients(TestContext& context, unsigned rounds) {
  Random random(context.options.seed * 0x9e3779b97f4a7c15ull + 91);
  const AxiMemoryConfig config = random_memory(random);
  Session session(context, &config);
  session.start_clients(4, 4);
  unsigned layers = 0;
  unsigned preemptions = 0;
  for (unsigned round = 0; round < rounds && !session.tb.halted(); ++round) {
    bool high0 = random.chance(50);
    bool high1 = random.chance(50);
    if (high0 == high1 && random.chance(75)) high1 = !high1;
    const bool preempt = random.chance(80);
    // the client of lower priority rings first, so that the other's doorbell can cut its layer
    const unsigned first = high0 && !high1 ? 1 : high1 && !high0 ? 0 : random.below(2);
    session.client_control(high0, high1, preempt);

    // a bell with bursts set waits also for that many stores into the first client's first layer
    struct Bell {
      uint64_t delay;
      unsigned client;
      std::vector<DescriptorWords> ring;
      unsigned bursts;
    };
    std::vector<Bell> bells;
    std::string description;
    ByteRange first_output{0, 0};
    for (unsigned client = 0; client < reg::kClients; ++client) {
      const unsigned count = 1 + random.below(3);
      std::vector<DescriptorWords> ring;
      for (unsigned index = 0; index < count; ++index) {
        std::string mode;
        const Descriptor d = random_layer(session, random, &mode, client == first && index == 0);
        const DescriptorWords words = encode(d);
        const ErrorCode code = validate(words, session.expected);
        if (code != kErrNone) {
          context.log.error("round %u: test built an invalid %s layer (%s)", round, mode.c_str(), error_name(code));
          return;
        }
        ring.push_back(words);
        if (client == first && index == 0) first_output = output_span(session, d);
        description += " " + std::to_string(client) + ":" + mode;
      }
      const size_t split = random.chance(40) && ring.size() > 1 ? 1 + random.below(ring.size() - 1) : ring.size();
      const unsigned bursts = client != first && random.chance(70) ? 1 + random.below(3) : 0;
      const uint64_t delay = client == first ? random.below(600) : bursts > 0 ? random.below(300) : 300 + random.below(6000);
      bells.push_back({delay, client, {ring.begin(), ring.begin() + split}, bursts});
      if (split < ring.size())
        bells.push_back({delay + random.below(8000), client, {ring.begin() + split, ring.end()}, 0});
      layers += count;
    }
    context.log.note("round %u: HIGH0 %d HIGH1 %d PREEMPT %d, layers%s", round, high0, high1, preempt,
                     description.c_str());
    std::stable_sort(bells.begin(), bells.end(), [](const Bell& a, const Bell& b) { return a.delay < b.delay; });

    // a priority change in some rounds, at a time among the doorbells
    const bool change = random.chance(40);
    const uint64_t change_at = random.below(8000);
    bool changed = false;
    const uint64_t start = session.tb.cycle();
    const size_t burst_start = session.write_bursts().size();
    auto stored = [&] {
      unsigned count = 0;
      for (size_t index = burst_start; index < session.write_bursts().size(); ++index)
        count += session.write_bursts()[index].address >= first_output.low &&
                 session.write_bursts()[index].address < first_output.high;
      return count;
    };
    for (const Bell& bell : bells) {
      if (change && !changed && change_at < bell.delay) {
        session.run_until_cycle(start + change_at);
        session.client_control(!high0, high1, preempt);
        changed = true;
      }
      session.run_until_cycle(std::max(session.tb.cycle(), start + bell.delay));
      if (bell.bursts > 0) {
        const uint64_t limit = session.tb.cycle() + 30000;
        while (stored() < bell.bursts && session.tb.cycle() < limit && !session.tb.halted()) session.tb.step(4);
      }
      session.submit(bell.ring, bell.client);
    }
    if (change && !changed) {
      session.run_until_cycle(std::max(session.tb.cycle(), start + change_at));
      session.client_control(!high0, high1, preempt);
    }

    // count the contexts seen while both rings drain
    bool seen = false;
    const uint64_t drain = session.tb.cycle();
    for (;;) {
      if (session.tb.halted() || session.tb.cycle() - drain > 4000000) break;
      const uint32_t status0 = peek_client(session, 0, reg::kStatus);
      const uint32_t status1 = peek_client(session, 1, reg::kStatus);
      if (((status0 | status1) & reg::kStatusPreempted) && !seen) {
        seen = true;
        ++preemptions;
      }
      if (((status0 | status1) & (reg::kStatusBusy | reg::kStatusAborting)) == 0) break;
      session.tb.step(40);
    }
    if (!session.wait_idle()) return;
    char label[40];
    std::snprintf(label, sizeof label, "round %u", round);
    if (!session.check(label)) return;
    for (unsigned client = 0; client < reg::kClients; ++client)
      session.write_client(client, reg::kIntStatus, reg::kIntDone);
  }
  context.log.note("%u layers in %u rounds, a context seen in %u rounds", layers, rounds, preemptions);
}

}  // namespace

KB_TEST(random_clients, "random") { random_clients(context, static_cast<unsigned>(context.plusarg_number("layers", 6))); }

KB_TEST(random_clients_ci_1, "ci") {
  context.options.seed = 1;
  random_clients(context, 2);
}

KB_TEST(random_clients_ci_2, "ci") {
  context.options.seed = 2;
  random_clients(context, 2);
}

KB_TEST(random_clients_ci_3, "ci") {
  context.options.seed = 3;
  random_clients(context, 2);
}
