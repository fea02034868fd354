#include <algorithm>
#include <cinttypes>
#include <map>

#include "common.h"
#include "ecc_support.h"

using namespace kb;

namespace {

// a 3x3 layer without padding, so that every loaded input word is read, in one tile
LayerShape plain_layer() {
  LayerShape shape;
  shape.in_w = 8;
  shape.in_h = 8;
  shape.in_c = 16;
  shape.out_c = 32;
  shape.pad_top = 0;
  shape.pad_left = 0;
  shape.tile_w = 6;
  shape.tile_h = 6;
  return shape;
}

uint64_t out_of_reset(const Session& session) { return session.tb.release_cycle() + 2; }

// polls STATUS until ECC_INIT clears and returns the setup cycle of the last read that showed it
// set
uint64_t wait_init_done(Session& session) {
  uint64_t last_set = 0;
  for (unsigned polls = 0; polls < 2000 && !session.tb.halted(); ++polls) {
    const uint64_t setup = session.tb.cycle();
    if (!(session.read(reg::kStatus) & reg::kStatusEccInit)) return last_set;
    last_set = setup;
  }
  session.log.error("STATUS.ECC_INIT still set %" PRIu64 " cycles after reset",
                    session.tb.cycle() - out_of_reset(session));
  return last_set;
}

// every word of both scratchpads holds zero data and zero check bits
void expect_zero_scratchpads(Session& session, const char* label) {
  unsigned wrong = 0;
  unsigned words = 0;
  SpadWord first;
  for (Spad spad : {Spad::Act, Spad::Wgt}) {
    const unsigned banks = spad == Spad::Act ? kActBanks : kWgtBanks;
    const unsigned depth = spad == Spad::Act ? kActBankWords : kWgtBankWords;
    for (unsigned bank = 0; bank < banks; ++bank)
      for (unsigned word = 0; word < depth; ++word) {
        SpadContents contents;
        const SpadWord where{spad, bank, word};
        if (!peek_word(where, contents)) {
          session.log.error("%s: scratchpad word cannot be read (bank %u word %u)", label, bank, word);
          return;
        }
        ++words;
        bool zero = true;
        for (unsigned byte = 0; byte < spad_word_bytes(spad); ++byte) zero = zero && contents.data[byte] == 0;
        for (unsigned codeword = 0; codeword < spad_codewords(spad); ++codeword)
          zero = zero && contents.check[codeword] == 0;
        if (!zero && wrong++ == 0) first = where;
      }
  }
  if (wrong != 0)
    session.log.error("%s: %u of %u scratchpad words are not the zero codeword, the first %s bank %u word %u", label,
                      wrong, words, first.spad == Spad::Act ? "activation" : "weight", first.bank, first.word);
  else
    session.log.note("%s: all %u scratchpad words hold the zero codeword", label, words);
}

// one watch over the bytes a layer writes
unsigned watch_output(Session& session, const Descriptor& d) {
  const Layer layer(d, session.expected);
  uint64_t low = ~uint64_t{0};
  uint64_t high = 0;
  for (const ByteRange& range : layer.output_ranges()) {
    low = std::min(low, range.low);
    high = std::max(high, range.high);
  }
  return session.tb.axi.watch_writes(low, high);
}

void expect_no_output(Session& session, unsigned watch, const char* label) {
  const AxiWriteWatch& seen = session.tb.axi.write_watch(watch);
  if (seen.bytes != 0)
    session.log.error("%s: %" PRIu64 " bytes of the layer's output written with their strobes on, the first at "
                      "0x%010" PRIx64 " in cycle %" PRIu64,
                      label, seen.bytes, seen.first_address, seen.first_cycle);
}

bool run_one(Session& session, const Descriptor& d) {
  session.submit(d);
  return session.wait_idle();
}

void clear_halt(Session& session) {
  session.write(reg::kIntStatus, reg::kIntAll);
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
}

}  // namespace

