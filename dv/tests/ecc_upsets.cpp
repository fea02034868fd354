#include "ecc_upsets.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "cover_points.h"

namespace kb {

namespace {

const char* spad_name(Spad spad) { return spad == Spad::Act ? "activation" : "weight"; }

unsigned banks(Spad spad) { return spad == Spad::Act ? kActBanks : kWgtBanks; }
unsigned bank_words(Spad spad) { return spad == Spad::Act ? kActBankWords : kWgtBankWords; }

unsigned beats_over(uint64_t address, uint64_t bytes) {
  return static_cast<unsigned>(((address + bytes + 15) / 16) - address / 16);
}

const uint32_t kCorrectedBits = ecc::kStatusActCe | ecc::kStatusWgtCe;
const uint32_t kUncorrectableBits = ecc::kStatusActUe | ecc::kStatusWgtUe;

}  // namespace

std::string describe_location(uint32_t location) {
  if (!(location & ecc::kLocValid)) return "none";
  char text[96];
  std::snprintf(text, sizeof text, "%s bank %u word %u codeword %u",
                location & ecc::kLocMemWeight ? "weight" : "activation", location >> ecc::kLocBankShift & 7,
                location & ecc::kLocWordMask, location >> ecc::kLocCodewordShift & 3);
  return text;
}

Upset draw_single(Random& random, Spad spad, bool check_bit) {
  Upset upset;
  upset.codeword = random.below(spad_codewords(spad));
  upset.positions = {check_bit ? kEccDataBits + random.below(kEccCheckBits) : random.below(kEccDataBits)};
  return upset;
}

Upset draw_double(Random& random, Spad spad) {
  Upset upset;
  upset.codeword = random.below(spad_codewords(spad));
  const unsigned first = random.below(kEccCodeBits);
  const unsigned second = random.below(kEccCodeBits - 1);
  upset.positions = {first, second >= first ? second + 1 : second};
  return upset;
}

std::vector<SpadWord> window_words(unsigned left, unsigned top, unsigned width, unsigned height, unsigned base,
                                   unsigned x, unsigned y, unsigned group) {
  const unsigned half_width = (width + 1) / 2;
  const unsigned plane = (height + 1) / 2 * half_width;
  const unsigned column = x - left;
  const unsigned row = y - top;
  const unsigned word = (base + group * plane + (row >> 1) * half_width + (column >> 1)) % kActBankWords;
  const unsigned bank = (row & 1) * 2 + ((column & 1) ^ (group & 1));
  return {{Spad::Act, bank, word}, {Spad::Act, 4 + bank, word}};
}

bool locate(Session& session, WordTarget& target) {
  for (const SpadWord& where : target.likely) {
    SpadContents contents;
    if (peek_word(where, contents) && std::equal(target.bytes.begin(), target.bytes.end(), contents.data)) {
      target.found = where;
      return true;
    }
  }
  const std::vector<SpadWord> words = find_words(target.spad, target.bytes.data());
  if (words.size() != 1) {
    session.log.error("ecc: the %s word of 0x%010" PRIx64 " is held %zu times", spad_name(target.spad),
                      target.address, words.size());
    return false;
  }
  target.found = words.front();
  return true;
}

WordTarget input_target(const Session& session, const Descriptor& d, unsigned x, unsigned y, unsigned group) {
  WordTarget target;
  target.spad = Spad::Act;
  target.address = d.in_base + uint64_t{x} * d.in_pixel_stride + uint64_t{y} * d.in_row_stride +
                   uint64_t{group} * d.in_group_stride;
  target.bytes = input_word(session, d, x, y, group);

  // the first tile's input window, widened by the margin in a deformable layer and cut to the image
  const int margin = d.mode() == Opcode::kDeformable ? static_cast<int>(d.margin) : 0;
  auto span = [&](unsigned tile, unsigned out, unsigned stride, unsigned kernel, unsigned dilation, unsigned pad,
                  unsigned size, unsigned* first, unsigned* count) {
    const int low = std::max(0, -static_cast<int>(pad) - margin);
    const int high = std::min(static_cast<int>(size) - 1,
                              static_cast<int>((std::min(tile, out) - 1) * stride + (kernel - 1) * dilation) -
                                  static_cast<int>(pad) + margin);
    *first = static_cast<unsigned>(low);
    *count = high >= low ? static_cast<unsigned>(high - low + 1) : 1;
  };
  unsigned left = 0;
  unsigned top = 0;
  unsigned width = 1;
  unsigned height = 1;
  span(d.tile_w, d.out_w, d.stride_w, d.kernel_w, d.dil_w, d.pad_left, d.in_w, &left, &width);
  span(d.tile_h, d.out_h, d.stride_h, d.kernel_h, d.dil_h, d.pad_top, d.in_h, &top, &height);
  if (x >= left && y >= top && x < left + width && y < top + height)
    target.likely = window_words(left, top, width, height, 0, x, y, group);
  return target;
}

WordTarget weight_target(const Session& session, uint64_t address) {
  WordTarget target;
  target.spad = Spad::Wgt;
  target.address = address;
  target.bytes.resize(32);
  session.expected.read(address, target.bytes.data(), 32);
  target.likely = {{Spad::Wgt, 0, 0}, {Spad::Wgt, 1, 0}};
  return target;
}

bool certain_input_target(const Session& session, const Descriptor& d, WordTarget* target) {
  const Layer layer(d, session.expected);
  for (unsigned y = 0; y < d.in_h; ++y)
    for (unsigned x = 0; x < d.in_w; ++x) {
      WordTarget candidate = input_target(session, d, x, y, 0);
      if (!layer.reads(candidate.address, candidate.address + 1)) continue;
      // a word of few distinct bytes could be found where other data lies
      unsigned distinct = 0;
      for (unsigned lane = 1; lane < 16; ++lane) distinct += candidate.bytes[lane] != candidate.bytes[0];
      if (distinct < 4) continue;
      *target = candidate;
      return true;
    }
  return false;
}

WordTarget first_weight_target(const Session& session, const Descriptor& d) {
  const bool fused = d.mode() == Opcode::kDeformable && !d.offset_src_mem;
  return weight_target(session, fused ? d.ofs_wgt_base : d.wgt_base);
}

std::vector<ByteRange> weight_ranges(const Descriptor& d) {
  std::vector<ByteRange> ranges = {{d.wgt_base, d.wgt_base + d.weight_bytes()}};
  if (d.mode() == Opcode::kDeformable && !d.offset_src_mem) {
    const unsigned offset_groups = (27 * d.groups() + 31) / 32;
    ranges.push_back(
        {d.ofs_wgt_base, d.ofs_wgt_base + uint64_t{kWeightBlockBytes} * offset_groups * d.input_blocks() * 9});
  }
  return ranges;
}

std::vector<ByteRange> input_ranges(const Descriptor& d) {
  const uint64_t end = d.in_base + uint64_t{d.in_w - 1} * d.in_pixel_stride + uint64_t{d.in_h - 1} * d.in_row_stride +
                       uint64_t{(d.in_c + 15) / 16 - 1} * d.in_group_stride + 16;
  return {{d.in_base, end}};
}

std::vector<ByteRange> record_ranges(const Descriptor& d) {
  const uint64_t records = d.record_address(d.queries() - 1, d.heads - 1, d.level_points() - 1) + kAttentionPointBytes;
  return {{d.record_base(), records}, {d.reference_base(), d.reference_address(d.queries())}};
}

bool submit_with_upsets(Session& session, const std::vector<DescriptorWords>& ring,
                        const std::vector<ByteRange>& held, std::vector<WordTarget>& targets, unsigned hold) {
  Log& log = session.log;
  AxiMemory& axi = session.tb.axi;

  std::vector<unsigned> held_counters;
  for (const ByteRange& range : held) {
    axi.add_delay_range(range.low, range.high, hold);
    held_counters.push_back(axi.count_reads(range.low, range.high));
  }
  std::vector<unsigned> target_counters;
  for (const WordTarget& target : targets)
    target_counters.push_back(axi.count_reads(target.address, target.address + target.bytes.size()));
  session.model.set_auto_run(false);
  session.submit(ring);

  std::vector<bool> placed(targets.size(), false);
  std::vector<uint64_t> arrived(targets.size(), 0);
  const uint64_t start = session.tb.cycle();
  size_t remaining = targets.size();
  while (remaining > 0) {
    if (session.tb.halted()) return false;
    if (session.tb.cycle() - start > hold + 20000) {
      log.error("ecc: %zu target words never reached the scratchpad", remaining);
      return false;
    }
    session.tb.step(2);
    for (size_t index = 0; index < targets.size(); ++index) {
      WordTarget& target = targets[index];
      if (placed[index]) continue;
      if (axi.read_counter(target_counters[index]).beats < beats_over(target.address, target.bytes.size())) continue;
      if (arrived[index] == 0) arrived[index] = session.tb.cycle();
      const uint64_t waited = session.tb.cycle() - arrived[index];
      std::vector<SpadWord> words;
      for (const SpadWord& where : target.likely) {
        SpadContents contents;
        if (peek_word(where, contents) &&
            std::equal(target.bytes.begin(), target.bytes.end(), contents.data))
          words.push_back(where);
      }
      // the whole scratchpad, now and then, when the likely words do not hold it
      if (words.empty() && waited >= 48 && waited % 32 < 2) {
        words = find_words(target.spad, target.bytes.data());
        if (words.size() > 1) {
          log.error("ecc: the %s word of 0x%010" PRIx64 " is held %zu times, the test cannot tell which one is read",
                    spad_name(target.spad), target.address, words.size());
          return false;
        }
        if (!words.empty() && !target.likely.empty())
          log.note("ecc: the %s word of 0x%010" PRIx64 " lies in bank %u word %u, off its likely words",
                   spad_name(target.spad), target.address, words.front().bank, words.front().word);
      }
      if (words.empty()) {
        if (waited > 400) {
          log.error("ecc: the %s word of 0x%010" PRIx64 " was read from memory but is not in the scratchpad",
                    spad_name(target.spad), target.address);
          return false;
        }
        continue;
      }
      target.found = words.front();
      placed[index] = true;
      --remaining;
    }
  }

  // every held read still out: the layer has not had what it waits for
  for (size_t index = 0; index < held.size(); ++index)
    if (axi.read_counter(held_counters[index]).beats != 0) {
      log.error("ecc: a held read of 0x%010" PRIx64 " returned before the upsets were placed", held[index].low);
      return false;
    }
  bool good = true;
  for (WordTarget& target : targets) {
    SpadContents contents;
    if (!peek_word(target.found, contents) || !word_is_clean(target.spad, contents)) {
      log.error("ecc: %s bank %u word %u is not a clean codeword after its load", spad_name(target.spad),
                target.found.bank, target.found.word);
      good = false;
    }
    for (const Upset& upset : target.upsets) {
      good = place_upset(session, target.found, upset.codeword, upset.positions, target.reader) && good;
      log.note("ecc: %zu bits flipped in %s", upset.positions.size(),
               describe_location(ecc_location(target.found, upset.codeword).value()).c_str());
    }
  }
  axi.clear_delay_ranges();
  return good;
}

FaultPulses fault_pulses(const Session& session) { return {session.tb.ecc_ce_cycles(), session.tb.ecc_ue_cycles()}; }

EccExpected corrected(const WordTarget& target) {
  EccExpected expected;
  expected.status = target.spad == Spad::Act ? ecc::kStatusActCe : ecc::kStatusWgtCe;
  expected.ce_location = ecc_location(target.found, target.upsets.front().codeword).value();
  (target.spad == Spad::Act ? expected.act_count_min : expected.wgt_count_min) = 1;
  expected.corrected_pulse = true;
  return expected;
}

void cover_reports(uint32_t status, bool both_one_cycle, bool drain) {
  CoverPoints& points = CoverPoints::instance();
  if (both_one_cycle) points.hit("ecc.both_one_cycle");
  if (drain && (status & kUncorrectableBits)) points.hit("ecc.drain_read");
}

bool check_ecc(Session& session, const EccExpected& expected, FaultPulses& baseline, const char* label) {
  Log& log = session.log;
  const unsigned errors = log.errors();
  const uint32_t status = session.tb.read(reg::kEccStatus);
  const uint32_t ce_location = session.tb.read(reg::kEccCeLoc);
  const uint32_t ue_location = session.tb.read(reg::kEccUeLoc);
  const uint32_t count = session.tb.read(reg::kEccCeCount);
  const uint32_t interrupts = session.tb.read(reg::kIntStatus);
  if (status != expected.status) log.error("%s: ECC_STATUS 0x%x, expected 0x%x", label, status, expected.status);
  if (ce_location != expected.ce_location)
    log.error("%s: ECC_CE_LOC 0x%08x (%s), expected 0x%08x (%s)", label, ce_location,
              describe_location(ce_location).c_str(), expected.ce_location,
              describe_location(expected.ce_location).c_str());
  if (ue_location != expected.ue_location)
    log.error("%s: ECC_UE_LOC 0x%08x (%s), expected 0x%08x (%s)", label, ue_location,
              describe_location(ue_location).c_str(), expected.ue_location,
              describe_location(expected.ue_location).c_str());

  // counts follow the read schedule: zero without a corrected read, else at least the minimum
  const unsigned act_count = count & 0xffff;
  const unsigned wgt_count = count >> 16;
  if (expected.act_count_min == 0 ? act_count != 0 : act_count < expected.act_count_min)
    log.error("%s: ECC_CE_COUNT activation %u, expected %s%u", label, act_count,
              expected.act_count_min ? "at least " : "", expected.act_count_min);
  if (expected.wgt_count_min == 0 ? wgt_count != 0 : wgt_count < expected.wgt_count_min)
    log.error("%s: ECC_CE_COUNT weight %u, expected %s%u", label, wgt_count,
              expected.wgt_count_min ? "at least " : "", expected.wgt_count_min);
  const bool corrected_read = (expected.status & kCorrectedBits) != 0;
  if (((interrupts & reg::kIntEccCe) != 0) != corrected_read)
    log.error("%s: INT_STATUS.ECC_CE %u, expected %u", label, (interrupts & reg::kIntEccCe) != 0, corrected_read);

  const FaultPulses now = fault_pulses(session);
  const uint64_t ce_pulses = now.corrected - baseline.corrected;
  const uint64_t ue_pulses = now.uncorrectable - baseline.uncorrectable;
  if ((ce_pulses != 0) != expected.corrected_pulse)
    log.error("%s: %" PRIu64 " cycles with ecc_ce_o high, expected %s", label, ce_pulses,
              expected.corrected_pulse ? "at least one" : "none");
  if ((ue_pulses != 0) != expected.uncorrectable_pulse)
    log.error("%s: %" PRIu64 " cycles with ecc_ue_o high, expected %s", label, ue_pulses,
              expected.uncorrectable_pulse ? "at least one" : "none");
  log.note("%s: ECC_STATUS 0x%x, corrected %s, uncorrectable %s, counts %u and %u, pulses %" PRIu64 " and %" PRIu64,
           label, status, describe_location(ce_location).c_str(), describe_location(ue_location).c_str(), act_count,
           wgt_count, ce_pulses, ue_pulses);
  if (log.errors() == errors && !log.failed()) cover_reports(status, false, expected.drain);

  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlEccClr);
  session.write(reg::kIntStatus, reg::kIntEccCe);
  baseline = fault_pulses(session);
  return log.errors() == errors;
}

