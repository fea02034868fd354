#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "descriptor.h"
#include "stimulus.h"

namespace kb {

class Session;

// output tiles of a layer, each of which loads every weight chunk once
uint64_t layer_tiles(const Descriptor& d);
// bytes of the main weights as the layer stores them (plain, 4-bit or 2-bit indices)
uint64_t stored_weight_bytes(const Descriptor& d);

// read counters of the memory model on one layer's weights, its fused offset weights and its
// codebook beat, registered before the layer is submitted
struct WeightWatch {
  Descriptor d;
  unsigned weights = 0;
  unsigned offset_weights = 0;
  unsigned codebook = 0;
  bool fused = false;
};

std::vector<WeightWatch> watch_weights(Session& session, const std::vector<Descriptor>& layers);

// Each weight burst must lie inside the layer's stored weights. A layer of blocks must read
// tiles x stored bytes / 16 beats of them, because the walker loads every chunk of n blocks
// once per tile as n x B / 16 beats. A depthwise layer reads E-byte elements, so its beats lie
// between tiles x ceil(bytes / 16) and tiles x elements. The fused offset convolution reads
// plain INT8 blocks the same way, and a codebook layer reads its codebook's beat once, in a
// burst of one beat. Call once the ring has completed without a fault.
bool check_weight_reads(Session& session, const std::vector<WeightWatch>& watches, const char* label);

// the codebook of each coded layer is read after its descriptor's last beat and before the next
// descriptor's first, as requests on the read address channel; the ring started at entry first and
// the memory's request log was cleared before it was submitted
bool check_codebook_order(Session& session, const std::vector<Descriptor>& layers, unsigned first, const char* label);

std::string describe_weights(const Descriptor& d);
std::string describe_codebook(const CodebookUse& use);

// validates, logs and submits the layers as one ring, waits, names a descriptor that the block
// refused, checks registers, interrupt and memory, then the weight reads
bool run_weight_ring(Session& session, const std::vector<Descriptor>& layers, const char* label);

}  // namespace kb