// the code itself: every single flip corrected where it is, every double flip flagged and passed
// as read; no RTL
KB_TEST(ecc_model_code, "ci") {
  Log& log = context.log;
  uint8_t columns[kEccCodeBits];
  unsigned weight_three = 0;
  for (unsigned position = 0; position < kEccCodeBits; ++position) {
    columns[position] = ecc_column(position);
    const unsigned weight = static_cast<unsigned>(__builtin_popcount(columns[position]));
    if (position < kEccDataBits && weight != 3 && weight != 5) log.error("column %u has weight %u", position, weight);
    if (position >= kEccDataBits && columns[position] != 1u << (position - kEccDataBits))
      log.error("check column %u is 0x%02x", position, columns[position]);
    weight_three += position < kEccDataBits && weight == 3;
    for (unsigned other = 0; other < position; ++other)
      if (columns[other] == columns[position]) log.error("columns %u and %u are equal", other, position);
  }
  if (weight_three != 56) log.error("%u data columns of weight 3, expected 56", weight_three);
  for (unsigned row = 0; row < kEccCheckBits; ++row)
    if (__builtin_popcountll(kEccCheckRows[row]) != 26) log.error("row %u does not have 26 ones", row);
  if (ecc_encode(0) != 0) log.error("the zero word does not encode to zero check bits");

  Random random(context.options.seed);
  unsigned wrong = 0;
  for (unsigned trial = 0; trial < 48; ++trial) {
    const uint64_t data = trial == 0 ? 0 : trial == 1 ? ~uint64_t{0} : random.next();
    const uint8_t check = ecc_encode(data);
    if (ecc_decode(data, check).outcome != EccOutcome::kNone) ++wrong;
    auto flip = [&](uint64_t& flipped_data, uint8_t& flipped_check, unsigned position) {
      if (position < kEccDataBits)
        flipped_data ^= uint64_t{1} << position;
      else
        flipped_check ^= static_cast<uint8_t>(1u << (position - kEccDataBits));
    };
    for (unsigned first = 0; first < kEccCodeBits; ++first) {
      uint64_t single_data = data;
      uint8_t single_check = check;
      flip(single_data, single_check, first);
      const EccDecoded single = ecc_decode(single_data, single_check);
      if (single.outcome != EccOutcome::kCorrected || single.position != first || single.data != data) {
        if (wrong++ < 5)
          log.error("data 0x%016" PRIx64 " position %u: %s at %u, data 0x%016" PRIx64, data, first,
                    ecc_outcome_name(single.outcome), single.position, single.data);
      }
      for (unsigned second = first + 1; second < kEccCodeBits; ++second) {
        uint64_t double_data = single_data;
        uint8_t double_check = single_check;
        flip(double_data, double_check, second);
        const EccDecoded twice = ecc_decode(double_data, double_check);
        if (twice.outcome != EccOutcome::kUncorrectable || twice.data != double_data) {
          if (wrong++ < 5)
            log.error("data 0x%016" PRIx64 " positions %u and %u: %s", data, first, second,
                      ecc_outcome_name(twice.outcome));
        }
        if (ecc_outcome({first, second}) != EccOutcome::kUncorrectable && wrong++ < 5)
          log.error("positions %u and %u not uncorrectable by the flip rule", first, second);
      }
      if (ecc_outcome({first}) != EccOutcome::kCorrected && wrong++ < 5)
        log.error("position %u not corrected by the flip rule", first);
    }
  }
  if (wrong != 0) log.error("%u decodes wrong", wrong);

  // injection fields: positions past 71 and the activation's missing codewords flip nothing
  using ecc::inject_positions;
  using ecc::inject_value;
  if (inject_positions(inject_value(EccMemory::kActivation, 2, 5)).size() != 0 ||
      inject_positions(inject_value(EccMemory::kWeight, 2, 5)).size() != 1 ||
      inject_positions(inject_value(EccMemory::kWeight, 0, 72)).size() != 0 ||
      inject_positions(inject_value(EccMemory::kWeight, 0, 9, true, 9)).size() != 1 ||
      inject_positions(inject_value(EccMemory::kWeight, 0, 9, true, 71)).size() != 2 ||
      inject_positions(inject_value(EccMemory::kWeight, 0, 9, true, 127)).size() != 1)
    log.error("injection positions do not follow the field rules");
}

// STATUS.ECC_INIT from the first cycle out of reset, a doorbell during the initialization, the first
// descriptor fetch after it, and scratchpads that read as zero until loaded
KB_TEST(ecc_init_doorbell, "ci") {
  Session session(context);
  session.tb.reset();
  session.model.reset();
  session.tb.step(2);
  session.read(reg::kStatus);

  session.write(reg::kIntEnable, reg::kIntDone | reg::kIntError | reg::kIntAborted);
  const uint64_t base = session.allocate(kDescriptorBytes * 4, 128, 0, "descriptor ring");
  session.setup_ring(base, 2);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  session.tb.axi.clear_read_requests();
  const Descriptor d = session.build(plain_layer());
  // the model holds the ring back, so that STATUS.BUSY shows the pending descriptor
  session.model.set_auto_run(false);
  session.submit(d);
  const uint64_t doorbell = session.tb.cycle() - out_of_reset(session);
  session.read(reg::kStatus);
  if (doorbell + 16 >= kEccInitCycles)
    context.log.error("the doorbell came %" PRIu64 " cycles after reset, not during the initialization", doorbell);

  const uint64_t last_set = wait_init_done(session);
  session.log.note("doorbell %" PRIu64 " cycles after reset, ECC_INIT last read set %" PRIu64 " cycles after it",
                   doorbell, last_set - out_of_reset(session));
  expect_zero_scratchpads(session, "after the initialization");

  if (!session.wait_idle()) return;
  session.model.set_auto_run(true);
  session.model.run();
  const std::vector<AxiReadRequest>& requests = session.tb.axi.read_requests();
  if (requests.empty()) {
    context.log.error("no read request seen");
  } else if (requests.front().request_cycle <= last_set) {
    context.log.error("first read request (0x%010" PRIx64 ") in cycle %" PRIu64 ", while ECC_INIT read set in cycle "
                      "%" PRIu64,
                      requests.front().address, requests.front().request_cycle, last_set);
  }
  session.check("after the layer");
}