unsigned watch_output(Session& session, const Descriptor& d) {
  uint64_t low = ~uint64_t{0};
  uint64_t high = 0;
  for (const ByteRange& range : Layer(d, session.expected).output_ranges()) {
    low = std::min(low, range.low);
    high = std::max(high, range.high);
  }
  return session.tb.axi.watch_writes(low, high);
}

bool expect_no_output(Session& session, unsigned watch, const char* label) {
  const AxiWriteWatch& seen = session.tb.axi.write_watch(watch);
  if (seen.bytes == 0) return true;
  session.log.error("%s: %" PRIu64 " output bytes of the layer that read the word written with their strobes on, the "
                    "first at 0x%010" PRIx64 " in cycle %" PRIu64,
                    label, seen.bytes, seen.first_address, seen.first_cycle);
  return false;
}

void RandomUpsets::arm(bool with_double, const WordTarget* double_target) {
  session_.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlEccClr);
  session_.write(reg::kIntStatus, reg::kIntEccCe);
  baseline_ = fault_pulses(session_);
  flips_.clear();
  due_.clear();
  polls_ = 0;
  halted_by_double_ = false;
  session_.model.set_auto_run(!with_double);
  const unsigned singles = 2 + random_.below(3);
  for (unsigned index = 0; index < singles; ++index) due_.push_back(random_.below(60));
  double_armed_ = with_double;
  double_targeted_ = with_double && double_target != nullptr;
  if (double_targeted_) double_target_ = *double_target;
  double_due_ = with_double && !double_targeted_ ? static_cast<int>(random_.below(60)) : -1;
}

