#include "sampler_monitor.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

#include "layer.h"
#include "npy.h"
#include "svdpi.h"

namespace kb {

namespace {

// tag word packed by the monitor module
constexpr uint32_t kTagPixel = 0x7f;
constexpr uint32_t kTagStageLow = 1u << 10;
constexpr uint32_t kTagReplay = 1u << 11;
constexpr uint32_t kTagReplayWrite = 1u << 12;
constexpr uint32_t kTagAccMapLow = 1u << 13;
constexpr uint32_t kTagAttention = 1u << 18;
constexpr uint32_t kTagPointLast = 1u << 19;
constexpr uint32_t kTagRoi = 1u << 20;
constexpr uint32_t kTagReduced = kTagAttention | kTagRoi;

unsigned pixel_of(uint32_t tag) { return tag & kTagPixel; }

uint8_t byte_of(const svBitVecVal* words, unsigned index) {
  return static_cast<uint8_t>(words[index / 4] >> (8 * (index % 4)));
}

// a fractional or masked sample goes through the blend, every other one is an integer read or
// the pad value
bool blended(const SamplerMonitor::Input& input) {
  return !input.pad && (input.frac_y != 0 || input.frac_x != 0 || input.mask_en);
}

// the weight of a reduced point: a, or 256 / s^2; an ROI step with s = 1 carries no weight
unsigned point_scale(const SamplerMonitor::Input& input) {
  return (input.tag & kTagRoi) && !input.mask_en ? 256 : input.mask;
}

}  // namespace

SamplerMonitor& SamplerMonitor::instance() {
  static SamplerMonitor monitor;
  return monitor;
}

void SamplerMonitor::begin(Log* log) {
  log_ = log;
  cycle_ = 0;
  quiet_until_ = 0;
  errors_ = 0;
  drop();
}

void SamplerMonitor::end() {
  if (!roi_expected_.empty() && log_ != nullptr && cycle_ != 0) {
    const RoiBin& bin = roi_expected_.front();
    error("%zu bins of ROI layers never left the interpolator, the first descriptor %u ROI %u group %u bin (%u, %u)",
          roi_expected_.size(), bin.descriptor, bin.roi, bin.group, bin.column, bin.row);
  }
  drop();
  log_ = nullptr;
}

void SamplerMonitor::drop() {
  pending_.clear();
  points_.clear();
  roi_expected_.clear();
  staged_valid_ = false;
  std::fill(std::begin(replay_valid_), std::end(replay_valid_), false);
}

void SamplerMonitor::error(const char* format, ...) {
  ++errors_;
  if (log_ == nullptr) return;
  char text[400];
  va_list arguments;
  va_start(arguments, format);
  std::vsnprintf(text, sizeof text, format, arguments);
  va_end(arguments);
  log_->error("sampler: %s", text);
}

SamplerMonitor::Sample SamplerMonitor::blend(const Input& input) const {
  Sample sample;
  sample.input = input;
  const unsigned fy = input.frac_y;
  const unsigned fx = input.frac_x;
  const unsigned raw[4] = {(64 - fx) * (64 - fy), fx * (64 - fy), (64 - fx) * fy, fx * fy};
  const unsigned scale = input.mask_en ? input.mask : 256;
  unsigned weight[4];
  for (unsigned corner = 0; corner < 4; ++corner)
    weight[corner] = (((input.corner_valid >> corner) & 1 ? raw[corner] : 0) * scale + 128) >> 8;
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    if (input.pad) {
      sample.value[channel] = static_cast<int8_t>(input.pad_value);
      continue;
    }
    int64_t sum = 0;
    for (unsigned corner = 0; corner < 4; ++corner)
      sum += int64_t{static_cast<int8_t>(input.corner[corner][channel])} * weight[corner];
    sample.value[channel] = static_cast<int8_t>(std::clamp<int64_t>((sum + 2048) >> 12, -128, 127));
  }
  return sample;
}

void SamplerMonitor::record(const Sample& sample, const uint8_t* result) {
  ++checked_;
  if (!blended(sample.input)) return;
  const Input& input = sample.input;
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    table_.push_back(static_cast<int32_t>(input.frac_y));
    table_.push_back(static_cast<int32_t>(input.frac_x));
    table_.push_back(input.mask_en ? static_cast<int32_t>(input.mask) : 256);
    for (unsigned corner = 0; corner < 4; ++corner) {
      const bool inside = (input.corner_valid >> corner) & 1;
      table_.push_back(inside ? static_cast<int8_t>(input.corner[corner][channel]) : 0);
    }
    for (unsigned corner = 0; corner < 4; ++corner) table_.push_back((input.corner_valid >> corner) & 1);
    table_.push_back(static_cast<int8_t>(result[channel]));
  }
}

