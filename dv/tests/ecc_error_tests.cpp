#include <algorithm>
#include <cinttypes>
#include <string>

#include "common.h"
#include "ecc_upsets.h"

using namespace kb;

namespace {

bool valid(Session& session, const Descriptor& d, const char* label) {
  const ErrorCode code = validate(encode(d));
  if (code == kErrNone) return true;
  session.log.error("%s: test built an invalid descriptor (%s)", label, error_name(code));
  return false;
}

LayerShape small_layer() {
  LayerShape shape;
  shape.in_w = 9;
  shape.in_h = 6;
  shape.in_c = 24;
  shape.out_c = 40;
  shape.tile_w = 16;
  shape.tile_h = 8;
  return shape;
}

// the block halted on the word; ERR_CLR resumes at RING_HEAD, whose loads write it again
bool resume(Session& session, FaultPulses& baseline) {
  session.write(reg::kIntStatus, reg::kIntError);
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  if (!session.wait_idle()) return false;
  session.model.clear_undefined();
  bool good = session.check("resumed");
  return check_ecc(session, EccExpected{}, baseline, "resumed") && good;
}

// An uncorrectable word in the second layer of a ring of two. The second layer is fenced unless
// overlap is set; then the first is a larger layer whose weights are held back while the second
// layer's window loads, so the second layer reads the word right behind the first one's compute.
void double_upset(TestContext& context, Spad spad, bool overlap) {
  Session session(context);
  session.start(3);
  FaultPulses baseline = fault_pulses(session);
  const char* label = spad == Spad::Act ? "activation" : "weight";

  LayerShape first_shape = small_layer();
  // two weight chunks, so the walker reaches the second layer while the first waits for them
  if (overlap) {
    first_shape.in_c = 16;
    first_shape.out_c = 64;
    first_shape.in_w = 12;
  }
  LayerShape faulty_shape = small_layer();
  faulty_shape.fence = !overlap;
  const Descriptor first = session.build(first_shape);
  const Descriptor faulty = session.build(faulty_shape);
  if (!valid(session, first, label) || !valid(session, faulty, label)) return;

  WordTarget target;
  std::vector<ByteRange> held;
  if (spad == Spad::Act) {
    if (!certain_input_target(session, faulty, &target)) {
      context.log.error("no input word of the faulty layer is certainly read");
      return;
    }
    held = overlap ? weight_ranges(first) : weight_ranges(faulty);
  } else {
    target = first_weight_target(session, faulty);
    held = overlap ? weight_ranges(first) : input_ranges(faulty);
  }
  target.upsets = {draw_double(session.random, spad)};
  // without a fence the block records the error at the oldest descriptor not completed, which the
  // model learns from RING_HEAD once the block has halted
  if (!overlap) target.reader = (session.model.tail() + 1) % session.model.entries();
  std::vector<WordTarget> targets = {target};
  const unsigned watch = watch_output(session, faulty);
  if (!submit_with_upsets(session, {encode(first), encode(faulty)}, held, targets, overlap ? 3000 : 1200)) return;
  if (!overlap) {
    session.model.set_auto_run(true);
    session.model.run();
  }
  if (!session.wait_idle()) return;

  const unsigned head = session.tb.read(reg::kRingHead);
  if (overlap) {
    if (head != 0) context.log.error("RING_HEAD %u at the halt: the first layer had completed, no overlap", head);
    session.model.run((head + session.model.entries() - session.model.head()) % session.model.entries());
    const Upset& upset = targets.front().upsets.front();
    session.model.add_corrupt_read(head, ecc_location(targets.front().found, upset.codeword), upset.positions);
    session.model.set_auto_run(true);
    session.model.run();
  } else if (head != 1) {
    context.log.error("RING_HEAD %u at the halt, expected 1", head);
  }
  const uint32_t code = spad == Spad::Act ? kErrEccAct : kErrEccWgt;
  if (session.tb.read(reg::kErrCode) != code || session.tb.read(reg::kErrIndex) != head)
    context.log.error("ERR_CODE 0x%02x at ERR_INDEX %u, expected 0x%02x at RING_HEAD %u",
                      session.tb.read(reg::kErrCode), session.tb.read(reg::kErrIndex), code, head);
  session.check("halted");
  EccExpected expected;
  expected.status = spad == Spad::Act ? ecc::kStatusActUe : ecc::kStatusWgtUe;
  expected.ue_location = ecc_location(targets.front().found, targets.front().upsets.front().codeword).value();
  expected.uncorrectable_pulse = true;
  check_ecc(session, expected, baseline, "halted");
  expect_no_output(session, watch, "halted");
  if (!resume(session, baseline)) return;

  LayerShape next = small_layer();
  next.out_c = 20;
  run_layers(session, {next}, "next layer");
  check_ecc(session, EccExpected{}, baseline, "next layer");
}

}  // namespace

