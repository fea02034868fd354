#include <cinttypes>
#include <functional>

#include "common.h"
#include "roi_layers.h"
#include "sampler_monitor.h"

using namespace kb;

namespace {

RoiShape small_shape(unsigned rois) {
  RoiShape shape;
  shape.map_w = 12;
  shape.map_h = 8;
  shape.channels = 32;
  shape.out_w = 6;
  shape.out_h = 3;
  shape.samples_log2 = 1;
  shape.tile_h = 2;
  shape.rois = rois;
  shape.length_min = 3;
  shape.length_max = 8;
  shape.height_min = 2;
  shape.height_max = 4;
  shape.angle_max = 30;
  shape.widths = RoiWidths::kRandom;
  shape.irq_en = false;
  return shape;
}

// one ROI of one bin with nothing sampled: a record, the parameters and one store
Descriptor cheap_layer(Session& session) {
  RoiShape shape;
  shape.map_w = 2;
  shape.map_h = 2;
  shape.out_w = 1;
  shape.out_h = 1;
  shape.samples_log2 = 0;
  shape.rois = 1;
  shape.windows = RoiWindows::kEmpty;
  shape.irq_en = false;
  const Descriptor d = session.stimulus.build_roi(shape);
  session.stimulus.set_roi_record(d, 0, RoiRecord{});
  return d;
}

// a box placed by hand, its window the bounding rectangle of its samples widened by a pixel
RoiRecord placed_record(Session& session, const Descriptor& d, double left, double top, double right, double bottom) {
  Random& random = session.random;
  RoiBox box;
  box.length = 4 + random.below(7);
  box.height = 2 + random.below(3);
  box.angle = static_cast<double>(random.range(-30, 30));
  box.centre_x = left + box.length / 2 + random.below(static_cast<uint32_t>(std::max(1.0, right - left - box.length)));
  box.centre_y = top + box.length / 2 + random.below(static_cast<uint32_t>(std::max(1.0, bottom - top - box.length)));
  RoiRecord record = box_record(d, box, 1 + random.below(d.out_w));
  bounding_window(d, record, 1);
  return record;
}

uint32_t roi_read(Session& session, const char* label, unsigned wanted) {
  const uint32_t value = session.read(reg::kErrRoi);
  if (value != wanted) session.log.error("%s: ERR_ROI %u, expected %u", label, value, wanted);
  return value;
}

void clear_error(Session& session) {
  session.write(reg::kIntStatus, reg::kIntError);
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
}

uint64_t map_address(const Descriptor& d, unsigned x, unsigned y, unsigned group) {
  return d.in_base + 16ull * x + uint64_t{y} * d.in_row_stride + uint64_t{group} * d.in_group_stride;
}

struct BadRoi {
  const char* name;
  unsigned code;
  std::function<void(DescriptorWords&)> edit;
};

std::function<void(DescriptorWords&)> bits(unsigned index, uint32_t set) {
  return [index, set](DescriptorWords& w) { w[index] |= set; };
}

std::function<void(DescriptorWords&)> field(unsigned index, unsigned shift, unsigned width, uint32_t value) {
  return [index, shift, width, value](DescriptorWords& w) {
    const uint32_t mask = (width == 32 ? ~0u : ((1u << width) - 1)) << shift;
    w[index] = (w[index] & ~mask) | ((value << shift) & mask);
  };
}

std::function<void(DescriptorWords&)> both(std::function<void(DescriptorWords&)> first,
                                           std::function<void(DescriptorWords&)> second) {
  return [first, second](DescriptorWords& w) {
    first(w);
    second(w);
  };
}

std::function<void(DescriptorWords&)> channels(unsigned in_c, unsigned out_c) {
  return field(3, 0, 32, (in_c & 0xfff) | ((out_c & 0xfff) << 16));
}

std::vector<BadRoi> bad_rois() {
  const auto samples = [](unsigned value) { return field(7, 0, 2, value); };
  const auto rois = [](unsigned value) { return field(7, 16, 11, value); };
  const auto out_w = [](unsigned value) { return field(4, 0, 12, value); };
  const auto out_h = [](unsigned value) { return field(4, 16, 12, value); };
  const auto tile_h = [](unsigned value) { return field(5, 8, 8, value); };
  const auto add = [](unsigned index, uint32_t amount) {
    return [index, amount](DescriptorWords& w) { w[index] += amount; };
  };
  return {
      // the opcode range, read again for opcode 5
      {"opcode 6", kErrOpcode, field(0, 0, 4, 6)},
      {"opcode 7", kErrOpcode, field(0, 0, 4, 7)},
      {"opcode 15", kErrOpcode, field(0, 0, 4, 15)},

      // reserved bits of word 7 and of the words reserved in every mode
      {"roi word bit 2", kErrReserved, bits(7, 1u << 2)},
      {"roi word bit 15", kErrReserved, bits(7, 1u << 15)},
      {"roi word bit 27", kErrReserved, bits(7, 1u << 27)},
      {"roi word bit 31", kErrReserved, bits(7, 1u << 31)},
      {"ctrl bit 7", kErrReserved, bits(0, 1u << 7)},
      {"ctrl bit 24", kErrReserved, bits(0, 1u << 24)},
      {"geom bit 30", kErrReserved, bits(1, 1u << 30)},
      {"in_size bit 12", kErrReserved, bits(2, 1u << 12)},
      {"channels bit 28", kErrReserved, bits(3, 1u << 28)},
      {"out_size bit 12", kErrReserved, bits(4, 1u << 12)},
      {"tile bit 24", kErrReserved, bits(5, 1u << 24)},
      {"clip bit 16", kErrReserved, bits(6, 1u << 16)},
      {"map base bit 40", kErrReserved, bits(9, 1u << 8)},
      {"output base bit 63", kErrReserved, bits(14, 1u << 31)},
      {"weight base bit 40", kErrReserved, bits(19, 1u << 8)},
      {"parameter base bit 50", kErrReserved, bits(21, 1u << 18)},
      {"table base bit 40", kErrReserved, bits(23, 1u << 8)},
      {"offset weight base bit 40", kErrReserved, bits(27, 1u << 8)},
      {"offset parameter base bit 60", kErrReserved, bits(29, 1u << 28)},
      {"word 30", kErrReserved, bits(30, 1u)},
      {"word 31", kErrReserved, bits(31, 1u << 31)},

      // fields of other modes
      {"int4 weights", kErrRoiField, bits(0, 1u << 4)},
      {"mask", kErrRoiField, bits(0, 1u << 8)},
      {"memory offsets", kErrRoiField, bits(0, 1u << 9)},
      {"offset groups 1", kErrRoiField, bits(0, 1u << 10)},
      {"offset groups 3", kErrRoiField, bits(0, 3u << 10)},
      {"pool 1x2", kErrRoiField, bits(0, 1u << 13)},
      {"pool 2x2", kErrRoiField, bits(0, 3u << 13)},
      {"offset output", kErrRoiField, bits(0, 1u << 15)},
      {"pad value 5", kErrRoiField, bits(0, 0x05u << 16)},
      {"pad value -128", kErrRoiField, bits(0, 0x80u << 16)},
      {"kernel_h 1", kErrRoiField, bits(1, 1u)},
      {"kernel_w 3", kErrRoiField, bits(1, 3u << 3)},
      {"stride_h 1", kErrRoiField, bits(1, 1u << 6)},
      {"stride_w 2", kErrRoiField, bits(1, 2u << 8)},
      {"dil_h 1", kErrRoiField, bits(1, 1u << 10)},
      {"dil_w 4", kErrRoiField, bits(1, 4u << 13)},
      {"pad_top 1", kErrRoiField, bits(1, 1u << 16)},
      {"pad_left 31", kErrRoiField, bits(1, 31u << 21)},
      {"margin 15", kErrRoiField, bits(1, 15u << 26)},
      {"geometry of a 3 x 3 convolution", kErrRoiField, field(1, 0, 32, 3 | 3 << 3 | 1 << 6 | 1 << 8 | 1 << 10 | 1 << 13)},
      {"tile_w 1", kErrRoiField, field(5, 0, 8, 1)},
      {"tile_w 255", kErrRoiField, field(5, 0, 8, 255)},
      {"weight base", kErrRoiField, field(18, 0, 32, 0x1000)},
      {"weight base high", kErrRoiField, field(19, 0, 8, 1)},
      {"offset row stride", kErrRoiField, field(25, 0, 32, 64)},
      {"offset weight base", kErrRoiField, field(26, 0, 32, 0x40)},
      {"offset weight base high", kErrRoiField, field(27, 0, 8, 0x80)},
      {"offset parameter base", kErrRoiField, field(28, 0, 32, 0x10)},
      {"offset parameter base high", kErrRoiField, field(29, 0, 8, 1)},

      // s, R, bins and channels in range
      {"samples_log2 3", kErrRoiShape, samples(3)},
      {"R 0", kErrRoiShape, rois(0)},
      {"R 1025", kErrRoiShape, rois(1025)},
      {"R 2047", kErrRoiShape, rois(2047)},
      {"out_w 129", kErrRoiShape, out_w(129)},
      {"out_w 4095", kErrRoiShape, out_w(4095)},
      {"out_h 33", kErrRoiShape, out_h(33)},
      {"out_h 4095", kErrRoiShape, out_h(4095)},
      {"C 8", kErrRoiShape, channels(8, 8)},
      {"C 24", kErrRoiShape, channels(24, 24)},
      {"C 272", kErrRoiShape, channels(272, 272)},
      {"C 4080", kErrRoiShape, channels(4080, 4080)},
      {"out_c 16 of in_c 32", kErrRoiShape, channels(32, 16)},
      {"out_c 0 of in_c 32", kErrRoiShape, channels(32, 0)},
      {"in_c 0 of out_c 32", kErrRoiShape, channels(0, 32)},

      // sizes
      {"C 0", kErrSize, channels(0, 0)},
      {"out_w 0", kErrSize, out_w(0)},
      {"out_h 0", kErrSize, out_h(0)},
      {"in_w 0", kErrSize, field(2, 0, 12, 0)},
      {"in_h 0", kErrSize, field(2, 16, 12, 0)},

      // tile rows against out_w, clip, the table alignment and the map layout
      {"tile_h 0", kErrTileShape, tile_h(0)},
      {"tile_h x out_w 132", kErrTileShape, tile_h(22)},
      {"tile_h x out_w 130", kErrTileShape, both(out_w(65), tile_h(2))},
      {"tile_h x out_w 256", kErrTileShape, both(out_w(128), tile_h(2))},
      {"clip", kErrClip, field(6, 0, 16, 10 | (0xf6u << 8))},
      {"table base off 16", kErrAlign, add(22, 16)},
      {"table base off 8", kErrAlign, add(22, 8)},
      {"table base off 1", kErrAlign, add(22, 1)},
      {"parameter base off 8", kErrAlign, add(20, 8)},
      {"map pixel stride 32", kErrRoiLayout, field(10, 0, 32, 32)},
      {"map pixel stride 0", kErrRoiLayout, field(10, 0, 32, 0)},
      {"map base off 8", kErrRoiLayout, add(8, 8)},
      {"map base off 1", kErrRoiLayout, add(8, 1)},
      {"map row stride off 8", kErrRoiLayout, add(11, 8)},
      {"map group stride off 4", kErrRoiLayout, add(12, 4)},

      // with a fault of a later rule present, the earlier rule is reported
      {"opcode before reserved", kErrOpcode, both(field(0, 0, 4, 6), bits(7, 1u << 2))},
      {"reserved before field", kErrReserved, both(bits(7, 1u << 2), bits(0, 1u << 4))},
      {"field before shape", kErrRoiField, both(bits(1, 1u), samples(3))},
      {"shape before size", kErrRoiShape, both(rois(0), out_w(0))},
      {"size before tile", kErrSize, both(out_h(0), tile_h(0))},
      {"tile before clip", kErrTileShape, both(tile_h(0), field(6, 0, 16, 10 | (0xf6u << 8)))},
      {"clip before alignment", kErrClip, both(field(6, 0, 16, 10 | (0xf6u << 8)), add(22, 16))},
      {"alignment before layout", kErrAlign, both(add(22, 16), field(10, 0, 32, 32))},
  };
}

}  // namespace