void SamplerMonitor::complete(const Input& input, const Output& output) {
  const unsigned pixel = pixel_of(input.tag);
  const bool pair = (input.tag & kTagAccMapLow) != 0;
  const unsigned halves = pair ? 2 : 1;
  Sample expected[2];

  if (input.tag & kTagReplay) {
    if (!replay_valid_[pixel]) {
      error("replay output for pixel %u, which no live sample of the pass wrote", pixel);
      return;
    }
    expected[0] = replay_[pixel][0];
    expected[1] = replay_[pixel][1];
  } else if (blended(input) || pair || (input.tag & kTagReplayWrite)) {
    if (pair) {
      if (!staged_valid_) {
        error("second half of an INT4 pair for pixel %u without a staged first half", pixel);
        return;
      }
      expected[0] = staged_;
      expected[1] = blend(input);
      staged_valid_ = false;
    } else {
      expected[0] = blend(input);
    }
    if (input.tag & kTagReplayWrite) {
      replay_valid_[pixel] = true;
      replay_[pixel][0] = expected[0];
      replay_[pixel][1] = expected[1];
    }
  } else {
    // integer samples of standard layers take the bypass and are checked by the layer result
    return;
  }

  for (unsigned half = 0; half < halves; ++half) {
    const uint8_t* got = output.data + kChannels * half;
    for (unsigned channel = 0; channel < kChannels; ++channel) {
      if (static_cast<int8_t>(got[channel]) == expected[half].value[channel]) continue;
      const Input& wrong = expected[half].input;
      error("pixel %u%s%s half %u channel %u gave %d, expected %d (fractions y %u x %u, mask %u%s, "
            "corners %d %d %d %d, inside 0x%x)",
            pixel, input.tag & kTagReplay ? " replayed" : "", pair ? " int4 pair" : "", half, channel,
            static_cast<int8_t>(got[channel]), expected[half].value[channel], wrong.frac_y, wrong.frac_x,
            wrong.mask, wrong.mask_en ? "" : " off", static_cast<int8_t>(wrong.corner[0][channel]),
            static_cast<int8_t>(wrong.corner[1][channel]), static_cast<int8_t>(wrong.corner[2][channel]),
            static_cast<int8_t>(wrong.corner[3][channel]), wrong.corner_valid);
      return;
    }
    record(expected[half], got);
  }
}

void SamplerMonitor::expect_roi(const Descriptor& d, const Layer& layer, unsigned index) {
  const RoiData& roi = layer.data().roi;
  const unsigned s = d.samples();
  for (unsigned r = 0; r < roi.failing; ++r)
    for (unsigned g = 0; g < d.channel_groups(); ++g)
      for (unsigned i = 0; i < d.out_h; ++i)
        for (unsigned j = 0; j < d.out_w; ++j) {
          RoiBin bin;
          bin.descriptor = index;
          bin.roi = r;
          bin.group = g;
          bin.row = i;
          bin.column = j;
          bin.points = j < roi.records[r].width_bins ? s * s : 1;
          const size_t at = ((size_t{r} * d.out_h + i) * d.out_w + j) * d.out_c + 16 * g;
          for (unsigned channel = 0; channel < kChannels; ++channel) bin.value[channel] = roi.reduced[at + channel];
          roi_expected_.push_back(bin);
        }
}

// a bin that no model run announced, as in a layer cut short by an AXI error, is checked by the
// arithmetic alone
void SamplerMonitor::match_roi(const Input& last, const Output& output) {
  if (roi_expected_.empty()) return;
  const RoiBin bin = roi_expected_.front();
  roi_expected_.pop_front();
  ++roi_checked_;
  if (points_.size() != bin.points) {
    error("descriptor %u ROI %u group %u bin (%u, %u) took %zu points, expected %u (tag 0x%05x)", bin.descriptor,
          bin.roi, bin.group, bin.column, bin.row, points_.size(), bin.points, last.tag);
    return;
  }
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    const int8_t got = static_cast<int8_t>(output.data[channel]);
    if (got == bin.value[channel]) continue;
    error("descriptor %u ROI %u group %u bin (%u, %u) channel %u gave %d, the model gives %d", bin.descriptor, bin.roi,
          bin.group, bin.column, bin.row, 16 * bin.group + channel, got, bin.value[channel]);
    return;
  }
}