KB_TEST(ecc_double_act, "ci") { double_upset(context, Spad::Act, false); }
KB_TEST(ecc_double_wgt, "ci") { double_upset(context, Spad::Wgt, false); }
KB_TEST(ecc_double_no_fence, "ci") { double_upset(context, Spad::Act, true); }

namespace {

// a deformable layer on a 2 x 2 image whose every sample lies at (0.5, 0.5), so every sample
// reads the same four words in one cycle
Descriptor corner_layer(Session& session) {
  LayerShape shape;
  shape.mode = Opcode::kDeformable;
  shape.offset_src_mem = true;
  shape.in_w = 2;
  shape.in_h = 2;
  shape.in_c = 16;
  shape.out_c = 32;
  shape.tile_w = 2;
  shape.tile_h = 2;
  const Descriptor d = session.build(shape);
  for (unsigned oy = 0; oy < d.out_h; ++oy)
    for (unsigned ox = 0; ox < d.out_w; ++ox)
      for (unsigned tap = 0; tap < 9; ++tap) {
        const int py = static_cast<int>(oy * d.stride_h + (tap / 3) * d.dil_h) - static_cast<int>(d.pad_top);
        const int px = static_cast<int>(ox * d.stride_w + (tap % 3) * d.dil_w) - static_cast<int>(d.pad_left);
        const uint64_t at = d.ofs_base + uint64_t{ox} * d.ofs_pixel_stride + uint64_t{oy} * d.ofs_row_stride;
        const int16_t dy = static_cast<int16_t>(32 - 64 * py);
        const int16_t dx = static_cast<int16_t>(32 - 64 * px);
        const uint8_t bytes[4] = {static_cast<uint8_t>(dy), static_cast<uint8_t>(dy >> 8), static_cast<uint8_t>(dx),
                                  static_cast<uint8_t>(dx >> 8)};
        session.poke(at + 4 * tap, bytes, 4);
      }
  return d;
}

}  // namespace

// corrected codewords on three lanes, two of them in one word, and an uncorrectable one on the
// fourth, all found in one cycle
KB_TEST(ecc_ce_ue_lanes, "ci") {
  Session session(context);
  session.start(3);
  FaultPulses baseline = fault_pulses(session);
  const Descriptor d = corner_layer(session);
  if (!valid(session, d, "corner layer")) return;

  std::vector<WordTarget> targets;
  for (unsigned corner = 0; corner < 4; ++corner) {
    targets.push_back(input_target(session, d, corner & 1, corner >> 1, 0));
    targets.back().reader = session.model.tail();
  }
  Random& random = session.random;
  targets[0].upsets = {{1, {random.below(64)}}};
  targets[1].upsets = {{0, {random.below(64)}}, {1, {64 + random.below(8)}}};
  targets[2].upsets = {draw_double(random, Spad::Act)};
  targets[3].upsets = {{0, {64 + random.below(8)}}};
  const unsigned watch = watch_output(session, d);
  FaultRecorder faults(session);
  if (!submit_with_upsets(session, {encode(d)}, weight_ranges(d), targets)) return;
  session.model.set_auto_run(true);
  session.model.run();
  if (!session.wait_idle()) return;
  session.check("halted");

  // a free location takes the lowest bank, then the lowest codeword, of its kind
  EccExpected expected;
  expected.status = ecc::kStatusActCe | ecc::kStatusActUe;
  uint32_t lowest = ~0u;
  for (const unsigned index : {0u, 1u, 3u})
    for (const Upset& upset : targets[index].upsets) {
      const uint32_t location = ecc_location(targets[index].found, upset.codeword).value();
      if ((location & ~ecc::kLocValid) < (lowest & ~ecc::kLocValid)) lowest = location;
    }
  expected.ce_location = lowest;
  expected.ue_location = ecc_location(targets[2].found, targets[2].upsets.front().codeword).value();
  expected.act_count_min = 4;
  expected.corrected_pulse = true;
  expected.uncorrectable_pulse = true;
  const bool one_cycle = !faults.corrected().empty() && !faults.uncorrectable().empty() &&
                         faults.corrected().front() == faults.uncorrectable().front();
  if (!one_cycle)
    context.log.error("the first cycles of ecc_ce_o and ecc_ue_o differ (%" PRIu64 " and %" PRIu64 ")",
                      faults.corrected().empty() ? 0 : faults.corrected().front(),
                      faults.uncorrectable().empty() ? 0 : faults.uncorrectable().front());
  if (session.tb.read(reg::kErrCode) != kErrEccAct) context.log.error("ERR_CODE is not 0x23");
  if (check_ecc(session, expected, baseline, "four lanes") && one_cycle) cover_reports(expected.status, true, false);
  expect_no_output(session, watch, "four lanes");
  resume(session, baseline);
}

