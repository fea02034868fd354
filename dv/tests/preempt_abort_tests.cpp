#include <cinttypes>

#include "client_support.h"
#include "common.h"

using namespace kb;

namespace {

constexpr uint32_t kAbort = reg::kCtrlEnable | reg::kCtrlAbort;

// A layer that an abort will stop: the model must not run it, so that the abort leaves its
// output undefined and its descriptor not completed.
void submit_unrun(Session& session, const Descriptor& d, unsigned client) {
  session.client_model(client).set_auto_run(false);
  session.submit(d, client);
}

// the switch has passed the block to the other client once that client fetches
bool wait_owner(Session& session, unsigned client) {
  return session.run_until([&] { return !session.fetches(client).empty(); }, 400000, "the other client's fetch");
}

// the aborted client rings its layer again and it runs from its first tile
bool run_again(Session& session, unsigned client, const Descriptor& d, const char* label) {
  session.client_model(client).set_auto_run(true);
  restart_counting(session);
  session.write_client(client, reg::kIntStatus, reg::kIntAborted | reg::kIntDone | reg::kIntError);
  session.submit(d, client);
  if (!session.wait_idle()) return false;
  return session.check(label);
}

// right after an abort of a client that does not own the block: ABORTED at once, no context, the
// ring emptied, and the owner still at work
void expect_at_once(Session& session, unsigned client, unsigned owner, const char* label) {
  // a read set up in the second cycle after the write's access phase sees the abort
  session.tb.step(1);
  const uint32_t int_status = peek_client(session, client, reg::kIntStatus);
  const uint32_t status = peek_client(session, client, reg::kStatus);
  const uint32_t owner_status = peek_client(session, owner, reg::kStatus);
  if (!(int_status & reg::kIntAborted))
    session.log.error("%s: client %u INT_STATUS 0x%x right after the abort, expected ABORTED", label, client,
                      int_status);
  if (status & (reg::kStatusBusy | reg::kStatusAborting | reg::kStatusPreempted))
    session.log.error("%s: client %u STATUS 0x%x right after the abort", label, client, status);
  if (!(owner_status & reg::kStatusBusy))
    session.log.error("%s: client %u no longer busy when the other client aborted; the case did not happen", label,
                      owner);
  if (!session.tb.irq(client)) {
    session.tb.step(2);
    if (!session.tb.irq(client)) session.log.error("%s: irq_o[%u] low after the abort", label, client);
  }
}

}  // namespace

// Client 0 was cut and has resumed; client 1 (high, preemption now off) waits behind it. The abort
// drains client 0 and client 1 is served.
KB_TEST(preempt_abort_running, "ci") {
  Session session(context);
  session.start_clients(3, 3);
  session.client_control(false, true, true);
  const Descriptor victim = session.build(tiled_layer(4, 4));
  const Descriptor urgent = session.build(tiled_layer(2, 1));
  const Descriptor waiting = session.build(tiled_layer(2, 2));
  if (!descriptor_valid(session, victim, "victim") || !descriptor_valid(session, urgent, "urgent") || !descriptor_valid(session, waiting, "waiting"))
    return;

  submit_unrun(session, victim, 0);
  const ByteRange span = output_span(session, victim);
  if (!session.run_until_write_burst(span.low, span.high, 1)) return;
  session.submit(urgent, 1);
  if (!wait_preempted(session, 0)) return;
  if (!wait_client_register(session, 0, reg::kStatus, reg::kStatusPreempted, 0, 400000, "the resume")) return;
  session.client_control(false, true, false);
  session.submit(waiting, 1);
  if (!session.run_until_write_burst(span.low, span.high, 1)) return;
  if (!(peek_client(session, 0, reg::kStatus) & reg::kStatusBusy))
    context.log.error("client 0 finished before the abort; the case did not happen");
  const size_t fetched = session.fetches(1).size();
  session.write_client(0, reg::kCtrl, kAbort);
  if (!session.wait_idle()) return;
  session.check("client 0 aborted");
  expect_aborted(session, 0, "client 0 aborted");
  if (session.fetches(1).size() == fetched) context.log.error("client 1 was not served after the abort");
  run_again(session, 0, victim, "victim run again");
}

