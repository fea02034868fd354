#include <cinttypes>

#include "client_support.h"
#include "common.h"

using namespace kb;

namespace {

constexpr uint32_t kAbort = reg::kCtrlEnable | reg::kCtrlAbort;

bool valid(Session& session, const Descriptor& d, const char* label) {
  const ErrorCode code = validate(encode(d), session.expected);
  if (code == kErrNone) return true;
  session.log.error("%s: test built an invalid descriptor (%s)", label, error_name(code));
  return false;
}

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
  if (!valid(session, victim, "victim") || !valid(session, urgent, "urgent") || !valid(session, waiting, "waiting"))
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
  if (!valid(session, victim, "victim") || !valid(session, urgent, "urgent")) return;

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
  if (!valid(session, running, "running") || !valid(session, waiting, "waiting") || !valid(session, second, "second"))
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
    if (!valid(session, victim, "victim") || !valid(session, urgent, "urgent")) return;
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
  if (!valid(session, victim, "victim") || !valid(session, urgent, "urgent")) return;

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
