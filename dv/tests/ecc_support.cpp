#include "ecc_support.h"

#include <cinttypes>
#include <cstring>

namespace kb {

namespace {

uint64_t codeword_data(const SpadContents& contents, unsigned codeword) {
  uint64_t data = 0;
  for (unsigned byte = 0; byte < 8; ++byte) data |= uint64_t{contents.data[8 * codeword + byte]} << (8 * byte);
  return data;
}

unsigned banks(Spad spad) { return spad == Spad::Act ? kActBanks : kWgtBanks; }
unsigned bank_words(Spad spad) { return spad == Spad::Act ? kActBankWords : kWgtBankWords; }

const char* spad_name(Spad spad) { return spad == Spad::Act ? "activation" : "weight"; }

}  // namespace

bool peek_word(const SpadWord& where, SpadContents& contents) {
  return spad_peek(where.spad, where.bank, where.word, contents.data, contents.check);
}

bool word_is_clean(Spad spad, const SpadContents& contents) {
  for (unsigned codeword = 0; codeword < spad_codewords(spad); ++codeword)
    if (ecc_encode(codeword_data(contents, codeword)) != contents.check[codeword]) return false;
  return true;
}

std::vector<SpadWord> spad_words(Spad spad, unsigned first, unsigned count) {
  std::vector<SpadWord> words;
  for (unsigned bank = 0; bank < banks(spad); ++bank)
    for (unsigned word = first; word < first + count && word < bank_words(spad); ++word)
      words.push_back({spad, bank, word});
  return words;
}

std::vector<SpadWord> find_words(Spad spad, const uint8_t* data, const std::vector<SpadWord>* candidates) {
  std::vector<SpadWord> found;
  const unsigned bytes = spad_word_bytes(spad);
  const std::vector<SpadWord> every = candidates == nullptr ? spad_words(spad, 0, bank_words(spad)) : *candidates;
  SpadContents contents;
  for (const SpadWord& where : every)
    if (peek_word(where, contents) && std::memcmp(contents.data, data, bytes) == 0) found.push_back(where);
  return found;
}

std::vector<uint8_t> input_word(const Session& session, const Descriptor& d, unsigned x, unsigned y, unsigned g) {
  std::vector<uint8_t> bytes(16);
  const uint64_t address =
      d.in_base + uint64_t{x} * d.in_pixel_stride + uint64_t{y} * d.in_row_stride + uint64_t{g} * d.in_group_stride;
  for (unsigned lane = 0; lane < 16; ++lane) bytes[lane] = session.expected.read8(address + lane);
  return bytes;
}

std::vector<uint8_t> weight_word(const Session& session, const Descriptor& d, unsigned k) {
  std::vector<uint8_t> bytes(32);
  for (unsigned lane = 0; lane < 32; ++lane) bytes[lane] = session.expected.read8(d.wgt_base + 32ull * k + lane);
  return bytes;
}

bool place_upset(Session& session, const SpadWord& where, unsigned codeword, const std::vector<unsigned>& positions,
                 unsigned index) {
  for (unsigned position : positions) {
    if (!spad_upset(where.spad, where.bank, where.word, codeword * kEccCodeBits + position)) {
      session.log.error("upset: %s bank %u word %u codeword %u position %u does not exist", spad_name(where.spad),
                        where.bank, where.word, codeword, position);
      return false;
    }
  }
  if (index != kNoReader) session.model.add_corrupt_read(index, ecc_location(where, codeword), positions);
  return true;
}

bool upset_after_load(Session& session, Spad spad, const std::vector<uint8_t>& data, unsigned codeword,
                      const std::vector<unsigned>& positions, unsigned index, SpadWord* found, uint64_t limit,
                      unsigned period, const std::vector<SpadWord>* candidates) {
  if (data.size() != spad_word_bytes(spad)) {
    session.log.error("upset: %zu bytes given for a %s word", data.size(), spad_name(spad));
    return false;
  }
  std::vector<SpadWord> words;
  const uint64_t start = session.tb.cycle();
  while (words.empty()) {
    if (session.tb.halted()) return false;
    if (session.tb.cycle() - start > limit) {
      session.log.error("upset: no %s word took the expected data within %" PRIu64 " cycles", spad_name(spad), limit);
      return false;
    }
    session.tb.step(period);
    words = find_words(spad, data.data(), candidates);
  }
  if (words.size() > 1)
    session.log.note("upset: %zu %s words hold the data, the first is taken", words.size(), spad_name(spad));
  session.log.note("upset: %s bank %u word %u codeword %u, %zu bits, loaded by cycle %" PRIu64, spad_name(spad),
                   words.front().bank, words.front().word, codeword, positions.size(), session.tb.cycle());
  if (found != nullptr) *found = words.front();
  return place_upset(session, words.front(), codeword, positions, index);
}

bool upset_at_cycle(Session& session, uint64_t cycle, const SpadWord& where, unsigned codeword,
                    const std::vector<unsigned>& positions) {
  if (session.tb.cycle() > cycle) {
    session.log.error("upset: cycle %" PRIu64 " has passed", cycle);
    return false;
  }
  session.tb.step(cycle - session.tb.cycle());
  if (session.tb.halted()) return false;
  return place_upset(session, where, codeword, positions);
}

bool wait_for_fetch(Session& session, unsigned index, uint64_t limit) {
  const uint64_t address = session.model.ring_base() + uint64_t{kDescriptorBytes} * index;
  auto fetched = [&] {
    for (const AxiReadRequest& request : session.tb.axi.read_requests())
      if (request.address <= address && address < request.address + 16ull * (request.length + 1)) return true;
    return false;
  };
  session.tb.axi.clear_read_requests();
  return session.tb.wait_until(fetched, limit, "descriptor fetch");
}

bool confirm_injection(Session& session, uint32_t inject, const std::vector<uint8_t>& data) {
  const uint32_t value = session.read(reg::kEccInjectLoc);
  if (!(value & ecc::kLocValid)) {
    session.log.error("inject: ECC_INJECT_LOC 0x%08x is not valid", value);
    return false;
  }
  const EccLocation location = ecc_location(value);
  const Spad spad = location.memory == EccMemory::kWeight ? Spad::Wgt : Spad::Act;
  const SpadWord where{spad, location.bank, location.word};
  SpadContents contents;
  if (!peek_word(where, contents)) {
    session.log.error("inject: ECC_INJECT_LOC 0x%08x names no %s word", value, spad_name(spad));
    return false;
  }

  // with the injected bits put back, every codeword of the word is a clean encoding
  const std::vector<unsigned> positions = ecc::inject_positions(inject);
  const unsigned injected = inject >> ecc::kInjectCodewordShift & 3u;
  SpadContents restored = contents;
  for (unsigned position : positions) {
    if (position < kEccDataBits)
      restored.data[8 * injected + position / 8] ^= static_cast<uint8_t>(1u << (position % 8));
    else
      restored.check[injected] ^= static_cast<uint8_t>(1u << (position - kEccDataBits));
  }
  bool good = word_is_clean(spad, restored);
  if (!good)
    session.log.error("inject: %s bank %u word %u does not hold a clean word with %zu bits of codeword %u inverted",
                      spad_name(spad), location.bank, location.word, positions.size(), injected);
  if (good && !data.empty() && std::memcmp(restored.data, data.data(), spad_word_bytes(spad)) != 0) {
    session.log.error("inject: %s bank %u word %u holds other data than the word the injection was meant for",
                      spad_name(spad), location.bank, location.word);
    good = false;
  }
  if (good) session.model.set_injection_site(location.bank, location.word);
  return good;
}

FaultRecorder::FaultRecorder(Session& session) : session_(session) {
  session_.tb.on_ecc_fault = [this](uint64_t cycle, bool corrected, bool uncorrectable) {
    if (corrected) corrected_.push_back(cycle);
    if (uncorrectable) uncorrectable_.push_back(cycle);
  };
}

FaultRecorder::~FaultRecorder() { session_.tb.on_ecc_fault = nullptr; }

}  // namespace kb