// client 0 holds a context while client 1 runs; the abort clears it at once and drains nothing
KB_TEST(preempt_abort_preempted, "ci") {
  Session session(context);
  session.start_clients(3, 3);
  session.client_control(false, true, true);
  const Descriptor victim = session.build(tiled_layer(4, 4));
  const Descriptor urgent = session.build(tiled_layer(4, 4));
  if (!descriptor_valid(session, victim, "victim") || !descriptor_valid(session, urgent, "urgent")) return;

  submit_unrun(session, victim, 0);
  const ByteRange span = output_span(session, victim);
  if (!session.run_until_write_burst(span.low, span.high, 1)) return;
  session.submit(urgent, 1);
  if (!wait_preempted(session, 0) || !wait_owner(session, 1)) return;
  const size_t fetched = session.fetches(0).size();
  session.write_client(0, reg::kCtrl, kAbort);
  expect_at_once(session, 0, 1, "preempted client aborted");
  if (!session.wait_idle()) return;
  session.check("preempted client aborted");
  expect_aborted(session, 0, "preempted client aborted");
  if (session.fetches(0).size() != fetched) context.log.error("the aborted layer was fetched again");
  run_again(session, 0, victim, "victim run again");
}

// an abort of a client with nothing to do, and of one whose layer waits for its turn
KB_TEST(preempt_abort_idle, "ci") {
  Session session(context);
  session.start_clients(3, 3);
  session.client_control(false, false, true);
  const Descriptor running = session.build(tiled_layer(4, 4));
  const Descriptor waiting = session.build(tiled_layer(2, 2));
  const Descriptor second = session.build(tiled_layer(4, 4));
  if (!descriptor_valid(session, running, "running") || !descriptor_valid(session, waiting, "waiting") || !descriptor_valid(session, second, "second"))
    return;

  // idle: client 0 has an empty ring while client 1 runs
  session.submit(running, 1);
  const ByteRange span = output_span(session, running);
  if (!session.run_until_write_burst(span.low, span.high, 1)) return;
  session.write_client(0, reg::kCtrl, kAbort);
  expect_at_once(session, 0, 1, "idle client aborted");
  if (!session.wait_idle()) return;
  session.check("idle client aborted");
  expect_aborted(session, 0, "idle client aborted");

  // waiting: with equal priorities client 0 gets the block only after client 1's layer
  session.write_client(0, reg::kIntStatus, reg::kIntAborted);
  session.submit(second, 1);
  const ByteRange second_span = output_span(session, second);
  if (!session.run_until_write_burst(second_span.low, second_span.high, 1)) return;
  const size_t fetched = session.fetches(0).size();
  submit_unrun(session, waiting, 0);
  session.tb.step(20);
  session.write_client(0, reg::kCtrl, kAbort);
  expect_at_once(session, 0, 1, "waiting client aborted");
  if (!session.wait_idle()) return;
  session.check("waiting client aborted");
  expect_aborted(session, 0, "waiting client aborted");
  if (session.fetches(0).size() != fetched) context.log.error("the waiting client's descriptor was fetched");
  run_again(session, 0, waiting, "waiting layer rung again");
}

// The owner is aborted during the wait for idle that client 1's doorbell starts: two cycles after
// the doorbell, before the walker reaches a boundary, and as soon as STATUS.PREEMPTED shows the
// cut, while the cut layer's last units still complete. In both, client 1 has not fetched yet.
KB_TEST(preempt_abort_wait_idle, "ci") {
  Session session(context);
  session.start_clients(3, 3);
  session.client_control(false, true, true);
  for (const bool after_cut : {false, true}) {
    const Descriptor victim = session.build(tiled_layer(4, 2));
    const Descriptor urgent = session.build(tiled_layer(2, 1));
    if (!descriptor_valid(session, victim, "victim") || !descriptor_valid(session, urgent, "urgent")) return;
    const char* label = after_cut ? "abort once the layer is cut" : "abort before the cut";

    submit_unrun(session, victim, 0);
    const ByteRange span = output_span(session, victim);
    if (!session.run_until_write_burst(span.low, span.high, 1)) return;
    const size_t fetched = session.fetches(1).size();
    session.submit(urgent, 1);
    if (after_cut) {
      if (!wait_preempted(session, 0)) return;
    } else {
      session.tb.step(2);
    }
    if (session.fetches(1).size() != fetched)
      context.log.error("%s: client 1 fetched before the abort; the case did not happen", label);
    session.write_client(0, reg::kCtrl, kAbort);
    if (!session.wait_idle()) return;
    session.check(label);
    expect_aborted(session, 0, label);
    if (!run_again(session, 0, victim, label)) return;
    session.write_client(1, reg::kIntStatus, reg::kIntDone);
  }
}