// every validity rule read for opcode 5, alone and against the rule checked after it; each is
// recorded once the layer before it completes, then repaired and cleared
KB_TEST(roi_decode_errors, "ci roi") {
  Session session(context);
  session.start(3);
  const DescriptorWords base = encode(session.stimulus.build_roi(small_shape(2)));
  const DescriptorWords cheap = encode(cheap_layer(session));
  if (validate(base) != kErrNone || validate(cheap) != kErrNone) {
    context.log.error("model refuses the legal ROI layers with %s", error_name(validate(base)));
    return;
  }

  const std::vector<BadRoi> cases = bad_rois();
  for (size_t index = 0; index < cases.size() && !session.tb.halted(); ++index) {
    const BadRoi& bad = cases[index];
    DescriptorWords words = base;
    bad.edit(words);
    const ErrorCode wanted = validate(words);
    if (wanted != bad.code) {
      context.log.error("%s: model gives %s, the case wants %s", bad.name, error_name(wanted), error_name(bad.code));
      continue;
    }

    // every fourth case waits behind a layer, so the error is recorded only once it completes
    const bool behind = index % 4 == 0;
    const unsigned bad_index = (session.model.tail() + (behind ? 1 : 0)) % session.model.entries();
    if (behind) session.submit({cheap, words});
    else session.submit(std::vector<DescriptorWords>{words});
    if (!session.wait_idle()) break;
    const unsigned errors = context.log.errors();
    session.check(bad.name);
    roi_read(session, bad.name, 0);
    if (context.log.errors() != errors) context.log.note("case %s (%s)", bad.name, error_name(bad.code));

    // cleared alone, the same descriptor fails again
    if (index % 8 == 1) {
      session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
      session.wait_idle();
      session.check("cleared without repair");
    }

    session.place(bad_index, cheap);
    clear_error(session);
    if (!session.wait_idle()) break;
    session.check("repaired");
  }

  // legal layers: the base layer, whose kernel, stride, dilation and tile_w are 0, and tile_h x
  // out_w of exactly 128 both ways
  RoiShape wide = small_shape(2);
  wide.channels = 16;
  wide.samples_log2 = 0;
  wide.out_w = 64;
  wide.tile_h = 2;
  RoiShape widest = wide;
  widest.out_w = 128;
  widest.out_h = 2;
  widest.tile_h = 1;
  widest.rois = 1;
  widest.irq_en = true;
  const std::vector<DescriptorWords> ring = {base, encode(session.stimulus.build_roi(wide)),
                                             encode(session.stimulus.build_roi(widest))};
  for (const DescriptorWords& words : ring)
    if (validate(words) != kErrNone) context.log.error("model refuses a legal ROI layer with %s", error_name(validate(words)));
  session.submit(ring);
  if (session.wait_idle()) session.check("legal layers");
  if (session.model.read(reg::kErrCode) != 0)
    context.log.error("model refuses a layer at the limits with %s", error_name(session.model.read(reg::kErrCode)));
}