// a reset in the middle of the initialization starts it again; an access set up in the first
// cycle out of reset; a short layer after it
KB_TEST(ecc_reset_during_init, "ci") {
  Session session(context);
  session.tb.reset();
  session.model.reset();
  session.tb.step(400);
  session.read(reg::kStatus);
  // an arm and a ring state set before the reset are lost with it
  session.write(reg::kEccInject, ecc::inject_value(EccMemory::kActivation, 0, 3));
  session.write(reg::kRingSize, 2);

  session.tb.assert_reset();
  session.tb.step(4);
  session.model.reset();
  session.tb.release_reset();
  session.tb.step(2);
  const uint64_t ticket = session.tb.issue_read(reg::kStatus);
  session.tb.wait_until([&] { return session.tb.apb_done(ticket); }, 20, "APB out of reset");
  if (session.tb.apb_done(ticket)) {
    const ApbTransfer& transfer = session.tb.apb_result(ticket);
    if (transfer.setup_cycle != out_of_reset(session) || transfer.done_cycle != transfer.setup_cycle + 1)
      context.log.error("STATUS read set up in cycle %" PRIu64 " (first out of reset %" PRIu64 ") done in %" PRIu64,
                        transfer.setup_cycle, out_of_reset(session), transfer.done_cycle);
    session.model.set_cycles_out_of_reset(0);
    if (!session.model.accepts(reg::kStatus, transfer.read_data) || transfer.slverr)
      context.log.error("first STATUS read out of reset gave 0x%08x slverr %d, expected %s", transfer.read_data,
                        transfer.slverr, session.model.expectation(reg::kStatus).c_str());
  }
  session.read(reg::kEccInject);
  session.read(reg::kRingSize);

  // the initialization runs its full length from this reset
  session.tb.step(out_of_reset(session) + kEccInitCycles - 4 - session.tb.cycle());
  session.read(reg::kStatus);
  session.tb.step(out_of_reset(session) + Model::kEccInitLatest - session.tb.cycle());
  session.read(reg::kStatus);
  wait_init_done(session);
  expect_zero_scratchpads(session, "after the second initialization");

  session.write(reg::kIntEnable, reg::kIntDone | reg::kIntError | reg::kIntAborted);
  const uint64_t base = session.allocate(kDescriptorBytes * 4, 128, 0, "descriptor ring");
  session.setup_ring(base, 2);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  LayerShape shape;
  shape.in_w = 6;
  shape.in_h = 5;
  shape.out_c = 20;
  run_layers(session, {shape}, "layer after the reset");
}

namespace {

// injection through the register into one scratchpad: one bit in a data and in a check position,
// a cancelled arm, fields that select no bit, and two bits that halt the ring
void inject_case(TestContext& context, Spad spad) {
  Session session(context);
  session.start(3);
  wait_init_done(session);
  const EccMemory memory = ecc_memory(spad);
  const bool weight = spad == Spad::Wgt;

  // one data bit
  const uint32_t single = ecc::inject_value(memory, weight ? 3 : 1, 37);
  session.write(reg::kEccInject, single);
  session.read(reg::kEccInject);
  if (!run_one(session, session.build(plain_layer()))) return;
  confirm_injection(session, single);
  session.check("one data bit");

  // ECC_CLR leaves the injection location and the interrupt status
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlEccClr);
  session.check("ECC_CLR");
  session.write(reg::kIntStatus, reg::kIntAll);