void RandomUpsets::flip(bool twice) {
  const Spad spad = random_.chance(50) ? Spad::Act : Spad::Wgt;
  for (unsigned attempt = 0; attempt < 32; ++attempt) {
    const SpadWord where{spad, random_.below(banks(spad)), random_.below(bank_words(spad))};
    const uint64_t key = (uint64_t{spad == Spad::Wgt} << 32) | (where.bank << 16) | where.word;
    if (std::find(used_.begin(), used_.end(), key) != used_.end()) continue;
    SpadContents contents;
    if (!peek_word(where, contents)) continue;
    // words still zero from initialization are rarely read, so loaded words are preferred
    bool loaded = false;
    for (unsigned byte = 0; byte < spad_word_bytes(spad); ++byte) loaded = loaded || contents.data[byte] != 0;
    if (!loaded && attempt < 31) continue;
    const Upset upset = twice ? draw_double(random_, spad) : draw_single(random_, spad, random_.chance(12));
    used_.push_back(key);
    flips_.push_back({where, upset});
    session_.log.note("random upset: %zu bits in %s", upset.positions.size(),
                      describe_location(ecc_location(where, upset.codeword).value()).c_str());
    place_upset(session_, where, upset.codeword, upset.positions);
    // a single flip may be read or not, the model takes its report as possible
    if (!twice) session_.model.report_ecc_read(ecc_location(where, upset.codeword), EccOutcome::kCorrected, false);
    return;
  }
}