// R = 1,024 is legal; one bin per ROI on a fast memory keeps the run short
KB_TEST(roi_decode_rois_1024, "ci roi") {
  AxiMemoryConfig fast;
  fast.read_latency_min = 20;
  fast.read_latency_max = 40;
  fast.write_latency_min = 20;
  fast.write_latency_max = 40;
  Session session(context, &fast);
  session.start(2);
  RoiShape shape = small_shape(kMaxRois);
  shape.map_w = 6;
  shape.map_h = 5;
  shape.channels = 16;
  shape.out_w = 1;
  shape.out_h = 1;
  shape.samples_log2 = 0;
  shape.length_min = 1;
  shape.length_max = 3;
  shape.height_min = 1;
  shape.height_max = 2;
  shape.irq_en = true;
  const Descriptor d = session.stimulus.build_roi(shape);
  if (validate(encode(d)) != kErrNone)
    context.log.error("model refuses R = 1,024 with %s", error_name(validate(encode(d))));
  session.submit(d);
  if (session.wait_idle()) session.check("1,024 rois");
}

namespace {

struct RecordFault {
  const char* name;
  std::function<void(RoiRecord&, const Descriptor&)> edit;
};

std::vector<RecordFault> record_faults() {
  return {
      {"reserved bit 24", [](RoiRecord& r, const Descriptor&) { r.reserved = 0x01; }},
      {"reserved bit 31", [](RoiRecord& r, const Descriptor&) { r.reserved = 0x80; }},
      {"w_r above out_w", [](RoiRecord& r, const Descriptor& d) { r.width_bins = d.out_w + 1; }},
      {"window past the right edge",
       [](RoiRecord& r, const Descriptor& d) {
         r.window_w = std::max(r.window_w, 2u);
         r.window_x = d.in_w - r.window_w + 1;
       }},
      {"window past the bottom",
       [](RoiRecord& r, const Descriptor& d) {
         r.window_h = std::max(r.window_h, 2u);
         r.window_y = d.in_h - r.window_h + 1;
       }},
      {"window of 257 columns",
       [](RoiRecord& r, const Descriptor&) {
         r.window_x = 0;
         r.window_w = 257;
         r.window_h = 2;
       }},
      {"empty window with a height",
       [](RoiRecord& r, const Descriptor&) {
         r.window_w = 0;
         r.window_h = 3;
         r.window_x = r.window_y = 0;
       }},
      {"empty window with an origin",
       [](RoiRecord& r, const Descriptor&) {
         r.window_w = r.window_h = 0;
         r.window_x = 5;
         r.window_y = 0;
       }},
      {"window of 1,025 words",
       [](RoiRecord& r, const Descriptor&) {
         r.window_x = r.window_y = 0;
         r.window_w = 50;
         r.window_h = 82;
       }},
  };
}

// the map of the record tests: ROIs before the failing one on the left, the rest on the right
constexpr unsigned kRecordMapW = 300;
constexpr unsigned kRecordMapH = 90;
constexpr unsigned kRecordSplit = 150;

// the layer of a record test, its records placed by failing
Descriptor record_layer(Session& session, unsigned failing, unsigned rois, std::vector<RoiRecord>* records) {
  RoiShape shape;
  shape.map_w = kRecordMapW;
  shape.map_h = kRecordMapH;
  shape.channels = 32;
  shape.out_w = 4;
  shape.out_h = 2;
  shape.samples_log2 = 1;
  shape.tile_h = 1;
  shape.rois = rois;
  shape.roi_gap = 48;
  shape.fence = true;
  const Descriptor d = session.stimulus.build_roi(shape);
  records->clear();
  for (unsigned roi = 0; roi < rois; ++roi) {
    const bool left = roi < failing;
    records->push_back(placed_record(session, d, left ? 2 : kRecordSplit + 10, 2, left ? 60 : kRecordSplit + 70, 30));
    session.stimulus.set_roi_record(d, roi, records->back());
  }
  return d;
}

// the map column of a byte of the map, or -1 outside it
int map_column(const Descriptor& d, uint64_t address) {
  if (address < d.in_base) return -1;
  const uint64_t offset = address - d.in_base;
  if (offset >= uint64_t{d.in_group_stride} * d.channel_groups()) return -1;
  const uint64_t within = offset % d.in_group_stride % d.in_row_stride;
  return within < 16ull * d.in_w ? static_cast<int>(within / 16) : -1;
}

// nothing of ROI failing or later is read beyond the next two records, and nothing of it written
void check_stopped(Session& session, const Descriptor& d, unsigned failing, const char* label) {
  const uint64_t table_end = d.record_address(d.rois);
  const uint64_t record_limit = d.record_address(std::min(failing + 3, d.rois));
  const uint64_t output_low = d.roi_output_address(failing, 0, 0, 0);
  const uint64_t output_high = d.roi_output_address(d.rois, 0, 0, 0);
  for (const BusEvent& event : session.tb.bus_trace()) {
    const uint64_t high = event.address + 16ull * event.beats;
    if (event.kind == BusEvent::kReadAddress) {
      if (event.address < table_end && high > record_limit)
        session.log.error("%s: read of the records at 0x%010" PRIx64 ", past the record of ROI %u", label,
                          event.address, std::min(failing + 2, d.rois - 1));
      for (uint64_t beat = event.address & ~uint64_t{15}; beat < high; beat += 16)
        if (map_column(d, beat) >= static_cast<int>(kRecordSplit)) {
          session.log.error("%s: read of map column %d at 0x%010" PRIx64 ", which only ROIs from %u use", label,
                            map_column(d, beat), beat, failing);
          break;
        }
    }
    if (event.kind == BusEvent::kWriteAddress && event.address < output_high && high > output_low)
      session.log.error("%s: write at 0x%010" PRIx64 " into the outputs of ROIs from %u", label, event.address,
                        failing);
  }
}

void record_error_case(Session& session, const RecordFault& fault, unsigned failing) {
  constexpr unsigned kRois = 5;
  char label[120];
  std::snprintf(label, sizeof label, "%s at ROI %u", fault.name, failing);
  std::vector<RoiRecord> records;
  const Descriptor d = record_layer(session, failing, kRois, &records);
  RoiRecord broken = records[failing];
  fault.edit(broken, d);
  session.stimulus.set_roi_record(d, failing, broken);
  if (record_valid(d, broken)) session.log.error("%s: the model accepts the broken record", label);

  // the outputs from the failing ROI on as they stand before the run
  const uint64_t untouched_low = d.roi_output_address(failing, 0, 0, 0);
  const uint64_t untouched_high = d.roi_output_address(kRois - 1, d.out_w - 1, d.out_h - 1, d.channel_groups() - 1) + 16;
  std::vector<uint8_t> before(untouched_high - untouched_low);
  session.tb.memory.read(untouched_low, before.data(), before.size());

  const Descriptor first = cheap_layer(session);
  const unsigned index = (session.model.tail() + 1) % session.model.entries();
  session.tb.trace_bus(true);
  session.submit({encode(first), encode(d)});
  if (!session.wait_idle()) return;
  const unsigned errors = session.log.errors();
  session.check(label);
  if (session.model.read(reg::kErrCode) != kErrRoiRecord || session.model.read(reg::kErrIndex) != index)
    session.log.error("%s: model records 0x%02x at descriptor %u, the case wants 0x1c at %u", label,
                      session.model.read(reg::kErrCode), session.model.read(reg::kErrIndex), index);
  roi_read(session, label, failing);
  if (!(session.tb.read(reg::kStatus) & reg::kStatusHalted)) session.log.error("%s: STATUS.HALTED clear", label);
  if (session.tb.read(reg::kRingHead) != index)
    session.log.error("%s: RING_HEAD %u, expected the failing descriptor %u", label, session.tb.read(reg::kRingHead),
                      index);
  check_stopped(session, d, failing, label);
  session.tb.trace_bus(false);
  for (uint64_t address = untouched_low; address < untouched_high; ++address)
    if (session.tb.memory.read8(address) != before[address - untouched_low]) {
      session.log.error("%s: byte 0x%010" PRIx64 " of the outputs from ROI %u changed", label, address, failing);
      break;
    }
  if (session.log.errors() != errors) session.log.note("case %s", label);

  // repaired, the layer runs again from ROI 0
  session.stimulus.set_roi_record(d, failing, records[failing]);
  clear_error(session);
  if (!session.wait_idle()) return;
  session.check("repaired");
  roi_read(session, "after ERR_CLR", 0);
}

}  // namespace