namespace {

// a 3 x 3 layer in one tile on one input group, so every pass reads the word of every inner pixel
// and the sample queue holds reads of it whenever the layer computes
LayerShape pass_layer(unsigned out_c) {
  LayerShape shape;
  shape.in_w = 8;
  shape.in_h = 8;
  shape.in_c = 16;
  shape.out_c = out_c;
  shape.tile_w = 8;
  shape.tile_h = 8;
  return shape;
}

constexpr uint32_t kFirstTileSteps = 9 * 8 * 64;

// an uncorrectable word read only by a drain: reported, and the model told so, with no code of its own
bool drain_report(Session& session, FaultPulses& baseline, const WordTarget& target, const char* label) {
  const EccLocation location = ecc_location(target.found, target.upsets.front().codeword);
  if (!(session.tb.read(reg::kEccStatus) & ecc::kStatusActUe)) {
    session.log.error("%s: the drain read no corrupted word, so the test did not reach its case", label);
    return false;
  }
  session.model.report_ecc_read(location, EccOutcome::kUncorrectable);
  bool good = session.check(label);
  EccExpected expected;
  expected.status = ecc::kStatusActUe;
  expected.ue_location = location.value();
  expected.uncorrectable_pulse = true;
  expected.drain = true;
  return check_ecc(session, expected, baseline, label) && good;
}

// An AXI error on the parameters of a layer, answered delay cycles after their read while the
// first tile computes, with a double-bit upset placed in an input word once the drain has started.
// 1 when the drain read the word and it was reported as such a read, 0 when no drain read reached
// it, -1 on a failed check.
int activation_error(Session& session, FaultPulses& baseline, unsigned delay) {
  const Descriptor failing = session.build(pass_layer(256));
  if (!valid(session, failing, "error layer")) return -1;
  const uint64_t low = failing.par_base;
  session.tb.axi.add_error_range(low, low + 16, true, false, kAxiSlverr);
  session.tb.axi.add_delay_range(low, low + 16, delay);
  session.model.add_error_range(low, low + 16, true, false);
  const unsigned error_counter = session.tb.axi.count_reads(low, low + 16);
  const uint32_t steps_before = session.tb.read(reg::kPerfMac);
  session.submit(failing);
  if (!session.tb.wait_until([&] { return session.tb.axi.read_counter(error_counter).beats > 0; }, 200000,
                             "the failing response"))
    return -1;
  session.tb.step(3);
  WordTarget centre = input_target(session, failing, 4, 4, 0);
  centre.upsets = {draw_double(session.random, Spad::Act)};
  if (!locate(session, centre)) return -1;
  place_upset(session, centre.found, centre.upsets.front().codeword, centre.upsets.front().positions);
  const uint32_t steps = session.tb.read(reg::kPerfMac) - steps_before;
  if (!session.wait_idle()) return -1;
  if (session.tb.read(reg::kErrCode) != kErrAxiRead) {
    session.log.error("ERR_CODE 0x%02x after the AXI error drain, expected 0x20", session.tb.read(reg::kErrCode));
    return -1;
  }
  int outcome = 0;
  if (!(session.tb.read(reg::kEccStatus) & ecc::kStatusActUe)) {
    bool good = session.check("error drain");
    good = check_ecc(session, EccExpected{}, baseline, "error drain") && good;
    if (!good) return -1;
  } else {
    if (steps == 0 || steps >= kFirstTileSteps) {
      session.log.error("the failing response came outside the first tile's compute (PERF_MAC %u)", steps);
      return -1;
    }
    if (!drain_report(session, baseline, centre, "error drain")) return -1;
    outcome = 1;
  }
  session.tb.axi.clear_error_ranges();
  session.tb.axi.clear_delay_ranges();
  session.model.clear_error_ranges();
  return resume(session, baseline) ? outcome : -1;
}

}  // namespace

