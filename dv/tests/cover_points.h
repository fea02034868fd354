#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "attention_layers.h"
#include "descriptor.h"
#include "layer.h"
#include "roi_layers.h"

namespace kb {

class Session;

// the test plan's bins at the ports, counted over every test of one run
class CoverPoints {
 public:
  static CoverPoints& instance();

  // the test now running, named against the bins it hits
  void begin_test(const std::string& name) { test_ = name; }
  void hit(const std::string& bin);
  const std::vector<std::string>& bins() const { return names_; }
  uint64_t count(const std::string& bin) const;
  // names hit that the plan does not define; a test that hits one fails
  const std::vector<std::string>& undefined() const { return undefined_; }

  // one line per defined bin, zero counts included
  bool write(const std::string& path) const;
  // one line per defined bin with the tests that hit it, or a dash
  bool write_tests(const std::string& path) const;

 private:
  CoverPoints();
  void define(const std::string& bin);

  std::vector<std::string> names_;
  std::map<std::string, uint64_t> counts_;
  std::map<std::string, std::vector<std::string>> tests_;
  std::string test_;
  std::vector<std::string> undefined_;
};

// the memory a descriptor reads, by request class
struct ReadRegions {
  ByteRange input{};
  ByteRange weights{};
  ByteRange parameters{};
  ByteRange records{};
  ByteRange offset_weights{};
  ByteRange offset_parameters{};
  // the codebook's beat, read with the descriptor
  ByteRange codebook{};
  // the level table, value maps, records and reference points of an attention layer
  std::vector<ByteRange> attention;
  bool memory_offsets = false;
  bool fused = false;
};

// what one session saw at the ports; a bin counts only once the block is shown right
class CoverTracker {
 public:
  explicit CoverTracker(Session& session) : session_(session) {}

  void layer_completed(const Descriptor& descriptor);
  void read_issued(uint64_t address, unsigned length, unsigned id);
  void apb_done(const ApbTransfer& transfer);
  void reset_asserted();
  void checked(bool passed);
  void finish();

 private:
  struct Pending {
    std::string bin;
    bool baseline_set;
    unsigned completed_at;
  };

  void count_layer(const Descriptor& d);
  // a weight layer right after another without a fence, with a codebook on one or both sides
  std::string codebook_change(const Descriptor& d) const;
  void count_attention(const Descriptor& d, const PointCensus& points);
  void count_roi(const Descriptor& d, const RoiCensus& samples, unsigned all_groups, unsigned group_by_group);
  void record_error();
  void count_ecc();
  std::string classify_read_error(const Descriptor& d, unsigned index) const;
  std::string classify_attention_error(const Descriptor& d, unsigned index) const;
  std::string classify_roi_error(const Descriptor& d, unsigned index) const;
  std::string classify_abort() const;
  bool ring_address(uint64_t address) const;
  void add_pending(const std::string& bin, bool baseline_now);

  Session& session_;
  std::vector<Descriptor> completed_;
  std::vector<std::string> completed_changes_;
  // the layer completed last, for the codebook changes
  Descriptor previous_{};
  bool previous_valid_ = false;
  std::vector<std::pair<Descriptor, PointCensus>> completed_attention_;
  // an ROI layer with its census and its ROIs of two or more groups whose windows load at once or not
  struct RoiCompleted {
    Descriptor d;
    RoiCensus census;
    unsigned all_groups;
    unsigned group_by_group;
  };
  std::vector<RoiCompleted> completed_roi_;
  std::vector<Pending> pending_;

  // port history for the abort states
  uint64_t read_address_[16] = {};
  bool fetched_ = false;
  bool newest_fenced_ = false;
  bool newest_started_ = false;
  ReadRegions newest_regions_;
  bool tensor_read_since_fetch_ = false;
  bool enable_ = false;
  bool rung_ = false;
  bool known_idle_ = true;

  // the error last recorded, so a code held across several checks counts once
  unsigned error_epoch_ = 0;
  unsigned recorded_code_ = 0;
  unsigned recorded_index_ = 0;
  unsigned recorded_epoch_ = ~0u;
  // ECC_INJECT_LOC as last counted
  uint32_t injection_seen_ = 0;
};

}  // namespace kb
