#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "ecc_support.h"

namespace kb {

std::string describe_location(uint32_t location);

// stored bits of one codeword, data (0 to 63) or check (64 to 71)
struct Upset {
  unsigned codeword = 0;
  std::vector<unsigned> positions;
};

// one bit of a codeword drawn at random, a check bit when asked
Upset draw_single(Random& random, Spad spad, bool check_bit);
// two distinct bits of one codeword drawn at random
Upset draw_double(Random& random, Spad spad);

// a word that a layer reads, known by its bytes in memory, with the bits to flip in it
struct WordTarget {
  Spad spad = Spad::Act;
  uint64_t address = 0;
  std::vector<uint8_t> bytes;
  std::vector<Upset> upsets;
  // ring index of the descriptor that reads it, or kNoReader when the test tells the model itself
  unsigned reader = kNoReader;
  // where the specification's scratchpad organization puts the word, looked at first because a
  // search of a whole scratchpad is slow; the search runs when none of them holds it
  std::vector<SpadWord> likely;
  // set once the word has been found in the scratchpad
  SpadWord found;
};

// channel group g of input pixel (x, y), likely where the first tile's window puts it, and the
// first 32 bytes of a chunk, likely in word 0 of either weight bank
WordTarget input_target(const Session& session, const Descriptor& d, unsigned x, unsigned y, unsigned group);
WordTarget weight_target(const Session& session, uint64_t address);

// finds a target that is in the scratchpad now, in its likely words or else exactly once anywhere
bool locate(Session& session, WordTarget& target);

// the words of both activation buffers that hold pixel (x, y) of channel group g of a window whose
// first column and row are (left, top), of the given width and height, loaded at word base
std::vector<SpadWord> window_words(unsigned left, unsigned top, unsigned width, unsigned height, unsigned base,
                                   unsigned x, unsigned y, unsigned group);

// An input word that a hit certainly reads: the first element that the model marks as read, in
// raster order from the top-left pixel, channel group 0, whose bytes are not all alike.
bool certain_input_target(const Session& session, const Descriptor& d, WordTarget* target);
// the first weight word the layer loads: its fused offset weights, else its main weights
WordTarget first_weight_target(const Session& session, const Descriptor& d);

// reads held back so that a layer cannot read a word before its upset: its weights (and fused
// offset weights) for an input word, its input for a weight word, and the records and reference
// points of an attention layer
std::vector<ByteRange> weight_ranges(const Descriptor& d);
std::vector<ByteRange> input_ranges(const Descriptor& d);
std::vector<ByteRange> record_ranges(const Descriptor& d);

// Submits the ring with the model's auto run off and the reads of the held ranges returning hold
// cycles late, waits until every target is loaded, checks its stored code, flips its bits and
// tells the model of each reader. A held read that returns before the targets are in place fails
// the test, since the layer may have read them already. The model's auto run stays off, so that
// the caller can tell it more before it runs.
bool submit_with_upsets(Session& session, const std::vector<DescriptorWords>& ring,
                        const std::vector<ByteRange>& held, std::vector<WordTarget>& targets,
                        unsigned hold = 1200);

// cycles with ecc_ce_o and ecc_ue_o high since the session started
struct FaultPulses {
  uint64_t corrected = 0;
  uint64_t uncorrectable = 0;
};
FaultPulses fault_pulses(const Session& session);

// what the ECC registers must show after a run, exactly as far as the specification makes them
struct EccExpected {
  uint32_t status = 0;
  uint32_t ce_location = 0;
  uint32_t ue_location = 0;
  // a scratchpad whose corrupted word was read counts at least this many codewords, one without
  // none
  unsigned act_count_min = 0;
  unsigned wgt_count_min = 0;
  // pulses of ecc_ce_o and ecc_ue_o since the last check, at least one when set, none otherwise
  bool corrected_pulse = false;
  bool uncorrectable_pulse = false;
  // the uncorrectable report came from a read during a drain
  bool drain = false;
};

// expectation of one corrected codeword read by the layer
EccExpected corrected(const WordTarget& target);

// ECC_STATUS, the locations, ECC_CE_COUNT, INT_STATUS.ECC_CE and the fault outputs since baseline;
// then ECC_CLR and INT_STATUS.ECC_CE on both sides, and baseline moved on, so the next run starts
// from zero
bool check_ecc(Session& session, const EccExpected& expected, FaultPulses& baseline, const char* label);
// the port bins of the reports, once shown right
void cover_reports(uint32_t status, bool both_one_cycle, bool drain);

// a watch over every byte the layer writes; none may be written with its strobe on
unsigned watch_output(Session& session, const Descriptor& d);
bool expect_no_output(Session& session, unsigned watch, const char* label);

// Single-bit upsets at random times in loaded words of both scratchpads while a ring runs, and in
// some rings one double-bit upset. No word is flipped twice in a session, so no codeword collects
// two upsets. Whether a flipped word is read later depends on the schedule, so the reports are
// checked against bounds: nothing uncorrectable without a double-bit upset, sticky bits and counts
// only for a scratchpad that took an upset, and each location one of the flipped codewords. The
// model takes every single-bit upset as a report that may come or not.
class RandomUpsets {
 public:
  RandomUpsets(Session& session, Random random) : session_(session), random_(random) {
    baseline_ = fault_pulses(session);
  }

  // ECC_CLR, then the flips of the next ring: singles always, a double when asked, with the
  // model's auto run off until the block shows whether the double was read. A double given a
  // target goes into that word as soon as its load is seen, else into a random loaded word.
  void arm(bool with_double, const WordTarget* double_target = nullptr);
  // steps like Session::wait_idle and flips bits on the way
  bool wait_idle();
  // a flip due at this point of a polling loop of the caller
  void poll();
  // After a ring: the bounds. A double-bit upset that was read must have halted the block with its
  // code at RING_HEAD, and the model is then told that the descriptor there read it.
  bool check(const char* label);
  bool halted_by_double() const { return halted_by_double_; }

 private:
  struct Flip {
    SpadWord where;
    Upset upset;
  };

  void flip(bool twice);

  Session& session_;
  Random random_;
  FaultPulses baseline_;
  std::vector<Flip> flips_;
  std::vector<uint64_t> used_;
  std::vector<unsigned> due_;
  int double_due_ = -1;
  bool double_armed_ = false;
  WordTarget double_target_;
  bool double_targeted_ = false;
  unsigned polls_ = 0;
  bool halted_by_double_ = false;
};

}  // namespace kb
