#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdlib>
#include <filesystem>
#include <numeric>

#include "attention_layers.h"
#include "codebook_layers.h"
#include "common.h"
#include "roi_layers.h"
#include "sampler_monitor.h"

using namespace kb;

namespace {

constexpr uint16_t kPerfStallEmpty = 0x03c;
constexpr uint16_t kPerfStallMiss = 0x040;
constexpr uint16_t kPerfStallWeight = 0x044;
constexpr uint16_t kPerfStallHazard = 0x048;
constexpr uint16_t kPerfReadsPeak = 0x04c;
constexpr uint16_t kPerfReadsSum = 0x050;
constexpr uint64_t kSampleInterval = 32;

AxiMemoryConfig fixed_latency() {
  AxiMemoryConfig config;
  config.fixed = true;
  config.fixed_latency = 200;
  return config;
}

struct Counters {
  uint32_t cycles = 0;
  uint32_t mac = 0;
  uint32_t stall_empty = 0;
  uint32_t stall_miss = 0;
  uint32_t stall_weight = 0;
  uint32_t stall_hazard = 0;
  uint32_t reads_peak = 0;
  uint32_t reads_sum = 0;
  bool refused = false;
};

// the model has no performance counters, so these reads bypass it
Counters read_counters(Session& session) {
  Counters counters;
  const std::pair<uint16_t, uint32_t*> fields[] = {
      {reg::kPerfCycles, &counters.cycles},        {reg::kPerfMac, &counters.mac},
      {kPerfStallEmpty, &counters.stall_empty},    {kPerfStallMiss, &counters.stall_miss},
      {kPerfStallWeight, &counters.stall_weight},  {kPerfStallHazard, &counters.stall_hazard},
      {kPerfReadsPeak, &counters.reads_peak},      {kPerfReadsSum, &counters.reads_sum}};
  for (const auto& [address, value] : fields) {
    bool refused = false;
    *value = session.tb.read(address, &refused);
    counters.refused = counters.refused || refused;
  }
  return counters;
}

// one layer run with PERF_MAC sampled every kSampleInterval cycles and every AXI burst recorded
struct Profile {
  uint64_t first_fetch = 0;
  uint64_t irq = 0;
  uint64_t macs = 0;
  uint64_t first_step = 0;
  uint64_t last_step = 0;
  uint64_t stepping_idle = 0;
  double mean_reads = 0;
  unsigned peak_reads = 0;
  Counters counters;
  std::vector<BusEvent> bus;
  std::vector<std::pair<uint64_t, uint32_t>> samples;
  bool valid = false;

