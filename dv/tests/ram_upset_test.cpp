#include <cstdint>
#include <cstring>

#include "common.h"
#include "ram_upset.h"

using namespace kb;

namespace {

constexpr uint64_t kCheckRows[8] = {
    0xF1000000001FFFFFull, 0xE300000FFFE0003Full, 0xC7003FF003E007C1ull, 0x8F0FC0F03C207842ull,
    0x1F71C711C4438884ull, 0x3EB65926488C9108ull, 0x7CDAAA4A91152210ull, 0xF8ED348D221A4420ull};

uint8_t hsiao_check(uint64_t data) {
  uint8_t check = 0;
  for (unsigned row = 0; row < 8; ++row)
    check |= static_cast<uint8_t>(__builtin_parityll(data & kCheckRows[row]) << row);
  return check;
}

struct StoredWord {
  uint8_t data[32] = {};
  uint8_t check[4] = {};

  bool operator==(const StoredWord& other) const {
    return std::memcmp(data, other.data, sizeof(data)) == 0 &&
           std::memcmp(check, other.check, sizeof(check)) == 0;
  }
  bool zero() const { return *this == StoredWord{}; }
  uint64_t codeword_data(unsigned codeword) const {
    uint64_t value = 0;
    for (unsigned byte = 0; byte < 8; ++byte) value |= uint64_t{data[codeword * 8 + byte]} << (8 * byte);
    return value;
  }
  void flip(unsigned bit) {
    const unsigned codeword = bit / 72;
    const unsigned position = bit % 72;
    if (position < 64)
      data[codeword * 8 + position / 8] ^= static_cast<uint8_t>(1u << (position % 8));
    else
      check[codeword] ^= static_cast<uint8_t>(1u << (position - 64));
  }
};

const char* name_of(Spad spad) { return spad == Spad::Act ? "act" : "wgt"; }

unsigned codewords_of(Spad spad) { return spad == Spad::Act ? 2 : 4; }

bool peek(Log& log, Spad spad, unsigned bank, unsigned word, StoredWord& stored) {
  stored = StoredWord{};
  if (spad_peek(spad, bank, word, stored.data, stored.check)) return true;
  log.error("upset: %s bank %u word %u cannot be read", name_of(spad), bank, word);
  return false;
}

// an upset shows in exactly its bit, and a second one restores the word
void check_flip(Log& log, Spad spad, unsigned bank, unsigned word, unsigned bit) {
  StoredWord before;
  StoredWord after;
  if (!peek(log, spad, bank, word, before)) return;
  if (!spad_upset(spad, bank, word, bit)) {
    log.error("upset: %s bank %u word %u bit %u refused", name_of(spad), bank, word, bit);
    return;
  }
  if (!peek(log, spad, bank, word, after)) return;
  StoredWord wanted = before;
  wanted.flip(bit);
  if (!(after == wanted))
    log.error("upset: %s bank %u word %u bit %u not seen by peek", name_of(spad), bank, word, bit);
  spad_upset(spad, bank, word, bit);
  if (!peek(log, spad, bank, word, after)) return;
  if (!(after == before)) log.error("upset: %s bank %u word %u not restored", name_of(spad), bank, word);
}

// stored check bits of a loaded word are the code of its data
bool codewords_consistent(Spad spad, const StoredWord& stored) {
  for (unsigned codeword = 0; codeword < codewords_of(spad); ++codeword)
    if (hsiao_check(stored.codeword_data(codeword)) != stored.check[codeword]) return false;
  return true;
}

}  // namespace

// the soft-error hook of the RAM models on initialized and on loaded words of both scratchpads
KB_TEST(harness_spad_upset, "ci") {
  Session session(context);
  session.start();
  session.tb.step(1100);

  const struct {
    Spad spad;
    unsigned bank;
    unsigned word;
    unsigned bits[3];
  } places[] = {{Spad::Act, 0, 0, {0, 71, 143}},
                {Spad::Act, 5, 777, {64, 72, 100}},
                {Spad::Act, 7, 1023, {63, 135, 136}},
                {Spad::Wgt, 0, 0, {0, 64, 287}},
                {Spad::Wgt, 1, 300, {130, 216, 250}},
                {Spad::Wgt, 1, 511, {71, 143, 215}}};
  for (const auto& place : places) {
    StoredWord stored;
    if (!peek(session.log, place.spad, place.bank, place.word, stored)) continue;
    if (!stored.zero())
      session.log.error("upset: %s bank %u word %u is not the zero codeword after initialization",
                        name_of(place.spad), place.bank, place.word);
    for (unsigned bit : place.bits) check_flip(session.log, place.spad, place.bank, place.word, bit);
  }

  uint8_t data[32];
  uint8_t check[4];
  if (spad_upset(Spad::Act, 8, 0, 0) || spad_upset(Spad::Act, 0, 1024, 0) ||
      spad_upset(Spad::Act, 0, 0, 144) || spad_upset(Spad::Wgt, 2, 0, 0) ||
      spad_upset(Spad::Wgt, 0, 512, 0) || spad_upset(Spad::Wgt, 0, 0, 288) ||
      spad_peek(Spad::Wgt, 0, 512, data, check))
    session.log.error("upset: a place outside the scratchpads was accepted");

  LayerShape shape;
  shape.in_w = 8;
  shape.in_h = 8;
  shape.in_c = 16;
  shape.out_c = 32;
  run_layers(session, {shape}, "conv 3x3 16 to 32");

  // the first loaded word of each scratchpad
  for (Spad spad : {Spad::Act, Spad::Wgt}) {
    const unsigned banks = spad == Spad::Act ? 8 : 2;
    const unsigned words = spad == Spad::Act ? 1024 : 512;
    bool found = false;
    for (unsigned bank = 0; bank < banks && !found; ++bank) {
      for (unsigned word = 0; word < words && !found; ++word) {
        StoredWord stored;
        if (!peek(session.log, spad, bank, word, stored)) return;
        if (stored.zero()) continue;
        found = true;
        if (!codewords_consistent(spad, stored))
          session.log.error("upset: %s bank %u word %u holds check bits that do not match its data",
                            name_of(spad), bank, word);
        check_flip(session.log, spad, bank, word, 5);
        check_flip(session.log, spad, bank, word, 70);
      }
    }
    if (!found) session.log.error("upset: no loaded word in the %s scratchpad", name_of(spad));
  }
}
