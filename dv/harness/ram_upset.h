#pragma once

#include <cstdint>

namespace kb {

enum class Spad { Act, Wgt };

// Inverts stored bit `bit` (codeword * 72 + position, position 64..71 = check bits) of word
// `word` of bank `bank` in the RAM simulation model, as a soft error would. Returns false when
// no such bank, word or bit exists in the simulated design.
bool spad_upset(Spad spad, unsigned bank, unsigned word, unsigned bit);

// Reads the stored word (data bytes, little-endian, 16 for Act and 32 for Wgt, and the check
// bytes, one per codeword) without disturbing the simulation, so that a test can find where a
// known pixel or weight word was loaded before it places an upset there. Bits that the model
// holds as unknown read as 0. Returns false as above.
bool spad_peek(Spad spad, unsigned bank, unsigned word, uint8_t* data, uint8_t* check);

// Forgets the RAM models found so far. Every test builds a model of its own, whose scopes
// replace those of the last one, so the testbench calls this whenever it builds one.
void spad_forget_models();

}  // namespace kb
