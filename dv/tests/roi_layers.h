#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "descriptor.h"
#include "layer.h"
#include "memory.h"

namespace kb {

class Session;

RoiRecord read_roi_record(const Memory& memory, const Descriptor& d, unsigned roi);

// how the block serves the samples of an ROI-alignment layer, over its valid records
struct RoiCensus {
  uint64_t samples = 0;
  uint64_t hits = 0;
  uint64_t misses = 0;
  // no corner of nonzero weight inside the map
  uint64_t outside = 0;
  // moved onto the edge by the border rule, per axis and side (x low, x high, y low, y high)
  uint64_t border[4] = {};
  // exactly one pixel outside (at -1 or at size) before the border rule
  uint64_t border_limit = 0;
  // within the border region's reach but beyond it, up to two pixels outside
  uint64_t just_beyond = 0;
  // more than two pixels outside on an axis
  uint64_t far = 0;
  uint64_t bins_past_width = 0;
  unsigned empty_windows = 0;
  // ROIs whose windows of every channel group fit one activation buffer, and the others
  unsigned one_load = 0;
  unsigned group_by_group = 0;
  unsigned width_zero = 0;
  unsigned width_full = 0;
};

RoiCensus roi_census(const Memory& memory, const Descriptor& d);
std::string describe_roi(const Memory& memory, const Descriptor& d);
std::string describe_census(const RoiCensus& census);

// the model's dump of the layer with the block's output as its bin values, for the
// double-precision check; the layer must run with unit parameters
bool dump_block_roi(const std::string& prefix, Session& session, const Descriptor& d);

// builds the ring, runs it and checks registers, interrupt and memory; a descriptor that the
// block refused is named first
bool run_roi_ring(Session& session, const std::vector<Descriptor>& layers, const char* label);

}  // namespace kb