// An attention point is blended with its weight a in place of the mask and leaves no output,
// except the last point of a query and channel group, which carries the rounded sum of them all.
// The samples of an ROI bin take the same path with the weight 256 / s^2.
void SamplerMonitor::reduce(const Input& input, bool out_valid, const Output& output) {
  const unsigned pixel = pixel_of(input.tag);
  points_.push_back(input);
  if (points_.size() > kMaxPoints) {
    error("attention query %u has more than %u points before one tagged last", pixel, kMaxPoints);
    points_.clear();
    return;
  }
  const bool last = (input.tag & kTagPointLast) != 0;
  if (!last) {
    if (out_valid) error("output for attention point %zu of query %u, which is not its last", points_.size() - 1, pixel);
    return;
  }
  if (!out_valid) {
    error("last attention point of query %u did not leave %u cycles after it entered", pixel, kLatency);
    points_.clear();
    return;
  }
  if (output.tag != input.tag) {
    error("output tag 0x%05x differs from the last point's tag 0x%05x", output.tag, input.tag);
    points_.clear();
    return;
  }
  ++paired_;
  ++checked_;
  ++reduced_;

  int64_t sums[kChannels] = {};
  for (const Input& point : points_) {
    const unsigned fy = point.frac_y;
    const unsigned fx = point.frac_x;
    const unsigned raw[4] = {(64 - fx) * (64 - fy), fx * (64 - fy), (64 - fx) * fy, fx * fy};
    for (unsigned corner = 0; corner < 4; ++corner) {
      const unsigned weight = (((point.corner_valid >> corner) & 1 ? raw[corner] : 0) * point_scale(point) + 128) >> 8;
      for (unsigned channel = 0; channel < kChannels; ++channel)
        sums[channel] += int64_t{static_cast<int8_t>(point.corner[corner][channel])} * weight;
    }
  }
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    const int8_t expected = static_cast<int8_t>(std::clamp<int64_t>((sums[channel] + 2048) >> 12, -128, 127));
    const int8_t got = static_cast<int8_t>(output.data[channel]);
    if (got == expected) continue;
    error("%s %u channel %u gave %d, expected %d (%zu points, sum %lld)",
          input.tag & kTagRoi ? "ROI bin of pixel" : "attention query", pixel, channel, got, expected, points_.size(),
          static_cast<long long>(sums[channel]));
    if (input.tag & kTagRoi) match_roi(input, output);
    points_.clear();
    return;
  }
  if (input.tag & kTagRoi) match_roi(input, output);

  for (unsigned channel = 0; channel < kChannels; ++channel) {
    attention_table_.push_back(static_cast<int32_t>(points_.size()));
    for (unsigned index = 0; index < kMaxPoints; ++index) {
      if (index >= points_.size()) {
        attention_table_.insert(attention_table_.end(), kPointColumns, 0);
        continue;
      }
      const Input& point = points_[index];
      attention_table_.push_back(static_cast<int32_t>(point.frac_y));
      attention_table_.push_back(static_cast<int32_t>(point.frac_x));
      attention_table_.push_back(static_cast<int32_t>(point_scale(point)));
      for (unsigned corner = 0; corner < 4; ++corner) {
        const bool inside = (point.corner_valid >> corner) & 1;
        attention_table_.push_back(inside ? static_cast<int8_t>(point.corner[corner][channel]) : 0);
      }
      for (unsigned corner = 0; corner < 4; ++corner) attention_table_.push_back((point.corner_valid >> corner) & 1);
    }
    attention_table_.push_back(static_cast<int8_t>(output.data[channel]));
  }
  points_.clear();
}