namespace {

constexpr unsigned kLatency = 60;
constexpr uint64_t kDoorbellDelay = 600;

struct Stage {
  uint64_t first_fetch = 0;
  uint64_t cut = 0;
  uint64_t resume = 0;
};

// The same stimulus in every session of a test: client 0's layer, then client 1's, and client 1's
// doorbell a fixed time after client 0's first fetch on a memory of fixed latency, so the cut and
// the resume fall in the same cycles in every run.
struct Scene {
  explicit Scene(TestContext& context) : config(fixed_memory(kLatency)), session(context, &config) {
    session.start_clients(3, 3);
    session.client_control(false, true, true);
    victim = session.build(tiled_layer(4, 2));
    urgent = session.build(tiled_layer(2, 2));
  }

  // the calibration run lets the model run the layer, which completes there
  bool start(bool aborted) {
    session.client_model(0).set_auto_run(!aborted);
    session.submit(victim, 0);
    if (!session.run_until_fetch(0, 1)) return false;
    stage.first_fetch = session.fetches(0).back().cycle;
    const unsigned tail = session.prepare({encode(urgent)}, 1);
    session.doorbell_at(1, tail, stage.first_fetch + kDoorbellDelay);
    return session.run_until_cycle(stage.first_fetch + kDoorbellDelay + 4);
  }

  AxiMemoryConfig config;
  Session session;
  Descriptor victim;
  Descriptor urgent;
  Stage stage;
};

// the cycles, relative to the first fetch, in which STATUS.PREEMPTED of client 0 is first seen
// set and first seen clear again, from reads in every second cycle
bool calibrate(TestContext& context, Stage* stage) {
  Scene scene(context);
  if (!scene.start(false)) return false;
  uint64_t cut = 0;
  uint64_t resume = 0;
  Session& session = scene.session;
  if (!wait_client_register(session, 0, reg::kStatus, reg::kStatusPreempted, reg::kStatusPreempted, 400000,
                            "STATUS.PREEMPTED", &cut))
    return false;
  if (!wait_client_register(session, 0, reg::kStatus, reg::kStatusPreempted, 0, 400000, "the resume", &resume))
    return false;
  if (!session.wait_idle() || !session.check("calibration")) return false;
  stage->first_fetch = scene.stage.first_fetch;
  stage->cut = cut - scene.stage.first_fetch;
  stage->resume = resume - scene.stage.first_fetch;
  context.log.note("PREEMPTED seen %" PRIu64 " and clear again %" PRIu64 " cycles after the first fetch", stage->cut,
                   stage->resume);
  return true;
}

// an abort of client 0 with its access phase in each cycle around the calibrated event
void abort_around(TestContext& context, bool at_resume) {
  Stage calibrated;
  if (!calibrate(context, &calibrated)) return;
  const uint64_t event = at_resume ? calibrated.resume : calibrated.cut;
  for (int offset = -5; offset <= 1; ++offset) {
    Scene scene(context);
    Session& session = scene.session;
    if (!scene.start(true)) return;
    if (scene.stage.first_fetch != calibrated.first_fetch) {
      context.log.error("first fetch in cycle %" PRIu64 ", in cycle %" PRIu64 " in the calibration run",
                        scene.stage.first_fetch, calibrated.first_fetch);
      return;
    }
    char label[80];
    std::snprintf(label, sizeof label, "abort %+d cycles from the %s", offset, at_resume ? "resume" : "cut");
    session.write_at(scene.stage.first_fetch + event + offset, reg::client_address(0, reg::kCtrl), kAbort);
    if (!session.wait_idle()) return;
    session.check(label);
    expect_aborted(session, 0, label);
    if (offset == 0) run_again(session, 0, scene.victim, label);
  }
}

}  // namespace

KB_TEST(preempt_abort_cut_cycle, "ci") { abort_around(context, false); }
KB_TEST(preempt_abort_resume_cycle, "ci") { abort_around(context, true); }