  // one check bit, and DOUBLE with the same position twice is one bit
  const uint32_t check_bit = weight ? ecc::inject_value(memory, 0, 66, true, 66) : ecc::inject_value(memory, 0, 71);
  session.write(reg::kEccInject, check_bit);
  if (!run_one(session, session.build(plain_layer()))) return;
  confirm_injection(session, check_bit);
  session.check("one check bit");
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlEccClr);

  // a write with ARM clear cancels
  session.write(reg::kEccInject, single);
  session.write(reg::kEccInject, single & ~ecc::kInjectArm);
  if (!run_one(session, session.build(plain_layer()))) return;
  session.check("cancelled");

  // a position past 71, or a codeword the scratchpad lacks, is taken with nothing flipped
  const uint32_t nothing = weight ? ecc::inject_value(memory, 2, 100) : ecc::inject_value(memory, 2, 7);
  session.write(reg::kEccInject, nothing);
  if (!run_one(session, session.build(plain_layer()))) return;
  confirm_injection(session, nothing);
  session.check("nothing selected");

  // two bits, one of them a check bit: the ring halts before any byte of the tile is stored
  const uint32_t twice = ecc::inject_value(memory, weight ? 1 : 0, 5, true, 70);
  session.write(reg::kEccInject, twice);
  const Descriptor d = session.build(plain_layer());
  const unsigned watch = watch_output(session, d);
  if (!run_one(session, d)) return;
  confirm_injection(session, twice);
  session.check("two bits");
  expect_no_output(session, watch, "two bits");

  // ERR_CLR resumes at the failed layer, whose loads write the word afresh
  clear_halt(session);
  if (!session.wait_idle()) return;
  session.model.clear_undefined();
  session.check("after ERR_CLR");
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlEccClr);
  run_layers(session, {plain_layer()}, "clean layer");
}

}  // namespace

KB_TEST(ecc_inject_act, "ci") { inject_case(context, Spad::Act); }
KB_TEST(ecc_inject_wgt, "ci") { inject_case(context, Spad::Wgt); }

// an arm written during the initialization waits for the first load, in both scratchpads
KB_TEST(ecc_inject_during_init, "ci") {
  Session session(context);
  const LayerShape shape = plain_layer();
  for (Spad spad : {Spad::Act, Spad::Wgt}) {
    session.tb.reset();
    session.model.reset();
    session.tb.step(10);
    const bool weight = spad == Spad::Wgt;
    const uint32_t inject =
        weight ? ecc::inject_value(EccMemory::kWeight, 2, 40, true, 41) : ecc::inject_value(EccMemory::kActivation, 1, 12);
    session.write(reg::kEccInject, inject);
    session.write(reg::kIntEnable, reg::kIntDone | reg::kIntError | reg::kIntAborted);
    const uint64_t base = session.allocate(kDescriptorBytes * 4, 128, 0, "descriptor ring");
    session.setup_ring(base, 2);
    session.write(reg::kCtrl, reg::kCtrlEnable);
    const Descriptor d = session.build(shape);
    const unsigned watch = watch_output(session, d);
    session.submit(d);

    // the model has run the ring, the block waits; the arm stays pending through the initialization
    session.tb.step(kEccInitCycles - 200);
    bool refused = false;
    const uint32_t pending = session.tb.read(reg::kEccInject, &refused);
    const uint32_t status = session.tb.read(reg::kStatus);
    if (pending != inject || refused || !(status & reg::kStatusEccInit))
      context.log.error("%s: ECC_INJECT 0x%08x with STATUS 0x%08x late in the initialization, expected 0x%08x",
                        weight ? "weight" : "activation", pending, status, inject);
    if (!session.wait_idle()) return;
    confirm_injection(session, inject);
    session.check(weight ? "weight arm" : "activation arm");
    if (weight) {
      expect_no_output(session, watch, "weight arm");
      clear_halt(session);
      if (!session.wait_idle()) return;
      session.model.clear_undefined();
      session.check("after ERR_CLR");
    }
  }
}

namespace {

// the words of one scratchpad whose stored bits change at each clock edge
class WriteLog {
 public:
  WriteLog(Session& session, const std::vector<SpadWord>& words) : session_(session), words_(words) {
    image_.resize(words_.size());
    for (size_t index = 0; index < words_.size(); ++index) peek_word(words_[index], image_[index]);
  }

  // steps one cycle and returns the words written at its edge
  std::vector<SpadWord> step() {
    session_.tb.step();
    std::vector<SpadWord> written;
    SpadContents contents;
    for (size_t index = 0; index < words_.size(); ++index) {
      peek_word(words_[index], contents);
      if (std::equal(contents.data, contents.data + 32, image_[index].data) &&
          std::equal(contents.check, contents.check + 4, image_[index].check))
        continue;
      image_[index] = contents;
      written.push_back(words_[index]);
    }
    return written;
  }