  uint64_t window() const { return irq > first_fetch ? irq - first_fetch : 0; }
  double utilization(double macs_per_cycle) const {
    return window() ? double(macs) / (macs_per_cycle * double(window())) : 0.0;
  }
};

// reads in flight from the cycle after the AR handshake to the cycle of the last beat
void reads_in_flight(const std::vector<BusEvent>& bus, uint64_t from, uint64_t to, double* mean, unsigned* peak) {
  std::vector<std::pair<uint64_t, int>> changes;
  std::vector<std::pair<uint64_t, uint64_t>> open;
  for (const BusEvent& event : bus) {
    if (event.kind == BusEvent::kReadAddress) changes.push_back({event.cycle + 1, +1});
    if (event.kind == BusEvent::kReadDone) changes.push_back({event.cycle + 1, -1});
  }
  std::sort(changes.begin(), changes.end());
  uint64_t sum = 0;
  int level = 0;
  uint64_t at = from;
  *peak = 0;
  for (const auto& [cycle, change] : changes) {
    const uint64_t clipped = std::clamp(cycle, from, to);
    sum += uint64_t(level) * (clipped - at);
    at = clipped;
    level += change;
    if (cycle <= to) *peak = std::max<unsigned>(*peak, static_cast<unsigned>(level));
  }
  sum += uint64_t(level) * (to - at);
  *mean = to > from ? double(sum) / double(to - from) : 0.0;
}

Profile run_profiled(Session& session, const std::vector<DescriptorWords>& ring, const char* label) {
  Profile profile;
  session.tb.axi.clear_statistics();
  session.tb.trace_bus(true);
  session.write(reg::kPerfCtrl, 1);
  const uint64_t macs_before = session.model.needed_macs();
  session.submit(ring);

  std::vector<std::pair<uint64_t, uint32_t>> samples;
  const uint64_t start = session.tb.cycle();
  while (!session.tb.halted() && session.tb.cycle() - start < 8000000) {
    session.tb.step(kSampleInterval);
    samples.push_back({session.tb.cycle(), session.tb.read(reg::kPerfMac)});
    if ((session.tb.read(reg::kStatus) & (reg::kStatusBusy | reg::kStatusAborting)) == 0) break;
  }
  if (!session.wait_idle() || !session.check(label)) return profile;

  profile.counters = read_counters(session);
  profile.bus = session.tb.bus_trace();
  session.tb.trace_bus(false);
  profile.first_fetch = session.tb.axi.statistics().first_ar_cycle;
  profile.irq = session.tb.irq_rise_cycle();
  profile.macs = session.model.needed_macs() - macs_before;

  // array activity to within one sampling interval
  uint32_t previous = 0;
  uint64_t previous_cycle = start;
  for (const auto& [cycle, mac] : samples) {
    const uint64_t steps = std::min<uint64_t>(mac - previous, cycle - previous_cycle);
    if (steps > 0 && profile.first_step == 0) profile.first_step = cycle - steps;
    if (steps > 0) profile.last_step = cycle;
    previous = mac;
    previous_cycle = cycle;
  }
  previous = 0;
  previous_cycle = start;
  for (const auto& [cycle, mac] : samples) {
    const uint64_t steps = std::min<uint64_t>(mac - previous, cycle - previous_cycle);
    if (cycle > profile.first_step && cycle <= profile.last_step)
      profile.stepping_idle += cycle - std::max(previous_cycle, profile.first_step) - steps;
    previous = mac;
    previous_cycle = cycle;
  }
  reads_in_flight(profile.bus, profile.first_fetch, profile.irq, &profile.mean_reads, &profile.peak_reads);
  profile.samples = std::move(samples);
  profile.valid = true;
  return profile;
}

// the first data read after the descriptor fetch, as seen on the AR channel
uint64_t first_data_read(const Profile& profile, uint64_t ring_low, uint64_t ring_high, uint64_t* fetch_done) {
  *fetch_done = 0;
  for (const BusEvent& event : profile.bus) {
    const bool ring = event.address >= ring_low && event.address < ring_high;
    if (event.kind == BusEvent::kReadDone && ring && *fetch_done == 0) *fetch_done = event.cycle;
    if (event.kind == BusEvent::kReadAddress && !ring && *fetch_done != 0) return event.cycle;
  }
  return 0;
}

void report(TestContext& context, Session& session, const Profile& profile, const char* label) {
  uint64_t fetch_done = 0;
  const uint64_t ring_low = session.model.ring_base();
  const uint64_t ring_high = ring_low + uint64_t{kDescriptorBytes} * session.model.entries();
  const uint64_t first_data = first_data_read(profile, ring_low, ring_high, &fetch_done);
  const Counters& counters = profile.counters;
  const uint64_t window = profile.window();
  auto share = [&](uint64_t cycles) { return window ? 100.0 * double(cycles) / double(window) : 0.0; };

  context.log.note("%s: utilization %.1f%% (%" PRIu64 " MACs in %" PRIu64 " cycles from the first fetch to irq_o)",
                   label, 100.0 * profile.utilization(512), profile.macs, window);
  context.log.note("%s: fetch to data read %" PRIu64 " cycles (%.1f%%), first data read to first step %" PRIu64
                   " (%.1f%%), steps over %" PRIu64 " cycles with %" PRIu64 " idle (%.1f%%), last step to irq_o %" PRIu64
                   " (%.1f%%)",
                   label, first_data - fetch_done, share(first_data - fetch_done), profile.first_step - first_data,
                   share(profile.first_step - first_data), profile.last_step - profile.first_step,
                   profile.stepping_idle, share(profile.stepping_idle), profile.irq - profile.last_step,
                   share(profile.irq - profile.last_step));
  context.log.note("%s: PERF_CYCLES %u, PERF_MAC %u, stalls empty %u, miss %u, weight %u, hazard %u%s", label,
                   counters.cycles, counters.mac, counters.stall_empty, counters.stall_miss, counters.stall_weight,
                   counters.stall_hazard, counters.refused ? " (a counter read was refused)" : "");
  context.log.note("%s: reads in flight at the ports %.2f mean, %u peak; PERF_READS_SUM / PERF_CYCLES %.2f, "
                   "PERF_READS_PEAK %u",
                   label, profile.mean_reads, profile.peak_reads,
                   counters.cycles ? double(counters.reads_sum) / counters.cycles : 0.0, counters.reads_peak);
}

// stretches of at least four sampling intervals without a step, and the reads issued meanwhile by region
void report_gaps(TestContext& context, const Session& session, const Profile& profile, const char* label) {
  const Memory& memory = session.tb.memory;
  unsigned shown = 0;
  uint64_t gap_start = 0;
  uint32_t previous = 0;
  for (size_t index = 0; index < profile.samples.size() && shown < 8; ++index) {
    const auto& [cycle, mac] = profile.samples[index];
    const bool idle = mac == previous && cycle > profile.first_step && cycle <= profile.last_step;
    previous = mac;
    if (idle && gap_start == 0) gap_start = index ? profile.samples[index - 1].first : cycle;
    if (idle || gap_start == 0) continue;
    const uint64_t gap_end = profile.samples[index - 1].first;
    if (gap_end - gap_start >= 4 * kSampleInterval) {
      std::vector<std::pair<std::string, uint64_t>> bytes;
      for (const BusEvent& event : profile.bus) {
        if (event.kind != BusEvent::kReadAddress || event.cycle < gap_start || event.cycle > gap_end) continue;
        const int region = memory.region_of(event.address);
        const std::string name = region < 0 ? "unknown" : memory.regions()[region].name;
        auto found = std::find_if(bytes.begin(), bytes.end(), [&](const auto& item) { return item.first == name; });
        if (found == bytes.end()) found = bytes.insert(bytes.end(), {name, 0});
        found->second += 16ull * event.beats;
      }
      std::string reads;
      for (const auto& [name, count] : bytes) reads += " " + name + " " + std::to_string(count);
      context.log.note("%s: no step from %" PRIu64 " to %" PRIu64 " after the first fetch (%" PRIu64
                       " cycles), bytes requested meanwhile:%s",
                       label, gap_start - profile.first_fetch, gap_end - profile.first_fetch, gap_end - gap_start,
                       reads.empty() ? " none" : reads.c_str());
      ++shown;
    }
    gap_start = 0;
  }
}

LayerShape target_shape() {
  LayerShape shape;
  shape.in_w = 64;
  shape.in_h = 32;
  shape.in_c = 64;
  shape.out_c = 64;
  shape.tile_w = 16;
  shape.tile_h = 8;
  return shape;
}

LayerShape deformable_target() {
  LayerShape shape = target_shape();
  shape.mode = Opcode::kDeformable;
  shape.mask_en = true;
  shape.offset_pixels = 4;
  shape.margin = 5;
  shape.placement = Placement::kPacked;
  return shape;
}

// resident window of the tile holding output pixel (x, y), in image coordinates
struct Window {
  int x;
  int y;
  int width;
  int height;
};

Window tile_window(const Descriptor& d, unsigned x, unsigned y) {
  const int tile_x = static_cast<int>(x / d.tile_w * d.tile_w);
  const int tile_y = static_cast<int>(y / d.tile_h * d.tile_h);
  const int margin = static_cast<int>(d.margin);
  Window window;
  window.x = tile_x * static_cast<int>(d.stride_w) - static_cast<int>(d.pad_left) - margin;
  window.y = tile_y * static_cast<int>(d.stride_h) - static_cast<int>(d.pad_top) - margin;
  window.width = static_cast<int>((d.tile_w - 1) * d.stride_w + (d.kernel_w - 1) * d.dil_w + 1) + 2 * margin;
  window.height = static_cast<int>((d.tile_h - 1) * d.stride_h + (d.kernel_h - 1) * d.dil_h + 1) + 2 * margin;
  return window;
}

// a sample misses when a corner inside the image with a nonzero bilinear weight lies outside the window
bool window_miss(const Descriptor& d, unsigned x, unsigned y, unsigned tap, int dy, int dx) {
  const int py = 64 * (static_cast<int>(y * d.stride_h) - static_cast<int>(d.pad_top) +
                       static_cast<int>(tap / 3 * d.dil_h)) + dy;
  const int px = 64 * (static_cast<int>(x * d.stride_w) - static_cast<int>(d.pad_left) +
                       static_cast<int>(tap % 3 * d.dil_w)) + dx;
  const int y0 = py >> 6;
  const int x0 = px >> 6;
  const int fy = py - 64 * y0;
  const int fx = px - 64 * x0;
  const Window window = tile_window(d, x, y);
  for (int corner = 0; corner < 4; ++corner) {
    const int cy = y0 + corner / 2;
    const int cx = x0 + corner % 2;
    const int weight = (corner % 2 ? fx : 64 - fx) * (corner / 2 ? fy : 64 - fy);
    if (weight == 0 || cx < 0 || cy < 0 || cx >= static_cast<int>(d.in_w) || cy >= static_cast<int>(d.in_h)) continue;
    if (cx < window.x || cx >= window.x + window.width || cy < window.y || cy >= window.y + window.height) return true;
  }
  return false;
}

struct OffsetSummary {
  unsigned samples = 0;
  unsigned misses = 0;
  int largest = 0;
};

OffsetSummary summarize_offsets(const Descriptor& d, const std::vector<OffsetRecord>& records) {
  OffsetSummary summary;
  for (unsigned y = 0; y < d.out_h; ++y)
    for (unsigned x = 0; x < d.out_w; ++x)
      for (unsigned g = 0; g < d.groups(); ++g) {
        const OffsetRecord& record = records[(size_t{y} * d.out_w + x) * d.groups() + g];
        for (unsigned tap = 0; tap < 9; ++tap) {
          ++summary.samples;
          summary.largest = std::max({summary.largest, std::abs(record.dy[tap]), std::abs(record.dx[tap])});
          if (window_miss(d, x, y, tap, record.dy[tap], record.dx[tap])) ++summary.misses;
        }
      }
  return summary;
}

std::vector<OffsetRecord> model_offsets(Session& session, const Descriptor& d) {
  return Layer(d, session.expected).data().offsets;
}

// scales the fused offset convolution's offset channels until every offset is within the limit
bool bound_fused_offsets(TestContext& context, Session& session, const Descriptor& d, int limit) {
  for (unsigned attempt = 0; attempt < 8; ++attempt) {
    const OffsetSummary summary = summarize_offsets(d, model_offsets(session, d));
    if (summary.largest <= limit) return true;
    const double scale = 0.97 * double(limit) / double(summary.largest);
    for (unsigned g = 0; g < d.groups(); ++g)
      for (unsigned j = 0; j < 18; ++j) {
        const uint64_t at = d.ofs_par_base + uint64_t{kParameterBytes} * (27 * g + j) + 4;
        const uint16_t multiplier =
            static_cast<uint16_t>(std::floor(session.expected.read16(at) * scale));
        const uint8_t bytes[2] = {static_cast<uint8_t>(multiplier), static_cast<uint8_t>(multiplier >> 8)};
        session.poke(at, bytes, 2);
      }
  }
  context.log.error("test layer: fused offsets could not be kept within %d", limit);
  return false;
}

struct SeedResult {
  uint64_t seed = 0;
  bool valid = false;
  bool passed = false;
  double utilization = 0;
  double mean_reads = 0;
  unsigned peak_reads = 0;
  Counters counters;
};

SeedResult seed_result(const Profile& profile) {
  SeedResult result;
  result.valid = profile.valid;
  result.utilization = profile.utilization(512);
  result.mean_reads = profile.mean_reads;
  result.peak_reads = profile.peak_reads;
  result.counters = profile.counters;
  return result;
}

void report_deformable(TestContext& context, const Profile& profile, const Descriptor& d, const char* label,
                       double target) {
  const uint64_t deformable_macs = uint64_t{d.out_w} * d.out_h * d.out_c * d.in_c * 9;
  const double utilization = profile.utilization(512);
  const double share = profile.window() ? double(deformable_macs) / (512.0 * double(profile.window())) : 0.0;
  char held[32] = "reported only";
  if (target > 0) std::snprintf(held, sizeof held, "target %.0f%%", 100.0 * target);
  context.log.note("%s: utilization %.1f%% (%s), deformable convolution alone %.1f%%", label, 100.0 * utilization,
                   held, 100.0 * share);
  if (utilization < target)
    context.log.error("%s: utilization %.1f%% below %.0f%%", label, 100.0 * utilization, 100.0 * target);
}

}  // namespace