// Both clients busy and client 0 preempted when the reset comes; an access in the first cycle out
// of reset, then both rings set up again and run to the end.
KB_TEST(preempt_reset_mid_traffic, "ci") {
  Session session(context);
  session.start_clients(3, 3);
  session.client_control(false, true, true);
  const Descriptor victim = session.build(tiled_layer(4, 4));
  const Descriptor urgent = session.build(tiled_layer(4, 4));
  if (!descriptor_valid(session, victim, "victim") || !descriptor_valid(session, urgent, "urgent")) return;

  session.submit(victim, 0);
  const ByteRange span = output_span(session, victim);
  if (!session.run_until_write_burst(span.low, span.high, 1)) return;
  session.submit(urgent, 1);
  if (!wait_preempted(session, 0)) return;
  const ByteRange urgent_span = output_span(session, urgent);
  if (!session.run_until_write_burst(urgent_span.low, urgent_span.high, 2)) return;
  if ((peek_client(session, 1, reg::kStatus) & reg::kStatusBusy) == 0 ||
      (peek_client(session, 0, reg::kStatus) & reg::kStatusPreempted) == 0)
    context.log.error("client 1 not busy or client 0 not preempted at the reset; the case did not happen");
  context.log.note("reset with %u reads and %u writes in flight", session.tb.axi.reads_in_flight(),
                   session.tb.axi.writes_in_flight());

  session.tb.assert_reset();
  session.tb.step(3);
  session.model.reset();
  const uint64_t ticket = session.tb.issue_read(reg::client_address(1, reg::kStatus));
  session.tb.release_reset();
  session.tb.wait_until([&] { return session.tb.apb_done(ticket); }, 20, "first access");
  if (session.tb.apb_done(ticket)) {
    const ApbTransfer& transfer = session.tb.apb_result(ticket);
    if (transfer.slverr || transfer.read_data != reg::kStatusEccInit)
      context.log.error("client 1 STATUS right after reset gave 0x%08x (pslverr %d), expected 0x%08x",
                        transfer.read_data, transfer.slverr, reg::kStatusEccInit);
  }
  for (unsigned client = 0; client < reg::kClients; ++client)
    for (uint16_t offset = reg::kCtrl; offset <= reg::kErrIndex; offset += 4) session.read_client(client, offset);
  session.read(reg::kClientCtrl);
  if (session.tb.irq()) context.log.error("irq_o high after reset");

  // the outputs are written whole again below, so nothing stays undefined
  restart_counting(session);
  for (unsigned client = 0; client < reg::kClients; ++client) {
    session.write_client(client, reg::kIntEnable, reg::kIntDone | reg::kIntError | reg::kIntAborted);
    session.setup_ring(session.allocate(kDescriptorBytes * 8, 128), 3, client);
    session.write_client(client, reg::kCtrl, reg::kCtrlEnable);
  }
  session.client_control(false, true, true);
  session.submit(victim, 0);
  if (!session.run_until_write_burst(span.low, span.high, 1)) return;
  session.submit(urgent, 1);
  if (!session.wait_idle()) return;
  session.check("both rings after the reset");
}

namespace {

constexpr unsigned kWaitLatency = 300;
// client 1 rings this long after the running layer's first write response, when the first layer
// has completed
constexpr uint64_t kRingDelay = 20;
// The next descriptor's read is held back this much longer than the others, so that it arrives
// well inside the wait for idle and aborts can fall on either side of its arrival.
constexpr unsigned kNextDelay = 2000;
constexpr unsigned kNextEntry = 2;

enum class NextKind { kCodebook, kAttention };

const char* kind_name(NextKind kind) { return kind == NextKind::kCodebook ? "codebook" : "attention"; }

// a layer whose decode starts a read of its own: the codebook beat or the level table
Descriptor next_layer(Session& session, NextKind kind, unsigned codebook) {
  if (kind == NextKind::kCodebook) {
    LayerShape shape = tiled_layer(2, 1);
    shape.out_c = 32;
    shape.codebook = codebook;
    return session.build(shape);
  }
  AttentionShape shape;
  shape.levels = 2;
  shape.points = 2;
  shape.head_size = 16;
  shape.heads = 2;
  shape.out_w = 8;
  shape.out_h = 1;
  shape.tile_w = 8;
  shape.level[0] = {8, 6};
  shape.level[1] = {4, 3};
  return session.stimulus.build_attention(shape);
}

LayerShape quiet_layer(unsigned tiles_x, unsigned tiles_y) {
  LayerShape shape = tiled_layer(tiles_x, tiles_y);
  shape.irq_en = false;
  return shape;
}

// Client 0's ring: a one-tile layer that completes before client 1 rings, the eight-tile running
// layer and the next layer. None raises DONE, so irq_o[0] rises only with ABORTED. Client 1 rings
// a two-tile layer. Every round runs these same descriptors on the same memory, because rounds
// with the layers built anew on fresh buffers were seen to read two cycles later than their
// calibration round.
struct WaitScene {
  WaitScene(Session& session, NextKind kind)
      : kind(kind),
        first(session.build(quiet_layer(1, 1))),
        running(session.build(quiet_layer(4, 2))),
        next(next_layer(session, kind, kCodebookIndex2)),
        other(session.build(tiled_layer(2, 1))) {}