 private:
  Session& session_;
  std::vector<SpadWord> words_;
  std::vector<SpadContents> image_;
};

struct Arm {
  uint32_t value;
  uint64_t commit_cycle;
};

// Arms written while a load streams into the scratchpad, the edge of each write's access phase
// and the word written at every edge. The rule is applied to the writes seen: a DMA write takes an
// arm committed at an earlier edge, and one in the commit edge of a new arm does not take it.
// Returns whether an arm's commit edge had a DMA write.
bool arm_during_load(TestContext& context, Session& session, Spad spad, const std::vector<uint32_t>& values,
                     unsigned index, const ByteRange& loaded, const std::vector<SpadWord>& words) {
  // a peek reads every bit of a word, so the log starts with the load's first beats
  const unsigned beats = session.tb.axi.count_reads(loaded.low, loaded.high);
  if (!session.tb.wait_until([&] { return session.tb.axi.read_counter(beats).beats >= 2; }, 200000, "load"))
    return false;
  WriteLog log(session, words);
  const uint64_t limit = session.tb.cycle() + 2000;
  // a weight word takes two beats, so a stream writes in every other cycle
  unsigned recent = 0;
  while (__builtin_popcount(recent & 0xf) < 2 && session.tb.cycle() < limit && !session.tb.halted())
    recent = recent << 1 | !log.step().empty();
  if (__builtin_popcount(recent & 0xf) < 2) {
    context.log.error("no load seen in the scratchpad");
    return false;
  }

  std::vector<uint64_t> tickets;
  for (uint32_t value : values) tickets.push_back(session.tb.issue_write(reg::kEccInject, value));
  std::map<uint64_t, std::vector<SpadWord>> writes;
  for (unsigned cycles = 0; cycles < 24; ++cycles) {
    const uint64_t edge = session.tb.cycle();
    const std::vector<SpadWord> written = log.step();
    if (!written.empty()) writes[edge] = written;
  }
  std::vector<Arm> arms;
  for (size_t arm = 0; arm < values.size(); ++arm) {
    if (!session.tb.apb_done(tickets[arm])) {
      context.log.error("arming write not done");
      return false;
    }
    arms.push_back({values[arm], session.tb.apb_result(tickets[arm]).done_cycle});
    session.model.write(reg::kEccInject, values[arm]);
  }

  // the rule, applied to the observed writes
  struct Taken {
    SpadWord where;
    uint32_t value;
  };
  std::vector<Taken> expected;
  bool pending = false;
  uint32_t armed = 0;
  bool coincided = false;
  unsigned taken_at_commit = 0;
  for (uint64_t edge = arms.front().commit_cycle - 2; edge < arms.back().commit_cycle + 16; ++edge) {
    const auto written = writes.find(edge);
    const bool write = written != writes.end();
    if (write && written->second.size() != 1)
      context.log.note("%zu words changed at edge %" PRIu64, written->second.size(), edge);
    if (write && pending) {
      expected.push_back({written->second.front(), armed});
      pending = false;
    }
    for (const Arm& arm : arms)
      if (arm.commit_cycle == edge) {
        taken_at_commit += write && !pending && !expected.empty() && expected.back().where.word == written->second.front().word &&
                           expected.back().where.bank == written->second.front().bank;
        coincided = coincided || write;
        pending = true;
        armed = arm.value;
      }
  }
  if (pending) {
    context.log.error("no DMA write seen after the last arm");
    return coincided;
  }

  // every word that took an arm holds its flips, and no other word of the scratchpad is corrupt
  unsigned corrupt = 0;
  for (const SpadWord& where : words) {
    SpadContents contents;
    peek_word(where, contents);
    if (word_is_clean(spad, contents)) continue;
    ++corrupt;
    bool wanted = false;
    for (const Taken& taken : expected)
      wanted = wanted || (taken.where.bank == where.bank && taken.where.word == where.word);
    if (!wanted)
      context.log.error("bank %u word %u holds a corrupt codeword that no arm should have made", where.bank,
                        where.word);
  }
  if (corrupt != expected.size())
    context.log.error("%u corrupt words, the rule gives %zu", corrupt, expected.size());
  for (const Taken& taken : expected) {
    SpadContents contents;
    peek_word(taken.where, contents);
    SpadContents restored = contents;
    const unsigned codeword = taken.value >> ecc::kInjectCodewordShift & 3u;
    for (unsigned position : ecc::inject_positions(taken.value)) {
      if (position < kEccDataBits)
        restored.data[8 * codeword + position / 8] ^= static_cast<uint8_t>(1u << (position % 8));
      else
        restored.check[codeword] ^= static_cast<uint8_t>(1u << (position - kEccDataBits));
    }
    if (!word_is_clean(spad, restored))
      context.log.error("bank %u word %u does not hold the flips of ECC_INJECT 0x%08x", taken.where.bank,
                        taken.where.word, taken.value);
    session.model.record_injection(ecc_location(taken.where, codeword));
    session.model.add_corrupt_read(index, ecc_location(taken.where, codeword), ecc::inject_positions(taken.value));
  }
  context.log.note("arms committed at edges %" PRIu64 "%s, %zu taken, a DMA write in a commit edge: %s, a pending "
                   "arm taken in the commit edge of the next: %s",
                   arms.front().commit_cycle, arms.size() > 1 ? " and after" : "", expected.size(),
                   coincided ? "yes" : "no", taken_at_commit ? "yes" : "no");
  return coincided;
}

}  // namespace