void RandomUpsets::poll() {
  for (const unsigned due : due_)
    if (due == polls_) flip(false);
  if (double_due_ >= 0 && static_cast<unsigned>(double_due_) == polls_) flip(true);
  ++polls_;

  // a targeted double goes in once the word is loaded, before the layer has all its data
  if (!double_targeted_) return;
  for (const SpadWord& where : double_target_.likely) {
    SpadContents contents;
    if (!peek_word(where, contents) ||
        !std::equal(double_target_.bytes.begin(), double_target_.bytes.end(), contents.data))
      continue;
    const Upset upset = draw_double(random_, where.spad);
    used_.push_back((uint64_t{where.spad == Spad::Wgt} << 32) | (where.bank << 16) | where.word);
    flips_.push_back({where, upset});
    session_.log.note("random upset: 2 bits in %s, the first weight word of the ring",
                      describe_location(ecc_location(where, upset.codeword).value()).c_str());
    place_upset(session_, where, upset.codeword, upset.positions);
    double_targeted_ = false;
    return;
  }
}

bool RandomUpsets::wait_idle() {
  const uint64_t start = session_.tb.cycle();
  while (session_.tb.cycle() - start < 4000000 && !session_.tb.halted()) {
    poll();
    const uint32_t status = session_.tb.read(reg::kStatus);
    if ((status & (reg::kStatusBusy | reg::kStatusAborting)) == 0) break;
    session_.tb.step(double_targeted_ ? 8 : 60);
  }
  return session_.wait_idle();
}