// an abort and an AXI error whose drains read an uncorrectable word, then a new ring
KB_TEST(ecc_drain_reads, "ci") {
  Session session(context);
  session.start(3);
  FaultPulses baseline = fault_pulses(session);

  // abort in mid-layer, the word flipped from the second cycle of the drain on
  const Descriptor aborted = session.build(pass_layer(256));
  if (!valid(session, aborted, "abort layer")) return;
  session.model.set_auto_run(false);
  session.submit(aborted);
  if (!session.tb.wait_until([&] { return session.tb.read(reg::kPerfMac) >= 1200; }, 200000, "a part of the layer"))
    return;
  WordTarget word = input_target(session, aborted, 4, 4, 0);
  word.upsets = {draw_double(session.random, Spad::Act)};
  const uint64_t ticket = session.tb.issue_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  if (!session.tb.wait_until([&] { return session.tb.apb_done(ticket); }, 50, "the abort write")) return;
  session.allow_refetch();
  session.tb.step(1);
  if (!locate(session, word)) return;
  place_upset(session, word.found, word.upsets.front().codeword, word.upsets.front().positions);
  if (!session.wait_idle()) return;
  const unsigned head = session.tb.read(reg::kRingHead);
  session.model.run((head + session.model.entries() - session.model.head()) % session.model.entries());
  session.model.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.model.set_auto_run(true);
  if (!drain_report(session, baseline, word, "abort drain")) return;
  session.write(reg::kIntStatus, reg::kIntAborted);
  session.tb.step(2000);
  session.check("idle after the abort");

  // An AXI error on the parameters, which only the post-processor waits for, answered while the
  // first tile computes. The response is tried at several delays until a drain read reaches the
  // corrupted word, because the point of the compute that the drain meets follows the load order.
  int outcome = 0;
  for (const unsigned delay : {1500u, 1300u, 1700u, 1100u, 1900u, 900u, 2100u, 700u}) {
    outcome = activation_error(session, baseline, delay);
    if (outcome != 0) break;
    context.log.note("failing response %u cycles late: the drain read no corrupted word", delay);
  }
  if (outcome < 0) return;
  if (outcome == 0) {
    context.log.error("error drain: no drain read the corrupted word, so the test did not reach its case");
    return;
  }

  // a new ring runs, and nothing of the drains halts it
  session.write(reg::kCtrl, 0);
  const uint64_t base = session.allocate(kDescriptorBytes * 8, 128, 0, "descriptor ring");
  session.setup_ring(base, 3);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  run_layers(session, {small_layer(), small_layer()}, "new ring");
  check_ecc(session, EccExpected{}, baseline, "new ring");
}

namespace {

// the blocks of one output group of pass_layer, 3 x 3 taps of one input group, from word 0 of a bank
constexpr unsigned kChunkWords = 9 * 16;
constexpr unsigned kPassSteps = 64;

// The same two bits in every loaded chunk word of both banks, so that whichever row the feeder
// reads next is uncorrectable. Placed after the drain has started, they reach drain reads only.
bool corrupt_chunks(Session& session, const Upset& upset) {
  for (const SpadWord& where : spad_words(Spad::Wgt, 0, kChunkWords))
    if (!place_upset(session, where, upset.codeword, upset.positions)) return false;
  return true;
}

// 1 when the drain read a flipped weight word and it was reported as such a read, 0 when no
// flipped word was read, -1 on a failed check
int weight_drain_report(Session& session, FaultPulses& baseline, const Upset& upset, const char* label) {
  if (!(session.tb.read(reg::kEccStatus) & ecc::kStatusWgtUe)) {
    bool good = session.check(label);
    good = check_ecc(session, EccExpected{}, baseline, label) && good;
    return good ? 0 : -1;
  }
  const uint32_t location = session.tb.read(reg::kEccUeLoc);
  const EccLocation read = {EccMemory::kWeight, (location >> ecc::kLocBankShift) & 7, location & ecc::kLocWordMask,
                            (location >> ecc::kLocCodewordShift) & 3};
  if (read.value() != location || read.bank > 1 || read.word >= kChunkWords || read.codeword != upset.codeword) {
    session.log.error("%s: ECC_UE_LOC 0x%08x is none of the flipped weight words (codeword %u)", label, location,
                      upset.codeword);
    return -1;
  }
  session.model.report_ecc_read(read, EccOutcome::kUncorrectable);
  bool good = session.check(label);
  EccExpected expected;
  expected.status = ecc::kStatusWgtUe;
  expected.ue_location = location;
  expected.uncorrectable_pulse = true;
  expected.drain = true;
  good = check_ecc(session, expected, baseline, label) && good;
  return good ? 1 : -1;
}

// an abort just after a pass start, so that the feeder reads the next block in the drain
int weight_abort(Session& session, FaultPulses& baseline, int phase) {
  const Descriptor d = session.build(pass_layer(256));
  if (!valid(session, d, "abort layer")) return -1;
  const uint32_t aim = session.tb.read(reg::kPerfMac) + 20 * kPassSteps + phase;
  session.model.set_auto_run(false);
  session.submit(d);
  if (!session.tb.wait_until([&] { return session.tb.read(reg::kPerfMac) >= aim; }, 200000, "a part of the layer"))
    return -1;
  const Upset upset = draw_double(session.random, Spad::Wgt);
  const uint64_t ticket = session.tb.issue_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  if (!session.tb.wait_until([&] { return session.tb.apb_done(ticket); }, 50, "the abort write")) return -1;
  session.allow_refetch();
  session.tb.step(1);
  if (!corrupt_chunks(session, upset)) return -1;
  if (!session.wait_idle()) return -1;
  const unsigned head = session.tb.read(reg::kRingHead);
  session.model.run((head + session.model.entries() - session.model.head()) % session.model.entries());
  session.model.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.model.set_auto_run(true);
  const int outcome = weight_drain_report(session, baseline, upset, "weight abort drain");
  if (outcome < 0) return outcome;
  session.write(reg::kIntStatus, reg::kIntAborted);
  session.tb.step(2000);
  return session.check("idle after the abort") ? outcome : -1;
}

// SLVERR on the first parameters, returned while the layer computes, then ERR_CLR reruns it
int weight_error(Session& session, FaultPulses& baseline, unsigned delay) {
  const Descriptor d = session.build(pass_layer(256));
  if (!valid(session, d, "error layer")) return -1;
  const uint64_t low = d.par_base;
  session.tb.axi.add_error_range(low, low + 16, true, false, kAxiSlverr);
  session.tb.axi.add_delay_range(low, low + 16, delay);
  session.model.add_error_range(low, low + 16, true, false);
  const unsigned error_counter = session.tb.axi.count_reads(low, low + 16);
  session.submit(d);
  if (!session.tb.wait_until([&] { return session.tb.axi.read_counter(error_counter).beats > 0; }, 200000,
                             "the failing response"))
    return -1;
  session.tb.step(3);
  const Upset upset = draw_double(session.random, Spad::Wgt);
  if (!corrupt_chunks(session, upset)) return -1;
  if (!session.wait_idle()) return -1;
  if (session.tb.read(reg::kErrCode) != kErrAxiRead) {
    session.log.error("ERR_CODE 0x%02x after the AXI error drain, expected 0x20", session.tb.read(reg::kErrCode));
    return -1;
  }
  const int outcome = weight_drain_report(session, baseline, upset, "weight error drain");
  if (outcome < 0) return outcome;
  session.tb.axi.clear_error_ranges();
  session.tb.axi.clear_delay_ranges();
  session.model.clear_error_ranges();
  return resume(session, baseline) ? outcome : -1;
}

}  // namespace

