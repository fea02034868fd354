#include "roi_layers.h"

#include <cinttypes>
#include <cstdio>

#include "npy.h"
#include "session.h"

namespace kb {

RoiRecord read_roi_record(const Memory& memory, const Descriptor& d, unsigned roi) {
  RoiRecordWords words;
  for (unsigned word = 0; word < kRoiRecordWords; ++word) words[word] = memory.read32(d.record_address(roi) + 4 * word);
  return decode_record(words);
}

RoiCensus roi_census(const Memory& memory, const Descriptor& d) {
  RoiCensus count;
  const int64_t width = d.in_w;
  const int64_t height = d.in_h;
  for (unsigned r = 0; r < d.rois; ++r) {
    const RoiRecord record = read_roi_record(memory, d, r);
    if (!record_valid(d, record)) break;
    count.empty_windows += record.window_empty();
    if (d.channel_groups() * record.window_words() <= kBufferWords)
      ++count.one_load;
    else
      ++count.group_by_group;
    count.width_zero += record.width_bins == 0;
    count.width_full += record.width_bins == d.out_w;
    count.bins_past_width += uint64_t{d.out_h} * (d.out_w - record.width_bins);
    for (unsigned i = 0; i < d.out_h; ++i)
      for (unsigned j = 0; j < record.width_bins; ++j)
        for (unsigned a = 0; a < d.samples(); ++a)
          for (unsigned b = 0; b < d.samples(); ++b) {
            const RoiPosition position = roi_position(d, record, j, i, a, b);
            const int64_t rounded[2] = {(position.x_exact + 512) >> 10, (position.y_exact + 512) >> 10};
            const int64_t size[2] = {width, height};
            for (unsigned axis = 0; axis < 2; ++axis) {
              const int64_t value = rounded[axis];
              const int64_t last = 64 * (size[axis] - 1);
              if (value >= -64 && value < 0) ++count.border[2 * axis];
              if (value > last && value <= 64 * size[axis]) ++count.border[2 * axis + 1];
              count.border_limit += value == -64 || value == 64 * size[axis];
              count.just_beyond += (value < -64 && value >= -128) || (value > 64 * size[axis] && value <= 64 * (size[axis] + 1));
              count.far += value < -128 || value > 64 * (size[axis] + 1);
            }
            const BilinearCorners corners = roi_corners(d, position);
            ++count.samples;
            bool inside = false;
            bool miss = false;
            for (unsigned corner = 0; corner < 4; ++corner) {
              if (corners.weight[corner] == 0) continue;
              inside = true;
              miss = miss || !record.in_window(corners.x0 + static_cast<int>(corner & 1),
                                               corners.y0 + static_cast<int>(corner >> 1));
            }
            count.outside += !inside;
            count.misses += inside && miss;
            count.hits += inside && !miss;
          }
  }
  return count;
}

std::string describe_roi(const Memory& memory, const Descriptor& d) {
  char text[300];
  std::snprintf(text, sizeof text, "ROI alignment of a %u x %u map of %u channels, %u ROIs of %u x %u bins, s %u, "
                "tile_h %u", d.in_w, d.in_h, d.in_c, d.rois, d.out_w, d.out_h, d.samples(), d.tile_h);
  std::string result = text;
  if (d.rois > 0) {
    const RoiRecord first = read_roi_record(memory, d, 0);
    std::snprintf(text, sizeof text, ", ROI 0 at (%.3f, %.3f) steps (%.4f, %.4f) (%.4f, %.4f) w_r %u window %ux%u at (%u, %u)",
                  first.p0_x / 65536.0, first.p0_y / 65536.0, first.u_x / 65536.0, first.u_y / 65536.0,
                  first.v_x / 65536.0, first.v_y / 65536.0, first.width_bins, first.window_w, first.window_h,
                  first.window_x, first.window_y);
    result += text;
  }
  if (d.relu) result += " relu";
  if (d.fence) result += " fence";
  return result;
}

std::string describe_census(const RoiCensus& census) {
  char text[400];
  std::snprintf(text, sizeof text,
                "%" PRIu64 " samples, %" PRIu64 " hit, %" PRIu64 " miss, %" PRIu64 " outside; border rule x %" PRIu64
                "/%" PRIu64 " y %" PRIu64 "/%" PRIu64 ", %" PRIu64 " at -1 or size, %" PRIu64 " just beyond, %" PRIu64
                " far; %" PRIu64 " bins past w_r; %u empty windows, %u ROIs in one load, %u group by group",
                census.samples, census.hits, census.misses, census.outside, census.border[0], census.border[1],
                census.border[2], census.border[3], census.border_limit, census.just_beyond, census.far,
                census.bins_past_width, census.empty_windows, census.one_load, census.group_by_group);
  return text;
}

bool dump_block_roi(const std::string& prefix, Session& session, const Descriptor& d) {
  Memory scratch = session.expected;
  Layer layer(d, scratch);
  layer.execute(scratch);
  bool good = layer.dump(prefix);
  const unsigned rois = layer.roi_failing();
  std::vector<int8_t> reduced(size_t{rois} * d.out_h * d.out_w * d.out_c);
  size_t at = 0;
  for (unsigned r = 0; r < rois; ++r)
    for (unsigned i = 0; i < d.out_h; ++i)
      for (unsigned j = 0; j < d.out_w; ++j)
        for (unsigned c = 0; c < d.out_c; ++c)
          reduced[at++] = static_cast<int8_t>(session.tb.memory.read8(d.roi_output_address(r, j, i, c / 16) + c % 16));
  good &= write_npy(prefix + "reduced.npy", reduced, {rois, d.out_h, d.out_w, d.out_c});
  return good;
}

bool run_roi_ring(Session& session, const std::vector<Descriptor>& layers, const char* label) {
  std::vector<DescriptorWords> ring;
  for (const Descriptor& d : layers) {
    const DescriptorWords words = encode(d);
    const ErrorCode code = validate(words, session.expected);
    if (code != kErrNone) {
      session.log.error("%s: test built an invalid descriptor (%s)", label, error_name(code));
      return false;
    }
    if (d.roi()) {
      session.log.note("%s, layer %zu: %s", label, ring.size(), describe_roi(session.expected, d).c_str());
      session.log.note("%s, layer %zu: %s", label, ring.size(),
                       describe_census(roi_census(session.expected, d)).c_str());
    }
    ring.push_back(words);
  }
  session.submit(ring);
  if (!session.wait_idle()) return false;
  const uint32_t code = session.tb.read(reg::kErrCode);
  if (code != 0 && session.model.read(reg::kErrCode) != code)
    session.log.error("block refused descriptor %u with %s (0x%02x), expected %s", session.tb.read(reg::kErrIndex),
                      error_name(code), code, error_name(session.model.read(reg::kErrCode)));
  return session.check(label);
}

}  // namespace kb
