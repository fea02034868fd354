#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "common.h"
#include "session.h"

namespace kb {

// a 3 x 3 convolution of tiles_x x tiles_y output tiles of 4 x 4 pixels, 16 to 16 channels
LayerShape tiled_layer(unsigned tiles_x, unsigned tiles_y);

// the first output row of a tile of a standard layer, channel group 0
ByteRange tile_row(const Descriptor& d, unsigned tile_x, unsigned tile_y);
// one input pixel, channel group 0
ByteRange input_pixel(const Descriptor& d, unsigned x, unsigned y);

// a register of a client read past the model
uint32_t peek_client(Session& session, unsigned client, uint16_t offset);
// polls a client's register until (value & mask) == want, one read after the other
bool wait_client_register(Session& session, unsigned client, uint16_t offset, uint32_t mask, uint32_t want,
                          uint64_t limit, const char* what, uint64_t* setup_cycle = nullptr);
bool wait_preempted(Session& session, unsigned client, uint64_t limit = 400000);

// ERR_CODE, ERR_INDEX, ERR_ROI, HALTED, INT_STATUS.ERROR and no context, against fixed values
bool expect_halt(Session& session, unsigned client, unsigned code, unsigned index, unsigned roi,
                 const char* label);
// ABORTED raised, STATUS neither busy, aborting nor preempted, RING_TAIL at RING_HEAD
bool expect_aborted(Session& session, unsigned client, const char* label);

// outputs of earlier runs no longer undefined and store counting started again, once the block
// is quiet, so that a layer run again after an error or abort must store every tile once more
void restart_counting(Session& session);

// ERR_CLR of a client with its error bit cleared, then both rings to the end and checked
bool clear_and_finish(Session& session, unsigned client, const char* label);

// a second observer of every burst beside the session's own
void observe_bus(Session& session, std::function<void(const BusEvent&)> observer);

// AXI error responses on [low, high) in the memory and the client's model
void add_fault(Session& session, unsigned client, const ByteRange& range, bool writes);
void clear_faults(Session& session);

AxiMemoryConfig fixed_memory(unsigned latency);

}  // namespace kb