// An abort and an AXI error whose drains read uncorrectable weight words, then a new ring. The
// feeder reads a block in the 16 cycles after the pass start that claims the one before, so each
// drain is tried at several points of a 64-step pass until one reads a flipped word.
KB_TEST(ecc_drain_reads_wgt, "ci") {
  Session session(context);
  session.start(3);
  FaultPulses baseline = fault_pulses(session);

  int outcome = 0;
  for (const int phase : {-12, -6, 0, 6, -18, 12, 24, 40}) {
    outcome = weight_abort(session, baseline, phase);
    if (outcome != 0) break;
    context.log.note("abort at step phase %d: the drain read no flipped weight word", phase);
  }
  if (outcome < 0) return;
  if (outcome == 0) {
    context.log.error("no abort drain read a flipped weight word, so the test did not reach its case");
    return;
  }

  outcome = 0;
  for (unsigned attempt = 0; attempt < 8 && outcome == 0; ++attempt) {
    const unsigned delay = 1500 + 13 * attempt;
    outcome = weight_error(session, baseline, delay);
    if (outcome == 0) context.log.note("failing response %u cycles late: the drain read no flipped weight word", delay);
  }
  if (outcome < 0) return;
  if (outcome == 0) {
    context.log.error("no AXI error drain read a flipped weight word, so the test did not reach its case");
    return;
  }

  // a new ring runs, and nothing of the drains halts it
  session.write(reg::kCtrl, 0);
  const uint64_t base = session.allocate(kDescriptorBytes * 8, 128, 0, "descriptor ring");
  session.setup_ring(base, 3);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  run_layers(session, {small_layer(), small_layer()}, "new ring");
  check_ecc(session, EccExpected{}, baseline, "new ring");
}

// one weight word with a corrected codeword and an uncorrectable one, read by the feeder in one cycle
KB_TEST(ecc_ce_ue_wgt, "ci") {
  Session session(context);
  session.start(3);
  FaultPulses baseline = fault_pulses(session);
  const Descriptor d = session.build(small_layer());
  if (!valid(session, d, "layer")) return;

  WordTarget target = first_weight_target(session, d);
  const Upset single = draw_single(session.random, Spad::Wgt, session.random.below(2) != 0);
  Upset twice = draw_double(session.random, Spad::Wgt);
  twice.codeword = (single.codeword + 1 + session.random.below(kWgtCodewords - 1)) % kWgtCodewords;
  target.upsets = {single, twice};
  target.reader = session.model.tail();
  std::vector<WordTarget> targets = {target};
  const unsigned watch = watch_output(session, d);
  if (!submit_with_upsets(session, {encode(d)}, input_ranges(d), targets)) return;
  session.model.set_auto_run(true);
  session.model.run();
  if (!session.wait_idle()) return;

  if (session.tb.read(reg::kErrCode) != kErrEccWgt)
    context.log.error("ERR_CODE 0x%02x, expected 0x24", session.tb.read(reg::kErrCode));
  session.check("halted");
  EccExpected expected;
  expected.status = ecc::kStatusWgtCe | ecc::kStatusWgtUe;
  expected.ce_location = ecc_location(targets.front().found, single.codeword).value();
  expected.ue_location = ecc_location(targets.front().found, twice.codeword).value();
  expected.wgt_count_min = 1;
  expected.corrected_pulse = true;
  expected.uncorrectable_pulse = true;
  check_ecc(session, expected, baseline, "halted");
  expect_no_output(session, watch, "halted");
  resume(session, baseline);
}