// a failing record at ROI 0 and at a later ROI, for every record rule
KB_TEST(roi_record_errors, "ci roi") {
  Session session(context);
  session.start(3);
  for (const RecordFault& fault : record_faults()) {
    for (unsigned failing : {0u, 3u}) {
      if (session.tb.halted() || context.log.failed()) return;
      record_error_case(session, fault, failing);
    }
  }

  // a new ring of an ROI layer and a convolution runs after them
  session.write(reg::kCtrl, 0);
  const uint64_t base = session.allocate(kDescriptorBytes * 4, 128);
  session.setup_ring(base, 2);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  LayerShape convolution;
  convolution.in_w = 6;
  convolution.in_h = 5;
  RoiShape next = small_shape(3);
  next.irq_en = true;
  session.submit({encode(session.stimulus.build_roi(next)), encode(session.build(convolution))});
  if (session.wait_idle()) session.check("new ring");
}

namespace {

enum class RoiFault { kRecordLoad, kWindowLoad, kMissLine };

RoiShape axi_error_shape() {
  RoiShape shape;
  shape.map_w = 24;
  shape.map_h = 16;
  shape.channels = 32;
  shape.out_w = 5;
  shape.out_h = 3;
  shape.samples_log2 = 1;
  shape.tile_h = 2;
  shape.rois = 4;
  shape.length_min = 4;
  shape.length_max = 12;
  return shape;
}

// a byte of the map that a sample of the ROI certainly reads: the top-left corner of a sample
// inside the map always carries weight
bool sampled_pixel(const Descriptor& d, const RoiRecord& record, uint64_t* address) {
  for (unsigned i = 0; i < d.out_h; ++i)
    for (unsigned j = 0; j < record.width_bins; ++j) {
      const RoiPosition position = roi_position(d, record, j, i, 0, 0);
      const int64_t x = position.px >> 6;
      const int64_t y = position.py >> 6;
      if (x < 0 || y < 0 || x >= d.in_w || y >= d.in_h) continue;
      *address = map_address(d, static_cast<unsigned>(x), static_cast<unsigned>(y), 0);
      return true;
    }
  return false;
}

void roi_axi_error(TestContext& context, RoiFault fault, AxiResponse response) {
  Session session(context);
  session.start(2);
  const Descriptor first = session.stimulus.build_roi(small_shape(2));
  RoiShape shape = axi_error_shape();
  shape.fence = true;
  const Descriptor d = session.stimulus.build_roi(shape);
  uint64_t low = 0;
  switch (fault) {
    case RoiFault::kRecordLoad: low = d.record_address(2) + 8; break;
    case RoiFault::kWindowLoad: {
      RoiRecord record = read_roi_record(session.expected, d, 1);
      if (record.window_empty()) {
        record.window_w = record.window_h = 4;
        session.stimulus.set_roi_record(d, 1, record);
      }
      low = map_address(d, record.window_x + record.window_w / 2, record.window_y + record.window_h / 2, 1);
      break;
    }
    case RoiFault::kMissLine: {
      // no ROI has a window, so every sample is read as lines and no load brings the pixel
      for (unsigned roi = 0; roi < d.rois; ++roi) {
        RoiRecord record = read_roi_record(session.expected, d, roi);
        record.window_x = record.window_y = record.window_w = record.window_h = 0;
        session.stimulus.set_roi_record(d, roi, record);
      }
      RoiRecord record = read_roi_record(session.expected, d, 2);
      record.width_bins = d.out_w;
      session.stimulus.set_roi_record(d, 2, record);
      if (!sampled_pixel(d, record, &low)) {
        context.log.error("no sample of ROI 2 inside the map, the stimulus is wrong");
        return;
      }
      break;
    }
  }
  const uint64_t high = low + 4;
  session.tb.axi.add_error_range(low, high, true, false, response);
  session.model.add_error_range(low, high, true, false);

  session.submit({encode(first), encode(d)});
  if (!session.wait_idle()) return;
  session.check("after the error");
  roi_read(session, "after the error", 0);
  if (!session.tb.axi.idle()) context.log.error("memory still has transactions after the drain");
  if (session.model.read(reg::kErrCode) != kErrAxiRead || session.model.read(reg::kErrIndex) != 1)
    context.log.error("model records 0x%02x at descriptor %u, the case wants an AXI read error at descriptor 1",
                      session.model.read(reg::kErrCode), session.model.read(reg::kErrIndex));

  // the failed layer runs again once the fault is gone and the error cleared
  session.tb.axi.clear_error_ranges();
  session.model.clear_error_ranges();
  clear_error(session);
  if (!session.wait_idle()) return;
  session.model.clear_undefined();
  session.check("rerun");

  // and a new ring of an ROI layer and a convolution runs correctly
  session.write(reg::kCtrl, 0);
  const uint64_t base = session.allocate(kDescriptorBytes * 8, 128);
  session.setup_ring(base, 3);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  LayerShape convolution;
  convolution.in_w = 6;
  convolution.in_h = 5;
  RoiShape next = axi_error_shape();
  next.samples_log2 = 2;
  next.windows = RoiWindows::kEmpty;
  session.submit({encode(session.stimulus.build_roi(next)), encode(session.build(convolution))});
  if (session.wait_idle()) session.check("new ring");
}

}  // namespace