KB_TEST(perf_conv, "perf long") {
  const AxiMemoryConfig config = fixed_latency();
  Session session(context, &config);
  session.start();
  LayerShape shape = target_shape();
  shape.placement = Placement::kPacked;
  const Profile profile = run_profiled(session, {encode(session.build(shape))}, "conv 3x3 64 to 64 on 64x32");
  if (profile.valid) report(context, session, profile, "conv 3x3 64 to 64 on 64x32");
}

KB_TEST(perf_matmul, "perf long") {
  const AxiMemoryConfig config = fixed_latency();
  Session session(context, &config);
  session.start();
  LayerShape shape;
  shape.mode = Opcode::kMatmul;
  shape.kernel_h = shape.kernel_w = 1;
  shape.pad_top = shape.pad_left = 0;
  shape.in_w = 128;
  shape.in_h = 1;
  shape.in_c = 512;
  shape.out_c = 128;
  shape.tile_w = 128;
  shape.tile_h = 1;
  shape.in_layout = Layout::kInterleaved;
  shape.placement = Placement::kPacked;
  const Profile profile = run_profiled(session, {encode(session.build(shape))}, "matmul 128x512x128");
  if (!profile.valid) return;
  report(context, session, profile, "matmul 128x512x128");
  report_gaps(context, session, profile, "matmul 128x512x128");
}

// INT4 3x3: every step must take 32 input channels, counted against 1,024 MACs per cycle
KB_TEST(perf_int4, "perf long") {
  const AxiMemoryConfig config = fixed_latency();
  Session session(context, &config);
  session.start();
  LayerShape shape = target_shape();
  shape.int4 = true;
  shape.placement = Placement::kPacked;
  const Descriptor d = session.build(shape);
  const char* label = "int4 conv 3x3 64 to 64 on 64x32";
  const Profile profile = run_profiled(session, {encode(d)}, label);
  if (!profile.valid) return;
  report(context, session, profile, label);

  const uint64_t steps = uint64_t{d.out_w} * d.out_h * d.taps() * d.input_blocks() * d.output_groups();
  const double channels = profile.counters.mac ? double(profile.macs) / (32.0 * profile.counters.mac) : 0.0;
  const uint64_t span = profile.last_step - profile.first_step;
  context.log.note("%s: %.1f input channels per step, PERF_MAC %u for %" PRIu64
                   " steps of 32 channels, %.1f%% of 1,024 MACs per cycle, steps in %.1f%% of the stepping span",
                   label, channels, profile.counters.mac, steps, 100.0 * profile.utilization(1024),
                   span ? 100.0 * profile.counters.mac / double(span) : 0.0);
  if (profile.counters.mac != steps)
    context.log.error("%s: PERF_MAC %u, expected %" PRIu64 " steps of 32 input channels", label, profile.counters.mac,
                      steps);
}

// a recognition head: 1x1 layers on 32 and 8 pixels and small matrix multiplies, each
// reading the previous output behind a fence
KB_TEST(perf_head_chain, "perf long") {
  const AxiMemoryConfig config = fixed_latency();
  Session session(context, &config);
  session.start(3);

  struct Step {
    Opcode mode;
    unsigned pixels;
    unsigned in_c;
    unsigned out_c;
    bool chained;
  };
  const Step steps[] = {{Opcode::kConv, 32, 64, 128, false},  {Opcode::kConv, 32, 128, 128, true},
                        {Opcode::kMatmul, 32, 128, 96, true}, {Opcode::kConv, 8, 96, 64, false},
                        {Opcode::kConv, 8, 64, 64, true},     {Opcode::kMatmul, 8, 64, 40, true}};
  std::vector<Descriptor> layers;
  std::vector<DescriptorWords> ring;
  for (const Step& step : steps) {
    LayerShape shape;
    shape.mode = step.mode;
    shape.kernel_h = shape.kernel_w = 1;
    shape.pad_top = shape.pad_left = 0;
    shape.in_w = step.pixels;
    shape.in_h = 1;
    shape.in_c = step.in_c;
    shape.out_c = step.out_c;
    shape.tile_w = step.pixels;
    shape.tile_h = 1;
    shape.relu = step.mode == Opcode::kConv;
    shape.in_layout = Layout::kInterleaved;
    shape.out_layout = Layout::kInterleaved;
    shape.fence = step.chained;
    shape.irq_en = &step == &steps[5];
    shape.placement = Placement::kPacked;
    Descriptor d = session.build(shape);
    if (step.chained) {
      const Descriptor& previous = layers.back();
      d.in_base = previous.out_base;
      d.in_pixel_stride = previous.out_pixel_stride;
      d.in_row_stride = previous.out_row_stride;
      d.in_group_stride = previous.out_group_stride;
    }
    layers.push_back(d);
    ring.push_back(encode(d));
  }
  const Profile profile = run_profiled(session, ring, "head chain");
  if (!profile.valid) return;

  const Memory& memory = session.tb.memory;
  const uint64_t ring_base = session.model.ring_base();
  uint64_t previous_done = profile.first_fetch;
  uint64_t decode_total = 0;
  uint64_t gap_total = 0;
  for (size_t index = 0; index < layers.size(); ++index) {
    const Descriptor& d = layers[index];
    const uint64_t entry = ring_base + uint64_t{kDescriptorBytes} * index;
    const int regions[] = {memory.region_of(d.in_base), memory.region_of(d.wgt_base), memory.region_of(d.par_base)};
    const int output = memory.region_of(d.out_base);
    uint64_t fetch = 0;
    uint64_t fetch_done = 0;
    uint64_t first_data = 0;
    uint64_t done = 0;
    for (const BusEvent& event : profile.bus) {
      const bool in_entry = event.address >= entry && event.address < entry + kDescriptorBytes;
      if (event.kind == BusEvent::kReadAddress && in_entry && fetch == 0) fetch = event.cycle;
      if (event.kind == BusEvent::kReadDone && in_entry && fetch_done == 0) fetch_done = event.cycle;
      const int region = memory.region_of(event.address);
      if (event.kind == BusEvent::kReadAddress && fetch_done != 0 && first_data == 0 &&
          std::find(std::begin(regions), std::end(regions), region) != std::end(regions))
        first_data = event.cycle;
      if (event.kind == BusEvent::kWriteDone && region == output) done = event.cycle;
    }
    const uint64_t span = done - previous_done;
    const uint64_t gap = first_data > previous_done ? first_data - previous_done : 0;
    decode_total += first_data - fetch_done;
    gap_total += gap;
    context.log.note("head layer %zu (%s %ux%u to %u on %u pixels): %" PRIu64 " cycles, fetched at %" PRIu64
                     ", fetch to first data read %" PRIu64 ", previous completion to first data read %" PRIu64
                     " (%.1f%% of the layer)",
                     index, d.mode() == Opcode::kMatmul ? "matmul" : "conv 1x1", d.in_c, d.out_c, d.out_c,
                     d.out_w * d.out_h, span, fetch - profile.first_fetch, first_data - fetch_done, gap,
                     span ? 100.0 * double(gap) / double(span) : 0.0);
    previous_done = done;
  }
  context.log.note("head chain: %zu layers in %" PRIu64 " cycles, %.0f per layer, fetch to first data read %.0f on "
                   "average, %.1f%% of the chain between a completion and the next layer's first data read",
                   layers.size(), profile.window(), double(profile.window()) / layers.size(),
                   double(decode_total) / layers.size(),
                   profile.window() ? 100.0 * double(gap_total) / double(profile.window()) : 0.0);
  report(context, session, profile, "head chain");
  report_gaps(context, session, profile, "head chain");
}