  NextKind kind;
  Descriptor first;
  Descriptor running;
  Descriptor next;
  Descriptor other;
};

// what the calibration round saw, in cycles after client 0's doorbell
struct WaitTimes {
  // AR handshake of the next descriptor and its last beat
  uint64_t next_fetch = 0;
  uint64_t next_arrival = 0;
  // access phase of client 1's RING_TAIL write
  uint64_t doorbell = 0;
  // last write responses of the first and the running layer
  uint64_t first_response = 0;
  uint64_t last_response = 0;
  // client 1's first descriptor fetch
  uint64_t pass = 0;
  std::vector<uint64_t> reads;
};

std::vector<FetchRecord> fetches_after(const Session& session, unsigned client, uint64_t cycle) {
  std::vector<FetchRecord> found;
  for (const FetchRecord& fetch : session.fetches(client))
    if (fetch.cycle > cycle) found.push_back(fetch);
  return found;
}

bool inside(uint64_t address, const ByteRange& span) { return address >= span.low && address < span.high; }

bool find_times(Session& session, const WaitScene& scene, uint64_t start, WaitTimes* times) {
  const uint64_t entry = session.client_model(0).ring_base() + uint64_t{kDescriptorBytes} * kNextEntry;
  const ByteRange first_span = output_span(session, scene.first);
  const ByteRange running_span = output_span(session, scene.running);
  const std::vector<FetchRecord> fetched = fetches_after(session, 0, start);
  const std::vector<FetchRecord> passed = fetches_after(session, 1, start);
  if (fetched.size() <= kNextEntry || passed.empty()) {
    session.log.error("calibration: %zu fetches of client 0 and %zu of client 1", fetched.size(), passed.size());
    return false;
  }
  times->next_fetch = fetched[kNextEntry].cycle - start;
  times->pass = passed.front().cycle - start;
  for (const BusEvent& event : session.tb.bus_trace()) {
    if (event.cycle <= start || event.cycle - start >= times->pass) continue;
    const uint64_t cycle = event.cycle - start;
    if (event.kind == BusEvent::kReadDone && event.address == entry) times->next_arrival = cycle;
    if (event.kind == BusEvent::kWriteDone && inside(event.address, first_span)) times->first_response = cycle;
    if (event.kind == BusEvent::kWriteDone && inside(event.address, running_span)) times->last_response = cycle;
  }
  for (const AxiReadRequest& request : session.tb.axi.read_requests())
    if (request.accept_cycle > start) times->reads.push_back(request.accept_cycle - start);

  // the first layer has completed and the next descriptor is out when client 1 rings, and it
  // arrives during the wait, well before the running layer ends
  if (times->first_response == 0 || times->first_response >= times->doorbell || times->next_fetch >= times->doorbell ||
      times->next_arrival <= times->doorbell + 8 || times->last_response <= times->next_arrival + 100) {
    session.log.error("calibration: the case did not happen (first layer done %" PRIu64 ", next fetch %" PRIu64
                      ", doorbell %" PRIu64 ", next arrival %" PRIu64 ", last response %" PRIu64 ")",
                      times->first_response, times->next_fetch, times->doorbell, times->next_arrival,
                      times->last_response);
    return false;
  }
  return true;
}

// From reset, at equal priority, client 0 rings its three layers, and client 1 rings once the
// running layer has stored, while the read of client 0's next descriptor is out. Without an
// abort the times are measured; with one, client 0's ABORT has its access phase abort_at cycles
// after client 0's doorbell.
bool wait_round(Session& session, const WaitScene& scene, uint64_t abort_at, WaitTimes* times, const char* label) {
  session.start_clients(3, 3);
  session.tb.axi.clear_read_requests();
  session.tb.axi.clear_delay_ranges();
  session.tb.trace_bus(true);
  session.client_control(false, false, true);
  const bool calibrating = abort_at == 0;
  session.model.set_auto_run(calibrating);
  const uint64_t entry = session.client_model(0).ring_base() + uint64_t{kDescriptorBytes} * kNextEntry;
  session.tb.axi.add_delay_range(entry, entry + kDescriptorBytes, kNextDelay);

  const unsigned tail_one = session.prepare({encode(scene.other)}, 1);
  session.submit({encode(scene.first), encode(scene.running), encode(scene.next)}, 0);
  const uint64_t start = session.doorbell_cycle(0);
  if (calibrating) {
    const ByteRange span = output_span(session, scene.running);
    auto first_response = [&] {
      for (const BusEvent& event : session.tb.bus_trace())
        if (event.cycle > start && event.kind == BusEvent::kWriteDone && inside(event.address, span))
          return event.cycle - start;
      return uint64_t{0};
    };
    if (!session.run_until([&] { return first_response() != 0; }, 20000, "the running layer's first write response"))
      return false;
    times->doorbell = first_response() + kRingDelay;
  } else {
    // the first layer completes before client 1 rings
    session.model.run(1);
  }
  const uint64_t ringing = session.doorbell_at(1, tail_one, start + times->doorbell);
  session.run_until([&] { return session.tb.apb_done(ringing); }, 100, "client 1's RING_TAIL write");
  if (calibrating) {
    if (!session.wait_idle() || !session.check(label)) return false;
    return find_times(session, scene, start, times);
  }

  const uint64_t ticket = session.write_at(start + abort_at, reg::client_address(0, reg::kCtrl), kAbort);
  session.run_until([&] { return session.tb.apb_done(ticket); }, 100, "the ABORT write");
  const uint64_t abort_cycle = session.tb.apb_result(ticket).done_cycle;
  if (session.tb.irq_rise_cycle(0) > start && session.tb.irq_rise_cycle(0) < abort_cycle)
    session.log.error("%s: irq_o[0] rose before the abort", label);

  // every read before the abort must have come in the cycle of the calibration round
  size_t index = 0;
  for (const AxiReadRequest& request : session.tb.axi.read_requests()) {
    if (request.accept_cycle <= start || request.accept_cycle >= abort_cycle) continue;
    const uint64_t cycle = request.accept_cycle - start;
    if (index >= times->reads.size() || times->reads[index] != cycle) {
      session.log.error("%s: read %zu accepted %" PRIu64 " cycles after the doorbell, unlike the calibration round",
                        label, index, cycle);
      return false;
    }
    ++index;
  }
  const bool idle = session.wait_idle();

  // No axi_arvalid_o or axi_awvalid_o may rise later than two cycles after the access phase of
  // the ABORT write until the drain ends, which is where ABORTED raises irq_o[0]. The memory has
  // no backpressure here, so a write burst's address handshake is in the cycle its valid rose.
  const uint64_t drain_end = session.tb.irq_rise_cycle(0) > abort_cycle ? session.tb.irq_rise_cycle(0)
                                                                         : session.tb.cycle();
  auto in_drain = [&](uint64_t cycle) { return cycle > abort_cycle + 2 && cycle <= drain_end; };
  for (const AxiReadRequest& request : session.tb.axi.read_requests())
    if (in_drain(request.request_cycle))
      session.log.error("%s: read of 0x%010" PRIx64 " requested in cycle %" PRIu64 ", %" PRIu64
                        " cycles after the ABORT write and before the drain ended in cycle %" PRIu64,
                        label, request.address, request.request_cycle, request.request_cycle - abort_cycle, drain_end);
  for (const BusEvent& event : session.write_bursts())
    if (in_drain(event.cycle))
      session.log.error("%s: write burst to 0x%010" PRIx64 " in cycle %" PRIu64 ", %" PRIu64
                        " cycles after the ABORT write and before the drain ended in cycle %" PRIu64,
                        label, event.address, event.cycle, event.cycle - abort_cycle, drain_end);
  if (!idle) return false;
  const std::vector<FetchRecord> passed = fetches_after(session, 1, start);
  if (passed.empty() || passed.front().cycle <= drain_end)
    session.log.error("%s: client 1's first fetch in cycle %" PRIu64 ", not after the drain that ended in %" PRIu64,
                      label, passed.empty() ? 0 : passed.front().cycle, drain_end);
  const ByteRange next_span = output_span(session, scene.next);
  for (const BusEvent& event : session.write_bursts())
    if (event.cycle > start && inside(event.address, next_span)) {
      session.log.error("%s: the aborted next layer stored in cycle %" PRIu64, label, event.cycle);
      break;
    }
  session.log.note("%s: drain of %" PRIu64 " cycles, client 1 fetched %" PRIu64 " cycles after it", label,
                   drain_end - abort_cycle, passed.empty() ? 0 : passed.front().cycle - drain_end);
  session.model.set_auto_run(true);
  if (!session.check(label)) return false;
  expect_aborted(session, 0, label);

  // a new layer of the same kind rung into the aborted entry must run, so a descriptor left in
  // fetch or decode would show
  restart_counting(session);
  for (unsigned client = 0; client < reg::kClients; ++client)
    session.write_client(client, reg::kIntStatus, reg::kIntClient);
  session.submit(next_layer(session, scene.kind, kCodebookIndex4), 0);
  return session.wait_idle() && session.check("rung again");
}

// Points inside the wait for idle: two before the next descriptor arrives, every cycle from the
// one before its last beat to two after, then three up to three cycles before the running layer's
// last write response. The block passes to client 1 within a few cycles of that response, so a
// later abort would meet a client that no longer owns the block.
std::vector<uint64_t> abort_points(const WaitTimes& times) {
  std::vector<uint64_t> points;
  auto spread = [&](uint64_t low, uint64_t high, unsigned count) {
    for (unsigned k = 0; k < count; ++k) points.push_back(low + (high - low) * k / (count - 1));
  };
  spread(times.doorbell + 3, (times.doorbell + times.next_arrival) / 2, 2);
  for (uint64_t cycle = times.next_arrival - 1; cycle <= times.next_arrival + 2; ++cycle) points.push_back(cycle);
  spread(times.next_arrival + 8, times.last_response - 3, 3);
  return points;
}

}  // namespace

