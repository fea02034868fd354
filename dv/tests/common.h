#pragma once

#include <vector>

#include "session.h"

namespace kb {

// builds each layer, runs them as one ring and checks the result
bool run_layers(Session& session, const std::vector<LayerShape>& shapes, const char* label);

// validates a descriptor that the test built, against the session's level tables, and logs why
// it is refused
bool descriptor_valid(Session& session, const Descriptor& d, const char* label);

// a random legal standard convolution for the sweeps
LayerShape random_convolution(Random& random, bool allow_int4);

// The cycle of the last read beat, in the bus trace, of the bursts that touch [low, high), or 0
// when none came. beats takes the length of that burst.
uint64_t last_read_beat(const Session& session, uint64_t low, uint64_t high, unsigned* beats = nullptr);

// No read may be presented later than two cycles after the given cycle, the bound of an abort or
// an error on new requests. Logs the first that was, after what, and returns whether none was.
bool expect_no_read_after(Session& session, uint64_t cycle, const char* after, const char* label);

}  // namespace kb

namespace kb {

// the lowest output byte of a layer and one past its highest
ByteRange output_span(const Session& session, const Descriptor& d);

// where a second client's doorbell falls while the first client runs: so many cycles after the
// first client's doorbell, or at the address handshake of the n-th write burst into the output of
// its first layer when bursts is nonzero
struct DoorbellPoint {
  uint64_t cycles = 0;
  unsigned bursts = 0;
};

// what the ports showed of one such doorbell
struct DoorbellOutcome {
  uint64_t doorbell_cycle = 0;
  // AR handshake of the ringing client's first descriptor fetch after its doorbell
  uint64_t first_fetch_cycle = 0;
  bool fetched = false;
  // a write burst into the running client's first layer came after that fetch, so the layer
  // was cut and resumed
  bool cut = false;
  // write bursts into that layer before the doorbell
  unsigned bursts_before = 0;
};

// Rings the running client's layers, then the other client's at the point, waits until both are
// idle and checks everything. The other client's first fetch must follow its doorbell.
DoorbellOutcome ring_during(Session& session, unsigned running, const std::vector<Descriptor>& first,
                            const std::vector<Descriptor>& second, const DoorbellPoint& point, const char* label);

}  // namespace kb
