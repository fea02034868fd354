#include <algorithm>
#include <cinttypes>
#include <string>

#include "client_support.h"
#include "codebook_layers.h"
#include "common.h"

using namespace kb;

namespace {

// twelve output tiles, so that a request in its first tiles leaves boundaries to cut at
Descriptor long_layer(Session& session, bool irq_en = false) {
  LayerShape shape;
  shape.in_w = 16;
  shape.in_h = 12;
  shape.in_c = 20;
  shape.out_c = 40;
  shape.tile_w = 4;
  shape.tile_h = 4;
  shape.irq_en = irq_en;
  return session.build(shape);
}

Descriptor one_tile(Session& session, bool irq_en = true) {
  LayerShape shape;
  shape.in_w = 6;
  shape.in_h = 5;
  shape.in_c = 12;
  shape.out_c = 20;
  shape.irq_en = irq_en;
  return session.build(shape);
}

// two tiles, so that the layer has a boundary of its own
Descriptor two_tiles(Session& session) {
  LayerShape shape;
  shape.in_w = 8;
  shape.in_h = 6;
  shape.in_c = 16;
  shape.out_c = 24;
  shape.tile_w = 4;
  shape.tile_h = 6;
  return session.build(shape);
}

std::vector<DescriptorWords> encode_all(const std::vector<Descriptor>& layers) {
  std::vector<DescriptorWords> words;
  for (const Descriptor& d : layers) words.push_back(encode(d));
  return words;
}

// write bursts into the layer's output after the cycle, and the cycle of the first and last
struct Bursts {
  unsigned count = 0;
  uint64_t first = 0;
  uint64_t last = 0;
};

Bursts bursts_after(const Session& session, const Descriptor& d, uint64_t cycle) {
  const ByteRange span = output_span(session, d);
  Bursts bursts;
  for (const BusEvent& event : session.write_bursts()) {
    if (event.cycle <= cycle || event.address < span.low || event.address >= span.high) continue;
    if (bursts.count++ == 0) bursts.first = event.cycle;
    bursts.last = event.cycle;
  }
  return bursts;
}

// the cycle of the client's first descriptor fetch after the cycle, or 0
uint64_t fetch_after(const Session& session, unsigned client, uint64_t cycle) {
  for (const FetchRecord& fetch : session.fetches(client))
    if (fetch.cycle > cycle) return fetch.cycle;
  return 0;
}

// STATUS of a client as the block shows it, without a comparison with the model
uint32_t raw_status(Session& session, unsigned client) {
  return session.tb.read(reg::client_address(client, reg::kStatus));
}

void clear_interrupts(Session& session) {
  for (unsigned client = 0; client < reg::kClients; ++client)
    session.write_client(client, reg::kIntStatus, reg::kIntClient);
}

}  // namespace

// Equal priorities: client 1's doorbell in the first output burst of client 0's long layer starts
// a switch that waits for that layer to end. During the wait both clients ring again (round 0),
// or client 0 clears ENABLE (round 1). The layer must not be cut, and client 1 must run next.
KB_TEST(client_wait_doorbells, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  for (unsigned round = 0; round < 2 && !session.tb.halted(); ++round) {
    const Descriptor layer = long_layer(session);
    const Descriptor next = one_tile(session);
    const Descriptor urgent = two_tiles(session);
    const Descriptor later_zero = one_tile(session);
    const Descriptor later_one = one_tile(session);
    const uint64_t start = session.tb.cycle();
    if (round == 1) session.model.set_auto_run(false);
    session.submit(encode_all({layer, next}), 0);
    if (round == 1) session.model.run(1);
    session.run_until_write_burst(output_span(session, layer).low, output_span(session, layer).high, 1);
    session.submit(urgent, 1);
    const uint64_t doorbell = session.doorbell_cycle(1);
    session.tb.step(40);
    if (round == 0) {
      session.submit(later_zero, 0);
      session.submit(later_one, 1);
    } else {
      session.write_client(0, reg::kCtrl, 0);
    }
    const uint64_t during = session.tb.cycle();
    if (!session.wait_idle()) return;

    const uint64_t fetch = fetch_after(session, 1, doorbell);
    const char* label = round == 0 ? "doorbells in the wait" : "ENABLE cleared in the wait";
    if (fetch == 0 || fetch < during)
      context.log.error("%s: client 1 fetched in cycle %" PRIu64 ", before the writes of the wait ended in %" PRIu64,
                        label, fetch, during);
    const Bursts after = bursts_after(session, layer, fetch);
    if (after.count != 0)
      context.log.error("%s: client 0's layer stored %u bursts after client 1's first fetch in cycle %" PRIu64
                        ", so it was cut between clients of equal priority",
                        label, after.count, fetch);
    const Bursts urgent_stores = bursts_after(session, urgent, start);
    const Bursts next_stores = bursts_after(session, next, start);
    if (round == 0 && (next_stores.count == 0 || next_stores.first < urgent_stores.first))
      context.log.error("%s: client 0's next layer stored first in cycle %" PRIu64 ", before client 1's layer in "
                        "cycle %" PRIu64,
                        label, next_stores.first, urgent_stores.first);
    if (round == 1 && next_stores.count != 0)
      context.log.error("%s: client 0's next layer stored in cycle %" PRIu64 " while ENABLE was clear", label,
                        next_stores.first);
    context.log.note("%s: client 1 rang in cycle %" PRIu64 " and fetched in %" PRIu64 ", client 0's layer stored "
                     "last in %" PRIu64,
                     label, doorbell, fetch, bursts_after(session, layer, start).last);
    if (!session.check(label)) return;

    if (round == 1) {
      session.model.set_auto_run(true);
      session.write_client(0, reg::kCtrl, reg::kCtrlEnable);
      if (!session.wait_idle() || !session.check("enabled again")) return;
    }
    clear_interrupts(session);
  }
}

// A cut condition that arises during a wait that began for another reason cuts the layer at its
// next boundary: client 1 raised to high priority during an equal-priority switch (case 0), and
// PREEMPT set during a switch to a client of higher priority (case 1). Case 2 leaves PREEMPT clear
// and must not cut.
KB_TEST(client_wait_cut_arises, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  struct Case {
    uint32_t before;
    uint32_t during;
    bool cut;
    const char* label;
  };
  const Case cases[] = {
      {reg::kClientCtrlPreempt, reg::kClientCtrlHigh1 | reg::kClientCtrlPreempt, true, "raised in an equal switch"},
      {reg::kClientCtrlHigh1, reg::kClientCtrlHigh1 | reg::kClientCtrlPreempt, true, "PREEMPT set in the wait"},
      {reg::kClientCtrlHigh1, reg::kClientCtrlHigh1, false, "PREEMPT left clear"},
  };
  for (const Case& each : cases) {
    if (session.tb.halted()) return;
    session.write(reg::kClientCtrl, each.before);
    const Descriptor layer = long_layer(session);
    const Descriptor next = one_tile(session);
    const Descriptor urgent = two_tiles(session);
    session.submit(encode_all({layer, next}), 0);
    session.run_until_write_burst(output_span(session, layer).low, output_span(session, layer).high, 1);
    session.submit(urgent, 1);
    const uint64_t doorbell = session.doorbell_cycle(1);
    session.tb.step(40);
    session.write(reg::kClientCtrl, each.during);
    const uint64_t change = session.tb.cycle();
    if (!session.wait_idle()) return;

    const uint64_t fetch = fetch_after(session, 1, doorbell);
    const Bursts after = bursts_after(session, layer, fetch);
    context.log.note("%s: client 1 rang in cycle %" PRIu64 ", CLIENT_CTRL written in %" PRIu64 ", client 1 fetched in "
                     "%" PRIu64 ", client 0's layer stored %u bursts after that",
                     each.label, doorbell, change, fetch, after.count);
    if (fetch == 0 || fetch < change)
      context.log.error("%s: client 1 fetched in cycle %" PRIu64 ", before CLIENT_CTRL was written in %" PRIu64,
                        each.label, fetch, change);
    else if (each.cut && after.count == 0)
      context.log.error("%s: the layer was not cut", each.label);
    else if (!each.cut && after.count != 0)
      context.log.error("%s: the layer was cut without PREEMPT", each.label);
    if (!session.check(each.label)) return;
    clear_interrupts(session);
  }
}