// Equal priorities: client 1's doorbell makes client 0 yield while its running layer still runs
// and the read of its next descriptor, a codebook or attention layer, is still out. Client 0 is
// then aborted at points over the wait for idle, every cycle around the arrival of that
// descriptor among them. Each round repeats a calibration round from reset with a fixed memory
// latency. No read or write burst may be requested from the third cycle after the ABORT write to
// the end of the drain, client 0 must end aborted with its first layer kept, client 1's layer
// must run after the drain, and a layer rung again into the aborted entry must run.
KB_TEST(client_abort_in_switch_wait, "ci") {
  const AxiMemoryConfig config = fixed_memory(kWaitLatency);
  Session session(context, &config);
  for (const NextKind kind : {NextKind::kCodebook, NextKind::kAttention}) {
    const WaitScene scene(session, kind);
    if (!descriptor_valid(session, scene.first, "first") || !descriptor_valid(session, scene.running, "running") ||
        !descriptor_valid(session, scene.next, "next") || !descriptor_valid(session, scene.other, "other"))
      return;
    WaitTimes times;
    char label[96];
    std::snprintf(label, sizeof label, "%s calibration", kind_name(kind));
    if (!wait_round(session, scene, 0, &times, label)) return;
    context.log.note("%s: after client 0's doorbell, first layer done %" PRIu64 ", next fetch %" PRIu64
                     ", client 1 rang %" PRIu64 ", next descriptor arrived %" PRIu64 ", last write response %" PRIu64
                     ", client 1 fetched %" PRIu64,
                     label, times.first_response, times.next_fetch, times.doorbell, times.next_arrival,
                     times.last_response, times.pass);
    for (const uint64_t point : abort_points(times)) {
      std::snprintf(label, sizeof label, "%s, abort %" PRIu64 " cycles after client 0's doorbell", kind_name(kind),
                    point);
      if (!wait_round(session, scene, point, &times, label)) return;
    }
  }
}
