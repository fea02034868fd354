#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdlib>

#include "client_support.h"
#include "common.h"

using namespace kb;

namespace {

constexpr unsigned kMemoryLatency = 200;
constexpr uint64_t kLatencyTarget = 32000;
constexpr int64_t kResumeTarget = 4000;
constexpr unsigned kDoorbells = 9;

// the deformable target layer: 64 to 64 channels, 3 x 3 with mask, on 64 x 32 in tiles of 16 x 8
LayerShape deformable_target() {
  LayerShape shape;
  shape.mode = Opcode::kDeformable;
  shape.in_w = 64;
  shape.in_h = 32;
  shape.in_c = 64;
  shape.out_c = 64;
  shape.tile_w = 16;
  shape.tile_h = 8;
  shape.mask_en = true;
  shape.offset_pixels = 4;
  shape.margin = 5;
  shape.placement = Placement::kPacked;
  return shape;
}

int largest_offset(Session& session, const Descriptor& d) {
  int largest = 0;
  const Layer layer(d, session.expected);
  for (const OffsetRecord& record : layer.data().offsets)
    for (unsigned tap = 0; tap < 9; ++tap) largest = std::max({largest, std::abs(record.dy[tap]), std::abs(record.dx[tap])});
  return largest;
}

// scales the fused offset convolution's offset channels until every offset is within the limit
bool bound_fused_offsets(Session& session, const Descriptor& d, int limit) {
  for (unsigned attempt = 0; attempt < 8; ++attempt) {
    const int largest = largest_offset(session, d);
    if (largest <= limit) return true;
    const double scale = 0.97 * double(limit) / double(largest);
    for (unsigned g = 0; g < d.groups(); ++g)
      for (unsigned j = 0; j < 18; ++j) {
        const uint64_t at = d.ofs_par_base + uint64_t{kParameterBytes} * (27 * g + j) + 4;
        const uint16_t multiplier = static_cast<uint16_t>(std::floor(session.expected.read16(at) * scale));
        const uint8_t bytes[2] = {static_cast<uint8_t>(multiplier), static_cast<uint8_t>(multiplier >> 8)};
        session.poke(at, bytes, 2);
      }
  }
  session.log.error("test layer: fused offsets could not be kept within %d", limit);
  return false;
}

void clear_done(Session& session) {
  for (unsigned client = 0; client < reg::kClients; ++client)
    session.write_client(client, reg::kIntStatus, reg::kIntDone);
}

struct Preemption {
  uint64_t latency = 0;
  int64_t resume_cost = 0;
  bool cut = false;
};

}  // namespace

// Client 0 (normal) runs the deformable target layer and client 1 (high) rings a small layer at
// nine points spread over it, one run each. The latency runs from the access phase of client 1's
// RING_TAIL write to its first descriptor fetch. The resume cost is client 0's time from first
// fetch to interrupt, minus the time from client 1's first fetch to client 0's fetch of the
// resume, minus the time of the uninterrupted layer.
KB_TEST(perf_preempt_latency, "perf long") {
  const AxiMemoryConfig config = fixed_memory(kMemoryLatency);
  Session session(context, &config);
  session.start_clients(3, 3);
  session.client_control(false, true, true);
  const Descriptor layer = session.build(deformable_target());
  if (!bound_fused_offsets(session, layer, 64 * 4)) return;
  const Descriptor urgent = session.build(tiled_layer(2, 1));
  const DescriptorWords layer_words = encode(layer);
  if (validate(layer_words) != kErrNone || validate(encode(urgent)) != kErrNone) {
    context.log.error("test built an invalid descriptor");
    return;
  }

  // uninterrupted
  session.submit(layer, 0);
  if (!session.run_until_fetch(0, 1)) return;
  const uint64_t alone_fetch = session.fetches(0).back().cycle;
  if (!session.wait_idle() || !session.check("uninterrupted")) return;
  const uint64_t alone = session.tb.irq_rise_cycle(0) - alone_fetch;
  context.log.note("uninterrupted layer: %" PRIu64 " cycles from first fetch to interrupt", alone);
  clear_done(session);

  std::vector<Preemption> results;
  for (unsigned point = 0; point < kDoorbells && !session.tb.halted(); ++point) {
    session.submit(layer, 0);
    if (!session.run_until_fetch(0, 1)) return;
    const uint64_t first_fetch = session.fetches(0).back().cycle;
    const uint64_t at = first_fetch + alone * (2 * point + 1) / (2 * kDoorbells);
    if (!session.run_until_cycle(at)) return;
    // the resume, or the layer's end when the doorbell came in its last tile
    const size_t fetched = session.fetches(0).size();
    const uint64_t irq_before = session.tb.irq_rise_cycle(0);
    const unsigned tail = session.prepare({encode(urgent)}, 1);
    session.doorbell_at(1, tail, at + 2);
    if (!session.run_until_fetch(1, 1)) return;
    const uint64_t doorbell = session.doorbell_cycle(1);
    const uint64_t switched = session.fetches(1).back().cycle;
    if (!session.run_until([&] { return session.fetches(0).size() > fetched || session.tb.irq_rise_cycle(0) != irq_before; },
                           4000000, "the resume"))
      return;
    Preemption result;
    result.latency = switched - doorbell;
    result.cut = session.fetches(0).size() > fetched;
    const uint64_t resumed = result.cut ? session.fetches(0).back().cycle : switched;
    char label[80];
    std::snprintf(label, sizeof label, "doorbell at %u/%u of the layer", 2 * point + 1, 2 * kDoorbells);
    if (!session.wait_idle() || !session.check(label)) return;
    const uint64_t total = session.tb.irq_rise_cycle(0) - first_fetch;
    result.resume_cost = int64_t(total) - int64_t(result.cut ? resumed - switched : 0) - int64_t(alone);
    context.log.note("%s: latency %" PRIu64 " cycles, %s, layer %" PRIu64 " cycles, away %" PRIu64
                     ", resume cost %" PRId64 " cycles",
                     label, result.latency, result.cut ? "cut" : "not cut", total,
                     result.cut ? resumed - switched : 0, result.resume_cost);
    results.push_back(result);
    clear_done(session);
  }
  if (results.size() != kDoorbells) return;

  uint64_t worst = 0;
  double mean = 0;
  int64_t worst_cost = INT64_MIN;
  double mean_cost = 0;
  unsigned cuts = 0;
  for (const Preemption& result : results) {
    worst = std::max(worst, result.latency);
    mean += double(result.latency) / results.size();
    if (!result.cut) continue;
    ++cuts;
    worst_cost = std::max(worst_cost, result.resume_cost);
    mean_cost += double(result.resume_cost);
  }
  if (cuts > 0) mean_cost /= cuts;
  context.log.note("preemption latency over %zu doorbells: worst %" PRIu64 " cycles, mean %.0f cycles (target at most %" PRIu64 ")",
                   results.size(), worst, mean, kLatencyTarget);
  context.log.note("resume cost over %u preemptions: worst %" PRId64 " cycles, mean %.0f cycles (target at most %" PRId64 ")",
                   cuts, cuts > 0 ? worst_cost : 0, mean_cost, kResumeTarget);
  if (worst > kLatencyTarget) context.log.error("preemption latency %" PRIu64 " cycles misses the target", worst);
  if (cuts > 0 && worst_cost > kResumeTarget)
    context.log.error("resume cost %" PRId64 " cycles misses the target", worst_cost);
  if (cuts + 1 < kDoorbells) context.log.error("only %u of %u doorbells cut the layer", cuts, kDoorbells);
}