namespace {

// Record failing breaks a rule, and the read of the record after it, which the block may make,
// answers with an error. The failing record's answer is held back 2,000 cycles, so a read of the
// later record made before it is answered long before the record error can be recorded, and its
// AXI error is recorded instead. The bus shows whether the block made that read, and the model is
// told. Returns whether the AXI error was the outcome.
bool record_then_axi_error(Session& session, unsigned failing) {
  constexpr unsigned kRois = 5;
  char label[80];
  std::snprintf(label, sizeof label, "record error at ROI %u, AXI error on record %u", failing, failing + 1);
  std::vector<RoiRecord> records;
  const Descriptor d = record_layer(session, failing, kRois, &records);
  RoiRecord broken = records[failing];
  broken.width_bins = d.out_w + 1;
  session.stimulus.set_roi_record(d, failing, broken);
  if (record_valid(d, broken)) session.log.error("%s: the model accepts the broken record", label);

  const uint64_t low = d.record_address(failing + 1) + 8;
  const uint64_t high = low + 4;
  session.tb.axi.add_error_range(low, high, true, false, kAxiSlverr);
  session.model.add_error_range(low, high, true, false);
  session.tb.axi.add_delay_range(d.record_address(failing), d.record_address(failing + 1), 2000);

  const Descriptor first = cheap_layer(session);
  const unsigned index = (session.model.tail() + 1) % session.model.entries();
  session.model.set_auto_run(false);
  session.tb.trace_bus(true);
  session.submit({encode(first), encode(d)});
  if (!session.wait_idle()) return false;

  // the answers to the failing record and the one after it
  const auto covers = [](const BusEvent& event, uint64_t address) {
    return address >= event.address && address < event.address + 16ull * event.beats;
  };
  uint64_t later_done = 0;
  uint64_t failing_done = 0;
  for (const BusEvent& event : session.tb.bus_trace()) {
    if (event.kind != BusEvent::kReadDone) continue;
    if (covers(event, low)) later_done = event.cycle;
    if (covers(event, d.record_address(failing))) failing_done = event.cycle;
  }
  const bool taken = later_done != 0 && (failing_done == 0 || later_done < failing_done);
  if (later_done != 0 && !taken)
    session.log.error("%s: record %u answered in cycle %" PRIu64 ", after the failing record in cycle %" PRIu64
                      ", so the outcome is not decided",
                      label, failing + 1, later_done, failing_done);
  session.log.note("%s: record %u %s", label, failing + 1,
                   later_done == 0 ? "not read" : taken ? "answered before the failing record" : "answered after it");
  session.model.set_optional_reads_taken(taken);
  session.model.run();
  session.model.set_optional_reads_taken(false);
  session.model.set_auto_run(true);
  // the bins of this run have left already and were checked by their arithmetic alone
  SamplerMonitor::instance().forget_roi();

  const unsigned errors = session.log.errors();
  session.check(label);
  const unsigned code = taken ? kErrAxiRead : kErrRoiRecord;
  if (session.model.read(reg::kErrCode) != code || session.model.read(reg::kErrIndex) != index)
    session.log.error("%s: model records 0x%02x at descriptor %u, the case wants 0x%02x at %u", label,
                      session.model.read(reg::kErrCode), session.model.read(reg::kErrIndex), code, index);
  roi_read(session, label, taken ? 0 : failing);
  check_stopped(session, d, failing, label);
  session.tb.trace_bus(false);
  if (session.log.errors() != errors) session.log.note("case %s", label);

  session.tb.axi.clear_error_ranges();
  session.tb.axi.clear_delay_ranges();
  session.model.clear_error_ranges();
  session.stimulus.set_roi_record(d, failing, records[failing]);
  clear_error(session);
  if (!session.wait_idle()) return taken;
  session.model.clear_undefined();
  session.check("repaired");
  return taken;
}

}  // namespace

