#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace kb {

// Hsiao (72, 64): positions 0 to 63 are the data bits of a codeword, 64 to 71 its check bits
constexpr unsigned kEccDataBits = 64;
constexpr unsigned kEccCheckBits = 8;
constexpr unsigned kEccCodeBits = 72;
constexpr std::array<uint64_t, kEccCheckBits> kEccCheckRows = {
    0xf1000000001fffffull, 0xe300000fffe0003full, 0xc7003ff003e007c1ull, 0x8f0fc0f03c207842ull,
    0x1f71c711c4438884ull, 0x3eb65926488c9108ull, 0x7cdaaa4a91152210ull, 0xf8ed348d221a4420ull};

// scratchpad geometry as the location registers number it
constexpr unsigned kActCodewords = 2;
constexpr unsigned kWgtCodewords = 4;
constexpr unsigned kActBanks = 8;
constexpr unsigned kActBankWords = 1024;
constexpr unsigned kWgtBanks = 2;
constexpr unsigned kWgtBankWords = 512;
constexpr unsigned kEccInitCycles = 1024;
constexpr uint32_t kEccCountMax = 0xffff;

uint8_t ecc_encode(uint64_t data);
// syndrome of a single error at a position
uint8_t ecc_column(unsigned position);

enum class EccOutcome : uint8_t { kNone, kCorrected, kUncorrectable };

struct EccDecoded {
  EccOutcome outcome = EccOutcome::kNone;
  uint64_t data = 0;  // corrected, or as read when uncorrectable
  uint8_t syndrome = 0;
  unsigned position = 0;  // the corrected position
};

EccDecoded ecc_decode(uint64_t data, uint8_t check);

// what a read finds in a codeword whose stored bits at these positions are inverted; a position
// listed twice cancels, positions past 71 are ignored
EccOutcome ecc_outcome(const std::vector<unsigned>& positions);

const char* ecc_outcome_name(EccOutcome outcome);

enum class EccMemory : uint8_t { kActivation = 0, kWeight = 1 };

// one codeword of a scratchpad word, as ECC_CE_LOC, ECC_UE_LOC and ECC_INJECT_LOC show it
struct EccLocation {
  EccMemory memory = EccMemory::kActivation;
  unsigned bank = 0;
  unsigned word = 0;
  unsigned codeword = 0;

  // register value with VALID set
  uint32_t value() const;
  bool operator==(const EccLocation& other) const {
    return memory == other.memory && bank == other.bank && word == other.word && codeword == other.codeword;
  }
};

namespace ecc {
constexpr uint32_t kLocWordMask = 0x3ffu;
constexpr unsigned kLocCodewordShift = 12;
constexpr unsigned kLocBankShift = 16;
constexpr uint32_t kLocMemWeight = 1u << 20;
constexpr uint32_t kLocValid = 1u << 31;
// the fields that name the word, which only the block knows for an injection
constexpr uint32_t kLocSiteMask = kLocWordMask | (7u << kLocBankShift);

constexpr uint32_t kStatusActCe = 1u << 0;
constexpr uint32_t kStatusWgtCe = 1u << 1;
constexpr uint32_t kStatusActUe = 1u << 2;
constexpr uint32_t kStatusWgtUe = 1u << 3;

constexpr uint32_t kInjectArm = 1u << 0;
constexpr uint32_t kInjectMemWeight = 1u << 1;
constexpr unsigned kInjectCodewordShift = 2;
constexpr uint32_t kInjectDouble = 1u << 4;
constexpr unsigned kInjectBitAShift = 8;
constexpr unsigned kInjectBitBShift = 16;
constexpr uint32_t kInjectFields = 0x007f7f1fu;

// ECC_INJECT value for one or two positions of one codeword
uint32_t inject_value(EccMemory memory, unsigned codeword, unsigned bit_a, bool two = false, unsigned bit_b = 0);
// the stored positions an injection inverts, none for a codeword the scratchpad lacks
std::vector<unsigned> inject_positions(uint32_t inject);
}  // namespace ecc

EccLocation ecc_location(uint32_t value);

}  // namespace kb
