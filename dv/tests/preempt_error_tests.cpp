#include <cinttypes>

#include "attention_layers.h"
#include "client_support.h"
#include "common.h"
#include "ecc_upsets.h"
#include "roi_layers.h"

using namespace kb;

namespace {

// the error interrupt of the failing client must follow the other client's completion, or the
// fault was met before the switch and the case did not happen
void expect_order(Session& session, unsigned first, unsigned second, const char* what) {
  const uint64_t first_cycle = session.tb.irq_rise_cycle(first);
  const uint64_t second_cycle = session.tb.irq_rise_cycle(second);
  if (first_cycle == 0 || second_cycle == 0 || first_cycle >= second_cycle)
    session.log.error("%s: irq_o[%u] rose in cycle %" PRIu64 " and irq_o[%u] in cycle %" PRIu64 ", expected in that order",
                      what, first, first_cycle, second, second_cycle);
}

// Client 0 (normal) runs a layer of 16 tiles, client 1 (high) cuts it after its first tile, and
// the fault lies in the last tile, so client 0 meets it after its resume. The block then serves
// client 1 again, and ERR_CLR runs the layer from its first tile.
void error_after_resume(TestContext& context, bool write_fault) {
  Session session(context);
  session.start_clients(3, 3);
  session.client_control(false, true, true);
  const Descriptor victim = session.build(tiled_layer(4, 4));
  const Descriptor urgent = session.build(tiled_layer(2, 1));
  const Descriptor later = session.build(tiled_layer(2, 2));
  if (!descriptor_valid(session, victim, "victim") || !descriptor_valid(session, urgent, "urgent") || !descriptor_valid(session, later, "later")) return;

  const ByteRange row = tile_row(victim, 3, 3);
  const ByteRange fault = write_fault ? ByteRange{row.low, row.low + 4}
                                      : input_pixel(victim, victim.in_w - 1, victim.in_h - 1);
  add_fault(session, 0, fault, write_fault);
  const unsigned index = session.client_model(0).tail();
  session.submit(victim, 0);
  const ByteRange span = output_span(session, victim);
  if (!session.run_until_write_burst(span.low, span.high, 1)) return;
  session.submit(urgent, 1);
  if (!wait_preempted(session, 0)) return;
  if (!session.wait_idle()) return;
  session.check("client 0 halted");
  expect_halt(session, 0, write_fault ? kErrAxiWrite : kErrAxiRead, index, 0, "client 0 halted");
  expect_order(session, 1, 0, "fault after the resume");

  session.submit(later, 1);
  if (!session.wait_idle()) return;
  session.check("client 1 served while client 0 is halted");

  clear_faults(session);
  clear_and_finish(session, 0, "layer run again from its first tile");
}

// Client 1 (normal) runs a layer of 16 tiles and client 0 (high) cuts it with a layer that reads
// an uncorrectable word. Client 1 resumes once client 0 has halted and completes bit-exact.
void ecc_while_preempted(TestContext& context, Spad spad) {
  Session session(context);
  session.start_clients(3, 3);
  session.client_control(true, false, true);
  FaultPulses baseline = fault_pulses(session);
  const Descriptor victim = session.build(tiled_layer(4, 4));
  LayerShape shape = tiled_layer(2, 2);
  shape.in_c = 24;
  shape.out_c = 40;
  const Descriptor faulty = session.build(shape);
  if (!descriptor_valid(session, victim, "victim") || !descriptor_valid(session, faulty, "faulty")) return;

  WordTarget target;
  std::vector<ByteRange> held;
  if (spad == Spad::Act) {
    if (!certain_input_target(session, faulty, &target)) {
      context.log.error("no input word of the faulty layer is certainly read");
      return;
    }
    held = weight_ranges(faulty);
  } else {
    target = first_weight_target(session, faulty);
    held = input_ranges(faulty);
  }
  target.upsets = {draw_double(session.random, spad)};
  const unsigned index = session.model.tail();
  target.reader = index;
  std::vector<WordTarget> targets = {target};
  const unsigned watch = watch_output(session, faulty);

  session.submit(victim, 1);
  const ByteRange span = output_span(session, victim);
  if (!session.run_until_write_burst(span.low, span.high, 1)) return;
  if (!submit_with_upsets(session, {encode(faulty)}, held, targets)) return;
  session.model.set_auto_run(true);
  session.model.run();
  if (!session.wait_idle()) return;
  session.check("client 0 halted");
  const unsigned code = spad == Spad::Act ? kErrEccAct : kErrEccWgt;
  expect_halt(session, 0, code, index, 0, "client 0 halted");
  expect_order(session, 0, 1, "client 1 resumed after the halt");
  EccExpected expected;
  expected.status = spad == Spad::Act ? ecc::kStatusActUe : ecc::kStatusWgtUe;
  expected.ue_location = ecc_location(targets.front().found, targets.front().upsets.front().codeword).value();
  expected.uncorrectable_pulse = true;
  check_ecc(session, expected, baseline, "client 0 halted");
  expect_no_output(session, watch, "client 0 halted");

  if (!clear_and_finish(session, 0, "faulty layer run again")) return;
  check_ecc(session, EccExpected{}, baseline, "faulty layer run again");
}

enum class AtResume { kDescriptorRead, kLevelTableRead, kCodebookRead, kRoiRecord };

// Client 0 (normal) is cut by client 1 (high). While it holds its context, the memory starts to
// answer the read of its descriptor, level table or codebook with an error, which the resume
// repeats; or a later ROI record was invalid from the start and is reached after the resume. The
// context is cleared, and ERR_CLR runs the layer from its first unit once the fault is gone.
void error_at_resume(TestContext& context, AtResume kind) {
  Session session(context);
  session.start_clients(3, 3);
  session.client_control(false, true, true);
  Model& model = session.client_model(0);

  Descriptor victim;
  unsigned failing_roi = 0;
  RoiRecord good_record;
  if (kind == AtResume::kLevelTableRead) {
    AttentionShape shape;
    shape.out_w = 32;
    shape.tile_w = 8;
    victim = session.stimulus.build_attention(shape);
  } else if (kind == AtResume::kRoiRecord) {
    RoiShape shape;
    shape.rois = 8;
    victim = session.stimulus.build_roi(shape);
    failing_roi = 6;
    good_record = read_roi_record(session.expected, victim, failing_roi);
    RoiRecord broken = good_record;
    broken.reserved = 1;
    if (record_valid(victim, broken)) context.log.error("a record with reserved bits passes the model's check");
    session.stimulus.set_roi_record(victim, failing_roi, broken);
  } else {
    LayerShape shape = tiled_layer(4, 4);
    if (kind == AtResume::kCodebookRead) shape.codebook = kCodebookIndex4;
    victim = session.build(shape);
  }
  const Descriptor urgent = session.build(tiled_layer(2, 1));
  const DescriptorWords words = encode(victim);
  const bool invalid_record = kind == AtResume::kRoiRecord;
  if ((!invalid_record && !descriptor_valid(session, victim, "victim")) || !descriptor_valid(session, urgent, "urgent")) return;

  // a fault of the memory is known to the model only once it is placed
  if (!invalid_record) model.set_auto_run(false);
  const unsigned index = model.tail();
  session.submit(victim, 0);
  const ByteRange span = output_span(session, victim);
  if (!session.run_until_write_burst(span.low, span.high, 1)) return;
  session.submit(urgent, 1);
  if (!wait_preempted(session, 0)) return;

  const uint64_t entry = model.ring_base() + uint64_t{kDescriptorBytes} * index;
  unsigned code = kErrAxiRead;
  switch (kind) {
    case AtResume::kDescriptorRead: add_fault(session, 0, {entry, entry + 16}, false); break;
    case AtResume::kLevelTableRead:
      add_fault(session, 0, {victim.level_table_base(), victim.level_table_base() + 16}, false);
      break;
    case AtResume::kCodebookRead:
      add_fault(session, 0, {codebook_address(words), codebook_address(words) + 16}, false);
      break;
    case AtResume::kRoiRecord: code = kErrRoiRecord; break;
  }
  // the tiles stored before the cut are the block's, and the layer runs whole after ERR_CLR
  model.mark_undefined(victim);
  model.set_auto_run(true);
  model.run();
  if (!session.wait_idle()) return;
  session.check("halted at the resume");
  expect_halt(session, 0, code, index, failing_roi, "halted at the resume");
  expect_order(session, 1, 0, "error after the other client's layer");

  if (kind == AtResume::kRoiRecord) session.stimulus.set_roi_record(victim, failing_roi, good_record);
  clear_faults(session);
  clear_and_finish(session, 0, "layer from its first unit");
}

// An invalid descriptor, or an attention descriptor with an invalid level table, behind a layer of
// client 0: first behind a layer that client 1 cuts and that resumes and completes, then behind a
// one-tile layer, which has no boundary, so that client 1's doorbell leaves a wait for idle in
// which the invalid descriptor may be decoded.
void invalid_behind(TestContext& context, bool level_table) {
  Session session(context);
  session.start_clients(3, 3);
  session.client_control(false, true, true);
  auto bad_layer = [&](unsigned* code) {
    if (!level_table) {
      Descriptor d = session.build(tiled_layer(2, 2));
      d.opcode = 6;
      *code = kErrOpcode;
      return encode(d);
    }
    AttentionShape shape;
    const Descriptor d = session.stimulus.build_attention(shape);
    const uint64_t base = d.level_table_base();
    LevelTableWords table{};
    for (unsigned word = 0; word < kLevelTableWords; ++word) table[word] = session.expected.read32(base + 4 * word);
    LevelTable levels = decode_levels(table);
    levels[0].row_stride += 8;
    LevelTableWords bad = encode_levels(levels);
    for (unsigned word = kLevelEntryWords * d.levels; word < kLevelTableWords; ++word) bad[word] = table[word];
    session.stimulus.write_level_table(d, bad);
    *code = validate(encode(d), session.expected);
    if (*code == kErrNone) session.log.error("the changed level table passes the model's check");
    return encode(d);
  };

  for (const bool cut : {true, false}) {
    const char* label = cut ? "invalid behind a cut layer" : "invalid behind a one-tile layer";
    Descriptor first;
    if (level_table && cut) {
      AttentionShape shape;
      shape.out_w = 32;
      shape.tile_w = 8;
      first = session.stimulus.build_attention(shape);
    } else {
      first = session.build(cut ? tiled_layer(4, 4) : tiled_layer(1, 1));
    }
    const Descriptor urgent = session.build(tiled_layer(2, 1));
    unsigned code = 0;
    const DescriptorWords bad = bad_layer(&code);
    if (!descriptor_valid(session, first, label) || !descriptor_valid(session, urgent, label)) return;

    const unsigned bad_index = (session.client_model(0).tail() + 1) % session.client_model(0).entries();
    session.submit({encode(first), bad}, 0);
    if (cut) {
      const ByteRange span = output_span(session, first);
      if (!session.run_until_write_burst(span.low, span.high, 1)) return;
    } else if (!session.run_until_fetch(0, 1)) {
      return;
    }
    session.submit(urgent, 1);
    if (cut && !wait_preempted(session, 0)) return;
    if (!session.wait_idle()) return;
    session.check(label);
    expect_halt(session, 0, code, bad_index, 0, label);

    // repaired in memory, the descriptor runs after ERR_CLR
    LayerShape repair = tiled_layer(2, 2);
    session.place(bad_index, encode(session.build(repair)), 0);
    if (!clear_and_finish(session, 0, label)) return;
    for (unsigned client = 0; client < reg::kClients; ++client)
      session.write_client(client, reg::kIntStatus, reg::kIntDone);
  }
}

// Client 0 (normal) stores tile 1 when client 1 (high) rings; tile 2, emitted before the cut,
// takes a write error during the wait for idle.
void error_in_wait(TestContext& context) {
  Session session(context);
  session.start_clients(3, 3);
  session.client_control(false, true, true);
  const Descriptor victim = session.build(tiled_layer(4, 4));
  const Descriptor urgent = session.build(tiled_layer(2, 1));
  if (!descriptor_valid(session, victim, "victim") || !descriptor_valid(session, urgent, "urgent")) return;

  const ByteRange row = tile_row(victim, 2, 0);
  const ByteRange fault{row.low, row.low + 4};
  add_fault(session, 0, fault, true);
  uint64_t fault_cycle = 0;
  observe_bus(session, [&](const BusEvent& event) {
    if (event.kind == BusEvent::kWriteAddress && fault_cycle == 0 && event.address <= fault.low &&
        fault.low < event.address + 16ull * event.beats)
      fault_cycle = event.cycle;
  });
  const unsigned index = session.client_model(0).tail();
  session.submit(victim, 0);
  const ByteRange trigger = tile_row(victim, 1, 0);
  if (!session.run_until_write_burst(trigger.low, trigger.high, 1)) return;
  session.submit(urgent, 1);
  const uint64_t doorbell = session.doorbell_cycle(1);
  if (!session.wait_idle()) return;
  session.check("client 0 halted");
  expect_halt(session, 0, kErrAxiWrite, index, 0, "client 0 halted");
  const uint64_t fetch = session.fetches(1).empty() ? 0 : session.fetches(1).front().cycle;
  context.log.note("doorbell of client 1 in cycle %" PRIu64 ", faulty store in %" PRIu64 ", client 1 fetch in %" PRIu64,
                   doorbell, fault_cycle, fetch);
  if (!(doorbell < fault_cycle && fault_cycle < fetch))
    context.log.error("the faulty store was not issued during the wait for idle");

  clear_faults(session);
  clear_and_finish(session, 0, "layer run again from its first tile");
}

// One run of client 0's layer with a read error on an input pixel of its last tile, on a memory
// of fixed latency, so that every run with the same stimulus meets the error in the same cycle.
struct DoorbellScene {
  static constexpr unsigned kLatency = 60;

