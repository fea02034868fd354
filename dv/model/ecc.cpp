#include "ecc.h"

namespace kb {

namespace {

unsigned parity(uint64_t value) { return static_cast<unsigned>(__builtin_parityll(value)); }

}  // namespace

uint8_t ecc_encode(uint64_t data) {
  uint8_t check = 0;
  for (unsigned row = 0; row < kEccCheckBits; ++row) check |= static_cast<uint8_t>(parity(data & kEccCheckRows[row]) << row);
  return check;
}

uint8_t ecc_column(unsigned position) {
  if (position >= kEccCodeBits) return 0;
  if (position >= kEccDataBits) return static_cast<uint8_t>(1u << (position - kEccDataBits));
  uint8_t column = 0;
  for (unsigned row = 0; row < kEccCheckBits; ++row)
    column |= static_cast<uint8_t>((kEccCheckRows[row] >> position & 1) << row);
  return column;
}

EccDecoded ecc_decode(uint64_t data, uint8_t check) {
  EccDecoded decoded;
  decoded.data = data;
  decoded.syndrome = static_cast<uint8_t>(ecc_encode(data) ^ check);
  if (decoded.syndrome == 0) return decoded;
  for (unsigned position = 0; position < kEccCodeBits; ++position) {
    if (ecc_column(position) != decoded.syndrome) continue;
    decoded.outcome = EccOutcome::kCorrected;
    decoded.position = position;
    if (position < kEccDataBits) decoded.data ^= uint64_t{1} << position;
    return decoded;
  }
  decoded.outcome = EccOutcome::kUncorrectable;
  return decoded;
}

EccOutcome ecc_outcome(const std::vector<unsigned>& positions) {
  // the code is linear, so the syndrome of the flips alone decides, whatever the data
  uint8_t syndrome = 0;
  for (unsigned position : positions) syndrome ^= ecc_column(position);
  if (syndrome == 0) return EccOutcome::kNone;
  for (unsigned position = 0; position < kEccCodeBits; ++position)
    if (ecc_column(position) == syndrome) return EccOutcome::kCorrected;
  return EccOutcome::kUncorrectable;
}

const char* ecc_outcome_name(EccOutcome outcome) {
  switch (outcome) {
    case EccOutcome::kNone: return "no error";
    case EccOutcome::kCorrected: return "corrected";
    case EccOutcome::kUncorrectable: return "uncorrectable";
  }
  return "?";
}

uint32_t EccLocation::value() const {
  return ecc::kLocValid | (memory == EccMemory::kWeight ? ecc::kLocMemWeight : 0) | ((bank & 7u) << ecc::kLocBankShift) |
         ((codeword & 3u) << ecc::kLocCodewordShift) | (word & ecc::kLocWordMask);
}

EccLocation ecc_location(uint32_t value) {
  EccLocation location;
  location.memory = value & ecc::kLocMemWeight ? EccMemory::kWeight : EccMemory::kActivation;
  location.bank = value >> ecc::kLocBankShift & 7u;
  location.word = value & ecc::kLocWordMask;
  location.codeword = value >> ecc::kLocCodewordShift & 3u;
  return location;
}

namespace ecc {

uint32_t inject_value(EccMemory memory, unsigned codeword, unsigned bit_a, bool two, unsigned bit_b) {
  return kInjectArm | (memory == EccMemory::kWeight ? kInjectMemWeight : 0) | ((codeword & 3u) << kInjectCodewordShift) |
         (two ? kInjectDouble : 0) | ((bit_a & 0x7fu) << kInjectBitAShift) | ((bit_b & 0x7fu) << kInjectBitBShift);
}

std::vector<unsigned> inject_positions(uint32_t inject) {
  const bool weight = inject & kInjectMemWeight;
  const unsigned codeword = inject >> kInjectCodewordShift & 3u;
  if (!weight && codeword >= kActCodewords) return {};
  std::vector<unsigned> positions;
  const unsigned bit_a = inject >> kInjectBitAShift & 0x7fu;
  const unsigned bit_b = inject >> kInjectBitBShift & 0x7fu;
  if (bit_a < kEccCodeBits) positions.push_back(bit_a);
  // the same position twice is one flip, not a cancelled pair
  if ((inject & kInjectDouble) && bit_b < kEccCodeBits && bit_b != bit_a) positions.push_back(bit_b);
  return positions;
}

}  // namespace ecc

}  // namespace kb
