#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "descriptor.h"
#include "log.h"

namespace kb {

class Layer;

// checks every sample that leaves the interpolator against the integer arithmetic of the
// specification and keeps the blended ones for the double-precision check; the points of an
// attention query are summed and checked once, as the reduced value of their last point, and
// every bin of an ROI-alignment layer is also held to the model's value for that bin
class SamplerMonitor {
 public:
  static SamplerMonitor& instance();

  void begin(Log* log);
  void end();

  uint64_t paired() const { return paired_; }
  uint64_t checked() const { return checked_; }
  unsigned errors() const { return errors_; }
  uint64_t recorded() const { return table_.size() / kColumns; }
  uint64_t reduced() const { return reduced_; }
  uint64_t attention_recorded() const { return attention_table_.size() / kAttentionColumns; }
  uint64_t roi_checked() const { return roi_checked_; }
  size_t roi_pending() const { return roi_expected_.size(); }

  // the bins of an ROI-alignment layer that the model ran as ring entry index, in the order the
  // block walks them: ROI, channel group, bin row, bin
  void expect_roi(const Descriptor& d, const Layer& layer, unsigned index = 0);
  // drops the bins still expected, for a model run that catches up with layers whose bins have
  // already left, as after an abort
  void forget_roi() { roi_expected_.clear(); }
  // rows of py, px, scale, four corner values, four inside flags and the result, one a channel;
  // the reduced attention values go beside it, to attention_NAME in the same folder
  bool write_table(const std::string& path, uint64_t first_row = 0, uint64_t first_attention_row = 0) const;
  // rows of the point count, then fy, fx, a, four corner values and four inside flags of each
  // of up to 16 points, then the reduced value, one a channel
  bool write_attention_table(const std::string& path, uint64_t first_row = 0) const;
  static std::string attention_path(const std::string& path);

  static constexpr unsigned kColumns = 12;
  static constexpr unsigned kMaxPoints = 16;
  static constexpr unsigned kPointColumns = 11;
  static constexpr unsigned kAttentionColumns = 2 + kMaxPoints * kPointColumns;
  static constexpr unsigned kLatency = 2;
  static constexpr unsigned kChannels = 16;

  struct Input {
    uint64_t cycle = 0;
    uint32_t tag = 0;
    uint8_t corner[4][kChannels] = {};
    unsigned corner_valid = 0;
    unsigned frac_y = 0;
    unsigned frac_x = 0;
    unsigned mask = 0;
    bool mask_en = false;
    bool integer_pos = false;
    bool int4 = false;
    bool pad = false;
    int pad_value = 0;
  };

  struct Output {
    uint32_t tag = 0;
    bool int4 = false;
    uint8_t data[2 * kChannels] = {};
  };

  void edge(bool reset, bool clear, bool in_valid, const Input& input, bool out_valid, const Output& output);

 private:
  struct Sample {
    Input input;
    int8_t value[kChannels] = {};
  };

  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));
  Sample blend(const Input& input) const;
  void record(const Sample& sample, const uint8_t* result);
  void complete(const Input& input, const Output& output);
  void reduce(const Input& input, bool out_valid, const Output& output);
  void drop();
  void match_roi(const Input& last, const Output& output);

  Log* log_ = nullptr;
  uint64_t cycle_ = 0;
  uint64_t quiet_until_ = 0;
  uint64_t paired_ = 0;
  uint64_t checked_ = 0;
  unsigned errors_ = 0;
  std::vector<Input> pending_;
  bool staged_valid_ = false;
  Sample staged_;
  // live samples of the last pass by pixel, both halves, for the replay pass
  bool replay_valid_[128] = {};
  Sample replay_[128][2];
  std::vector<int32_t> table_;
  // points of the attention query and channel group in progress
  std::vector<Input> points_;
  uint64_t reduced_ = 0;
  std::vector<int32_t> attention_table_;

  struct RoiBin {
    unsigned descriptor = 0;
    unsigned roi = 0;
    unsigned group = 0;
    unsigned row = 0;
    unsigned column = 0;
    unsigned points = 0;
    int8_t value[kChannels] = {};
  };
  std::deque<RoiBin> roi_expected_;
  uint64_t roi_checked_ = 0;
};

}  // namespace kb
