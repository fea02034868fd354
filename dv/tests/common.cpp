#include "common.h"

#include <algorithm>
#include <cinttypes>

namespace kb {

bool run_layers(Session& session, const std::vector<LayerShape>& shapes, const char* label) {
  std::vector<DescriptorWords> ring;
  for (const LayerShape& shape : shapes) {
    const DescriptorWords words = encode(session.build(shape));
    const ErrorCode code = validate(words);
    if (code != kErrNone) {
      session.log.error("%s: test built an invalid descriptor (%s)", label, error_name(code));
      return false;
    }
    ring.push_back(words);
  }
  session.submit(ring);
  if (!session.wait_idle()) return false;
  return session.check(label);
}

bool descriptor_valid(Session& session, const Descriptor& d, const char* label) {
  const ErrorCode code = validate(encode(d), session.expected);
  if (code == kErrNone) return true;
  session.log.error("%s: test built an invalid descriptor (%s)", label, error_name(code));
  return false;
}

LayerShape random_convolution(Random& random, bool allow_int4) {
  LayerShape shape;
  shape.kernel_h = 1 + random.below(7);
  shape.kernel_w = 1 + random.below(7);
  shape.stride_h = 1 + random.below(2);
  shape.stride_w = 1 + random.below(2);
  shape.dil_h = 1 + random.below(4);
  shape.dil_w = 1 + random.below(4);
  shape.pad_top = random.below(shape.dil_h * (shape.kernel_h - 1) + 1);
  shape.pad_left = random.below(shape.dil_w * (shape.kernel_w - 1) + 1);
  shape.in_w = 1 + random.below(23);
  shape.in_h = 1 + random.below(17);
  shape.in_c = 1 + random.below(40);
  shape.out_c = 1 + random.below(70);
  shape.int4 = allow_int4 && random.chance(25);
  shape.pad_value = static_cast<int8_t>(random.byte());
  shape.relu = random.chance(30);
  shape.zero_point = static_cast<int>(random.range(-20, 20));
  shape.tile_w = 1 + random.below(16);
  shape.tile_h = 1 + random.below(std::max(1u, 128 / shape.tile_w));
  shape.tile_h = std::min(shape.tile_h, 16u);
  shape.in_layout = static_cast<Layout>(random.below(3));
  shape.out_layout = static_cast<Layout>(random.below(3));
  shape.unaligned = random.chance(50);

  // keep the tile window within one activation buffer
  for (;;) {
    const unsigned width = (shape.tile_w - 1) * shape.stride_w + (shape.kernel_w - 1) * shape.dil_w + 1;
    const unsigned height = (shape.tile_h - 1) * shape.stride_h + (shape.kernel_h - 1) * shape.dil_h + 1;
    const unsigned limit = shape.int4 ? 512 : 1024;
    if (((width + 1) / 2) * ((height + 1) / 2) <= limit) break;
    if (shape.tile_h > 1) --shape.tile_h; else --shape.tile_w;
  }
  return shape;
}

uint64_t last_read_beat(const Session& session, uint64_t low, uint64_t high, unsigned* beats) {
  uint64_t cycle = 0;
  for (const BusEvent& event : session.tb.bus_trace()) {
    if (event.kind != BusEvent::kReadDone) continue;
    if (event.address >= high || event.address + 16ull * event.beats <= low) continue;
    cycle = event.cycle;
    if (beats != nullptr) *beats = event.beats;
  }
  return cycle;
}

bool expect_no_read_after(Session& session, uint64_t cycle, const char* after, const char* label) {
  for (const AxiReadRequest& request : session.tb.axi.read_requests())
    if (request.request_cycle > cycle + 2) {
      session.log.error("%s: read at 0x%010" PRIx64 " requested in cycle %" PRIu64 ", after %s in cycle %" PRIu64, label,
                        request.address, request.request_cycle, after, cycle);
      return false;
    }
  return true;
}

}  // namespace kb

namespace kb {

ByteRange output_span(const Session& session, const Descriptor& d) {
  ByteRange span{~uint64_t{0}, 0};
  for (const ByteRange& range : Layer(d, session.expected).output_ranges()) {
    span.low = std::min(span.low, range.low);
    span.high = std::max(span.high, range.high);
  }
  return span;
}

DoorbellOutcome ring_during(Session& session, unsigned running, const std::vector<Descriptor>& first,
                            const std::vector<Descriptor>& second, const DoorbellPoint& point, const char* label) {
  DoorbellOutcome outcome;
  const unsigned ringing = 1 - running;
  const ByteRange span = output_span(session, first.front());
  std::vector<DescriptorWords> words;
  for (const Descriptor& d : first) words.push_back(encode(d));
  session.doorbell(running, session.prepare(words, running));
  const uint64_t start = session.doorbell_cycle(running);
  const size_t bursts_start = session.write_bursts().size();

  if (point.bursts != 0)
    session.run_until_write_burst(span.low, span.high, point.bursts, 2000000);
  else
    session.run_until_cycle(start + point.cycles);

  words.clear();
  for (const Descriptor& d : second) words.push_back(encode(d));
  const unsigned tail = session.prepare(words, ringing);
  const size_t fetches_before = session.fetches(ringing).size();
  session.doorbell(ringing, tail);
  outcome.doorbell_cycle = session.doorbell_cycle(ringing);
  session.wait_idle();

  const std::vector<FetchRecord>& fetches = session.fetches(ringing);
  for (size_t index = fetches_before; index < fetches.size(); ++index) {
    if (fetches[index].cycle <= outcome.doorbell_cycle) {
      session.log.error("%s: client %u fetched entry %u in cycle %" PRIu64 ", before its doorbell in cycle %" PRIu64,
                        label, ringing, fetches[index].index, fetches[index].cycle, outcome.doorbell_cycle);
      continue;
    }
    if (!outcome.fetched) {
      outcome.fetched = true;
      outcome.first_fetch_cycle = fetches[index].cycle;
    }
  }
  if (!outcome.fetched) session.log.error("%s: client %u never fetched after its doorbell", label, ringing);

  const std::vector<BusEvent>& bursts = session.write_bursts();
  for (size_t index = bursts_start; index < bursts.size(); ++index) {
    if (bursts[index].address < span.low || bursts[index].address >= span.high) continue;
    if (bursts[index].cycle <= outcome.doorbell_cycle) ++outcome.bursts_before;
    if (outcome.fetched && bursts[index].cycle > outcome.first_fetch_cycle) outcome.cut = true;
  }
  session.check(label);
  return outcome;
}

}  // namespace kb