// An arm whose access phase falls in the cycle of a DMA write into its scratchpad is taken by a
// later write. Loads stream back to back with a fixed memory latency, and the words written at
// every edge are read from the scratchpad, so the rule can be applied to what happened. Two arms
// back to back also show the write that takes the older arm while the newer one commits.
KB_TEST(ecc_inject_dma_cycle, "ci") {
  AxiMemoryConfig config;
  config.fixed = true;
  config.fixed_latency = 60;
  Session session(context, &config);
  session.start(3);
  wait_init_done(session);
  session.model.set_auto_run(false);

  LayerShape activation = plain_layer();
  activation.in_w = 16;
  activation.in_c = 32;
  activation.tile_w = 14;
  const LayerShape weight = plain_layer();

  unsigned coincided = 0;
  for (unsigned trial = 0; trial < 4 && !session.tb.halted(); ++trial) {
    const Spad spad = trial % 2 ? Spad::Wgt : Spad::Act;
    const EccMemory memory = ecc_memory(spad);
    const unsigned index = session.model.tail();
    const Descriptor d = session.build(spad == Spad::Act ? activation : weight);
    session.submit(d);
    std::vector<uint32_t> arms = {ecc::inject_value(memory, 0, 3 + trial)};
    if (trial >= 2) arms.push_back(ecc::inject_value(memory, 1, 20 + trial));
    // by the specification's layout the window's words lie below 64 in every bank, and a chunk
    // starts at word 0 of its bank
    const ByteRange loaded = spad == Spad::Act ? ByteRange{d.in_base, d.in_base + uint64_t{d.in_group_stride} * 2}
                                               : ByteRange{d.wgt_base, d.wgt_base + d.weight_bytes()};
    const std::vector<SpadWord> words =
        spad == Spad::Act ? spad_words(spad, 0, 64) : spad_words(spad, 0, static_cast<unsigned>(d.weight_bytes() / 32));
    coincided += arm_during_load(context, session, spad, arms, index, loaded, words);
    if (!session.wait_idle()) return;
    session.model.run();
    session.check("trial");
    session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlEccClr);
    session.write(reg::kIntStatus, reg::kIntAll);
  }
  if (coincided == 0) context.log.error("no arm committed in the cycle of a DMA write, so the rule was not exercised");
}

// an abort with an arm pending keeps it, and the first load of the next ring takes it
KB_TEST(ecc_inject_abort, "ci") {
  Session session(context);
  session.start(3);
  wait_init_done(session);
  const uint32_t inject = ecc::inject_value(EccMemory::kActivation, 0, 60);
  session.write(reg::kEccInject, inject);

  // the descriptor's data is held back, so nothing is loaded before the abort
  session.model.set_auto_run(false);
  session.tb.axi.pause_reads(true);
  session.submit(session.build(plain_layer()));
  if (!wait_for_fetch(session, session.model.head())) return;
  session.tb.step(20);
  session.tb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.allow_refetch();
  session.tb.step(50);
  session.tb.axi.pause_reads(false);
  if (!session.wait_idle()) return;
  session.model.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.model.set_auto_run(true);
  session.check("aborted");
  session.write(reg::kIntStatus, reg::kIntAll);

  if (!run_one(session, session.build(plain_layer()))) return;
  confirm_injection(session, inject);
  session.check("next ring");
}

// INT_STATUS.ECC_CE, its enable and irq_o; ECC_CLR leaves the interrupt status
KB_TEST(ecc_interrupt, "ci") {
  Session session(context);
  session.start(3);
  wait_init_done(session);
  session.write(reg::kIntEnable, 0xffffffff);
  session.read(reg::kIntEnable);
  session.write(reg::kIntEnable, reg::kIntDone | reg::kIntError | reg::kIntAborted);
  LayerShape shape = plain_layer();
  shape.irq_en = false;

  // corrected without its enable: the status bit alone
  const uint32_t inject = ecc::inject_value(EccMemory::kWeight, 2, 17);
  session.write(reg::kEccInject, inject);
  if (!run_one(session, session.build(shape))) return;
  confirm_injection(session, inject);
  session.check("enable clear");
  if (session.tb.irq()) context.log.error("irq_o high with only ECC_CE set and its enable clear");

  // the enable raises irq_o, ECC_CLR does not clear the status, the W1C write does
  session.write(reg::kIntEnable, reg::kIntEccCe);
  session.tb.step(3);
  if (!session.tb.irq()) context.log.error("irq_o low with ECC_CE set and enabled");
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlEccClr);
  session.check("after ECC_CLR");
  session.write(reg::kIntStatus, reg::kIntEccCe);
  session.tb.step(3);
  if (session.tb.irq()) context.log.error("irq_o high after ECC_CE was cleared");
  session.check("cleared");

  // with the enable set, irq_o rises after the first corrected read
  FaultRecorder faults(session);
  const uint32_t again = ecc::inject_value(EccMemory::kActivation, 1, 64);
  session.write(reg::kEccInject, again);
  if (!run_one(session, session.build(shape))) return;
  confirm_injection(session, again);
  session.check("enabled");
  // the testbench stamps a rise of irq_o with the edge before the first cycle it is high
  const uint64_t irq_high = session.tb.irq_rise_cycle() + 1;
  if (faults.corrected().empty() || !session.tb.irq() || irq_high < faults.corrected().front())
    context.log.error("irq_o high from cycle %" PRIu64 ", first ecc_ce_o in cycle %" PRIu64, irq_high,
                      faults.corrected().empty() ? 0 : faults.corrected().front());
  else
    context.log.note("irq_o high from cycle %" PRIu64 ", first ecc_ce_o in cycle %" PRIu64, irq_high,
                     faults.corrected().front());
  session.write(reg::kIntStatus, reg::kIntEccCe);
  session.check("end");
}