void SamplerMonitor::edge(bool reset, bool clear, bool in_valid, const Input& input, bool out_valid,
                          const Output& output) {
  const uint64_t now = ++cycle_;
  if (reset || clear) {
    drop();
    quiet_until_ = now + kLatency;
    return;
  }
  if (in_valid) {
    pending_.push_back(input);
    pending_.back().cycle = now;
  }

  // the input that entered exactly kLatency edges ago leaves now
  const bool due = !pending_.empty() && pending_.front().cycle + kLatency == now;
  Input entered;
  if (due) {
    entered = pending_.front();
    pending_.erase(pending_.begin());
  }
  if (!pending_.empty() && pending_.front().cycle + kLatency < now) {
    error("input of cycle %llu was skipped", static_cast<unsigned long long>(pending_.front().cycle));
    pending_.erase(pending_.begin());
  }

  if (!due) {
    if (out_valid && now > quiet_until_)
      error("output for pixel %u with no input %u cycles earlier", pixel_of(output.tag), kLatency);
    return;
  }
  if (!points_.empty() && !(entered.tag & kTagReduced)) {
    error("attention query %u ended without a point tagged last", pixel_of(points_.back().tag));
    points_.clear();
  }
  if (entered.tag & kTagReduced) {
    reduce(entered, out_valid, output);
    return;
  }
  if (entered.tag & kTagStageLow) {
    // the first half of an INT4 pair waits in the staging register and need not leave
    staged_ = blend(entered);
    staged_valid_ = (entered.tag & kTagReplay) == 0;
    if (out_valid && !(output.tag & kTagStageLow))
      error("output tag 0x%04x while the first half of pixel %u is staged", output.tag, pixel_of(entered.tag));
    return;
  }
  if (!out_valid) {
    error("sample of pixel %u that entered %u cycles ago did not leave", pixel_of(entered.tag), kLatency);
    return;
  }
  if (output.tag != entered.tag) {
    error("output tag 0x%04x differs from the input tag 0x%04x of %u cycles before", output.tag, entered.tag,
          kLatency);
    return;
  }
  ++paired_;
  complete(entered, output);
}

bool SamplerMonitor::write_table(const std::string& path, uint64_t first_row, uint64_t first_attention_row) const {
  const uint64_t first = std::min<uint64_t>(first_row, recorded());
  const std::vector<int32_t> rows(table_.begin() + static_cast<std::ptrdiff_t>(first * kColumns), table_.end());
  bool good = write_npy(path, rows, {static_cast<unsigned>(recorded() - first), kColumns});
  good &= write_attention_table(attention_path(path), first_attention_row);
  return good;
}

bool SamplerMonitor::write_attention_table(const std::string& path, uint64_t first_row) const {
  const uint64_t first = std::min<uint64_t>(first_row, attention_recorded());
  const std::vector<int32_t> rows(attention_table_.begin() + static_cast<std::ptrdiff_t>(first * kAttentionColumns),
                                  attention_table_.end());
  return write_npy(path, rows, {static_cast<unsigned>(attention_recorded() - first), kAttentionColumns});
}

std::string SamplerMonitor::attention_path(const std::string& path) {
  const size_t slash = path.find_last_of('/');
  const size_t name = slash == std::string::npos ? 0 : slash + 1;
  return path.substr(0, name) + "attention_" + path.substr(name);
}

}  // namespace kb

extern "C" void kb_sampler_edge(svBit reset, svBit clear, svBit in_valid, const svBitVecVal* in_tag,
                                const svBitVecVal* in_corner, const svBitVecVal* in_corner_valid,
                                const svBitVecVal* in_frac_y, const svBitVecVal* in_frac_x,
                                const svBitVecVal* in_mask, svBit in_mask_en, svBit in_integer_pos,
                                svBit in_int4, svBit in_pad, const svBitVecVal* in_pad_value, svBit out_valid,
                                const svBitVecVal* out_tag, svBit out_int4, const svBitVecVal* out_data) {
  kb::SamplerMonitor::Input input;
  kb::SamplerMonitor::Output output;
  if (in_valid) {
    input.tag = in_tag[0];
    for (unsigned corner = 0; corner < 4; ++corner)
      for (unsigned channel = 0; channel < kb::SamplerMonitor::kChannels; ++channel)
        input.corner[corner][channel] = kb::byte_of(in_corner, 16 * corner + channel);
    input.corner_valid = in_corner_valid[0] & 0xf;
    input.frac_y = in_frac_y[0] & 0x3f;
    input.frac_x = in_frac_x[0] & 0x3f;
    input.mask = in_mask[0] & 0xff;
    input.mask_en = in_mask_en;
    input.integer_pos = in_integer_pos;
    input.int4 = in_int4;
    input.pad = in_pad;
    input.pad_value = static_cast<int8_t>(in_pad_value[0] & 0xff);
  }
  if (out_valid) {
    output.tag = out_tag[0];
    output.int4 = out_int4;
    for (unsigned index = 0; index < 2 * kb::SamplerMonitor::kChannels; ++index)
      output.data[index] = kb::byte_of(out_data, index);
  }
  kb::SamplerMonitor::instance().edge(reset, clear, in_valid, input, out_valid, output);
}