// Client 1 of high priority rings during client 0's long layer, and CLIENT_CTRL is written in the
// next APB transfer so that the cut condition ceases: priorities equal, PREEMPT cleared, or client
// 0 raised. Whether the cut happened first is left to timing. The switch must complete either way,
// so client 1 fetches before client 0's next layer stores.
KB_TEST(client_wait_cut_withdrawn, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  struct Case {
    uint32_t during;
    const char* label;
  };
  const Case cases[] = {
      {reg::kClientCtrlPreempt, "priorities made equal"},
      {reg::kClientCtrlHigh1, "PREEMPT cleared"},
      {reg::kClientCtrlHigh0 | reg::kClientCtrlPreempt, "client 0 raised"},
  };
  unsigned cuts = 0;
  for (const Case& each : cases) {
    if (session.tb.halted()) return;
    session.client_control(false, true, true);
    const Descriptor layer = long_layer(session);
    const Descriptor next = one_tile(session);
    const Descriptor urgent = two_tiles(session);
    const uint64_t start = session.tb.cycle();
    session.submit(encode_all({layer, next}), 0);
    session.run_until_write_burst(output_span(session, layer).low, output_span(session, layer).high,
                                  1 + session.random.below(3));
    session.submit(urgent, 1);
    const uint64_t doorbell = session.doorbell_cycle(1);
    session.write(reg::kClientCtrl, each.during);
    if (!session.wait_idle()) return;

    const uint64_t fetch = fetch_after(session, 1, doorbell);
    const Bursts after = bursts_after(session, layer, fetch);
    const Bursts next_stores = bursts_after(session, next, start);
    cuts += after.count != 0;
    context.log.note("%s: client 1 fetched %" PRIu64 " cycles after its doorbell, the layer %s", each.label,
                     fetch - doorbell, after.count != 0 ? "was cut before the write" : "ran to its end");
    if (fetch == 0)
      context.log.error("%s: client 1 never fetched", each.label);
    else if (next_stores.count == 0 || next_stores.first < fetch)
      context.log.error("%s: client 0's next layer stored in cycle %" PRIu64 ", before client 1 fetched in %" PRIu64,
                        each.label, next_stores.first, fetch);
    if (!session.check(each.label)) return;
    clear_interrupts(session);
  }
  context.log.note("%u of 3 layers were cut before CLIENT_CTRL changed", cuts);
}

// Client 1 cuts client 0's layer, and client 0 clears ENABLE while it holds the context. The layer
// resumes, completes once and raises DONE, and the descriptor after it waits for ENABLE.
KB_TEST(client_context_disabled, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  session.client_control(false, true, true);
  session.model.set_auto_run(false);
  const Descriptor layer = long_layer(session, true);
  const Descriptor next = one_tile(session);
  const Descriptor urgent = long_layer(session, true);
  session.submit(encode_all({layer, next}), 0);
  session.model.run(1);
  session.run_until_write_burst(output_span(session, layer).low, output_span(session, layer).high, 2);
  session.submit(urgent, 1);
  const bool preempted = session.run_until(
      [&] { return (raw_status(session, 0) & reg::kStatusPreempted) != 0; }, 200000, "STATUS.PREEMPTED of client 0");
  if (!preempted) return;
  session.write_client(0, reg::kCtrl, 0);
  const uint32_t status = raw_status(session, 0);
  if (!(status & reg::kStatusPreempted) || !(status & reg::kStatusBusy))
    context.log.error("client 0's STATUS 0x%x after ENABLE was cleared, expected PREEMPTED and BUSY", status);
  const uint64_t cleared = session.tb.cycle();
  if (!session.wait_idle()) return;
  const Bursts resumed = bursts_after(session, layer, cleared);
  if (resumed.count == 0) context.log.error("client 0's layer stored nothing after ENABLE was cleared");
  if (bursts_after(session, next, 0).count != 0)
    context.log.error("the next descriptor started while ENABLE was clear");
  if (!session.check("context held while disabled")) return;

  session.model.set_auto_run(true);
  session.write_client(0, reg::kCtrl, reg::kCtrlEnable);
  if (session.wait_idle()) session.check("enabled again");
}