// Two clients of equal priority with four small layers each, rung together, alternate one layer
// each. The cost of one switch is the time of both rings together, minus the time of each ring
// alone, over the seven switches.
KB_TEST(perf_client_switch, "perf long") {
  constexpr unsigned kLayers = 4;
  const AxiMemoryConfig config = fixed_memory(kMemoryLatency);
  Session session(context, &config);
  session.start_clients(3, 3);
  session.client_control(false, false, true);
  std::vector<DescriptorWords> rings[reg::kClients];
  for (unsigned client = 0; client < reg::kClients; ++client)
    for (unsigned layer = 0; layer < kLayers; ++layer) {
      LayerShape shape = tiled_layer(2, 2);
      shape.irq_en = layer + 1 == kLayers;
      rings[client].push_back(encode(session.build(shape)));
    }

  // each ring alone
  uint64_t alone[reg::kClients] = {};
  for (unsigned client = 0; client < reg::kClients; ++client) {
    session.submit(rings[client], client);
    if (!session.run_until_fetch(client, 1)) return;
    const uint64_t first = session.fetches(client).back().cycle;
    if (!session.wait_idle() || !session.check("one ring alone")) return;
    alone[client] = session.tb.irq_rise_cycle(client) - first;
    clear_done(session);
  }

  // both rings, with the order of completions taken from RING_HEAD
  const unsigned tail0 = session.prepare(rings[0], 0);
  const unsigned tail1 = session.prepare(rings[1], 1);
  const size_t before[reg::kClients] = {session.fetches(0).size(), session.fetches(1).size()};
  session.doorbell(0, tail0);
  session.doorbell(1, tail1);
  unsigned heads[reg::kClients];
  for (unsigned client = 0; client < reg::kClients; ++client) heads[client] = peek_client(session, client, reg::kRingHead);
  std::vector<unsigned> order;
  const uint64_t start = session.tb.cycle();
  while (order.size() < 2 * kLayers && session.tb.cycle() - start < 4000000 && !session.tb.halted()) {
    for (unsigned client = 0; client < reg::kClients; ++client) {
      const unsigned head = peek_client(session, client, reg::kRingHead);
      while (heads[client] != head) {
        heads[client] = (heads[client] + 1) % 8;
        order.push_back(client);
      }
    }
    session.tb.step(16);
  }
  if (!session.wait_idle() || !session.check("both rings")) return;
  uint64_t first_fetch = UINT64_MAX;
  for (unsigned client = 0; client < reg::kClients; ++client)
    if (session.fetches(client).size() > before[client])
      first_fetch = std::min(first_fetch, session.fetches(client)[before[client]].cycle);
  const uint64_t end = std::max(session.tb.irq_rise_cycle(0), session.tb.irq_rise_cycle(1));

  std::string sequence;
  for (const unsigned client : order) sequence += static_cast<char>('0' + client);
  context.log.note("completion order %s", sequence.c_str());
  for (size_t index = 0; index < order.size(); ++index)
    if (order[index] != index % 2) {
      context.log.error("layers do not alternate: completion order %s, expected 0 first and then alternating",
                        sequence.c_str());
      break;
    }
  const int64_t both = int64_t(end) - int64_t(first_fetch);
  const double cost = double(both - int64_t(alone[0]) - int64_t(alone[1])) / double(2 * kLayers - 1);
  context.log.note("client switch: rings alone %" PRIu64 " and %" PRIu64 " cycles, both %" PRId64
                   " cycles, %.0f cycles per switch over %u switches",
                   alone[0], alone[1], both, cost, 2 * kLayers - 1);
}