namespace {

// one run of the layer; aim is the failing response's cycle less the cycle of ecc_ue_o,
// plus 2, or kRehearsal for a run without the AXI error
struct SameCycleRun {
  bool good = false;
  uint64_t uncorrectable_cycle = 0;
  uint64_t response_cycle = 0;
  uint64_t burst_address = 0;
  uint64_t burst_accept = 0;
  uint32_t code = 0;
  // the failing response's cycle less that of ecc_ue_o, and whether it missed the aim
  int64_t offset = 0;
  bool missed = false;
};

constexpr int kRehearsal = 1000;
constexpr unsigned kFixedLatency = 200;

SameCycleRun same_cycle_run(TestContext& context, int aim, int correction, const SameCycleRun& rehearsal) {
  SameCycleRun result;
  AxiMemoryConfig memory;
  memory.fixed = true;
  memory.fixed_latency = kFixedLatency;
  Session session(context, &memory);
  session.start(3);
  FaultPulses baseline = fault_pulses(session);
  const Descriptor d = session.build(pass_layer(64));
  if (!valid(session, d, "same-cycle layer")) return result;
  // the rehearsal finds the burst of the first parameters, which the compute does not wait for,
  // and the cycle of ecc_ue_o
  const uint64_t parameters = d.par_base;
  unsigned error_counter = 0;
  if (aim != kRehearsal) {
    const uint64_t low = rehearsal.burst_address & ~uint64_t{15};
    if (!Layer(d, session.expected).reads(low, low + 16))
      context.log.error("the first beat of the burst is not certainly read by the layer");
    // the handshake of the first beat is counted in the step after the one its latency names
    const int64_t delay = static_cast<int64_t>(rehearsal.uncorrectable_cycle) - 2 + aim + correction -
                          static_cast<int64_t>(rehearsal.burst_accept) - kFixedLatency - 1;
    if (delay < 0) {
      context.log.error("the burst is accepted too late to aim its response (delay %" PRId64 ")", delay);
      return result;
    }
    session.tb.axi.add_error_range(low, low + 16, true, false, kAxiSlverr);
    session.tb.axi.add_delay_range(low, low + 16, static_cast<unsigned>(delay));
    session.model.add_error_range(low, low + 16, true, false);
    error_counter = session.tb.axi.count_reads(low, low + 16);
  }
  WordTarget centre = input_target(session, d, 4, 4, 0);
  centre.upsets = {{1, {3, 66}}};
  centre.reader = session.model.tail();
  std::vector<WordTarget> targets = {centre};
  session.tb.axi.clear_read_requests();
  if (!submit_with_upsets(session, {encode(d)}, weight_ranges(d), targets)) return result;
  session.model.set_auto_run(true);
  session.model.run();

  // cycle by cycle until both are seen
  const uint64_t start = session.tb.cycle();
  const uint64_t ue_before = session.tb.ecc_ue_cycles();
  while (session.tb.cycle() - start < 100000 && !session.tb.halted()) {
    session.tb.step(1);
    if (result.uncorrectable_cycle == 0 && session.tb.ecc_ue_cycles() != ue_before)
      result.uncorrectable_cycle = session.tb.cycle();
    if (aim != kRehearsal && result.response_cycle == 0 && session.tb.axi.read_counter(error_counter).beats != 0)
      result.response_cycle = session.tb.cycle();
    if (result.uncorrectable_cycle != 0 && (aim == kRehearsal || result.response_cycle != 0)) break;
  }
  if (result.uncorrectable_cycle == 0) {
    context.log.error("ecc_ue_o never rose");
    return result;
  }
  if (!session.wait_idle()) return result;
  if (aim == kRehearsal) {
    for (const AxiReadRequest& request : session.tb.axi.read_requests())
      if (request.address <= parameters && parameters < request.address + 16ull * (request.length + 1)) {
        result.burst_address = request.address;
        result.burst_accept = request.accept_cycle;
      }
    if (result.burst_address == 0) context.log.error("the rehearsal saw no read of the parameters");
    result.good = result.burst_address != 0 && session.check("rehearsal");
    return result;
  }

  result.code = session.tb.read(reg::kErrCode);
  result.offset = static_cast<int64_t>(result.response_cycle) - static_cast<int64_t>(result.uncorrectable_cycle);
  context.log.note("aim %d: failing response in cycle %" PRIu64 ", ecc_ue_o in cycle %" PRIu64 " (rehearsal %" PRIu64
                   "), ERR_CODE 0x%02x",
                   aim, result.response_cycle, result.uncorrectable_cycle, rehearsal.uncorrectable_cycle, result.code);
  if (result.uncorrectable_cycle != rehearsal.uncorrectable_cycle) {
    context.log.error("aim %d: ecc_ue_o rose in another cycle than in the rehearsal, the test did not reach its case",
                      aim);
    return result;
  }
  if (result.offset != aim - 2) {
    result.missed = true;
    return result;
  }

  // the error that starts the drain gives the code, and the AXI error wins in one cycle
  const uint32_t expected_code = aim <= 0 ? uint32_t{kErrAxiRead} : uint32_t{kErrEccAct};
  if (result.code != expected_code)
    context.log.error("aim %d: ERR_CODE 0x%02x, expected 0x%02x", aim, result.code, expected_code);
  session.check("one drain");
  EccExpected expected;
  expected.status = ecc::kStatusActUe;
  expected.ue_location = ecc_location(targets.front().found, 1).value();
  expected.uncorrectable_pulse = true;
  check_ecc(session, expected, baseline, "one drain");

  result.good = !context.log.failed();
  if (aim != 0) return result;
  session.tb.axi.clear_error_ranges();
  session.tb.axi.clear_delay_ranges();
  session.model.clear_error_ranges();
  result.good = resume(session, baseline) && result.good;
  return result;
}

}  // namespace

