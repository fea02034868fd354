#include "client_support.h"

#include <algorithm>
#include <cinttypes>

namespace kb {

LayerShape tiled_layer(unsigned tiles_x, unsigned tiles_y) {
  LayerShape shape;
  shape.in_w = 4 * tiles_x;
  shape.in_h = 4 * tiles_y;
  shape.in_c = 16;
  shape.out_c = 16;
  shape.tile_w = 4;
  shape.tile_h = 4;
  shape.placement = Placement::kPacked;
  return shape;
}

ByteRange tile_row(const Descriptor& d, unsigned tile_x, unsigned tile_y) {
  const uint64_t low = d.out_base + uint64_t{tile_y} * d.tile_h * d.out_row_stride +
                       uint64_t{tile_x} * d.tile_w * d.out_pixel_stride;
  return {low, low + uint64_t{d.tile_w} * d.out_pixel_stride};
}

ByteRange input_pixel(const Descriptor& d, unsigned x, unsigned y) {
  const uint64_t low = d.in_base + uint64_t{y} * d.in_row_stride + uint64_t{x} * d.in_pixel_stride;
  return {low, low + 4};
}

uint32_t peek_client(Session& session, unsigned client, uint16_t offset) {
  return session.tb.read(reg::client_address(client, offset));
}

bool wait_client_register(Session& session, unsigned client, uint16_t offset, uint32_t mask, uint32_t want,
                          uint64_t limit, const char* what, uint64_t* setup_cycle) {
  const uint64_t start = session.tb.cycle();
  while (session.tb.cycle() - start < limit && !session.tb.halted()) {
    const uint64_t ticket = session.tb.issue_read(reg::client_address(client, offset));
    session.tb.wait_until([&] { return session.tb.apb_done(ticket); }, 100, "APB read");
    if (!session.tb.apb_done(ticket)) return false;
    const ApbTransfer& transfer = session.tb.apb_result(ticket);
    if ((transfer.read_data & mask) == want) {
      if (setup_cycle != nullptr) *setup_cycle = transfer.setup_cycle;
      return true;
    }
  }
  session.log.error("client %u: %s not seen within %" PRIu64 " cycles", client, what, limit);
  return false;
}

bool wait_preempted(Session& session, unsigned client, uint64_t limit) {
  return wait_client_register(session, client, reg::kStatus, reg::kStatusPreempted, reg::kStatusPreempted, limit,
                              "STATUS.PREEMPTED");
}

bool expect_halt(Session& session, unsigned client, unsigned code, unsigned index, unsigned roi,
                 const char* label) {
  const unsigned errors = session.log.errors();
  const uint32_t status = peek_client(session, client, reg::kStatus);
  const uint32_t int_status = peek_client(session, client, reg::kIntStatus);
  const uint32_t err_code = peek_client(session, client, reg::kErrCode);
  const uint32_t err_index = peek_client(session, client, reg::kErrIndex);
  const uint32_t err_roi = peek_client(session, client, reg::kErrRoi);
  if (err_code != code || err_index != index)
    session.log.error("%s: client %u ERR_CODE 0x%02x ERR_INDEX %u, expected 0x%02x at %u", label, client, err_code,
                      err_index, code, index);
  if (err_roi != roi) session.log.error("%s: client %u ERR_ROI %u, expected %u", label, client, err_roi, roi);
  if ((status & (reg::kStatusHalted | reg::kStatusPreempted | reg::kStatusAborting)) != reg::kStatusHalted)
    session.log.error("%s: client %u STATUS 0x%x, expected HALTED without PREEMPTED or ABORTING", label, client,
                      status);
  if (!(int_status & reg::kIntError))
    session.log.error("%s: client %u INT_STATUS 0x%x without ERROR", label, client, int_status);
  return session.log.errors() == errors;
}

bool expect_aborted(Session& session, unsigned client, const char* label) {
  const unsigned errors = session.log.errors();
  const uint32_t status = peek_client(session, client, reg::kStatus);
  const uint32_t int_status = peek_client(session, client, reg::kIntStatus);
  const uint32_t head = peek_client(session, client, reg::kRingHead);
  const uint32_t tail = peek_client(session, client, reg::kRingTail);
  if (status & (reg::kStatusBusy | reg::kStatusAborting | reg::kStatusPreempted | reg::kStatusHalted))
    session.log.error("%s: client %u STATUS 0x%x after the abort", label, client, status);
  if (!(int_status & reg::kIntAborted))
    session.log.error("%s: client %u INT_STATUS 0x%x without ABORTED", label, client, int_status);
  if (head != tail) session.log.error("%s: client %u RING_TAIL %u, expected RING_HEAD %u", label, client, tail, head);
  return session.log.errors() == errors;
}

void restart_counting(Session& session) {
  for (unsigned client = 0; client < reg::kClients; ++client) session.client_model(client).clear_undefined();
  session.count_stores();
}

bool clear_and_finish(Session& session, unsigned client, const char* label) {
  restart_counting(session);
  session.write_client(client, reg::kIntStatus, reg::kIntError | reg::kIntAborted | reg::kIntDone);
  session.write_client(client, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  if (!session.wait_idle()) return false;
  return session.check(label);
}

void observe_bus(Session& session, std::function<void(const BusEvent&)> observer) {
  std::function<void(const BusEvent&)> previous = session.tb.on_bus;
  session.tb.on_bus = [previous, observer](const BusEvent& event) {
    if (previous) previous(event);
    observer(event);
  };
}

void add_fault(Session& session, unsigned client, const ByteRange& range, bool writes) {
  session.tb.axi.add_error_range(range.low, range.high, !writes, writes, kAxiSlverr);
  session.client_model(client).add_error_range(range.low, range.high, !writes, writes);
}

void clear_faults(Session& session) {
  session.tb.axi.clear_error_ranges();
  for (unsigned client = 0; client < reg::kClients; ++client) session.client_model(client).clear_error_ranges();
}

AxiMemoryConfig fixed_memory(unsigned latency) {
  AxiMemoryConfig config;
  config.fixed = true;
  config.fixed_latency = latency;
  return config;
}

}  // namespace kb