  explicit DoorbellScene(TestContext& context) : config(fixed_memory(kLatency)), session(context, &config) {
    session.start_clients(3, 3);
    session.client_control(false, true, true);
    victim = session.build(tiled_layer(2, 2));
    urgent = session.build(tiled_layer(2, 1));
    add_fault(session, 0, input_pixel(victim, victim.in_w - 1, victim.in_h - 1), false);
  }

  // the cycle in which the memory gives the error beat, with the doorbell's access phase in the
  // given cycle unless it is zero
  uint64_t run(uint64_t doorbell) {
    index = session.client_model(0).tail();
    session.submit(victim, 0);
    const uint64_t errors = session.tb.axi.statistics().read_error_beats;
    if (doorbell != 0) {
      const unsigned tail = session.prepare({encode(urgent)}, 1);
      session.doorbell_at(1, tail, doorbell);
    }
    if (!session.run_until([&] { return session.tb.axi.statistics().read_error_beats != errors; }, 400000,
                           "the error beat"))
      return 0;
    return session.tb.cycle();
  }

  AxiMemoryConfig config;
  Session session;
  Descriptor victim;
  Descriptor urgent;
  unsigned index = 0;
};

// Client 0 meets a read error in the cycle of client 1's doorbell, and in the cycles around it.
// A first run finds the error beat's cycle, and each later run, from reset with the same
// stimulus, puts the doorbell's access phase at one distance from it.
void error_at_doorbell(TestContext& context) {
  uint64_t error_cycle = 0;
  {
    DoorbellScene scene(context);
    error_cycle = scene.run(0);
    if (error_cycle == 0 || !scene.session.wait_idle()) return;
    scene.session.check("calibration");
    expect_halt(scene.session, 0, kErrAxiRead, scene.index, 0, "calibration");
  }
  context.log.note("the error beat is counted in cycle %" PRIu64, error_cycle);
  for (int offset = -3; offset <= 3; ++offset) {
    DoorbellScene scene(context);
    Session& session = scene.session;
    const uint64_t seen = scene.run(error_cycle + offset);
    if (seen == 0) return;
    char label[80];
    std::snprintf(label, sizeof label, "doorbell %+d cycles from the error", offset);
    if (!session.wait_idle()) return;
    context.log.note("%s: doorbell in cycle %" PRIu64 ", error beat in cycle %" PRIu64, label,
                     session.doorbell_cycle(1), seen);
    if (offset == 0 && (seen != error_cycle || session.doorbell_cycle(1) != error_cycle))
      context.log.error("%s: the doorbell and the error beat did not meet in one cycle", label);
    session.check(label);
    expect_halt(session, 0, kErrAxiRead, scene.index, 0, label);
    if (offset != 0) continue;
    clear_faults(session);
    if (!clear_and_finish(session, 0, "layer run again")) return;
  }
}

}  // namespace

KB_TEST(preempt_error_axi_read, "ci") { error_after_resume(context, false); }
KB_TEST(preempt_error_axi_write, "ci") { error_after_resume(context, true); }
KB_TEST(preempt_error_ecc_act, "ci") { ecc_while_preempted(context, Spad::Act); }
KB_TEST(preempt_error_ecc_wgt, "ci") { ecc_while_preempted(context, Spad::Wgt); }
KB_TEST(preempt_error_descriptor, "ci") {
  error_at_resume(context, AtResume::kDescriptorRead);
  invalid_behind(context, false);
}
KB_TEST(preempt_error_level_table, "ci") {
  error_at_resume(context, AtResume::kLevelTableRead);
  invalid_behind(context, true);
}
KB_TEST(preempt_error_codebook, "ci") { error_at_resume(context, AtResume::kCodebookRead); }
KB_TEST(preempt_error_roi_record, "ci") { error_at_resume(context, AtResume::kRoiRecord); }
KB_TEST(preempt_error_wait_idle, "ci") { error_in_wait(context); }
KB_TEST(client_error_doorbell, "ci") { error_at_doorbell(context); }