namespace {

const uint32_t kClearInjection = ecc::inject_value(EccMemory::kWeight, 1, 33);

// ECC_CLR writes while one injected weight word is read again and again. Each clear is followed
// at once by a read of ECC_CE_COUNT, which then holds the corrected codewords of the clear's own
// cycle: the event wins over the clear. ecc_ce_o, registered, shows that cycle's event in the next.
unsigned clear_during_events(TestContext& context, Session& session) {
  LayerShape shape = plain_layer();
  shape.mode = Opcode::kDepthwise;
  shape.in_w = 18;
  shape.in_h = 10;
  shape.out_c = 16;
  shape.tile_w = 16;
  shape.tile_h = 8;
  FaultRecorder faults(session);
  session.write(reg::kEccInject, kClearInjection);
  session.submit(session.build(shape));

  unsigned hits = 0;
  unsigned rounds = 0;
  while (!session.tb.halted()) {
    const uint32_t status = session.tb.read(reg::kStatus);
    if (!(status & reg::kStatusBusy)) break;
    const uint64_t clear = session.tb.issue_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlEccClr);
    const uint64_t count = session.tb.issue_read(reg::kEccCeCount);
    const uint64_t sticky = session.tb.issue_read(reg::kEccStatus);
    session.tb.wait_until([&] { return session.tb.apb_done(sticky); }, 100, "APB");
    if (!session.tb.apb_done(sticky)) return hits;
    const uint64_t access = session.tb.apb_result(clear).done_cycle;
    auto pulses = [&](uint64_t from, uint64_t to) {
      return static_cast<unsigned>(std::count_if(faults.corrected().begin(), faults.corrected().end(),
                                                 [&](uint64_t cycle) { return cycle >= from && cycle <= to; }));
    };
    // the read's data is that of its setup phase, after the edges up to the one before it
    const ApbTransfer& counted = session.tb.apb_result(count);
    const unsigned events = pulses(access + 1, counted.setup_cycle);
    const uint32_t activation_count = counted.read_data & 0xffff;
    const uint32_t weight_count = counted.read_data >> 16;
    if (activation_count != 0 || weight_count != events)
      context.log.error("ECC_CE_COUNT 0x%08x after ECC_CLR in cycle %" PRIu64 ", %u corrected reads in its cycle",
                        counted.read_data, access, events);
    const ApbTransfer& status_read = session.tb.apb_result(sticky);
    const bool set = pulses(access + 1, status_read.setup_cycle) != 0;
    if (status_read.read_data != (set ? ecc::kStatusWgtCe : 0u))
      context.log.error("ECC_STATUS 0x%08x after ECC_CLR in cycle %" PRIu64 ", expected %s", status_read.read_data,
                        access, set ? "WGT_CE" : "0");
    hits += events;
    ++rounds;
    session.tb.step(rounds % 3);
  }
  context.log.note("%u clears, %u of them in the cycle of a corrected read, %zu cycles with ecc_ce_o", rounds, hits,
                   faults.corrected().size());
  return hits;
}

struct ClearOutcome {
  bool halted;
  uint32_t code;
};

