#pragma once

#include <cstdint>

namespace kb {

// splitmix64 seeding into xoshiro256**, so streams are identical on every
// compiler (the standard distributions are not)
class Random {
 public:
  explicit Random(uint64_t seed = 1) { reseed(seed); }

  void reseed(uint64_t seed) {
    uint64_t value = seed;
    for (auto& word : state_) {
      value += 0x9e3779b97f4a7c15ull;
      uint64_t mixed = value;
      mixed = (mixed ^ (mixed >> 30)) * 0xbf58476d1ce4e5b9ull;
      mixed = (mixed ^ (mixed >> 27)) * 0x94d049bb133111ebull;
      word = mixed ^ (mixed >> 31);
    }
  }

  uint64_t next() {
    const uint64_t result = rotate(state_[1] * 5, 7) * 9;
    const uint64_t shifted = state_[1] << 17;
    state_[2] ^= state_[0];
    state_[3] ^= state_[1];
    state_[1] ^= state_[2];
    state_[0] ^= state_[3];
    state_[2] ^= shifted;
    state_[3] = rotate(state_[3], 45);
    return result;
  }

  // inclusive bounds
  int64_t range(int64_t low, int64_t high) {
    if (high <= low) return low;
    const uint64_t span = static_cast<uint64_t>(high - low) + 1;
    return low + static_cast<int64_t>(next() % span);
  }

  uint32_t below(uint32_t bound) { return bound ? static_cast<uint32_t>(next() % bound) : 0; }

  // true with probability percent / 100
  bool chance(unsigned percent) { return below(100) < percent; }

  uint8_t byte() { return static_cast<uint8_t>(next() >> 56); }

  Random fork(uint64_t stream) { return Random(next() ^ (stream * 0xd1342543de82ef95ull)); }

 private:
  static uint64_t rotate(uint64_t value, int amount) {
    return (value << amount) | (value >> (64 - amount));
  }

  uint64_t state_[4];
};

}  // namespace kb