bool RandomUpsets::check(const char* label) {
  Log& log = session_.log;
  const unsigned errors = log.errors();
  const uint32_t status = session_.tb.read(reg::kEccStatus);
  const uint32_t ce_location = session_.tb.read(reg::kEccCeLoc);
  const uint32_t ue_location = session_.tb.read(reg::kEccUeLoc);
  const uint32_t count = session_.tb.read(reg::kEccCeCount);
  const uint32_t interrupts = session_.tb.read(reg::kIntStatus);
  const FaultPulses now = fault_pulses(session_);

  uint32_t flipped = 0;
  auto flipped_at = [&](uint32_t location, bool twice) {
    for (const Flip& flip : flips_)
      if ((flip.upset.positions.size() > 1) == twice && ecc_location(flip.where, flip.upset.codeword).value() == location)
        return true;
    return false;
  };
  for (const Flip& flip : flips_) {
    const bool weight = flip.where.spad == Spad::Wgt;
    if (flip.upset.positions.size() > 1) flipped |= weight ? ecc::kStatusWgtUe : ecc::kStatusActUe;
    else flipped |= weight ? ecc::kStatusWgtCe : ecc::kStatusActCe;
  }
  if (status & ~flipped)
    log.error("%s: ECC_STATUS 0x%x reports a kind of error that no upset of the ring gives (0x%x)", label, status,
              flipped);
  if (((status & kCorrectedBits) != 0) != ((ce_location & ecc::kLocValid) != 0) ||
      ((ce_location & ecc::kLocValid) && !flipped_at(ce_location, false)))
    log.error("%s: ECC_CE_LOC 0x%08x (%s) with ECC_STATUS 0x%x names no flipped codeword", label, ce_location,
              describe_location(ce_location).c_str(), status);
  if (((status & kUncorrectableBits) != 0) != ((ue_location & ecc::kLocValid) != 0) ||
      ((ue_location & ecc::kLocValid) && !flipped_at(ue_location, true)))
    log.error("%s: ECC_UE_LOC 0x%08x (%s) with ECC_STATUS 0x%x names no flipped codeword", label, ue_location,
              describe_location(ue_location).c_str(), status);
  if (((count & 0xffff) != 0) != ((status & ecc::kStatusActCe) != 0) ||
      ((count >> 16) != 0) != ((status & ecc::kStatusWgtCe) != 0))
    log.error("%s: ECC_CE_COUNT 0x%08x against ECC_STATUS 0x%x", label, count, status);
  if (((interrupts & reg::kIntEccCe) != 0) != ((status & kCorrectedBits) != 0))
    log.error("%s: INT_STATUS.ECC_CE %u against ECC_STATUS 0x%x", label, (interrupts & reg::kIntEccCe) != 0, status);
  if ((now.corrected != baseline_.corrected) != ((status & kCorrectedBits) != 0) ||
      (now.uncorrectable != baseline_.uncorrectable) != ((status & kUncorrectableBits) != 0))
    log.error("%s: %" PRIu64 " and %" PRIu64 " cycles of ecc_ce_o and ecc_ue_o against ECC_STATUS 0x%x", label,
              now.corrected - baseline_.corrected, now.uncorrectable - baseline_.uncorrectable, status);
  log.note("%s: %zu upsets, ECC_STATUS 0x%x, corrected %s, uncorrectable %s, counts %u and %u", label, flips_.size(),
           status, describe_location(ce_location).c_str(), describe_location(ue_location).c_str(), count & 0xffff,
           count >> 16);

  // a double-bit upset that was read stops the ring at the oldest descriptor not completed
  halted_by_double_ = (status & kUncorrectableBits) != 0;
  const bool armed_double = double_armed_;
  if (halted_by_double_) {
    const unsigned head = session_.tb.read(reg::kRingHead);
    const uint32_t code = status & ecc::kStatusActUe ? kErrEccAct : kErrEccWgt;
    if (session_.tb.read(reg::kErrCode) != code || session_.tb.read(reg::kErrIndex) != head ||
        !(session_.tb.read(reg::kStatus) & reg::kStatusHalted))
      log.error("%s: ERR_CODE 0x%02x at descriptor %u, expected 0x%02x at RING_HEAD %u and halted", label,
                session_.tb.read(reg::kErrCode), session_.tb.read(reg::kErrIndex), code, head);
    session_.model.run((head + session_.model.entries() - session_.model.head()) % session_.model.entries());
    for (const Flip& flip : flips_)
      if (flip.upset.positions.size() > 1)
        session_.model.add_corrupt_read(head, ecc_location(flip.where, flip.upset.codeword), flip.upset.positions);
  }
  if (armed_double) {
    session_.model.run();
    session_.model.set_auto_run(true);
  }
  return log.errors() == errors;
}

}  // namespace kb