// Client 1 halts on an AXI read error of its layer, then writes ERR_CLR while client 0 runs a long
// layer: at equal priority it waits for the layer to end (round 0), at high priority with PREEMPT
// it has the layer cut (round 1). The failed layer then runs again.
KB_TEST(client_err_clear_other_runs, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  for (unsigned round = 0; round < 2 && !session.tb.halted(); ++round) {
    session.client_control(false, round == 1, true);
    const Descriptor failing = one_tile(session);
    const uint64_t low = failing.in_base + 2ull * failing.in_row_stride;
    session.tb.axi.add_error_range(low, low + 4, true, false, kAxiSlverr);
    session.client_model(1).add_error_range(low, low + 4, true, false);
    session.submit(failing, 1);
    if (!session.wait_idle() || !session.check("client 1 halted")) return;
    if (!(session.read_client(1, reg::kStatus) & reg::kStatusHalted)) {
      context.log.error("round %u: client 1 did not halt", round);
      return;
    }

    // the rerun is counted from here, so that the stores of the failed run do not count twice
    session.tb.axi.clear_error_ranges();
    session.client_model(1).clear_error_ranges();
    session.client_model(1).clear_undefined();
    session.count_stores();
    const Descriptor layer = long_layer(session);
    session.submit(layer, 0);
    session.run_until_write_burst(output_span(session, layer).low, output_span(session, layer).high, 1);
    session.write_client(1, reg::kIntStatus, reg::kIntError);
    session.write_client(1, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
    const uint64_t cleared = session.tb.cycle();
    if (!session.wait_idle()) return;

    const uint64_t fetch = fetch_after(session, 1, cleared);
    const Bursts after = bursts_after(session, layer, fetch);
    context.log.note("round %u: client 1 fetched %" PRIu64 " cycles after ERR_CLR, client 0's layer stored %u bursts "
                     "after that",
                     round, fetch - cleared, after.count);
    if (fetch == 0)
      context.log.error("round %u: client 1 did not fetch after ERR_CLR", round);
    else if (round == 0 && after.count != 0)
      context.log.error("round %u: the layer was cut at equal priority", round);
    else if (round == 1 && after.count == 0)
      context.log.error("round %u: the layer was not cut for the client of high priority", round);
    if (!session.check(round == 0 ? "ERR_CLR at equal priority" : "ERR_CLR at high priority")) return;
    clear_interrupts(session);
  }
}

// Client 0's layer meets an AXI read error while client 1 writes RING_TAIL in each access cycle
// from two before to two after the cycle in which the drain starts (the second cycle after the
// failing response, with a fixed memory latency). The write is out of range and refused, or a
// valid doorbell. Each outcome is recorded in its own client's registers, client 1 never halts,
// and a rung layer of client 1 runs after the drain.
static void error_meets_tail_write(TestContext& context, bool refused) {
  AxiMemoryConfig config;
  config.fixed = true;
  config.fixed_latency = 80;
  Session session(context, &config);
  session.start_clients(4, 3);
  for (int shift = -2; shift <= 2 && !session.tb.halted(); ++shift) {
    const Descriptor failing = long_layer(session, true);
    const uint64_t low = failing.in_base + 6ull * failing.in_row_stride;
    session.tb.axi.add_error_range(low, low + 4, true, false, kAxiSlverr);
    session.model.add_error_range(low, low + 4, true, false);
    session.tb.axi.clear_read_requests();
    const unsigned tail = refused ? 8 + session.random.below(4000) : session.prepare({encode(one_tile(session))}, 1);
    session.submit(failing, 0);

    // the failing response comes exactly the latency after its address handshake, beat by beat
    uint64_t response = 0;
    session.run_until(
        [&] {
          for (const AxiReadRequest& request : session.tb.axi.read_requests())
            if (request.address <= low && low < request.address + 16ull * (request.length + 1)) {
              response = request.accept_cycle + config.fixed_latency + (low - request.address) / 16;
              return true;
            }
          return false;
        },
        400000, "the failing read");
    if (response == 0) return;
    const uint64_t access = static_cast<uint64_t>(static_cast<int64_t>(response + 2) + shift);
    session.write_at(access, reg::client_address(1, reg::kRingTail), tail);
    if (!session.wait_idle()) return;
    char label[60];
    std::snprintf(label, sizeof label, "%s %+d", refused ? "refused tail" : "doorbell", shift);
    context.log.note("%s: failing response in cycle %" PRIu64 ", the write's access phase in %" PRIu64, label,
                     response, access);
    if (!session.check(label)) return;

    // the failed layer runs again without the fault
    session.tb.axi.clear_error_ranges();
    session.model.clear_error_ranges();
    session.model.clear_undefined();
    session.count_stores();
    clear_interrupts(session);
    if (refused) session.write_client(1, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
    session.write_client(0, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
    if (!session.wait_idle() || !session.check("rerun")) return;
    clear_interrupts(session);
  }
  session.submit(one_tile(session), 1);
  if (session.wait_idle()) session.check("client 1 at the end");
}

KB_TEST(client_error_refused_tail, "ci") { error_meets_tail_write(context, true); }

KB_TEST(client_error_meets_doorbell, "ci") { error_meets_tail_write(context, false); }

// An abort of a client that may own the block with nothing in flight: client 0 after its ring has
// completed (case 0), and client 0 with ENABLE cleared and its next descriptor fetched ahead but not
// started (case 1). The abort completes, the prefetched descriptor never starts, and both clients
// then run new layers.
KB_TEST(client_abort_idle_owner, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  for (unsigned round = 0; round < 2 && !session.tb.halted(); ++round) {
    const Descriptor first = long_layer(session, true);
    const Descriptor held = one_tile(session);
    if (round == 0) {
      session.submit(first, 0);
    } else {
      session.model.set_auto_run(false);
      const size_t fetched = session.fetches(0).size();
      session.submit(encode_all({first, held}), 0);
      session.model.run(1);
      session.run_until_write_burst(output_span(session, first).low, output_span(session, first).high, 1);
      if (session.fetches(0).size() < fetched + 2)
        context.log.error("the second descriptor was not fetched before ENABLE was cleared");
      session.write_client(0, reg::kCtrl, 0);
    }
    if (!session.wait_idle()) return;
    const char* label = round == 0 ? "ring completed" : "next descriptor prefetched";
    if (round == 1 && !session.check(label)) return;

    const uint64_t abort = session.tb.cycle();
    session.write_client(0, reg::kCtrl, reg::kCtrlAbort);
    session.model.set_auto_run(true);
    if (!session.wait_idle()) return;
    context.log.note("%s: the abort completed within %" PRIu64 " cycles", label, session.tb.cycle() - abort);
    if (!session.check("aborted")) return;
    if (round == 1 && bursts_after(session, held, 0).count != 0)
      context.log.error("%s: the prefetched descriptor stored", label);

    clear_interrupts(session);
    session.write_client(0, reg::kCtrl, reg::kCtrlEnable);
    const unsigned tail_zero = session.prepare({encode(one_tile(session))}, 0);
    const unsigned tail_one = session.prepare({encode(two_tiles(session))}, 1);
    session.doorbell(1, tail_one);
    session.doorbell(0, tail_zero);
    if (!session.wait_idle() || !session.check("after the abort")) return;
    if (round == 1 && bursts_after(session, held, 0).count != 0)
      context.log.error("%s: the prefetched descriptor stored after the abort", label);
    clear_interrupts(session);
  }
}

// One client alone: its next descriptor is fetched and decoded while a long layer runs, ENABLE is
// cleared, and once the client is idle the ring is set up again (a new base in round 0, the size
// alone in round 1, by client 1 with client 0 idle in round 2). With ENABLE set and a new
// descriptor rung, only that descriptor may run. The old ring's decoded descriptor must never start.
KB_TEST(client_ring_rewrite_prefetched, "ci") {
  Session session(context);
  for (unsigned round = 0; round < 3 && !session.tb.halted(); ++round) {
    const unsigned client = round == 2 ? 1 : 0;
    if (round == 2)
      session.start_clients(4, 4);
    else
      session.start(4);
    Model& model = session.client_model(client);
    model.set_auto_run(false);
    const Descriptor first = long_layer(session, true);
    const Descriptor held = one_tile(session);
    const size_t fetched = session.fetches(client).size();
    session.submit(encode_all({first, held}), client);
    model.run(1);
    session.run_until_write_burst(output_span(session, first).low, output_span(session, first).high, 1);
    if (session.fetches(client).size() < fetched + 2)
      context.log.error("round %u: the second descriptor was not fetched before ENABLE was cleared", round);
    session.write_client(client, reg::kCtrl, 0);
    if (!session.wait_idle()) return;
    char label[60];
    std::snprintf(label, sizeof label, "round %u, before the ring write", round);
    if (!session.check(label)) return;

    const uint32_t status = session.read_client(client, reg::kStatus);
    if (status & reg::kStatusBusy) {
      context.log.error("round %u: client %u busy with ENABLE clear, so the ring write would be refused", round,
                        client);
      return;
    }
    if (round == 1)
      session.write_client(client, reg::kRingSize, 4);
    else
      session.setup_ring(session.allocate(uint64_t{kDescriptorBytes} << 3, 128, 0, "new ring"), 3, client);
    session.read_client(client, reg::kRingHead);
    session.read_client(client, reg::kRingTail);
    model.set_auto_run(true);
    const Descriptor fresh = one_tile(session);
    session.place(0, encode(fresh), client);
    session.write_client(client, reg::kCtrl, reg::kCtrlEnable);
    session.doorbell(client, 1);
    if (!session.wait_idle()) return;
    std::snprintf(label, sizeof label, "round %u, the new ring", round);
    if (bursts_after(session, held, 0).count != 0)
      context.log.error("round %u: the old ring's prefetched descriptor stored", round);
    if (!session.check(label)) return;
    session.write_client(client, reg::kIntStatus, reg::kIntClient);
  }
}

// Client 1 cuts client 0's layer and client 0 is aborted while it holds the context: nothing is
// drained, the context, tail and STATUS change in the cycle after the write, and client 1's ring
// completes undisturbed.
KB_TEST(client_abort_preempted, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  session.client_control(false, true, true);
  session.model.set_auto_run(false);
  const Descriptor layer = long_layer(session, true);
  const Descriptor urgent = long_layer(session, true);
  session.submit(layer, 0);
  session.run_until_write_burst(output_span(session, layer).low, output_span(session, layer).high, 2);
  session.submit(urgent, 1);
  const uint64_t doorbell = session.doorbell_cycle(1);
  if (!session.run_until([&] { return (raw_status(session, 0) & reg::kStatusPreempted) != 0; }, 200000,
                         "STATUS.PREEMPTED of client 0"))
    return;

  // client 0 owns the block until the wait for idle ends, so the abort waits for client 1's fetch
  if (!session.run_until([&] { return fetch_after(session, 1, doorbell) != 0; }, 200000, "client 1's fetch")) return;
  if (!(raw_status(session, 0) & reg::kStatusPreempted)) {
    context.log.error("client 0 resumed before its abort");
    return;
  }
  session.write_client(0, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  const uint64_t aborted = session.tb.cycle();
  session.tb.step(1);
  session.read_client(0, reg::kStatus);
  session.read_client(0, reg::kRingTail);
  session.read_client(0, reg::kIntStatus);
  if (raw_status(session, 1) == 0) context.log.error("client 1 idle right after client 0's abort");

  // a layer of the same shape rung into the aborted entry must run from its first tile, so a
  // context left behind would show as missing output
  session.model.set_auto_run(true);
  const Descriptor again = long_layer(session, true);
  session.submit(again, 0);
  if (!session.wait_idle()) return;
  if (bursts_after(session, layer, aborted).count != 0) context.log.error("the aborted layer stored after its abort");
  session.check("aborted while preempted, then rung again");
}

// Client 1 cuts client 0's layer, and client 0 is aborted while the wait for idle still runs, so
// client 0 owns the block and drains. No context is left, and client 1 is granted after the drain.
KB_TEST(client_abort_in_wait, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  session.client_control(false, true, true);
  session.model.set_auto_run(false);
  const Descriptor layer = long_layer(session, true);
  const Descriptor urgent = long_layer(session, true);
  session.submit(layer, 0);
  session.run_until_write_burst(output_span(session, layer).low, output_span(session, layer).high, 2);
  session.submit(urgent, 1);
  const uint64_t doorbell = session.doorbell_cycle(1);
  if (!session.run_until([&] { return (raw_status(session, 0) & reg::kStatusPreempted) != 0; }, 200000,
                         "STATUS.PREEMPTED of client 0"))
    return;
  session.write_client(0, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  const uint64_t aborted = session.tb.cycle();
  const uint64_t fetch = fetch_after(session, 1, doorbell);
  if (fetch != 0 && fetch <= aborted)
    context.log.error("client 1 fetched in cycle %" PRIu64 ", so the wait had ended before the abort in %" PRIu64,
                      fetch, aborted);
  if (!session.wait_idle()) return;
  if (raw_status(session, 0) & reg::kStatusPreempted) context.log.error("client 0 holds a context after its abort");
  if (bursts_after(session, layer, fetch_after(session, 1, aborted)).count != 0)
    context.log.error("the aborted layer stored after client 1 was granted");
  session.model.set_auto_run(true);
  if (!session.check("aborted in the wait")) return;
  clear_interrupts(session);
  session.submit(long_layer(session, true), 0);
  if (session.wait_idle()) session.check("client 0 after the abort");
}

// Client 1 of high priority rings and cuts client 0's layer, and client 1 is aborted during the
// wait for idle, before it was ever granted. Its descriptor never runs, and after the wait the
// block stays with client 0, whose layer resumes and completes.
KB_TEST(client_abort_waiting_client, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  session.client_control(false, true, true);
  Model& waiting = session.client_model(1);
  waiting.set_auto_run(false);
  const Descriptor layer = long_layer(session, true);
  const Descriptor urgent = two_tiles(session);
  session.submit(layer, 0);
  session.run_until_write_burst(output_span(session, layer).low, output_span(session, layer).high, 2);
  session.submit(urgent, 1);
  const uint64_t doorbell = session.doorbell_cycle(1);
  if (!session.run_until([&] { return (raw_status(session, 0) & reg::kStatusPreempted) != 0; }, 200000,
                         "STATUS.PREEMPTED of client 0"))
    return;
  session.write_client(1, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  const uint64_t aborted = session.tb.cycle();
  session.tb.step(1);
  session.read_client(1, reg::kStatus);
  session.read_client(1, reg::kRingTail);
  session.read_client(1, reg::kIntStatus);
  waiting.set_auto_run(true);
  if (!session.wait_idle()) return;
  const uint64_t fetch = fetch_after(session, 1, doorbell);
  if (fetch != 0 && fetch <= aborted)
    context.log.error("client 1 fetched in cycle %" PRIu64 ", so the wait had ended before its abort in %" PRIu64,
                      fetch, aborted);
  else if (fetch != 0)
    context.log.error("client 1 fetched in cycle %" PRIu64 " after its abort in %" PRIu64, fetch, aborted);
  if (bursts_after(session, layer, aborted).count == 0) context.log.error("client 0's layer did not resume");
  if (bursts_after(session, urgent, 0).count != 0) context.log.error("client 1's aborted descriptor stored");
  if (!session.check("waiting client aborted")) return;
  clear_interrupts(session);
  session.submit(one_tile(session), 1);
  if (session.wait_idle()) session.check("client 1 after its abort");
}

// Client 0 of high priority meets an AXI read error while client 1 waits for the block with a
// descriptor rung. The drain is held by read responses held back, and client 1 is aborted in it:
// client 1 completes its abort in the cycle after the write, and client 0's drain goes on to its
// error.
KB_TEST(client_abort_during_other_drain, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  session.client_control(true, false, true);
  Model& waiting = session.client_model(1);
  waiting.set_auto_run(false);
  const Descriptor failing = long_layer(session, true);
  const Descriptor queued = one_tile(session);
  const uint64_t low = failing.in_base + 6ull * failing.in_row_stride;
  session.tb.axi.add_error_range(low, low + 4, true, false, kAxiSlverr);
  session.model.add_error_range(low, low + 4, true, false);
  session.submit(failing, 0);
  session.run_until_write_burst(output_span(session, failing).low, output_span(session, failing).high, 1);
  session.submit(queued, 1);
  const uint64_t errors = session.tb.axi.statistics().read_error_beats;
  if (!session.run_until([&] { return session.tb.axi.statistics().read_error_beats > errors; }, 400000,
                         "the failing response"))
    return;
  session.tb.axi.pause_reads(true);
  session.tb.step(4);
  const unsigned outstanding = session.tb.axi.reads_in_flight();
  if (outstanding == 0) context.log.error("no read outstanding to hold the drain");
  session.write_client(1, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.tb.step(1);
  session.read_client(1, reg::kStatus);
  session.read_client(1, reg::kRingTail);
  session.read_client(1, reg::kIntStatus);
  const uint32_t draining = raw_status(session, 0);
  if (!(draining & reg::kStatusBusy) || (draining & reg::kStatusHalted))
    context.log.error("client 0's STATUS 0x%x during its drain, expected BUSY and not HALTED", draining);
  context.log.note("client 1 aborted with %u reads held in client 0's drain", outstanding);
  session.tb.step(300);
  session.tb.axi.pause_reads(false);
  if (!session.wait_idle()) return;
  if (bursts_after(session, queued, 0).count != 0) context.log.error("client 1's aborted descriptor stored");
  waiting.set_auto_run(true);
  if (!session.check("abort in the other client's drain")) return;

  session.tb.axi.clear_error_ranges();
  session.model.clear_error_ranges();
  session.model.clear_undefined();
  session.count_stores();
  clear_interrupts(session);
  session.write_client(0, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  session.submit(one_tile(session), 1);
  if (session.wait_idle()) session.check("both after the drain");
}

namespace {

// six tiles at fixed placement, so that rounds from reset with a fixed memory latency repeat
// cycle for cycle
Descriptor packed_layer(Session& session) {
  LayerShape shape;
  shape.in_w = 12;
  shape.in_h = 8;
  shape.in_c = 16;
  shape.out_c = 24;
  shape.tile_w = 4;
  shape.tile_h = 4;
  shape.placement = Placement::kPacked;
  return session.build(shape);
}

// what a calibration round saw of client 0's context, as setup cycles of STATUS reads relative to
// client 0's doorbell: the first read with PREEMPTED set and the first with it clear again, and
// client 1's first fetch
struct SwitchTimes {
  uint64_t preempted = 0;
  uint64_t resumed = 0;
  uint64_t passed = 0;
  // address handshakes of every read, relative to the doorbell, to show that a round repeats
  std::vector<uint64_t> reads;
};

constexpr uint64_t kRingGap = 1500;

// From reset, client 0 rings a six-tile layer and client 1 of high priority rings a two-tile one
// a fixed time later. Without an abort the times are measured; with one, ABORT of the given client
// has its access phase at the given cycle after client 0's doorbell.
bool switch_round(Session& session, uint64_t abort_at, unsigned aborted, SwitchTimes* times, const char* label) {
  session.start_clients(3, 3);
  session.tb.axi.clear_read_requests();
  // the tensors of every round start on a 64 KiB boundary, so that their bursts split alike
  session.allocate(1, 1u << 16, 0, "alignment");
  session.client_control(false, true, true);
  session.client_model(aborted).set_auto_run(abort_at == 0);
  const Descriptor layer = packed_layer(session);
  const Descriptor urgent = two_tiles(session);
  const unsigned tail_one = session.prepare({encode(urgent)}, 1);
  session.submit(layer, 0);
  const uint64_t start = session.doorbell_cycle(0);
  session.doorbell_at(1, tail_one, start + kRingGap);
  session.run_until_cycle(start + kRingGap + 2);

  if (abort_at == 0) {
    // poll client 0's STATUS until the context is taken and given back
    bool held = false;
    while (!session.tb.halted() && session.tb.cycle() < start + 400000) {
      const uint64_t ticket = session.tb.issue_read(reg::client_address(0, reg::kStatus));
      session.tb.wait_until([&] { return session.tb.apb_done(ticket); }, 1000, "APB read");
      const ApbTransfer& transfer = session.tb.apb_result(ticket);
      const bool preempted = (transfer.read_data & reg::kStatusPreempted) != 0;
      if (!held && preempted) {
        held = true;
        times->preempted = transfer.setup_cycle - start;
      } else if (held && !preempted) {
        times->resumed = transfer.setup_cycle - start;
        break;
      }
    }
    if (times->resumed == 0) {
      session.log.error("%s: client 0's layer was not seen cut and resumed", label);
      return false;
    }
    const uint64_t fetch = fetch_after(session, 1, start);
    times->passed = fetch == 0 ? 0 : fetch - start;
    for (const AxiReadRequest& request : session.tb.axi.read_requests())
      if (request.accept_cycle > start) times->reads.push_back(request.accept_cycle - start);
  } else {
    session.write_at(start + abort_at, reg::client_address(aborted, reg::kCtrl), reg::kCtrlEnable | reg::kCtrlAbort);

    // every read before the abort must have come in the cycle of the calibration round
    size_t index = 0;
    for (const AxiReadRequest& request : session.tb.axi.read_requests()) {
      if (request.accept_cycle <= start || request.accept_cycle - start >= abort_at) continue;
      const uint64_t cycle = request.accept_cycle - start;
      if (index >= times->reads.size() || times->reads[index] != cycle) {
        session.log.error("%s: read %zu accepted %" PRIu64 " cycles after the doorbell, unlike the calibration round",
                          label, index, cycle);
        return false;
      }
      ++index;
    }
  }
  if (!session.wait_idle()) return false;
  session.client_model(aborted).set_auto_run(true);
  if (!session.check(label)) return false;

  // the aborted entry rung again must run from its first unit
  clear_interrupts(session);
  session.submit(aborted == 0 ? packed_layer(session) : two_tiles(session), aborted);
  return session.wait_idle() && session.check("rung again");
}

}  // namespace

// An abort in each cycle around the three points of a switch that a test can place: of client 0 at
// the cut of its layer and at the resume, and of either client as the block passes to client 1. A
// calibration round from reset measures the times, and each later round repeats it from reset
// with the abort moved by one cycle. Every round must end with the aborted client holding no
// context (its RING_TAIL at RING_HEAD, ABORTED, no DONE) and the other client's layer complete, and
// the aborted entry rung again must run from its first unit.
KB_TEST(client_abort_around_switch, "ci") {
  AxiMemoryConfig config;
  config.fixed = true;
  config.fixed_latency = 60;
  Session session(context, &config);
  SwitchTimes times;
  if (!switch_round(session, 0, 0, &times, "calibration")) return;
  context.log.note("after client 0's doorbell: PREEMPTED first read 1 in cycle %" PRIu64 ", client 1 fetched in "
                   "%" PRIu64 ", PREEMPTED read 0 again in %" PRIu64,
                   times.preempted, times.passed, times.resumed);
  struct Window {
    uint64_t centre;
    unsigned aborted;
    const char* what;
  };
  // a STATUS read sees a change from the cycle after it, and reads are three cycles apart
  const Window windows[] = {{times.preempted, 0, "client 0 at the cut"},
                            {times.passed, 0, "client 0 at the pass"},
                            {times.passed, 1, "client 1 at the pass"},
                            {times.resumed, 0, "client 0 at the resume"}};
  for (const Window& window : windows) {
    for (int shift = -4; shift <= 0 && !session.tb.halted(); ++shift) {
      char label[60];
      std::snprintf(label, sizeof label, "abort of %s %+d", window.what, shift);
      if (!switch_round(session, static_cast<uint64_t>(static_cast<int64_t>(window.centre) + shift), window.aborted,
                        &times, label))
        return;
    }
  }
}

// Register writes of a client that holds a context while the other client owns the block: a ring
// base write is refused, a RING_TAIL write out of range records its error without a halt, and
// with ENABLE cleared the client stays busy, so a RING_SIZE write is still refused. The cut layer
// then resumes and completes, and once the client is idle a new ring is accepted.
KB_TEST(client_context_register_writes, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  session.client_control(false, true, true);
  session.model.set_auto_run(false);
  const Descriptor layer = long_layer(session, true);
  const Descriptor next = one_tile(session);
  const Descriptor urgent = long_layer(session, true);
  session.submit(encode_all({layer, next}), 0);
  session.model.run(1);
  session.run_until_write_burst(output_span(session, layer).low, output_span(session, layer).high, 2);
  session.submit(urgent, 1);
  const uint64_t doorbell = session.doorbell_cycle(1);
  if (!session.run_until([&] { return fetch_after(session, 1, doorbell) != 0; }, 200000, "client 1's fetch")) return;
  if (!(raw_status(session, 0) & reg::kStatusPreempted)) {
    context.log.error("client 0 holds no context once client 1 fetched");
    return;
  }

  // the model does not hold contexts, so the writes that a context alone refuses go around it
  session.write_client(0, reg::kRingBaseLo, 0x40000);
  session.write_client(0, reg::kRingTail, 100);
  session.write_client(0, reg::kCtrl, 0);
  bool refused = false;
  const uint32_t size = session.tb.read(reg::client_address(0, reg::kRingSize));
  session.tb.write(reg::client_address(0, reg::kRingSize), 2, 0xf, &refused);
  const uint32_t status = raw_status(session, 0);
  if (!refused) context.log.error("RING_SIZE write accepted while client 0 held a context");
  if (session.tb.read(reg::client_address(0, reg::kRingSize)) != size)
    context.log.error("RING_SIZE changed while client 0 held a context");
  if (!(status & reg::kStatusPreempted) || !(status & reg::kStatusBusy))
    context.log.error("client 0's STATUS 0x%x with ENABLE clear, expected PREEMPTED and BUSY", status);
  if (!session.wait_idle()) return;
  if (bursts_after(session, next, 0).count != 0)
    context.log.error("the next descriptor started while ENABLE was clear");
  if (!session.check("writes while the context was held")) return;

  // idle now, so a new ring is accepted and runs once the error is cleared
  clear_interrupts(session);
  session.setup_ring(session.allocate(uint64_t{kDescriptorBytes} << 2, 128, 0, "new ring"), 2, 0);
  session.model.set_auto_run(true);
  session.write_client(0, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  session.submit(one_tile(session), 0);
  if (session.wait_idle()) session.check("new ring");
}

// An AXI write error of client 0's layer during a wait for idle: of an equal-priority switch that
// waits for the layer's end (round 0), and after a cut for client 1 of high priority (round 1).
// The fault is placed on the layer's output once the wait has begun. Client 0 halts with its code
// and no context, the switch is abandoned, client 1 is granted after the drain and completes, and
// after ERR_CLR the layer runs again from its first tile.
KB_TEST(client_error_in_wait, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  for (unsigned round = 0; round < 2 && !session.tb.halted(); ++round) {
    session.client_control(false, round == 1, true);
    session.model.set_auto_run(false);
    const Descriptor layer = long_layer(session, true);
    const Descriptor urgent = two_tiles(session);
    const ByteRange span = output_span(session, layer);
    session.submit(layer, 0);
    session.run_until_write_burst(span.low, span.high, round == 0 ? 1 : 2);
    session.submit(urgent, 1);
    const uint64_t doorbell = session.doorbell_cycle(1);
    if (round == 1 && !session.run_until([&] { return (raw_status(session, 0) & reg::kStatusPreempted) != 0; },
                                         200000, "STATUS.PREEMPTED of client 0"))
      return;
    const uint64_t faults = session.tb.axi.statistics().write_error_bursts;
    const uint64_t placed = session.tb.cycle();
    session.tb.axi.add_error_range(span.low, span.high, false, true, kAxiSlverr);
    session.model.add_error_range(span.low, span.high, false, true);
    session.model.run(1);
    if (!session.run_until([&] { return session.tb.axi.statistics().write_error_bursts > faults; }, 200000,
                           "the failing store"))
      return;
    const uint64_t failed = session.tb.cycle();
    const uint64_t fetch_before = fetch_after(session, 1, doorbell);
    if (fetch_before != 0 && fetch_before <= failed)
      context.log.error("round %u: client 1 fetched in cycle %" PRIu64 ", before the failing store in %" PRIu64
                        ", so the wait had ended",
                        round, fetch_before, failed);
    if (!session.wait_idle()) return;
    context.log.note("round %u: client 1 rang in cycle %" PRIu64 ", the fault was placed in %" PRIu64
                     ", the store failed in %" PRIu64 " and client 1 fetched in %" PRIu64,
                     round, doorbell, placed, failed, fetch_after(session, 1, doorbell));
    if (!session.check(round == 0 ? "error in an equal switch" : "error after a cut")) return;

    session.tb.axi.clear_error_ranges();
    session.model.clear_error_ranges();
    session.model.clear_undefined();
    session.model.set_auto_run(true);
    session.count_stores();
    clear_interrupts(session);
    session.write_client(0, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
    if (!session.wait_idle() || !session.check("layer run again")) return;
    clear_interrupts(session);
  }
}

// Client 1 of high priority halts on an AXI read error of its layer and then writes ABORT and
// ERR_CLR together while client 0 runs a long layer. Both act: client 1's error state clears and
// its abort completes at once with its ring emptied, so it has no work, and client 0's layer runs
// on to its end.
KB_TEST(client_abort_err_clear_other_runs, "ci") {
  Session session(context);
  session.start_clients(4, 4);
  session.client_control(false, true, true);
  const Descriptor failing = one_tile(session);
  const uint64_t low = failing.in_base + 2ull * failing.in_row_stride;
  session.tb.axi.add_error_range(low, low + 4, true, false, kAxiSlverr);
  session.client_model(1).add_error_range(low, low + 4, true, false);
  session.submit(failing, 1);
  if (!session.wait_idle() || !session.check("client 1 halted")) return;

  session.tb.axi.clear_error_ranges();
  session.client_model(1).clear_error_ranges();
  const Descriptor layer = long_layer(session, true);
  session.submit(layer, 0);
  session.run_until_write_burst(output_span(session, layer).low, output_span(session, layer).high, 1);
  session.write_client(1, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort | reg::kCtrlErrClr);
  const uint64_t written = session.tb.cycle();
  session.tb.step(1);
  for (uint16_t offset : {reg::kStatus, reg::kRingHead, reg::kRingTail, reg::kIntStatus, reg::kErrCode})
    session.read_client(1, offset);
  if (!session.wait_idle()) return;
  const uint64_t fetch = fetch_after(session, 1, written);
  if (fetch != 0) context.log.error("client 1 fetched in cycle %" PRIu64 " after its abort", fetch);
  if (!session.check("ABORT and ERR_CLR together")) return;

  clear_interrupts(session);
  session.submit(one_tile(session), 1);
  if (session.wait_idle()) session.check("client 1 after its abort");
}

namespace {

// Draw k of a test runs from reset in a session of its own, seeded with the test's seed plus k,
// so that +seed with that value and +draws=1 repeats it alone. A draw that fails, also by an RTL
// assertion, does not stop the ones after it. The body sets reached when the draw met the case
// that the test aims at, and the test fails when no draw did.
void run_draws(TestContext& context, unsigned count, void (*body)(TestContext&, bool&), const char* aim) {
  const unsigned draws = static_cast<unsigned>(context.plusarg_number("draws", count));
  unsigned failed = 0;
  unsigned reached = 0;
  for (unsigned draw = 0; draw < draws; ++draw) {
    TestContext single;
    single.options = context.options;
    single.options.seed = context.options.seed + draw;
    bool hit = false;
    body(single, hit);
    reached += hit;
    // the session that stamped its lines with its clock has gone
    single.log.attach_clock(nullptr);
    if (single.log.failed()) {
      ++failed;
      context.log.error("draw %u (seed %" PRIu64 ") failed: %s", draw, single.options.seed,
                        single.log.first_error().c_str());
    } else {
      context.log.note("draw %u (seed %" PRIu64 ") passed", draw, single.options.seed);
    }
  }
  context.log.note("%u of %u draws failed, %u %s", failed, draws, reached, aim);
  if (reached == 0 && failed < draws) context.log.error("no draw %s", aim);
}

// random first-beat latency of 4 to 12 cycles, every channel always ready
AxiMemoryConfig short_memory() {
  AxiMemoryConfig config;
  config.read_latency_min = config.write_latency_min = 4;
  config.read_latency_max = config.write_latency_max = 12;
  config.ar_ready_percent = config.aw_ready_percent = config.w_ready_percent = 100;
  config.r_gap_percent = config.b_gap_percent = 0;
  return config;
}

std::string describe_memory(const AxiMemoryConfig& config) {
  if (config.fixed) return std::to_string(config.fixed_latency) + " fixed";
  return std::to_string(config.read_latency_min) + " to " + std::to_string(config.read_latency_max) +
         " without backpressure";
}

// no client is granted during the scratchpad initialization
bool wait_initialized(Session& session) {
  return wait_client_register(session, 0, reg::kStatus, reg::kStatusEccInit, 0, 4000, "the end of STATUS.ECC_INIT");
}

bool all_valid(Session& session, const std::vector<Descriptor>& layers, const char* label) {
  for (const Descriptor& d : layers)
    if (!descriptor_valid(session, d, label)) return false;
  return true;
}

LayerShape coded_convolution(unsigned codebook, unsigned kernel_h, unsigned kernel_w, unsigned in_w, unsigned in_h,
                             unsigned in_c, unsigned out_c) {
  LayerShape shape;
  shape.codebook = codebook;
  shape.kernel_h = kernel_h;
  shape.kernel_w = kernel_w;
  shape.pad_top = (kernel_h - 1) / 2;
  shape.pad_left = (kernel_w - 1) / 2;
  shape.in_w = in_w;
  shape.in_h = in_h;
  shape.in_c = in_c;
  shape.out_c = out_c;
  return shape;
}

// entries of a ring fetched more than once, each a descriptor that a switch dropped
unsigned refetches(const Session& session, unsigned client) {
  std::vector<unsigned> seen;
  unsigned again = 0;
  for (const FetchRecord& fetch : session.fetches(client)) {
    if (std::find(seen.begin(), seen.end(), fetch.index) != seen.end()) ++again;
    else seen.push_back(fetch.index);
  }
  return again;
}

void switch_prefetched_draw(TestContext& context, bool& reached) {
  Random random(context.options.seed * 0x9e3779b97f4a7c15ull + 41);
  const bool fixed = random.chance(50);
  const AxiMemoryConfig config = fixed ? fixed_memory(20 + random.below(181)) : short_memory();
  const uint32_t control = context.options.seed % 2 ? reg::kClientCtrlHigh1 | reg::kClientCtrlPreempt
                                                     : reg::kClientCtrlPreempt;
  const uint64_t gap = random.below(401);
  Session session(context, &config);
  session.start_clients(3, 3);
  session.write(reg::kClientCtrl, control);
  // client 0 must own the block when client 1 rings
  if (!wait_initialized(session)) return;

  // client 0: 1 x 1 INT4, matrix multiply and convolution with 2-bit codebooks
  LayerShape pointwise = coded_convolution(kCodebookPlain, 1, 1, 8, 8, 32, 48);
  pointwise.int4 = true;
  LayerShape matmul = coded_convolution(kCodebookIndex2, 1, 1, 12, 1, 48, 40);
  matmul.mode = Opcode::kMatmul;
  matmul.tile_w = 12;
  matmul.tile_h = 1;
  matmul.in_layout = Layout::kInterleaved;
  matmul.out_layout = Layout::kInterleaved;
  const LayerShape coded = coded_convolution(kCodebookIndex2, 3, 3, 8, 6, 24, 40);

  // client 1: 5 x 5 stride 2 with 4-bit codebook, then 6 x 1 with plain weights
  LayerShape strided = coded_convolution(kCodebookIndex4, 5, 5, 13, 11, 16, 40);
  strided.stride_h = strided.stride_w = 2;
  const LayerShape wide = coded_convolution(kCodebookPlain, 1, 6, 10, 6, 20, 24);

  const std::vector<Descriptor> first = {session.build(pointwise), session.build(matmul), session.build(coded)};
  const std::vector<Descriptor> second = {session.build(strided), session.build(wide)};
  if (!all_valid(session, first, "client 0") || !all_valid(session, second, "client 1")) return;

  const unsigned tail_one = session.prepare(encode_all(second), 1);
  session.submit(encode_all(first), 0);
  const uint64_t bell = std::max(session.tb.cycle() + 1, session.doorbell_cycle(0) + gap);
  session.doorbell_at(1, tail_one, bell);
  context.log.note("CLIENT_CTRL 0x%02x, memory latency %s, client 1 rang %" PRIu64 " cycles after client 0", control,
                   describe_memory(config).c_str(), bell - session.doorbell_cycle(0));
  if (!session.wait_idle()) return;
  reached = refetches(session, 0) + refetches(session, 1) != 0;
  context.log.note("descriptors fetched again after a switch: %u of client 0, %u of client 1", refetches(session, 0),
                   refetches(session, 1));
  session.check("both rings");
}

}  // namespace

// Client 0 rings three layers and client 1 two, up to 400 cycles later, at equal priority (even
// seeds) or with client 1 high (odd seeds), on a memory of fixed latency or of short latency
// without backpressure. The switches meet descriptors of the yielding client fetched ahead, and
// both rings must complete exactly.
KB_TEST(client_switch_prefetched, "ci") {
  run_draws(context, 16, switch_prefetched_draw, "dropped a prefetched descriptor at a switch");
}

namespace {

// a small standard layer of several output-channel groups, so that it loads weights often
LayerShape small_layer(Random& random) {
  LayerShape shape;
  shape.kernel_h = 1 + random.below(3);
  shape.kernel_w = 1 + random.below(3);
  shape.stride_h = 1 + random.below(2);
  shape.stride_w = 1 + random.below(2);
  shape.pad_top = random.below(shape.kernel_h);
  shape.pad_left = random.below(shape.kernel_w);
  shape.in_w = 3 + random.below(8);
  shape.in_h = 3 + random.below(6);
  shape.in_c = 1 + random.below(48);
  shape.out_c = 17 + random.below(48);
  shape.int4 = random.chance(25);
  shape.pad_value = static_cast<int8_t>(random.byte());
  shape.relu = random.chance(30);
  shape.tile_w = 2 + random.below(7);
  shape.tile_h = 1 + random.below(6);
  shape.in_layout = static_cast<Layout>(random.below(3));
  shape.out_layout = static_cast<Layout>(random.below(3));
  return shape;
}

// cycles allowed from a layer's last write response to the advance of RING_HEAD
constexpr uint64_t kCompletionMargin = 32;

void abort_load_draw(TestContext& context, bool& reached) {
  Random random(context.options.seed * 0x9e3779b97f4a7c15ull + 43);
  const AxiMemoryConfig config = short_memory();
  Session session(context, &config);
  session.start_clients(3, 3);
  session.write(reg::kClientCtrl, reg::kClientCtrlPreempt);
  if (!wait_initialized(session)) return;
  std::vector<Descriptor> rings[reg::kClients];
  for (unsigned client = 0; client < reg::kClients; ++client) {
    for (unsigned index = 0; index < 2; ++index) rings[client].push_back(session.build(small_layer(random)));
    if (!all_valid(session, rings[client], client == 0 ? "client 0" : "client 1")) return;
  }

  // client 0's model runs only the layers that the block completed before the abort
  Model& aborted = session.model;
  aborted.set_auto_run(false);
  const unsigned start_head = aborted.head();
  const unsigned tail_zero = session.prepare(encode_all(rings[0]), 0);
  const unsigned tail_one = session.prepare(encode_all(rings[1]), 1);

  // last beats of client 0's weight reads that leave no other weight read open, which the ports
  // show as the end of a load
  std::vector<uint64_t> weight_ends;
  unsigned open_weight_reads = 0;
  observe_bus(session, [&](const BusEvent& event) {
    if (event.kind != BusEvent::kReadAddress && event.kind != BusEvent::kReadDone) return;
    bool weight = false;
    for (const Descriptor& d : rings[0])
      weight = weight || (event.address >= d.wgt_base && event.address < d.wgt_base + stored_weight_bytes(d));
    if (!weight) return;
    if (event.kind == BusEvent::kReadAddress) {
      ++open_weight_reads;
    } else if (open_weight_reads > 0 && --open_weight_reads == 0) {
      weight_ends.push_back(event.cycle);
    }
  });
  session.doorbell(0, tail_zero);
  session.doorbell(1, tail_one);

  // The abort goes to the first load end at least the drawn delay after the doorbells, with its
  // access phase 3 to 7 cycles (by seed) after the last beat, because only a drain that starts in
  // the cycle of a load's completion meets it. Without a load end it comes at the delay.
  const uint64_t delay = 50 + random.below(2951);
  const unsigned after_beat = 3 + static_cast<unsigned>(context.options.seed % 5);
  const uint64_t earliest = session.doorbell_cycle(0) + delay;
  auto weight_end = [&]() -> uint64_t {
    for (uint64_t end : weight_ends)
      if (end >= earliest) return end;
    return 0;
  };

  // the cycle by which each layer of client 0 had written its whole output
  std::vector<unsigned> watches;
  std::vector<uint64_t> needed;
  std::vector<uint64_t> written(rings[0].size(), 0);
  for (const Descriptor& d : rings[0]) {
    const ByteRange span = output_span(session, d);
    watches.push_back(session.tb.axi.watch_writes(span.low, span.high));
    uint64_t bytes = 0;
    for (const ByteRange& range : Layer(d, session.expected).output_ranges()) bytes += range.high - range.low;
    needed.push_back(bytes);
  }
  auto step = [&] {
    session.tb.step();
    for (size_t index = 0; index < watches.size(); ++index)
      if (written[index] == 0 && session.tb.axi.write_watch(watches[index]).bytes >= needed[index])
        written[index] = session.tb.cycle();
  };

  while (session.tb.cycle() < earliest && !session.tb.halted()) step();
  while (weight_end() == 0 && session.tb.cycle() < earliest + 5000 && !session.tb.halted()) step();
  const uint64_t target = weight_end();
  const uint64_t access = target != 0 ? target + after_beat : session.tb.cycle() + 2;
  while (session.tb.cycle() + 1 < access && !session.tb.halted()) step();
  const uint64_t ticket =
      session.tb.issue_write(reg::client_address(0, reg::kCtrl), reg::kCtrlEnable | reg::kCtrlAbort);
  session.tb.wait_until([&] { return session.tb.apb_done(ticket); }, 100, "the ABORT write");
  if (!session.tb.apb_done(ticket)) return;
  if (session.tb.apb_result(ticket).done_cycle != access)
    context.log.error("ABORT access phase in cycle %" PRIu64 ", wanted %" PRIu64,
                      session.tb.apb_result(ticket).done_cycle, access);
  session.allow_refetch();
  // an abort that drains nothing has cleared ABORTING for a read set up in the second cycle after it
  session.tb.step(1);
  const bool drained = (peek_client(session, 0, reg::kStatus) & reg::kStatusAborting) != 0;
  reached = drained;
  if (!session.wait_idle()) return;

  const unsigned head = peek_client(session, 0, reg::kRingHead);
  const unsigned completed = (head + aborted.entries() - start_head) % aborted.entries();
  if (target != 0)
    context.log.note("abort %u cycles after the last beat of a weight read %" PRIu64 " cycles after the doorbells, "
                     "%s, client 0 completed %u of 2 layers",
                     after_beat, target - session.doorbell_cycle(0), drained ? "drained" : "at once",
                     completed);
  else
    context.log.note("abort %" PRIu64 " cycles after the doorbells with no weight read of client 0 after them, %s, "
                     "client 0 completed %u of 2 layers",
                     access - session.doorbell_cycle(0), drained ? "drained" : "at once", completed);
  if (completed > rings[0].size()) {
    context.log.error("client 0's RING_HEAD %u lies beyond its last rung entry", head);
    return;
  }
  // A layer whose write responses had all come well before the abort had completed, so RING_HEAD
  // must have passed it. The responses follow the last data beat by at most the memory's latency.
  if (completed < rings[0].size() && written[completed] != 0) {
    const uint64_t answered = written[completed] + config.write_latency_max;
    if (answered + kCompletionMargin <= access)
      context.log.error("client 0's layer %u had written its whole output in cycle %" PRIu64 ", %" PRIu64
                        " cycles before the abort, but RING_HEAD stays at it",
                        completed, written[completed], access - written[completed]);
  }
  aborted.run(completed);
  aborted.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  aborted.set_auto_run(true);
  expect_aborted(session, 0, "client 0 aborted");
  if (!session.check("client 0 aborted")) return;

  // the block must take client 0's work again
  restart_counting(session);
  session.write_client(0, reg::kIntStatus, reg::kIntClient);
  session.submit(session.build(small_layer(random)), 0);
  if (session.wait_idle()) session.check("client 0 rung again");
}

}  // namespace

// Both clients ring two small layers at once at equal priority, on a memory of short latency, and
// client 0 is aborted just after the end of the first of its weight loads that comes 50 to 3,000
// cycles after the doorbells or later. Client 0 must show the abort with RING_HEAD at its oldest descriptor not completed and the
// outputs of those that completed exact, client 1's ring must complete exactly, and a layer rung
// afterwards into client 0's ring must run.
KB_TEST(client_abort_completing_load, "ci") {
  run_draws(context, 16, abort_load_draw, "aborted client 0 with a drain");
}