// each busy cycle either pops a sample or advances one stall counter, and the read counters
// agree with the reads seen at the ports
KB_TEST(perf_counters, "perf long") {
  const AxiMemoryConfig config = fixed_latency();
  Session session(context, &config);
  session.start();
  LayerShape shape;
  shape.in_w = 20;
  shape.in_h = 12;
  shape.in_c = 48;
  shape.out_c = 40;
  shape.tile_w = 10;
  shape.tile_h = 6;
  shape.placement = Placement::kPacked;
  const Profile profile = run_profiled(session, {encode(session.build(shape))}, "counters");
  if (!profile.valid) return;
  report(context, session, profile, "counters");
  const Counters& counters = profile.counters;
  const uint64_t accounted = uint64_t{counters.mac} + counters.stall_empty + counters.stall_miss +
                             counters.stall_weight + counters.stall_hazard;
  if (counters.refused) context.log.error("counters: a performance counter read was refused");
  if (accounted != counters.cycles)
    context.log.error("counters: PERF_MAC and the stall counters add up to %" PRIu64 ", PERF_CYCLES is %u", accounted,
                      counters.cycles);
  if (counters.reads_peak != profile.peak_reads)
    context.log.error("counters: PERF_READS_PEAK %u, %u reads in flight at the ports", counters.reads_peak,
                      profile.peak_reads);
  double mean = 0;
  unsigned peak = 0;
  reads_in_flight(profile.bus, 0, session.tb.cycle(), &mean, &peak);
  const uint64_t sum = static_cast<uint64_t>(std::llround(mean * double(session.tb.cycle())));
  if (counters.reads_sum != sum)
    context.log.error("counters: PERF_READS_SUM %u, %" PRIu64 " read-cycles at the ports", counters.reads_sum, sum);
}

