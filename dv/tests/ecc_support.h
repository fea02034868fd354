#pragma once

#include <cstdint>
#include <vector>

#include "ecc.h"
#include "ram_upset.h"
#include "session.h"

namespace kb {

// one word of a scratchpad, as spad_peek and spad_upset address it
struct SpadWord {
  Spad spad = Spad::Act;
  unsigned bank = 0;
  unsigned word = 0;
};

constexpr unsigned spad_word_bytes(Spad spad) { return spad == Spad::Act ? 16 : 32; }
constexpr unsigned spad_codewords(Spad spad) { return spad == Spad::Act ? kActCodewords : kWgtCodewords; }
inline EccMemory ecc_memory(Spad spad) { return spad == Spad::Act ? EccMemory::kActivation : EccMemory::kWeight; }
inline EccLocation ecc_location(const SpadWord& where, unsigned codeword) {
  return {ecc_memory(where.spad), where.bank, where.word, codeword};
}

// The stored word: data bytes and one check byte per codeword. False when the simulated design
// has no such word.
struct SpadContents {
  uint8_t data[32] = {};
  uint8_t check[4] = {};
};
bool peek_word(const SpadWord& where, SpadContents& contents);
// whether the stored word is a clean encoding of its data
bool word_is_clean(Spad spad, const SpadContents& contents);

// every word that holds these data bytes now (16 for activations, 32 for weights); the caller
// makes the bytes unlikely elsewhere, since every word reads as zero until loaded. A peek reads
// every bit of a word, so a search can be kept to candidates.
std::vector<SpadWord> find_words(Spad spad, const uint8_t* data, const std::vector<SpadWord>* candidates = nullptr);
// words first to first + count - 1 of every bank of a scratchpad
std::vector<SpadWord> spad_words(Spad spad, unsigned first, unsigned count);

// the bytes of a layer's loads as a scratchpad word holds them: channels 16 g to 16 g + 15 of
// input pixel (x, y), and 32-byte word k of a layer's weights from wgt_base
std::vector<uint8_t> input_word(const Session& session, const Descriptor& d, unsigned x, unsigned y, unsigned g);
std::vector<uint8_t> weight_word(const Session& session, const Descriptor& d, unsigned k);

// Inverts stored bits of one codeword (positions 0 to 71, a check bit is 64 + i). With index set
// to a ring index, the model is told that the next run of that descriptor reads the word.
constexpr unsigned kNoReader = ~0u;
bool place_upset(Session& session, const SpadWord& where, unsigned codeword, const std::vector<unsigned>& positions,
                 unsigned index = kNoReader);

// Steps until a word holds data, polling every period cycles, then places the upset in it and
// tells the model that descriptor index reads it. A load writes a whole codeword, so this is the
// way to corrupt a word that a running layer reads: after the load, before the read. The word
// is returned in found. The model must not have run the descriptor yet: submit it with the
// model's auto run off, and run the model after this call.
bool upset_after_load(Session& session, Spad spad, const std::vector<uint8_t>& data, unsigned codeword,
                      const std::vector<unsigned>& positions, unsigned index, SpadWord* found = nullptr,
                      uint64_t limit = 400000, unsigned period = 2,
                      const std::vector<SpadWord>* candidates = nullptr);

// steps until cycle, then places the upset; the caller tells the model who reads it
bool upset_at_cycle(Session& session, uint64_t cycle, const SpadWord& where, unsigned codeword,
                    const std::vector<unsigned>& positions);

// steps until the descriptor at ring index is requested on axi_ar*, so that an upset lands
// before that layer starts
bool wait_for_fetch(Session& session, unsigned index, uint64_t limit = 400000);

// Reads ECC_INJECT_LOC, checks that the word it names holds the expected data with exactly the
// injected bits inverted, and gives the site to the model. data is the word the injection was
// meant for, or empty to check only the flips against the stored data.
bool confirm_injection(Session& session, uint32_t inject, const std::vector<uint8_t>& data = {});

// cycles in which a fault output was high, recorded from the call on
class FaultRecorder {
 public:
  explicit FaultRecorder(Session& session);
  ~FaultRecorder();
  const std::vector<uint64_t>& corrected() const { return corrected_; }
  const std::vector<uint64_t>& uncorrectable() const { return uncorrectable_; }
  void clear() {
    corrected_.clear();
    uncorrectable_.clear();
  }

 private:
  Session& session_;
  std::vector<uint64_t> corrected_;
  std::vector<uint64_t> uncorrectable_;
};

}  // namespace kb