// The failing AXI response is aimed two cycles before ecc_ue_o, so that both errors would start
// the drain in one cycle, and one cycle either side. With the memory's fixed latency a rehearsal
// without the AXI error gives both cycles, and each run confirms them at the ports.
KB_TEST(ecc_ue_axi_same_cycle, "ci") {
  const SameCycleRun rehearsal = same_cycle_run(context, kRehearsal, 0, SameCycleRun{});
  if (!rehearsal.good) return;
  // the first run corrects the aim once, for the cycle in which the memory counts the handshake
  int correction = 0;
  for (const int aim : {0, -1, 1}) {
    SameCycleRun run = same_cycle_run(context, aim, correction, rehearsal);
    if (run.missed && aim == 0) {
      correction = static_cast<int>(aim - 2 - run.offset);
      context.log.note("aim corrected by %d cycles", correction);
      run = same_cycle_run(context, aim, correction, rehearsal);
    }
    if (run.missed)
      context.log.error("aim %d: the failing response came %" PRId64
                        " cycles from ecc_ue_o, the test did not reach its case",
                        aim, run.offset);
    if (!run.good) return;
  }
}

namespace {

// Two output groups, so the second group's chunk loads into the other weight bank while the
// first group waits for the end of its own chunk. The first weight word that the DMA writes takes
// a double-bit injection, and the first group's compute reads it.
LayerShape two_group_layer() {
  LayerShape shape;
  shape.in_w = 5;
  shape.in_h = 3;
  shape.in_c = 32;
  shape.out_c = 35;
  shape.in_layout = Layout::kInterleaved;
  shape.tile_w = 5;
  shape.tile_h = 3;
  shape.placement = Placement::kPacked;
  return shape;
}

constexpr unsigned kChunkLatency = 40;
constexpr unsigned kChunkHold = 1500;

struct ChunkRun {
  bool stopped = false;
  // first cycle of ecc_ue_o, which is the first cycle of the drain
  uint64_t drain_start = 0;
  // last beats of the second group's chunk and of the burst that ends the first group's chunk
  uint64_t second_last_beat = 0;
  uint64_t first_last_beat = 0;
  unsigned first_tail_beats = 0;
  int64_t offset() const { return static_cast<int64_t>(drain_start) - static_cast<int64_t>(second_last_beat); }
};

// One run of the layer with the burst that ends the first chunk delayed, and with it the first
// group's compute and the drain. Every run checks the outcome of the uncorrectable read.
ChunkRun chunk_run(TestContext& context, unsigned delay, const char* label) {
  ChunkRun run;
  AxiMemoryConfig memory;
  memory.fixed = true;
  memory.fixed_latency = kChunkLatency;
  Session session(context, &memory);
  session.start(3);
  FaultPulses baseline = fault_pulses(session);
  const Descriptor d = session.build(two_group_layer());
  if (!valid(session, d, label)) return run;
  const uint64_t chunk = uint64_t{kWeightBlockBytes} * d.input_blocks() * d.taps();
  const uint64_t first_tail = d.wgt_base + chunk - 16;
  session.tb.axi.add_delay_range(first_tail, first_tail + 16, delay);

  const unsigned index = session.model.tail();
  const unsigned watch = watch_output(session, d);
  const uint32_t inject = ecc::inject_value(EccMemory::kWeight, 3, 12, true, 50);
  session.write(reg::kEccInject, inject);
  FaultRecorder faults(session);
  session.tb.trace_bus(true);
  session.tb.axi.clear_read_requests();
  session.submit(d);
  const bool idle = session.wait_idle();

  run.stopped = session.tb.halted();
  if (!faults.uncorrectable().empty()) run.drain_start = faults.uncorrectable().front();
  run.second_last_beat = last_read_beat(session, d.wgt_base + chunk, d.wgt_base + 2 * chunk);
  run.first_last_beat = last_read_beat(session, first_tail, first_tail + 16, &run.first_tail_beats);
  context.log.note("%s: ecc_ue_o in cycle %" PRIu64 ", last beat of the second chunk in cycle %" PRIu64
                   " (offset %" PRId64 "), of the first in cycle %" PRIu64 "%s",
                   label, run.drain_start, run.second_last_beat, run.offset(), run.first_last_beat,
                   run.stopped ? ", stopped by an RTL assertion" : "");
  if (!idle) return run;
  if (run.drain_start == 0) {
    context.log.error("%s: ecc_ue_o never rose", label);
    return run;
  }

  // no request later than two cycles after ecc_ue_o, code 0x24 at the layer, halted, and nothing
  // of the tile stored
  expect_no_read_after(session, run.drain_start, "ecc_ue_o", label);
  const uint32_t code = session.tb.read(reg::kErrCode);
  const uint32_t error_index = session.tb.read(reg::kErrIndex);
  const uint32_t status = session.tb.read(reg::kStatus);
  const uint32_t interrupts = session.tb.read(reg::kIntStatus);
  if (code != kErrEccWgt || error_index != index || !(status & reg::kStatusHalted) || !(interrupts & reg::kIntError))
    context.log.error("%s: ERR_CODE 0x%02x at ERR_INDEX %u, STATUS 0x%x, INT_STATUS 0x%x; expected 0x24 at %u with "
                      "HALTED and ERROR",
                      label, code, error_index, status, interrupts, index);
  if (!confirm_injection(session, inject)) return run;
  session.check(label);
  EccExpected expected;
  expected.status = ecc::kStatusWgtUe;
  expected.ue_location = session.tb.read(reg::kEccInjectLoc);
  expected.uncorrectable_pulse = true;
  check_ecc(session, expected, baseline, label);
  expect_no_output(session, watch, label);
  resume(session, baseline);
  return run;
}

}  // namespace

