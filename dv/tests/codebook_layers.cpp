#include "codebook_layers.h"

#include <cinttypes>
#include <cstdio>

#include "session.h"

namespace kb {

namespace {

unsigned stored_bits(const Descriptor& d) {
  if (d.codebook == kCodebookIndex4) return 4;
  if (d.codebook == kCodebookIndex2) return 2;
  return 8;
}

uint64_t ceil_div(uint64_t value, uint64_t divisor) { return (value + divisor - 1) / divisor; }

const char* codebook_name(unsigned field) {
  switch (field) {
    case kCodebookPlain: return "plain";
    case kCodebookIndex4: return "4-bit indices";
    case kCodebookIndex2: return "2-bit indices";
    default: break;
  }
  return "field 3";
}

const char* mode_name(const Descriptor& d) {
  switch (d.mode()) {
    case Opcode::kConv: return d.out_offsets ? "offset output" : "conv";
    case Opcode::kDepthwise: return "depthwise";
    case Opcode::kDeformable: return "deformable";
    case Opcode::kMatmul: return "matmul";
    case Opcode::kAttention: return "attention";
    case Opcode::kRoi: return "roi";
  }
  return "unknown";
}

bool reads_weights(const Descriptor& d) { return d.opcode <= static_cast<unsigned>(Opcode::kMatmul); }

}  // namespace

uint64_t layer_tiles(const Descriptor& d) { return ceil_div(d.out_w, d.tile_w) * ceil_div(d.out_h, d.tile_h); }

uint64_t stored_weight_bytes(const Descriptor& d) {
  const unsigned bits = stored_bits(d);
  if (d.mode() == Opcode::kDepthwise) return 2ull * bits * ceil_div(d.in_c, 16) * d.taps();
  return uint64_t{kWeightBlockBytes} * bits / 8 * d.output_groups() * d.input_blocks() * d.taps();
}

std::vector<WeightWatch> watch_weights(Session& session, const std::vector<Descriptor>& layers) {
  std::vector<WeightWatch> watches;
  AxiMemory& axi = session.tb.axi;
  for (const Descriptor& d : layers) {
    if (!reads_weights(d)) continue;
    WeightWatch watch;
    watch.d = d;
    watch.weights = axi.count_reads(d.wgt_base, d.wgt_base + stored_weight_bytes(d));
    watch.fused = d.mode() == Opcode::kDeformable && !d.offset_src_mem;
    if (watch.fused) {
      const uint64_t bytes = uint64_t{kWeightBlockBytes} * ceil_div(27 * d.groups(), 32) * d.input_blocks() * 9;
      watch.offset_weights = axi.count_reads(d.ofs_wgt_base, d.ofs_wgt_base + bytes);
    }
    if (d.coded()) {
      const uint64_t beat = d.codebook_base & ~uint64_t{15};
      watch.codebook = axi.count_reads(beat, beat + kCodebookBytes);
    }
    watches.push_back(watch);
  }
  return watches;
}

bool check_weight_reads(Session& session, const std::vector<WeightWatch>& watches, const char* label) {
  const unsigned errors = session.log.errors();
  const AxiMemory& axi = session.tb.axi;
  for (size_t index = 0; index < watches.size(); ++index) {
    const WeightWatch& watch = watches[index];
    const Descriptor& d = watch.d;
    const uint64_t tiles = layer_tiles(d);
    const uint64_t bytes = stored_weight_bytes(d);

    // every burst that touches the weights lies inside them
    const AxiReadCounter& weights = axi.read_counter(watch.weights);
    for (const AxiCountedBurst& burst : weights.bursts)
      if (burst.beats_inside != burst.beats) {
        session.log.error("%s, layer %zu: weight burst at 0x%010" PRIx64 " of %u beats has %u outside the %" PRIu64
                          " bytes of %s weights",
                          label, index, burst.address, burst.beats, burst.beats - burst.beats_inside, bytes,
                          codebook_name(d.codebook));
        break;
      }

    if (d.mode() == Opcode::kDepthwise) {
      const uint64_t elements = ceil_div(d.in_c, 16) * d.taps();
      const uint64_t least = tiles * ceil_div(bytes, 16);
      const uint64_t most = tiles * elements;
      session.log.note("%s, layer %zu: %" PRIu64 " weight beats for %" PRIu64 " tiles of %" PRIu64
                       " elements of %u bytes (%" PRIu64 " to %" PRIu64 ")",
                       label, index, weights.beats, tiles, elements, 2 * stored_bits(d), least, most);
      if (weights.beats < least || weights.beats > most)
        session.log.error("%s, layer %zu: %" PRIu64 " weight beats, expected %" PRIu64 " to %" PRIu64, label, index,
                          weights.beats, least, most);
    } else {
      const uint64_t expected = tiles * bytes / 16;
      session.log.note("%s, layer %zu: %" PRIu64 " weight beats for %" PRIu64 " tiles of %" PRIu64 " blocks of %" PRIu64
                       " bytes",
                       label, index, weights.beats, tiles, bytes / (uint64_t{kWeightBlockBytes} * stored_bits(d) / 8),
                       uint64_t{kWeightBlockBytes} * stored_bits(d) / 8);
      if (weights.beats != expected)
        session.log.error("%s, layer %zu: %" PRIu64 " weight beats, expected %" PRIu64 " (%" PRIu64
                          " tiles x %" PRIu64 " bytes / 16)",
                          label, index, weights.beats, expected, tiles, bytes);
    }

    if (watch.fused) {
      const AxiReadCounter& offsets = axi.read_counter(watch.offset_weights);
      const uint64_t expected = tiles * (offsets.high - offsets.low) / 16;
      for (const AxiCountedBurst& burst : offsets.bursts)
        if (burst.beats_inside != burst.beats) {
          session.log.error("%s, layer %zu: offset weight burst at 0x%010" PRIx64 " leaves the plain offset weights",
                            label, index, burst.address);
          break;
        }
      if (offsets.beats != expected)
        session.log.error("%s, layer %zu: %" PRIu64 " offset weight beats, expected %" PRIu64
                          " for plain INT8 blocks",
                          label, index, offsets.beats, expected);
    }

    if (d.coded()) {
      const AxiReadCounter& codebook = axi.read_counter(watch.codebook);
      if (codebook.beats != 1 || codebook.bursts.size() != 1 || codebook.bursts.front().beats != 1)
        session.log.error("%s, layer %zu: codebook beat read %" PRIu64 " times in %zu bursts, expected once in a "
                          "burst of one beat",
                          label, index, codebook.beats, codebook.bursts.size());
    }
  }
  return session.log.errors() == errors;
}

std::string describe_weights(const Descriptor& d) {
  char text[200];
  std::snprintf(text, sizeof text, "%s k%ux%u in %ux%ux%u out %ux%ux%u tile %ux%u, %s weights%s", mode_name(d),
                d.kernel_h, d.kernel_w, d.in_w, d.in_h, d.in_c, d.out_w, d.out_h, d.out_c, d.tile_w, d.tile_h,
                d.coded() ? codebook_name(d.codebook) : (d.wgt_int4 ? "INT4" : "INT8"), d.fence ? ", fence" : "");
  return text;
}

std::string describe_codebook(const CodebookUse& use) {
  std::string text = "entries";
  for (unsigned index = 0; index < use.usable; ++index) {
    char entry[48];
    std::snprintf(entry, sizeof entry, " %d (%" PRIu64 "%s)", use.entries[index], use.uses[index],
                  use.padding[index] ? " and padding" : "");
    text += entry;
  }
  return text;
}

bool run_weight_ring(Session& session, const std::vector<Descriptor>& layers, const char* label) {
  std::vector<DescriptorWords> ring;
  for (const Descriptor& d : layers) {
    const DescriptorWords words = encode(d);
    const ErrorCode code = validate(words, session.expected);
    if (code != kErrNone) {
      session.log.error("%s: test built an invalid descriptor (%s)", label, error_name(code));
      return false;
    }
    session.log.note("%s, layer %zu: %s", label, ring.size(), describe_weights(d).c_str());
    ring.push_back(words);
  }
  const std::vector<WeightWatch> watches = watch_weights(session, layers);
  const unsigned first = session.model.tail();
  session.tb.axi.clear_read_requests();
  session.submit(ring);
  if (!session.wait_idle()) return false;
  const uint32_t code = session.tb.read(reg::kErrCode);
  if (code != 0 && session.model.read(reg::kErrCode) != code)
    session.log.error("%s: block refused descriptor %u with %s (0x%02x)", label, session.tb.read(reg::kErrIndex),
                      error_name(code), code);
  const bool passed = session.check(label);
  const bool traffic = check_weight_reads(session, watches, label);
  session.tb.axi.clear_read_counters();
  return passed && traffic && check_codebook_order(session, layers, first, label);
}

bool check_codebook_order(Session& session, const std::vector<Descriptor>& layers, unsigned first, const char* label) {
  const unsigned errors = session.log.errors();
  const std::vector<AxiReadRequest>& requests = session.tb.axi.read_requests();
  // index of the first request whose burst holds the address, or the request count
  auto first_read = [&](uint64_t address) {
    for (size_t index = 0; index < requests.size(); ++index)
      if (requests[index].address <= address && address < requests[index].address + 16ull * (requests[index].length + 1))
        return index;
    return requests.size();
  };
  auto entry = [&](size_t index) {
    return session.model.ring_base() + uint64_t{kDescriptorBytes} * ((first + index) % session.model.entries());
  };
  for (size_t index = 0; index < layers.size(); ++index) {
    const Descriptor& d = layers[index];
    if (!d.coded() || d.opcode > static_cast<unsigned>(Opcode::kMatmul)) continue;
    const size_t descriptor = first_read(entry(index) + kDescriptorBytes - 1);
    const size_t codebook = first_read(d.codebook_base & ~uint64_t{15});
    const size_t next = index + 1 < layers.size() ? first_read(entry(index + 1)) : requests.size();
    if (descriptor < codebook && codebook < requests.size() && codebook < next) continue;
    session.log.error("%s, layer %zu: codebook read is request %zu, its descriptor's last beat request %zu and the "
                      "next descriptor's first request %zu of %zu",
                      label, index, codebook, descriptor, next, requests.size());
  }
  return session.log.errors() == errors;
}

}  // namespace kb