namespace {

// the deformable target layer with fused offsets within four pixels, its main weights plain or
// codebook-coded
SeedResult deformable_fused_weights(TestContext& context, const AxiMemoryConfig& config, bool hold_target,
                                    unsigned codebook) {
  SeedResult result;
  Session session(context, &config);
  session.start();
  LayerShape shape = deformable_target();
  shape.codebook = codebook;
  const Descriptor d = session.build(shape);
  if (!bound_fused_offsets(context, session, d, 64 * 4)) return result;
  const OffsetSummary summary = summarize_offsets(d, model_offsets(session, d));
  context.log.note("test layer: %u samples, largest offset %.2f pixels, %u outside the window", summary.samples,
                   summary.largest / 64.0, summary.misses);
  if (summary.misses != 0) context.log.error("test layer: %u samples outside the window, expected none", summary.misses);

  const char* label = codebook == kCodebookIndex4 ? "deformable 64 to 64, fused offsets, 4-bit main weights"
                                                  : "deformable 64 to 64, fused offsets";
  const Profile profile = run_profiled(session, {encode(d)}, label);
  if (!profile.valid) return result;
  report(context, session, profile, label);
  report_gaps(context, session, profile, label);
  report_deformable(context, profile, d, label, hold_target ? 0.75 : 0.0);
  return seed_result(profile);
}

SeedResult deformable_fused(TestContext& context, const AxiMemoryConfig& config, bool hold_target) {
  return deformable_fused_weights(context, config, hold_target, kCodebookPlain);
}

SeedResult deformable_fused_codebook(TestContext& context, const AxiMemoryConfig& config, bool hold_target) {
  return deformable_fused_weights(context, config, hold_target, kCodebookIndex4);
}

// the same layer with offsets from memory and exactly 5% of samples outside the window but inside the image
SeedResult deformable_misses(TestContext& context, const AxiMemoryConfig& config, bool hold_target) {
  SeedResult result;
  Session session(context, &config);
  session.start();
  LayerShape shape = deformable_target();
  shape.offset_src_mem = true;
  const Descriptor d = session.build(shape);

  std::vector<unsigned> order(d.out_w * d.out_h * 9);
  std::iota(order.begin(), order.end(), 0u);
  for (size_t index = order.size(); index > 1; --index)
    std::swap(order[index - 1], order[session.random.below(static_cast<uint32_t>(index))]);
  const size_t pushed = (order.size() + 10) / 20;
  for (size_t index = 0; index < pushed; ++index) {
    const unsigned tap = order[index] % 9;
    const unsigned x = order[index] / 9 % d.out_w;
    const unsigned y = order[index] / 9 / d.out_w;
    const Window window = tile_window(d, x, y);
    const int px = static_cast<int>(x) - static_cast<int>(d.pad_left) + static_cast<int>(tap % 3);

    // a column pair inside the image and wholly left or right of the window
    std::vector<int> columns;
    for (int column = 0; column + 1 < static_cast<int>(d.in_w); ++column)
      if (column + 1 < window.x || column >= window.x + window.width) columns.push_back(column);
    const int column = columns[session.random.below(static_cast<uint32_t>(columns.size()))];
    const int dx = 64 * (column - px) + static_cast<int>(session.random.below(64));
    // rows inside the image too, or the sample would fetch nothing
    const int py = static_cast<int>(y) - static_cast<int>(d.pad_top) + static_cast<int>(tap / 3);
    const int row = std::clamp(py, 0, static_cast<int>(d.in_h) - 2);
    const int dy = 64 * (row - py) + static_cast<int>(session.random.below(64));
    const uint64_t record = d.ofs_base + uint64_t{x} * d.ofs_pixel_stride + uint64_t{y} * d.ofs_row_stride;
    const uint8_t bytes[4] = {static_cast<uint8_t>(dy), static_cast<uint8_t>(dy >> 8), static_cast<uint8_t>(dx),
                              static_cast<uint8_t>(dx >> 8)};
    session.poke(record + 4 * tap, bytes, 4);
  }
  const OffsetSummary summary = summarize_offsets(d, model_offsets(session, d));
  context.log.note("test layer: %u samples, %u outside the window (%.2f%%)", summary.samples, summary.misses,
                   100.0 * summary.misses / summary.samples);
  if (summary.misses != pushed)
    context.log.error("test layer: %u samples outside the window, expected %zu", summary.misses, pushed);

  const char* label = "deformable with 5% misses";
  const Profile profile = run_profiled(session, {encode(d)}, label);
  if (!profile.valid) return result;
  report(context, session, profile, label);
  report_gaps(context, session, profile, label);
  report_deformable(context, profile, d, label, hold_target ? 0.65 : 0.0);
  return seed_result(profile);
}

// a memory of the seed with latencies around 200 cycles and backpressure
AxiMemoryConfig seed_memory(uint64_t seed) {
  Random draw(seed * 0x5851f42d4c957f2dull + 7);
  AxiMemoryConfig config;
  config.read_latency_min = 120 + draw.below(41);
  config.read_latency_max = 240 + draw.below(41);
  config.write_latency_min = 120 + draw.below(41);
  config.write_latency_max = 240 + draw.below(41);
  config.ar_ready_percent = 70 + draw.below(26);
  config.aw_ready_percent = 70 + draw.below(26);
  config.w_ready_percent = 70 + draw.below(26);
  config.r_gap_percent = draw.below(16);
  config.b_gap_percent = draw.below(16);
  return config;
}

using SeedBody = SeedResult (*)(TestContext&, const AxiMemoryConfig&, bool);

SeedResult run_seed(TestContext& context, uint64_t seed, SeedBody body, const AxiMemoryConfig& config,
                    bool hold_target) {
  TestContext one;
  one.options = context.options;
  one.options.seed = seed;
  SamplerMonitor::instance().begin(&one.log);
  SeedResult result = body(one, config, hold_target);
  SamplerMonitor::instance().begin(&context.log);
  result.seed = seed;
  result.passed = result.valid && !one.log.failed();
  if (!result.passed)
    context.log.error("%s seed %" PRIu64 "%s: %s", context.options.name.c_str(), seed,
                      hold_target ? "" : " with its random memory",
                      one.log.failed() ? one.log.first_error().c_str() : "no result");
  return result;
}

void summarize(TestContext& context, const std::vector<SeedResult>& results, const char* memory, double target) {
  std::vector<double> utilization;
  for (const SeedResult& result : results) {
    const Counters& counters = result.counters;
    context.log.note("%s seed %" PRIu64 ", %s: utilization %.1f%%, stalls empty %u, miss %u, weight %u, hazard %u "
                     "of %u cycles, reads in flight %.2f mean, %u peak (PERF_READS_PEAK %u)%s",
                     context.options.name.c_str(), result.seed, memory, 100.0 * result.utilization,
                     counters.stall_empty, counters.stall_miss, counters.stall_weight, counters.stall_hazard,
                     counters.cycles, result.mean_reads, result.peak_reads, counters.reads_peak,
                     result.passed ? "" : ", failed");
    if (result.valid) utilization.push_back(result.utilization);
  }
  if (utilization.empty()) return;
  std::sort(utilization.begin(), utilization.end());
  const size_t middle = utilization.size() / 2;
  const double median = utilization.size() % 2 ? utilization[middle]
                                               : (utilization[middle - 1] + utilization[middle]) / 2;
  char held[64] = "reported only";
  if (target > 0) std::snprintf(held, sizeof held, "target %.0f%% on every seed", 100.0 * target);
  context.log.note("%s, %s: utilization over %zu seeds minimum %.1f%%, median %.1f%% (%s)",
                   context.options.name.c_str(), memory, utilization.size(), 100.0 * utilization.front(),
                   100.0 * median, held);
}

// the body on +seeds seeds (five unless given) from the test's own seed on, each in a context of
// its own, so +seeds=1 +seed=N reruns one of them. Each seed runs at the fixed latency of the
// target and again on a random memory of its own, whose figure is reported only;
// +perf_memory=fixed or random runs one of the two.
void over_seeds(TestContext& context, SeedBody body, double target) {
  const uint64_t count = context.plusarg_number("seeds", 5);
  const bool random_memory = context.plusarg("perf_memory") != "fixed";
  const bool fixed_memory = context.plusarg("perf_memory") != "random";
  std::vector<SeedResult> fixed_results;
  std::vector<SeedResult> random_results;
  for (uint64_t index = 0; index < count; ++index) {
    const uint64_t seed = context.options.seed + index;
    const uint64_t first_row = SamplerMonitor::instance().recorded();
    if (fixed_memory) fixed_results.push_back(run_seed(context, seed, body, fixed_latency(), true));
    if (random_memory) {
      const AxiMemoryConfig memory = seed_memory(seed);
      context.log.note("%s seed %" PRIu64 ": random memory with read latency %u to %u, write latency %u to %u, "
                       "ready AR %u%% AW %u%% W %u%%, gaps R %u%% B %u%%",
                       context.options.name.c_str(), seed, memory.read_latency_min, memory.read_latency_max,
                       memory.write_latency_min, memory.write_latency_max, memory.ar_ready_percent,
                       memory.aw_ready_percent, memory.w_ready_percent, memory.r_gap_percent, memory.b_gap_percent);
      random_results.push_back(run_seed(context, seed, body, memory, false));
    }

    // the seed's own blended samples, for the accuracy check of each seed
    const std::string table = context.plusarg("sampler_out");
    if (!table.empty()) {
      const std::string stem = table.size() > 4 && table.compare(table.size() - 4, 4, ".npy") == 0
                                   ? table.substr(0, table.size() - 4)
                                   : table;
      const std::string path = stem + "_" + context.options.name + "_" + std::to_string(seed) + ".npy";
      if (!SamplerMonitor::instance().write_table(path, first_row))
        context.log.error("%s seed %" PRIu64 ": cannot write %s", context.options.name.c_str(), seed, path.c_str());
    }
  }
  if (fixed_memory) summarize(context, fixed_results, "latency 200", target);
  if (random_memory) summarize(context, random_results, "random memory", 0.0);
}

}  // namespace

KB_TEST(perf_deformable, "perf long") { over_seeds(context, deformable_fused, 0.75); }

KB_TEST(perf_deformable_misses, "perf long") { over_seeds(context, deformable_misses, 0.65); }

KB_TEST(perf_deformable_codebook, "perf long") { over_seeds(context, deformable_fused_codebook, 0.75); }

// The recognition head's class layer, 16 rows of 512 inputs to 1,024 outputs: 32 output-channel
// groups of one chunk of 32 blocks each, 512 array cycles a chunk. INT8 weights take twice the
// array's cycles in weight beats alone and are reported only; 4-bit indices must reach 65% and
// 2-bit indices 85%.
KB_TEST(perf_codebook, "perf long") {
  struct Width {
    const char* label;
    unsigned codebook;
    double target;
  };
  const Width widths[] = {{"matmul 16x512x1024, INT8 weights", kCodebookPlain, 0.0},
                          {"matmul 16x512x1024, 4-bit indices", kCodebookIndex4, 0.65},
                          {"matmul 16x512x1024, 2-bit indices", kCodebookIndex2, 0.85}};
  for (const Width& width : widths) {
    const AxiMemoryConfig config = fixed_latency();
    Session session(context, &config);
    session.start();
    LayerShape shape;
    shape.mode = Opcode::kMatmul;
    shape.kernel_h = shape.kernel_w = 1;
    shape.pad_top = shape.pad_left = 0;
    shape.in_w = 16;
    shape.in_h = 1;
    shape.in_c = 512;
    shape.out_c = 1024;
    shape.tile_w = 16;
    shape.tile_h = 1;
    shape.in_layout = Layout::kInterleaved;
    shape.out_layout = Layout::kInterleaved;
    shape.placement = Placement::kPacked;
    shape.codebook = width.codebook;
    const Descriptor d = session.build(shape);
    const std::vector<WeightWatch> watches = watch_weights(session, {d});
    const Profile profile = run_profiled(session, {encode(d)}, width.label);
    if (!profile.valid) return;
    report(context, session, profile, width.label);
    report_gaps(context, session, profile, width.label);
    check_weight_reads(session, watches, width.label);

    const uint64_t chunks = d.output_groups() * ((d.input_blocks() + 31) / 32);
    const uint64_t steps = uint64_t{d.out_w} * d.input_blocks() * d.output_groups();
    const uint64_t idle = profile.window() > steps ? profile.window() - steps : 0;
    const double utilization = profile.utilization(512);
    char held[32] = "reported only";
    if (width.target > 0) std::snprintf(held, sizeof held, "target %.0f%%", 100.0 * width.target);
    context.log.note("%s: utilization %.1f%% (%s), PERF_STALL_WEIGHT %u, %" PRIu64 " chunks, idle array cycles %.0f "
                     "per chunk from the first fetch to irq_o and %.0f per chunk change between the first and last "
                     "step, first step %" PRIu64 " cycles after the first fetch",
                     width.label, 100.0 * utilization, held, profile.counters.stall_weight, chunks,
                     double(idle) / double(chunks), chunks > 1 ? double(profile.stepping_idle) / double(chunks - 1) : 0.0,
                     profile.first_step - profile.first_fetch);
    if (utilization < width.target)
      context.log.error("%s: utilization %.1f%% below %.0f%%", width.label, 100.0 * utilization, 100.0 * width.target);
  }
}