// a fresh ring whose one layer reads a doubly corrupted activation word; the ERR_CLR write's
// access phase, if any, at clear_at cycles after the doorbell; STATUS polled from poll_from on
ClearOutcome clear_at(Session& session, uint64_t base, int64_t clear_at, int64_t poll_from, uint64_t* halted_seen) {
  session.tb.reset();
  session.model.reset();
  session.tb.step(kEccInitCycles + 100);
  session.write(reg::kIntEnable, reg::kIntDone | reg::kIntError | reg::kIntAborted);
  session.setup_ring(base, 2);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  session.write(reg::kEccInject, ecc::inject_value(EccMemory::kActivation, 1, 2, true, 3));
  session.model.set_auto_run(false);
  session.write(reg::kRingTail, 1);
  const uint64_t doorbell = session.tb.cycle();

  if (clear_at >= 0) {
    session.tb.step(doorbell + clear_at - 1 - session.tb.cycle());
    const uint64_t ticket = session.tb.issue_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
    session.allow_refetch();
    session.tb.wait_until([&] { return session.tb.apb_done(ticket); }, 20, "ERR_CLR");
    if (session.tb.apb_done(ticket) && session.tb.apb_result(ticket).done_cycle != doorbell + clear_at)
      session.log.error("ERR_CLR access phase in cycle %" PRIu64 ", wanted %" PRIu64,
                        session.tb.apb_result(ticket).done_cycle, doorbell + clear_at);
  }
  if (poll_from >= 0) {
    session.tb.step(doorbell + poll_from - session.tb.cycle());
    for (unsigned polls = 0; polls < 100000 && !session.tb.halted(); ++polls) {
      const uint64_t setup = session.tb.cycle();
      if (session.tb.read(reg::kStatus) & reg::kStatusHalted) {
        *halted_seen = setup - doorbell;
        break;
      }
    }
  }
  session.wait_idle();
  const uint32_t status = session.tb.read(reg::kStatus);
  return {(status & reg::kStatusHalted) != 0, session.tb.read(reg::kErrCode)};
}

}  // namespace

// ECC_CLR in the cycle of an ECC event: the event wins. ERR_CLR in the cycle in which the
// uncorrectable error is recorded: the error is recorded.
KB_TEST(ecc_clear_event, "ci") {
  AxiMemoryConfig config;
  config.fixed = true;
  config.fixed_latency = 80;
  Session session(context, &config);
  session.start(3);
  wait_init_done(session);
  unsigned hits = 0;
  for (unsigned layer = 0; layer < 4 && hits < 2 && !session.tb.halted(); ++layer) {
    hits += clear_during_events(context, session);
    if (!session.wait_idle()) return;
    confirm_injection(session, kClearInjection);
    session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlEccClr);
    session.check("clears");
    session.write(reg::kIntStatus, reg::kIntAll);
  }
  if (hits == 0) context.log.error("no ECC_CLR fell in the cycle of a corrected read");

  // The cycle in which the error is recorded, from two polls of STATUS one cycle apart: a read
  // shows an edge's update from the next cycle's setup phase on.
  const uint64_t base = session.allocate(kDescriptorBytes * 4, 128, 0, "descriptor ring");
  session.setup_ring(base, 2);
  session.place(0, encode(session.build(plain_layer())));
  uint64_t seen[2] = {0, 0};
  for (unsigned phase = 0; phase < 2; ++phase) clear_at(session, base, -1, 40 + phase, &seen[phase]);
  // recorded at edge R: first seen set at setup s with R <= s - 1 and R > s - 3
  const uint64_t low = std::max(seen[0], seen[1]) - 2;
  const uint64_t high = std::min(seen[0], seen[1]) - 1;
  if (seen[0] == 0 || seen[1] == 0 || low != high) {
    context.log.error("the cycle of the error is not found from polls at %" PRIu64 " and %" PRIu64, seen[0], seen[1]);
    return;
  }
  context.log.note("error recorded at the edge %" PRIu64 " cycles after the doorbell", low);
  for (int64_t offset : {-1, 0, 1}) {
    const ClearOutcome outcome = clear_at(session, base, static_cast<int64_t>(low) + offset, -1, nullptr);
    const bool wanted_halt = offset <= 0;
    if (outcome.halted != wanted_halt || (wanted_halt && outcome.code != kErrEccAct))
      context.log.error("ERR_CLR %+" PRId64 " cycles from the error: halted %d code 0x%02x, expected halted %d", offset,
                        outcome.halted, outcome.code, wanted_halt);
    session.model.run();
    if (!wanted_halt) {
      session.model.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
      session.model.run();
      session.model.clear_undefined();
    }
    session.model.set_auto_run(true);
    // the rerun of a resumed ring has loaded the word afresh
    if (wanted_halt) confirm_injection(session, ecc::inject_value(EccMemory::kActivation, 1, 2, true, 3));
    session.check(offset < 0 ? "ERR_CLR before the error" : offset == 0 ? "ERR_CLR with the error" : "ERR_CLR after");
    if (wanted_halt) {
      clear_halt(session);
      if (!session.wait_idle()) return;
      session.model.clear_undefined();
      session.check("resumed");
    }
  }
}