// The uncorrectable read starts the drain from three cycles before to ten after the last beat of
// the second group's chunk. A run with the end of the first chunk held long, so that the second
// chunk loads in the meantime, gives the cycles. A shorter delay then moves the drain one cycle
// at a time, because with a fixed latency the older burst takes the read channel from the second
// chunk as soon as it is due. The drain cannot start later than that unless the held burst comes
// after the whole second chunk.
KB_TEST(ecc_ue_load_done, "ci") {
  const ChunkRun reference = chunk_run(context, kChunkHold, "first chunk held");
  if (reference.stopped || reference.drain_start == 0 || reference.second_last_beat == 0 ||
      reference.first_last_beat <= reference.second_last_beat) {
    context.log.error("the second chunk did not load while the first was held, so there are no cycles to aim at");
    return;
  }
  const int64_t base = static_cast<int64_t>(kChunkHold + reference.second_last_beat + reference.first_tail_beats) -
                       static_cast<int64_t>(reference.drain_start);
  int64_t correction = 0;
  unsigned points = 0;
  unsigned stopped = 0;
  for (int target = -3; target <= 10; ++target) {
    const int64_t delay = base + target + correction;
    if (delay <= 0) {
      context.log.error("offset %d needs a delay of %" PRId64 " cycles", target, delay);
      continue;
    }
    const std::string label = "offset " + std::to_string(target);
    ChunkRun run = chunk_run(context, static_cast<unsigned>(delay), label.c_str());
    if (points == 0 && !run.stopped && run.drain_start != 0 && run.offset() != target) {
      correction = target - run.offset();
      context.log.note("delay corrected by %" PRId64 " cycles", correction);
      run = chunk_run(context, static_cast<unsigned>(delay + correction), label.c_str());
    }
    ++points;
    stopped += run.stopped;
    if (run.drain_start != 0 && run.offset() != target)
      context.log.error("%s: the drain started %" PRId64 " cycles from the last beat, the point was missed",
                        label.c_str(), run.offset());
  }
  context.log.note("%u of %u points stopped by an RTL assertion", stopped, points);
}