namespace {

// the encoder layer of the throughput target, with unit parameters so that its output is the
// reduced value of each query and channel
AttentionShape encoder_shape() {
  AttentionShape shape = encoder_layer();
  shape.tile_w = largest_tile(shape.levels * shape.points);
  return shape;
}

// the same layer on bands of rows: each of levels 0 to 2 holds its middle half of the rows in its
// window, level 3 has no window, and the queries are the pixels of the bands, so points near a
// band's edge and every point on level 3 miss
AttentionShape encoder_band_shape() {
  AttentionShape shape = encoder_shape();
  shape.references = References::kRandom;
  shape.out_w = 0;
  for (unsigned level = 0; level < 3; ++level) {
    LevelShape& entry = shape.level[level];
    entry.window_x = 0;
    entry.window_w = entry.width;
    entry.window_y = entry.height / 4;
    entry.window_h = entry.height / 2;
    shape.out_w += entry.width * entry.window_h;
  }
  shape.level[3].window_w = shape.level[3].window_h = 0;
  return shape;
}

// queries at the pixel centres of the windows, level by level, as many as the layer has
void window_references(Session& session, const Descriptor& d) {
  const LevelTable table = level_table(session.expected, d);
  unsigned query = 0;
  for (unsigned level = 0; level < d.levels; ++level) {
    const LevelEntry& entry = table[level];
    if (entry.window_empty()) continue;
    for (unsigned y = entry.window_y; y < entry.window_y + entry.window_h; ++y)
      for (unsigned x = entry.window_x; x < entry.window_x + entry.window_w && query < d.queries(); ++x, ++query)
        session.stimulus.set_reference(d, query, static_cast<uint16_t>(((2ull * x + 1) << 15) / entry.width),
                                       static_cast<uint16_t>(((2ull * y + 1) << 15) / entry.height));
  }
}

struct AttentionResult {
  uint64_t seed = 0;
  bool valid = false;
  bool passed = false;
  double rate = 0;
  PointCensus points;
  Counters counters;
  double mean_reads = 0;
  unsigned peak_reads = 0;
};

// the layer's inputs and the block's output for the double-precision check; the check holds the
// layers named attention_target_ to the accuracy target
void dump_for_accuracy(TestContext& context, Session& session, const Descriptor& d, const char* tag) {
  const std::string directory = context.plusarg("attention_out");
  if (directory.empty()) return;
  std::error_code ignored;
  std::filesystem::create_directories(directory, ignored);
  const std::string prefix = directory + "/attention_target_" + tag + "_" + std::to_string(context.options.seed) + "_";
  if (!dump_block_attention(prefix, session, d))
    context.log.error("%s: cannot write the layer under %s", tag, prefix.c_str());
}

AttentionResult attention_seed(TestContext& context, const AxiMemoryConfig& config, bool band, bool hold_target) {
  AttentionResult result;
  Session session(context, &config);
  session.start();
  const Descriptor d = session.stimulus.build_attention(band ? encoder_band_shape() : encoder_shape());
  session.stimulus.uniform_parameters(d.par_base, d.out_c, 0, 1, 0);
  if (band) window_references(session, d);
  result.points = census(session.expected, d);
  const char* label = band ? "attention encoder bands" : "attention encoder";
  context.log.note("%s: %s", label, describe_attention(session.expected, d).c_str());
  context.log.note("%s: %" PRIu64 " points, %" PRIu64 " hit, %" PRIu64 " miss, %" PRIu64 " wholly outside, %" PRIu64
                   " at integer positions",
                   label, result.points.points, result.points.hits, result.points.misses, result.points.outside,
                   result.points.integer);
  if (!band && result.points.misses != 0)
    context.log.error("%s: %" PRIu64 " points miss, expected none with every level resident", label,
                      result.points.misses);
  if (band && result.points.misses == 0) context.log.error("%s: no point misses", label);

  const uint64_t samples_before = session.model.point_samples();
  const Profile profile = run_profiled(session, {encode(d)}, label);
  if (!profile.valid) return result;
  report(context, session, profile, label);
  report_gaps(context, session, profile, label);
  const uint64_t samples = session.model.point_samples() - samples_before;
  const uint64_t wanted = uint64_t{d.queries()} * d.channel_groups() * d.level_points();
  if (samples != wanted)
    context.log.error("%s: the model counts %" PRIu64 " point samples, the layer has %" PRIu64, label, samples, wanted);
  result.valid = true;
  result.counters = profile.counters;
  result.mean_reads = profile.mean_reads;
  result.peak_reads = profile.peak_reads;
  result.rate = profile.window() ? double(wanted) / double(profile.window()) : 0.0;
  context.log.note("%s: %.1f%% of one point sample per cycle (%" PRIu64 " samples in %" PRIu64
                   " cycles from the first fetch to irq_o)%s",
                   label, 100.0 * result.rate, wanted, profile.window(), hold_target ? ", target 80%" : "");
  if (hold_target && result.rate < 0.80)
    context.log.error("%s: %.1f%% of one point sample per cycle, below 80%%", label, 100.0 * result.rate);
  if (config.fixed) dump_for_accuracy(context, session, d, band ? "bands" : "encoder");
  return result;
}

// the body on +seeds seeds (five unless given) from the test's own seed on, each in a context of
// its own; +perf_memory=random runs them on random memories, with the rate reported only
void attention_over_seeds(TestContext& context, bool band) {
  const uint64_t count = context.plusarg_number("seeds", 5);
  const bool random_memory = context.plusarg("perf_memory") == "random";
  std::vector<AttentionResult> results;
  for (uint64_t index = 0; index < count; ++index) {
    TestContext one;
    one.options = context.options;
    one.options.seed = context.options.seed + index;
    const AxiMemoryConfig memory = random_memory ? seed_memory(one.options.seed) : fixed_latency();
    SamplerMonitor::instance().begin(&one.log);
    AttentionResult result = attention_seed(one, memory, band, !band && !random_memory);
    SamplerMonitor::instance().begin(&context.log);
    result.seed = one.options.seed;
    result.passed = result.valid && !one.log.failed();
    if (!result.passed)
      context.log.error("%s seed %" PRIu64 ": %s", context.options.name.c_str(), result.seed,
                        one.log.failed() ? one.log.first_error().c_str() : "no result");
    results.push_back(result);
  }

  const AttentionResult* lowest = nullptr;
  for (const AttentionResult& result : results) {
    context.log.note("%s seed %" PRIu64 ", %s: %.1f%% of one point sample per cycle, %" PRIu64 " of %" PRIu64
                     " points miss, reads in flight %.2f mean, %u peak%s",
                     context.options.name.c_str(), result.seed, random_memory ? "random memory" : "latency 200",
                     100.0 * result.rate, result.points.misses, result.points.points, result.mean_reads,
                     result.peak_reads, result.passed ? "" : ", failed");
    if (result.valid && (lowest == nullptr || result.rate < lowest->rate)) lowest = &result;
  }
  if (lowest == nullptr) return;
  const Counters& counters = lowest->counters;
  context.log.note("%s, lowest seed %" PRIu64 ": %.1f%%, PERF_CYCLES %u, PERF_MAC %u, PERF_STALL_EMPTY %u, "
                   "PERF_STALL_MISS %u, PERF_STALL_WEIGHT %u, PERF_STALL_HAZARD %u, PERF_READS_PEAK %u, "
                   "PERF_READS_SUM %u (%.2f reads in flight on average)",
                   context.options.name.c_str(), lowest->seed, 100.0 * lowest->rate, counters.cycles, counters.mac,
                   counters.stall_empty, counters.stall_miss, counters.stall_weight, counters.stall_hazard,
                   counters.reads_peak, counters.reads_sum,
                   counters.cycles ? double(counters.reads_sum) / counters.cycles : 0.0);
}

}  // namespace