// an AXI error on the record after a failing one, at ROI 0, 1 and 3; the AXI error must win in
// at least one case, or the test has not run what it is for
KB_TEST(roi_record_axi_error_later, "ci roi") {
  Session session(context);
  session.start(3);
  unsigned taken = 0;
  for (unsigned failing : {0u, 1u, 3u}) {
    if (session.tb.halted() || context.log.failed()) return;
    taken += record_then_axi_error(session, failing);
  }
  if (taken == 0) context.log.error("the block read no record after a failing one before the failing record's answer");
}

KB_TEST(roi_axi_error_record_load, "ci roi") { roi_axi_error(context, RoiFault::kRecordLoad, kAxiSlverr); }
KB_TEST(roi_axi_error_window_load, "ci roi") { roi_axi_error(context, RoiFault::kWindowLoad, kAxiDecerr); }
KB_TEST(roi_axi_error_miss_line, "ci roi") { roi_axi_error(context, RoiFault::kMissLine, kAxiSlverr); }

// windows of two by two pixels under ROIs of 30 to 40 pixels, so nearly every sample is read as
// lines; the memory holds every response until all 16 read IDs are in use, and the block is
// aborted. A new ring runs after it.
KB_TEST(roi_abort_reads_outstanding, "ci roi") {
  Session session(context);
  session.start(3);
  session.model.set_auto_run(false);
  RoiShape shape;
  shape.map_w = 64;
  shape.map_h = 32;
  shape.channels = 32;
  shape.out_w = 12;
  shape.out_h = 3;
  shape.samples_log2 = 1;
  shape.tile_h = 2;
  shape.rois = 3;
  shape.length_min = 30;
  shape.length_max = 40;
  shape.height_min = 6;
  shape.height_max = 10;
  shape.windows = RoiWindows::kHalf;
  const Descriptor d = session.stimulus.build_roi(shape);
  const RoiCensus census = roi_census(session.expected, d);
  context.log.note("%s: %s", describe_roi(session.expected, d).c_str(), describe_census(census).c_str());
  if (census.misses * 2 < census.samples) context.log.error("fewer than half the samples miss, the stimulus is wrong");
  std::vector<RoiRecord> records;
  for (unsigned roi = 0; roi < d.rois; ++roi) records.push_back(read_roi_record(session.expected, d, roi));
  const uint64_t map_low = d.in_base;
  const uint64_t map_high = map_address(d, d.in_w - 1, d.in_h - 1, d.channel_groups() - 1) + 16;

  session.tb.axi.clear_read_requests();
  session.submit(d);
  // a map read that starts at no row of a window is a line read
  const auto line_reads = [&] {
    unsigned count = 0;
    for (const AxiReadRequest& request : session.tb.axi.read_requests()) {
      if (request.address < map_low || request.address >= map_high) continue;
      bool window_row = false;
      for (const RoiRecord& record : records)
        for (unsigned group = 0; group < d.channel_groups(); ++group)
          for (unsigned row = 0; row < record.window_h; ++row)
            window_row = window_row || request.address == map_address(d, record.window_x, record.window_y + row, group);
      count += !window_row;
    }
    return count;
  };
  if (!session.tb.wait_until([&] { return line_reads() > 0 || session.tb.irq(); }, 400000, "the first line read"))
    return;
  if (session.tb.irq()) {
    context.log.error("no line read before the interrupt (ERR_CODE 0x%02x)", session.tb.read(reg::kErrCode));
    return;
  }
  bool released = false;
  session.tb.axi.hold_reads_until([&] { return released; });
  const bool full = session.tb.wait_until([&] { return session.tb.axi.read_ids_in_use() == 0xffff; }, 20000,
                                          "all 16 read IDs in use");
  context.log.note("abort with %u reads outstanding", session.tb.axi.reads_in_flight());
  if (!full) {
    released = true;
    return;
  }

  session.tb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  const uint64_t abort_cycle = session.tb.cycle();
  session.tb.step(300);
  if (!(session.tb.read(reg::kStatus) & reg::kStatusAborting))
    context.log.error("STATUS.ABORTING clear while reads are still held");
  released = true;
  if (!session.wait_idle()) return;

  // the abort may take two cycles to reach the read side
  expect_no_read_after(session, abort_cycle, "the abort", "abort");
  const AxiStatistics& statistics = session.tb.axi.statistics();
  if (statistics.read_beats != statistics.requested_read_beats || !session.tb.axi.idle())
    context.log.error("%" PRIu64 " of %" PRIu64 " read beats taken after the abort", statistics.read_beats,
                      statistics.requested_read_beats);
  if (!(session.tb.read(reg::kIntStatus) & reg::kIntAborted)) context.log.error("INT_STATUS.ABORTED not set");

  const unsigned head = session.tb.read(reg::kRingHead);
  session.model.run((head + session.model.entries() - session.model.head()) % session.model.entries());
  session.model.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.model.set_auto_run(true);
  session.check("aborted");
  roi_read(session, "aborted", 0);

  session.write(reg::kIntStatus, reg::kIntAborted);
  session.write(reg::kCtrl, 0);
  const uint64_t base = session.allocate(kDescriptorBytes * 4, 128);
  session.setup_ring(base, 2);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  RoiShape after = small_shape(3);
  after.irq_en = true;
  session.submit({encode(d), encode(session.stimulus.build_roi(after))});
  if (session.wait_idle()) session.check("new ring after the abort");
}