KB_TEST(perf_attention, "perf long") { attention_over_seeds(context, false); }

// a small layer with misses whose reduced values are checked in double precision: levels of
// 16 x 16 down to 2 x 2, windows of the middle rows and none on level 3, queries at the pixel
// centres of level 0's window
KB_TEST(attention_accuracy, "ci attention sampler") {
  Session session(context);
  session.start();
  AttentionShape shape = encoder_layer();
  shape.heads = 2;
  for (unsigned level = 0; level < 4; ++level) {
    const unsigned size = 16u >> level;
    shape.level[level] = {size, size, 0, size / 4, size, size / 2};
  }
  shape.level[3].window_y = shape.level[3].window_w = shape.level[3].window_h = 0;
  shape.level[0].window_y = 6;
  shape.level[0].window_h = 4;
  shape.out_w = 64;
  shape.references = References::kRandom;
  shape.tile_w = largest_tile(16);
  const Descriptor d = session.stimulus.build_attention(shape);
  session.stimulus.uniform_parameters(d.par_base, d.out_c, 0, 1, 0);
  window_references(session, d);
  const PointCensus points = census(session.expected, d);
  context.log.note("%s: %" PRIu64 " points, %" PRIu64 " miss, %" PRIu64 " wholly outside",
                   describe_attention(session.expected, d).c_str(), points.points, points.misses, points.outside);
  if (points.misses == 0) context.log.error("no point misses");
  session.submit(d);
  if (!session.wait_idle() || !session.check("attention accuracy")) return;
  dump_for_accuracy(context, session, d, "misses");
}

KB_TEST(perf_attention_misses, "perf long") { attention_over_seeds(context, true); }

namespace {

// PERF_MAC read back to back over APB until irq_o rises, with the cycle of each read's completion
struct MacTrace {
  std::vector<std::pair<uint64_t, uint32_t>> samples;

  // midpoint of the reads between which PERF_MAC reached value
  double reached(uint32_t value) const {
    uint64_t before = samples.empty() ? 0 : samples.front().first;
    for (const auto& [cycle, mac] : samples) {
      if (mac >= value) return 0.5 * double(before + cycle);
      before = cycle;
    }
    return double(before);
  }
  double interval() const {
    return samples.size() > 1 ? double(samples.back().first - samples.front().first) / double(samples.size() - 1) : 0;
  }
};

// idle cycles of the array at the changes from one pair to the next: the time between the last
// bin of a pair and the first bin of the next, less the steps of that first bin
struct ChangeIdle {
  unsigned count = 0;
  double total = 0;
  double largest = 0;
  std::string each;

  void add(double idle) {
    ++count;
    total += idle;
    largest = std::max(largest, idle);
    each += " " + std::to_string(std::lround(idle));
  }
  double mean() const { return count ? total / count : 0; }
};

struct RoiResult {
  uint64_t seed = 0;
  bool valid = false;
  bool passed = false;
  uint64_t cycles = 0;
  uint64_t bound = 0;
  double ratio = 0;
  ChangeIdle roi_changes;
  ChangeIdle group_changes;
  double stepping_idle = 0;
  Counters counters;
  double mean_reads = 0;
  unsigned peak_reads = 0;
};

// the layer's inputs and the block's output for the double-precision check of rotated RoIAlign
void dump_roi_for_accuracy(TestContext& context, Session& session, const Descriptor& d, const char* tag) {
  const std::string directory = context.plusarg("attention_out");
  if (directory.empty()) return;
  std::error_code ignored;
  std::filesystem::create_directories(directory, ignored);
  const std::string prefix = directory + "/roi_target_" + tag + "_" + std::to_string(context.options.seed) + "_";
  if (!dump_block_roi(prefix, session, d)) context.log.error("%s: cannot write the layer under %s", tag, prefix.c_str());
}

// The bound of an ROI layer's rate is taken pair by pair: for each (ROI, channel group) pair, the
// larger of its point steps, out_h x (w_r x s^2 + out_w - w_r), and its read beats. The beats of a
// pair are its window (width x height, one beat per pixel of one group, whether the window comes
// with every group in one load or alone), the 2 beats of the ROI's record on the ROI's first pair,
// and the layer's parameter array, 16 x ceil(C / 32) beats, on every pair.
struct RoiPair {
  unsigned roi = 0;
  unsigned group = 0;
  uint64_t steps = 0;
  uint64_t beats = 0;
};

std::vector<RoiPair> roi_pairs(const Memory& memory, const Descriptor& d) {
  std::vector<RoiPair> pairs;
  const uint64_t parameter_beats = 16ull * d.output_groups();
  for (unsigned roi = 0; roi < d.rois; ++roi) {
    const RoiRecord record = read_roi_record(memory, d, roi);
    const uint64_t window = record.window_empty() ? 0 : uint64_t{record.window_w} * record.window_h;
    for (unsigned group = 0; group < d.channel_groups(); ++group)
      pairs.push_back({roi, group, roi_pair_steps(d, record),
                       window + (group == 0 ? kRoiRecordBytes / 16 : 0) + parameter_beats});
  }
  return pairs;
}

RoiResult roi_align_seed(TestContext& context) {
  RoiResult result;
  const AxiMemoryConfig config = fixed_latency();
  Session session(context, &config);
  session.start();
  const Descriptor d = session.stimulus.build_roi(text_line_layer());
  session.stimulus.uniform_parameters(d.par_base, d.out_c, 0, 1, 0);
  const char* label = "roi text lines";
  context.log.note("%s: %s", label, describe_roi(session.expected, d).c_str());

  // no sample may miss its window, as the bound assumes; samples wholly outside the map read nothing
  const RoiCensus census = roi_census(session.expected, d);
  context.log.note("%s: %s", label, describe_census(census).c_str());
  if (census.misses != 0) context.log.error("%s: %" PRIu64 " samples miss their windows", label, census.misses);

  const std::vector<RoiPair> pairs = roi_pairs(session.expected, d);
  uint64_t steps = 0;
  uint64_t beats = 0;
  unsigned beat_bound = 0;
  for (const RoiPair& pair : pairs) {
    steps += pair.steps;
    beats += pair.beats;
    beat_bound += pair.beats > pair.steps;
    result.bound += std::max(pair.steps, pair.beats);
  }
  context.log.note("%s: %zu pairs, %" PRIu64 " point steps, %" PRIu64 " read beats, %u pairs bound by their beats, "
                   "bound %" PRIu64 " cycles",
                   label, pairs.size(), steps, beats, beat_bound, result.bound);

  // the run, with PERF_MAC read back to back
  session.tb.axi.clear_statistics();
  session.tb.trace_bus(true);
  session.write(reg::kPerfCtrl, 1);
  session.submit(d);
  MacTrace trace;
  const uint64_t start = session.tb.cycle();
  while (!session.tb.halted() && !session.tb.irq() && session.tb.cycle() - start < 4000000)
    trace.samples.push_back({session.tb.cycle(), session.tb.read(reg::kPerfMac)});
  if (!session.wait_idle() || !session.check(label)) return result;
  result.counters = read_counters(session);
  const uint64_t first_fetch = session.tb.axi.statistics().first_ar_cycle;
  result.cycles = session.tb.irq_rise_cycle() - first_fetch;
  result.ratio = result.bound ? double(result.cycles) / double(result.bound) : 0;
  reads_in_flight(session.tb.bus_trace(), first_fetch, session.tb.irq_rise_cycle(), &result.mean_reads,
                  &result.peak_reads);

  // beats read at the ports by region
  std::vector<std::pair<std::string, uint64_t>> regions;
  for (const BusEvent& event : session.tb.bus_trace()) {
    if (event.kind != BusEvent::kReadAddress) continue;
    const int region = session.tb.memory.region_of(event.address);
    const std::string name = region < 0 ? "unknown" : session.tb.memory.regions()[region].name;
    auto found = std::find_if(regions.begin(), regions.end(), [&](const auto& item) { return item.first == name; });
    if (found == regions.end()) found = regions.insert(regions.end(), {name, 0});
    found->second += event.beats;
  }
  session.tb.trace_bus(false);
  std::string read_text;
  for (const auto& [name, count] : regions) read_text += ", " + name + " " + std::to_string(count);
  context.log.note("%s: read beats at the ports%s", label, read_text.c_str());

  // idle cycles at each change of pair, from the bins counted by PERF_MAC
  const uint32_t bins = d.out_w * d.out_h;
  const double samples = double(d.samples()) * d.samples();
  std::vector<RoiRecord> records;
  for (unsigned roi = 0; roi < d.rois; ++roi) records.push_back(read_roi_record(session.expected, d, roi));
  for (size_t index = 1; index < pairs.size(); ++index) {
    const uint32_t last = static_cast<uint32_t>(index) * bins;
    const double first_bin_steps = records[pairs[index].roi].width_bins ? samples : 1.0;
    const double idle = std::max(0.0, trace.reached(last + 1) - trace.reached(last) - first_bin_steps);
    (pairs[index].group == 0 ? result.roi_changes : result.group_changes).add(idle);
  }
  const double stepping = trace.reached(static_cast<uint32_t>(pairs.size()) * bins) - trace.reached(1);
  const double first_steps = records[0].width_bins ? samples : 1.0;
  result.stepping_idle = std::max(0.0, stepping - (double(steps) - first_steps));
  context.log.note("%s: PERF_MAC read every %.1f cycles; idle array cycles at %u roi changes %.1f mean, %.0f largest, "
                   "%.0f in all; at %u group changes %.1f mean, %.0f largest, %.0f in all; %.0f idle between the "
                   "first and the last bin",
                   label, trace.interval(), result.roi_changes.count, result.roi_changes.mean(),
                   result.roi_changes.largest, result.roi_changes.total, result.group_changes.count,
                   result.group_changes.mean(), result.group_changes.largest, result.group_changes.total,
                   result.stepping_idle);
  context.log.note("%s: idle cycles at each roi change:%s", label, result.roi_changes.each.c_str());
  context.log.note("%s: idle cycles at each group change:%s", label, result.group_changes.each.c_str());
  if (result.counters.mac != pairs.size() * bins)
    context.log.error("%s: PERF_MAC %u, the layer has %zu bins over its groups", label, result.counters.mac,
                      pairs.size() * bins);
  context.log.note("%s: %" PRIu64 " cycles from the first fetch to irq_o, bound %" PRIu64 ", ratio %.3f (target at "
                   "most 1.25)",
                   label, result.cycles, result.bound, result.ratio);
  if (result.ratio > 1.25)
    context.log.error("%s: %" PRIu64 " cycles are %.3f times the bound, above 1.25", label, result.cycles, result.ratio);
  dump_roi_for_accuracy(context, session, d, "text_lines");
  result.valid = true;
  return result;
}

// the throughput layer of ROI alignment on +seeds seeds (five unless given) from the test's own seed on
void roi_over_seeds(TestContext& context) {
  const uint64_t count = context.plusarg_number("seeds", 5);
  std::vector<RoiResult> results;
  for (uint64_t index = 0; index < count; ++index) {
    TestContext one;
    one.options = context.options;
    one.options.seed = context.options.seed + index;
    SamplerMonitor::instance().begin(&one.log);
    RoiResult result = roi_align_seed(one);
    SamplerMonitor::instance().begin(&context.log);
    result.seed = one.options.seed;
    result.passed = result.valid && !one.log.failed();
    if (!result.passed)
      context.log.error("%s seed %" PRIu64 ": %s", context.options.name.c_str(), result.seed,
                        one.log.failed() ? one.log.first_error().c_str() : "no result");
    results.push_back(result);
  }

  std::vector<double> ratios;
  const RoiResult* lowest = nullptr;
  for (const RoiResult& result : results) {
    context.log.note("%s seed %" PRIu64 ": %" PRIu64 " cycles, bound %" PRIu64 ", ratio %.3f, idle at roi changes "
                     "%.1f mean, at group changes %.1f mean, reads in flight %.2f mean, %u peak%s",
                     context.options.name.c_str(), result.seed, result.cycles, result.bound, result.ratio,
                     result.roi_changes.mean(), result.group_changes.mean(), result.mean_reads, result.peak_reads,
                     result.passed ? "" : ", failed");
    if (!result.valid) continue;
    ratios.push_back(result.ratio);
    if (lowest == nullptr || result.ratio > lowest->ratio) lowest = &result;
  }
  if (lowest == nullptr) return;
  std::sort(ratios.begin(), ratios.end());
  const size_t middle = ratios.size() / 2;
  const double median = ratios.size() % 2 ? ratios[middle] : (ratios[middle - 1] + ratios[middle]) / 2;
  context.log.note("%s: ratio of cycles to the bound over %zu seeds minimum %.3f, median %.3f, maximum %.3f (target "
                   "at most 1.25 on every seed)",
                   context.options.name.c_str(), ratios.size(), ratios.front(), median, ratios.back());
  const Counters& counters = lowest->counters;
  context.log.note("%s, lowest seed (highest ratio) %" PRIu64 ": ratio %.3f, PERF_CYCLES %u, PERF_MAC %u, PERF_STALL_EMPTY %u, "
                   "PERF_STALL_MISS %u, PERF_STALL_WEIGHT %u, PERF_STALL_HAZARD %u, PERF_READS_PEAK %u, "
                   "PERF_READS_SUM %u (%.2f reads in flight on average)",
                   context.options.name.c_str(), lowest->seed, lowest->ratio, counters.cycles, counters.mac,
                   counters.stall_empty, counters.stall_miss, counters.stall_weight, counters.stall_hazard,
                   counters.reads_peak, counters.reads_sum,
                   counters.cycles ? double(counters.reads_sum) / counters.cycles : 0.0);
}

}  // namespace

KB_TEST(perf_roi_align, "perf long") { roi_over_seeds(context); }
