#include "cover_points.h"

#include <algorithm>
#include <cstdio>

#include "session.h"

namespace kb {

namespace {

const char* const kAbortStates[] = {"idle",   "fetch", "loads", "loads_stores", "compute",
                                    "stores", "fence", "error_drain", "halted"};

const uint16_t kStallRegisters[] = {reg::kPerfStallEmpty, reg::kPerfStallMiss, reg::kPerfStallWeight,
                                    reg::kPerfStallHazard};
const char* const kStallNames[] = {"empty", "miss", "weight", "hazard"};

const char* const kPointKinds[] = {"hit", "miss", "integer_position", "outside"};

// samples moved onto each edge by the border rule, in the census's order, and exactly one pixel out
const char* const kRoiBorders[] = {"left", "right", "top", "bottom", "at_limit", "just_beyond"};

bool overlaps(const ByteRange& range, uint64_t low, uint64_t high) { return range.low < high && low < range.high; }

uint64_t ceil_div(uint64_t value, uint64_t divisor) { return (value + divisor - 1) / divisor; }

std::string groups_name(unsigned groups) { return std::to_string(groups); }

ByteRange level_range(const Descriptor& d, const LevelEntry& level) {
  return {level.base, level.pixel_address(level.width - 1, level.height - 1, d.channel_groups() - 1) + 16};
}

ByteRange record_range(const Descriptor& d) {
  return {d.record_base(), d.record_address(d.queries(), d.heads - 1, 0)};
}

ByteRange reference_range(const Descriptor& d) { return {d.reference_base(), d.reference_address(d.queries())}; }

// the level table, records, reference points and value maps of an attention layer, in that order
ReadRegions attention_regions(const Descriptor& d, const LevelTable& table) {
  ReadRegions regions;
  regions.parameters = {d.par_base, d.par_base + uint64_t{kParameterBytes} * d.out_c};
  regions.attention = {{d.level_table_base(), d.level_table_base() + kLevelTableBytes}, record_range(d),
                       reference_range(d)};
  for (unsigned level = 0; level < d.levels; ++level) regions.attention.push_back(level_range(d, table[level]));
  return regions;
}

// the ROI table and the map of an ROI layer, in that order
ReadRegions roi_regions(const Descriptor& d) {
  ReadRegions regions;
  regions.parameters = {d.par_base, d.par_base + uint64_t{kParameterBytes} * 32 * d.output_groups()};
  regions.attention = {{d.roi_table_base(), d.record_address(d.rois)},
                       {d.in_base, d.in_base + 16ull * (d.in_w - 1) + uint64_t{d.in_row_stride} * (d.in_h - 1) +
                                       uint64_t{d.in_group_stride} * (d.channel_groups() - 1) + 16}};
  return regions;
}

ReadRegions read_regions(const Descriptor& d) {
  ReadRegions regions;
  const uint64_t input_groups = ceil_div(d.in_c, 16);
  const uint64_t weight_bytes = d.weight_bytes();
  const uint64_t offset_groups = ceil_div(27 * d.groups(), 32);
  const uint64_t offset_blocks = d.wgt_int4 ? ceil_div(d.in_c, 32) : input_groups;
  regions.input = {d.in_base, d.in_base + uint64_t{d.in_w - 1} * d.in_pixel_stride +
                                  uint64_t{d.in_h - 1} * d.in_row_stride + (input_groups - 1) * d.in_group_stride + 16};
  regions.weights = {d.wgt_base, d.wgt_base + weight_bytes};
  regions.parameters = {d.par_base, d.par_base + uint64_t{kParameterBytes} * 32 * d.output_groups()};
  regions.records = {d.ofs_base, d.ofs_base + uint64_t{d.out_w - 1} * d.ofs_pixel_stride +
                                     uint64_t{d.out_h - 1} * d.ofs_row_stride +
                                     uint64_t{kOffsetRecordBytes} * d.groups()};
  regions.offset_weights = {d.ofs_wgt_base,
                            d.ofs_wgt_base + uint64_t{kWeightBlockBytes} * offset_groups * offset_blocks * 9};
  regions.offset_parameters = {d.ofs_par_base, d.ofs_par_base + uint64_t{kParameterBytes} * 32 * offset_groups};
  const uint64_t codebook = d.codebook_base & ~uint64_t{15};
  if (d.coded()) regions.codebook = {codebook, codebook + kCodebookBytes};
  const bool deformable = d.mode() == Opcode::kDeformable;
  regions.memory_offsets = deformable && d.offset_src_mem;
  regions.fused = deformable && !d.offset_src_mem;
  return regions;
}

bool reads_region(const ReadRegions& regions, uint64_t low, uint64_t high) {
  for (const ByteRange& range : regions.attention)
    if (overlaps(range, low, high)) return true;
  return overlaps(regions.input, low, high) || overlaps(regions.weights, low, high) ||
         overlaps(regions.codebook, low, high) ||
         overlaps(regions.parameters, low, high) || (regions.memory_offsets && overlaps(regions.records, low, high)) ||
         (regions.fused &&
          (overlaps(regions.offset_weights, low, high) || overlaps(regions.offset_parameters, low, high)));
}

}  // namespace

CoverPoints& CoverPoints::instance() {
  static CoverPoints points;
  return points;
}

void CoverPoints::define(const std::string& bin) {
  names_.push_back(bin);
  counts_[bin] = 0;
}

CoverPoints::CoverPoints() {
  // layer modes and their parameters
  for (const char* mode : {"convolution", "depthwise", "deformable", "matmul", "attention", "roi"})
    define(std::string("layer.mode.") + mode);
  for (const char* field : {"kernel_h", "kernel_w"})
    for (unsigned value = 1; value <= 7; ++value) define(std::string("layer.") + field + "." + std::to_string(value));
  for (const char* field : {"stride_h", "stride_w"})
    for (unsigned value = 1; value <= 2; ++value) define(std::string("layer.") + field + "." + std::to_string(value));
  for (const char* field : {"dil_h", "dil_w"})
    for (unsigned value = 1; value <= 4; ++value) define(std::string("layer.") + field + "." + std::to_string(value));
  define("layer.depthwise.3x3");
  define("layer.depthwise.5x5");
  for (unsigned groups : {1u, 2u, 4u}) define("layer.deformable.groups." + groups_name(groups));
  define("layer.deformable.mask.on");
  define("layer.deformable.mask.off");
  define("layer.deformable.offsets.memory");
  define("layer.deformable.offsets.fused");
  for (unsigned groups : {1u, 2u, 4u})
    for (const char* source : {"memory", "fused"})
      for (const char* mask : {"mask", "no_mask"})
        define("layer.deformable.g" + groups_name(groups) + "." + source + "." + mask);
  for (const char* mode : {"convolution", "matmul", "deformable"})
    for (const char* width : {"int8", "int4"}) define(std::string("layer.weights.") + mode + "." + width);
  define("layer.weights.depthwise.int8");
  for (const char* mode : {"convolution", "depthwise", "deformable", "matmul"})
    for (const char* width : {"index4", "index2"}) define(std::string("layer.codebook.") + mode + "." + width);
  for (const char* change : {"codebook", "from_plain", "to_plain"})
    define(std::string("layer.codebook.change.") + change);
  for (const char* pool : {"none", "1x2", "2x1", "2x2"}) define(std::string("layer.pool.") + pool);
  for (unsigned groups : {1u, 2u, 4u}) define("layer.offset_output.groups." + groups_name(groups));
  define("layer.offset_output.int8");
  define("layer.offset_output.int4");
  for (unsigned levels = 1; levels <= 4; ++levels) define("layer.attention.levels." + std::to_string(levels));
  for (unsigned points = 1; points <= 4; ++points) define("layer.attention.points." + std::to_string(points));
  for (unsigned size = 16; size <= 64; size += 16) define("layer.attention.head_size." + std::to_string(size));
  for (const char* kind : kPointKinds) define(std::string("layer.attention.point.") + kind);
  define("layer.attention.window.empty");
  for (unsigned samples : {1u, 2u, 4u}) define("layer.roi.samples." + std::to_string(samples));
  for (const char* width : {"zero", "below_out_w", "out_w"}) define(std::string("layer.roi.width.") + width);
  for (const char* side : kRoiBorders) define(std::string("layer.roi.border.") + side);
  for (const char* kind : {"hit", "miss", "outside", "far"}) define(std::string("layer.roi.sample.") + kind);
  define("layer.roi.window.empty");
  define("layer.roi.load.all_groups");
  define("layer.roi.load.group_by_group");

  // validity rules, the refused tail and AXI errors by request class
  for (unsigned code = kErrOpcode; code <= kErrCodebookMode; ++code)
    define(std::string("error.code.") + error_name(code));
  define(std::string("error.code.") + error_name(kErrCodebookAlign));
  define(std::string("error.code.") + error_name(kErrEccAct));
  define(std::string("error.code.") + error_name(kErrEccWgt));
  define("error.roi_record.first");
  define("error.roi_record.later");

  define("error.tail_range");
  for (const char* request : {"descriptor_fetch", "activation_load", "weight_load", "parameter_load", "offset_load",
                              "gather_line", "level_table", "attention_window", "attention_record", "attention_line",
                              "roi_record", "roi_window", "roi_line", "codebook"})
    define(std::string("axi_read_error.") + request);
  define("axi_write_error.store");

  // abort, reset and the first APB access
  for (const char* state : kAbortStates) define(std::string("abort.state.") + state);
  define("abort.reads_outstanding.16");
  define("reset.mid_traffic");
  define("apb.setup_in_reset");
  define("apb.first_cycle_after_reset");

  // scratchpad ECC reports, injections and a doorbell while the scratchpads initialize
  for (const char* kind : {"corrected", "uncorrectable"})
    for (const char* memory : {"activation", "weight"}) define(std::string("ecc.") + kind + "." + memory);
  define("ecc.injection.activation");
  define("ecc.injection.weight");
  define("ecc.doorbell_during_init");
  define("ecc.both_one_cycle");
  define("ecc.drain_read");

  // what the counters and the read port show
  for (const char* stall : kStallNames) define(std::string("perf.stall.") + stall);
  define("axi.reads_in_flight.16");
}

void CoverPoints::hit(const std::string& bin) {
  auto found = counts_.find(bin);
  if (found == counts_.end()) {
    if (std::find(undefined_.begin(), undefined_.end(), bin) == undefined_.end()) undefined_.push_back(bin);
    return;
  }
  ++found->second;
  std::vector<std::string>& tests = tests_[bin];
  if (std::find(tests.begin(), tests.end(), test_) == tests.end()) tests.push_back(test_);
}

bool CoverPoints::write_tests(const std::string& path) const {
  FILE* file = std::fopen(path.c_str(), "w");
  if (file == nullptr) return false;
  for (const std::string& name : names_) {
    std::string tests;
    auto found = tests_.find(name);
    if (found != tests_.end())
      for (const std::string& test : found->second) tests += (tests.empty() ? "" : ",") + test;
    std::fprintf(file, "%s %s\n", name.c_str(), tests.empty() ? "-" : tests.c_str());
  }
  return std::fclose(file) == 0;
}

uint64_t CoverPoints::count(const std::string& bin) const {
  auto found = counts_.find(bin);
  return found == counts_.end() ? 0 : found->second;
}

bool CoverPoints::write(const std::string& path) const {
  FILE* file = std::fopen(path.c_str(), "w");
  if (file == nullptr) return false;
  for (const std::string& name : names_)
    std::fprintf(file, "%s %llu\n", name.c_str(), static_cast<unsigned long long>(counts_.at(name)));
  return std::fclose(file) == 0;
}

void CoverTracker::count_layer(const Descriptor& d) {
  CoverPoints& points = CoverPoints::instance();
  const char* width = d.wgt_int4 ? "int4" : "int8";
  if (d.coded() && d.opcode <= static_cast<unsigned>(Opcode::kMatmul)) {
    static const char* const kModes[] = {"convolution", "depthwise", "deformable", "matmul"};
    points.hit(std::string("layer.codebook.") + kModes[d.opcode] +
               (d.codebook == kCodebookIndex4 ? ".index4" : ".index2"));
  }
  switch (d.mode()) {
    case Opcode::kConv:
      points.hit("layer.mode.convolution");
      points.hit("layer.kernel_h." + std::to_string(d.kernel_h));
      points.hit("layer.kernel_w." + std::to_string(d.kernel_w));
      points.hit("layer.stride_h." + std::to_string(d.stride_h));
      points.hit("layer.stride_w." + std::to_string(d.stride_w));
      points.hit("layer.dil_h." + std::to_string(d.dil_h));
      points.hit("layer.dil_w." + std::to_string(d.dil_w));
      points.hit(std::string("layer.weights.convolution.") + width);
      if (d.out_offsets) {
        points.hit("layer.offset_output.groups." + groups_name(d.groups()));
        points.hit(std::string("layer.offset_output.") + width);
      }
      break;
    case Opcode::kDepthwise:
      points.hit("layer.mode.depthwise");
      points.hit("layer.depthwise." + std::to_string(d.kernel_h) + "x" + std::to_string(d.kernel_w));
      points.hit("layer.weights.depthwise.int8");
      break;
    case Opcode::kDeformable: {
      const std::string source = d.offset_src_mem ? "memory" : "fused";
      points.hit("layer.mode.deformable");
      points.hit("layer.deformable.groups." + groups_name(d.groups()));
      points.hit(std::string("layer.deformable.mask.") + (d.mask_en ? "on" : "off"));
      points.hit("layer.deformable.offsets." + source);
      points.hit("layer.deformable.g" + groups_name(d.groups()) + "." + source + (d.mask_en ? ".mask" : ".no_mask"));
      points.hit(std::string("layer.weights.deformable.") + width);
      break;
    }
    case Opcode::kMatmul:
      points.hit("layer.mode.matmul");
      points.hit(std::string("layer.weights.matmul.") + width);
      break;
    default:
      return;
  }
  if (!d.out_offsets) {
    static const char* const kPools[] = {"none", "1x2", "2x1", "2x2"};
    points.hit(std::string("layer.pool.") + kPools[d.pool & 3]);
  }
}

DescriptorWords ring_entry(const Memory& memory, uint64_t address) {
  DescriptorWords words;
  for (unsigned word = 0; word < kDescriptorWords; ++word) words[word] = memory.read32(address + 4 * word);
  return words;
}

std::string CoverTracker::codebook_change(const Descriptor& d) const {
  const auto weights = [](const Descriptor& layer) { return layer.opcode <= static_cast<unsigned>(Opcode::kMatmul); };
  if (!previous_valid_ || d.fence || !weights(d) || !weights(previous_)) return "";
  if (d.coded() && previous_.coded()) {
    const Memory& memory = session_.expected;
    bool same = d.codebook == previous_.codebook;
    for (unsigned entry = 0; entry < kCodebookEntries && same; ++entry)
      same = memory.read8(d.codebook_base + entry) == memory.read8(previous_.codebook_base + entry);
    return same ? "" : "layer.codebook.change.codebook";
  }
  if (d.coded()) return "layer.codebook.change.from_plain";
  if (previous_.coded()) return "layer.codebook.change.to_plain";
  return "";
}

// an attention layer is classified while its inputs are as the model read them
void CoverTracker::layer_completed(const Descriptor& descriptor) {
  completed_.push_back(descriptor);
  const std::string change = codebook_change(descriptor);
  if (!change.empty()) completed_changes_.push_back(change);
  previous_ = descriptor;
  previous_valid_ = true;
  if (descriptor.attention()) completed_attention_.push_back({descriptor, census(session_.expected, descriptor)});
  if (descriptor.roi()) {
    RoiCompleted roi{descriptor, roi_census(session_.expected, descriptor), 0, 0};
    for (unsigned index = 0; index < descriptor.rois && descriptor.channel_groups() > 1; ++index) {
      const RoiRecord record = read_roi_record(session_.expected, descriptor, index);
      if (!record_valid(descriptor, record)) break;
      if (record.window_empty()) continue;
      if (descriptor.channel_groups() * record.window_words() <= kBufferWords) ++roi.all_groups;
      else ++roi.group_by_group;
    }
    completed_roi_.push_back(roi);
  }
}

void CoverTracker::count_roi(const Descriptor& d, const RoiCensus& samples, unsigned all_groups,
                             unsigned group_by_group) {
  CoverPoints& cover = CoverPoints::instance();
  cover.hit("layer.mode.roi");
  cover.hit("layer.roi.samples." + std::to_string(d.samples()));
  if (samples.width_zero) cover.hit("layer.roi.width.zero");
  if (samples.width_full) cover.hit("layer.roi.width.out_w");
  if (samples.bins_past_width > uint64_t{d.out_h} * d.out_w * samples.width_zero) cover.hit("layer.roi.width.below_out_w");
  for (unsigned side = 0; side < 4; ++side)
    if (samples.border[side]) cover.hit(std::string("layer.roi.border.") + kRoiBorders[side]);
  if (samples.border_limit) cover.hit("layer.roi.border.at_limit");
  if (samples.just_beyond) cover.hit("layer.roi.border.just_beyond");
  if (samples.hits) cover.hit("layer.roi.sample.hit");
  if (samples.misses) cover.hit("layer.roi.sample.miss");
  if (samples.outside) cover.hit("layer.roi.sample.outside");
  if (samples.far) cover.hit("layer.roi.sample.far");
  if (samples.empty_windows) cover.hit("layer.roi.window.empty");
  if (all_groups) cover.hit("layer.roi.load.all_groups");
  if (group_by_group) cover.hit("layer.roi.load.group_by_group");
}

void CoverTracker::count_attention(const Descriptor& d, const PointCensus& points) {
  CoverPoints& cover = CoverPoints::instance();
  cover.hit("layer.mode.attention");
  cover.hit("layer.attention.levels." + std::to_string(d.levels));
  cover.hit("layer.attention.points." + std::to_string(d.points));
  cover.hit("layer.attention.head_size." + std::to_string(d.head_size));
  if (points.hits) cover.hit("layer.attention.point.hit");
  if (points.misses) cover.hit("layer.attention.point.miss");
  if (points.integer) cover.hit("layer.attention.point.integer_position");
  if (points.outside) cover.hit("layer.attention.point.outside");
  if (points.empty_window) cover.hit("layer.attention.window.empty");
}

bool CoverTracker::ring_address(uint64_t address) const {
  const uint64_t base = session_.model.ring_base();
  return address >= base && address < base + uint64_t{kDescriptorBytes} * session_.model.entries();
}

void CoverTracker::read_issued(uint64_t address, unsigned length, unsigned id) {
  read_address_[id & 15] = address;
  const uint64_t last = address + 16ull * (length + 1) - 1;
  if (ring_address(address) || ring_address(last)) {
    // the newest entry of the burst, and whether it waits at a fence
    const uint64_t base = session_.model.ring_base();
    const uint64_t end = base + uint64_t{kDescriptorBytes} * session_.model.entries() - 1;
    const uint64_t entry = (std::min(last, end) - base) / kDescriptorBytes * kDescriptorBytes + base;
    const DescriptorWords words = ring_entry(session_.tb.memory, entry);
    const Descriptor d = decode(words);
    fetched_ = true;
    newest_fenced_ = d.fence && validate(words) == kErrNone;
    if (newest_fenced_)
      newest_regions_ = d.attention() ? attention_regions(d, level_table(session_.tb.memory, d))
                        : d.roi()     ? roi_regions(d)
                                      : read_regions(d);
    newest_started_ = false;
    tensor_read_since_fetch_ = false;
    return;
  }
  tensor_read_since_fetch_ = true;
  if (newest_fenced_ && reads_region(newest_regions_, address, last + 1)) newest_started_ = true;
}

// the state of the control sequence that the ports show when the abort write completes
std::string CoverTracker::classify_abort() const {
  const AxiMemory& axi = session_.tb.axi;
  const AxiStatistics& statistics = axi.statistics();
  const bool error_seen = statistics.read_error_beats + statistics.write_error_bursts > 0;
  if (session_.model.halted() && error_seen && !axi.idle()) return "error_drain";
  if (session_.model.halted() && axi.idle() && known_idle_) return "halted";

  const uint16_t in_use = axi.read_ids_in_use();
  bool ring_reads = false;
  bool tensor_reads = false;
  for (unsigned id = 0; id < 16; ++id)
    if (in_use >> id & 1) (ring_address(read_address_[id]) ? ring_reads : tensor_reads) = true;
  // a write address issued ahead of its data is not yet a store
  const bool writes = axi.writes_in_flight() > axi.writes_without_data();
  const bool port_quiet = !writes && !tensor_reads && !ring_reads;
  if (tensor_reads) return writes ? "loads_stores" : "loads";
  if (ring_reads) return writes ? "stores" : "fetch";

  const bool fence_next = fetched_ && newest_fenced_ && !newest_started_;
  if (fence_next && writes) return "fence";
  if (writes) return "stores";
  if (known_idle_ || !(enable_ && rung_)) return port_quiet && axi.idle() ? "idle" : "";
  if (fence_next) return "fence";
  if (fetched_ && tensor_read_since_fetch_) return "compute";
  return "";
}

void CoverTracker::add_pending(const std::string& bin, bool baseline_now) {
  for (const Pending& pending : pending_)
    if (pending.bin == bin) return;
  pending_.push_back({bin, baseline_now, session_.model.completed()});
}

void CoverTracker::apb_done(const ApbTransfer& transfer) {
  CoverPoints& points = CoverPoints::instance();
  Testbench& tb = session_.tb;
  if (transfer.aborted) return;

  // setup phase while the block is still in reset, or in its first cycle out of it
  const uint64_t first_cycle = tb.release_cycle() + 2;
  if (!session_.log.failed() && transfer.done_cycle > first_cycle) {
    if (transfer.setup_cycle < first_cycle && transfer.setup_cycle >= tb.release_cycle())
      points.hit("apb.setup_in_reset");
    else if (transfer.setup_cycle == first_cycle)
      points.hit("apb.first_cycle_after_reset");
  }

  const uint16_t address = transfer.address & 0xffc;
  if (!transfer.write) {
    if (address == reg::kStatus && !transfer.slverr) {
      known_idle_ = (transfer.read_data & (reg::kStatusBusy | reg::kStatusAborting)) == 0;
      if (known_idle_) rung_ = false;
    }
    for (unsigned index = 0; index < 4; ++index)
      if (address == kStallRegisters[index] && !transfer.slverr && transfer.read_data != 0)
        points.hit(std::string("perf.stall.") + kStallNames[index]);
    return;
  }
  if (transfer.slverr) return;
  if (address == reg::kRingTail) {
    rung_ = true;
    if (enable_) known_idle_ = false;
    if (transfer.setup_cycle >= first_cycle && transfer.setup_cycle < first_cycle + kEccInitCycles)
      add_pending("ecc.doorbell_during_init", false);
  } else if (address == reg::kRingBaseLo || address == reg::kRingBaseHi || address == reg::kRingSize) {
    rung_ = false;
  } else if (address == reg::kCtrl && (transfer.strobe & 1)) {
    const bool was_enabled = enable_;
    enable_ = transfer.data & reg::kCtrlEnable;
    if (transfer.data & reg::kCtrlErrClr) ++error_epoch_;
    if (transfer.data & (reg::kCtrlErrClr | reg::kCtrlAbort)) previous_valid_ = false;
    if (transfer.data & reg::kCtrlAbort) {
      const std::string state = classify_abort();
      if (state.empty()) {
        session_.log.note("cover: abort in no defined state");
      } else {
        session_.log.note("cover: abort in state %s with %u reads outstanding", state.c_str(),
                          tb.axi.reads_in_flight());
        add_pending("abort.state." + state, false);
      }
      if (tb.axi.reads_in_flight() == 16) add_pending("abort.reads_outstanding.16", false);
    }
    if (enable_ && !was_enabled && rung_) known_idle_ = false;
    if (transfer.data & reg::kCtrlErrClr && enable_ && rung_) known_idle_ = false;
  }
}

void CoverTracker::reset_asserted() {
  ++error_epoch_;
  previous_valid_ = false;
  fetched_ = false;
  enable_ = false;
  rung_ = false;
  known_idle_ = true;
  if (!session_.tb.axi.idle()) add_pending("reset.mid_traffic", true);
}

std::string CoverTracker::classify_read_error(const Descriptor& d, unsigned index) const {
  const std::vector<ByteRange> ranges = session_.model.error_ranges(false);
  const uint64_t entry = session_.model.ring_base() + uint64_t{kDescriptorBytes} * index;
  const ReadRegions regions = read_regions(d);
  const bool deformable = d.mode() == Opcode::kDeformable;
  for (const ByteRange& range : ranges) {
    if (range.low < entry + kDescriptorBytes && entry < range.high) return "descriptor_fetch";
    if (overlaps(regions.codebook, range.low, range.high)) return "codebook";
    if (overlaps(regions.weights, range.low, range.high) ||
        (regions.fused && overlaps(regions.offset_weights, range.low, range.high)))
      return "weight_load";
    if (overlaps(regions.parameters, range.low, range.high) ||
        (regions.fused && overlaps(regions.offset_parameters, range.low, range.high)))
      return "parameter_load";
    if (regions.memory_offsets && overlaps(regions.records, range.low, range.high)) return "offset_load";
    if (!overlaps(regions.input, range.low, range.high)) continue;
    if (!deformable) return "activation_load";

    // an input pixel outside the window of every tile is read only as a gather line
    const uint64_t offset = range.low - d.in_base;
    const uint64_t within_group = offset % d.in_group_stride;
    const int x = static_cast<int>(within_group % d.in_row_stride / d.in_pixel_stride);
    const int y = static_cast<int>(within_group / d.in_row_stride);
    unsigned window_w = 0;
    unsigned window_h = 0;
    tile_window(d, &window_w, &window_h);
    bool in_window = false;
    for (unsigned ty = 0; ty < d.out_h; ty += d.tile_h)
      for (unsigned tx = 0; tx < d.out_w; tx += d.tile_w) {
        const int left = static_cast<int>(tx * d.stride_w) - static_cast<int>(d.pad_left + d.margin);
        const int top = static_cast<int>(ty * d.stride_h) - static_cast<int>(d.pad_top + d.margin);
        if (x >= left && x < left + static_cast<int>(window_w) && y >= top && y < top + static_cast<int>(window_h))
          in_window = true;
      }
    return in_window ? "activation_load" : "gather_line";
  }
  return "";
}

// a value-map byte inside its level's window comes with the window load, any other only as a line
std::string CoverTracker::classify_attention_error(const Descriptor& d, unsigned index) const {
  const uint64_t entry = session_.model.ring_base() + uint64_t{kDescriptorBytes} * index;
  const LevelTable table = level_table(session_.expected, d);
  const ReadRegions regions = attention_regions(d, table);
  for (const ByteRange& range : session_.model.error_ranges(false)) {
    if (range.low < entry + kDescriptorBytes && entry < range.high) return "descriptor_fetch";
    if (overlaps(regions.attention[0], range.low, range.high)) return "level_table";
    if (overlaps(regions.attention[1], range.low, range.high) || overlaps(regions.attention[2], range.low, range.high))
      return "attention_record";
    if (overlaps(regions.parameters, range.low, range.high)) return "parameter_load";
    for (unsigned level = 0; level < d.levels; ++level) {
      const LevelEntry& entry_level = table[level];
      if (!overlaps(level_range(d, entry_level), range.low, range.high)) continue;
      const uint64_t within_group = (range.low - entry_level.base) % entry_level.group_stride;
      const int x = static_cast<int>(within_group % entry_level.row_stride / 16);
      const int y = static_cast<int>(within_group / entry_level.row_stride);
      const bool in_window = !entry_level.window_empty() && entry_level.in_window(x, y);
      return in_window ? "attention_window" : "attention_line";
    }
  }
  return "";
}

// a map byte inside the window of a valid ROI comes with a window load, any other only as a line
std::string CoverTracker::classify_roi_error(const Descriptor& d, unsigned index) const {
  const uint64_t entry = session_.model.ring_base() + uint64_t{kDescriptorBytes} * index;
  const ReadRegions regions = roi_regions(d);
  for (const ByteRange& range : session_.model.error_ranges(false)) {
    if (range.low < entry + kDescriptorBytes && entry < range.high) return "descriptor_fetch";
    if (overlaps(regions.attention[0], range.low, range.high)) return "roi_record";
    if (overlaps(regions.parameters, range.low, range.high)) return "parameter_load";
    if (!overlaps(regions.attention[1], range.low, range.high)) continue;
    const uint64_t within_group = (range.low - d.in_base) % d.in_group_stride;
    const int64_t x = static_cast<int64_t>(within_group % d.in_row_stride / 16);
    const int64_t y = static_cast<int64_t>(within_group / d.in_row_stride);
    for (unsigned roi = 0; roi < d.rois; ++roi) {
      const RoiRecord record = read_roi_record(session_.expected, d, roi);
      if (!record_valid(d, record)) break;
      if (record.in_window(x, y)) return "roi_window";
    }
    return "roi_line";
  }
  return "";
}

// the recorded error, once registers and memory agree with the model
void CoverTracker::record_error() {
  const Model& model = session_.model;
  const unsigned code = model.read(reg::kErrCode);
  const unsigned index = model.read(reg::kErrIndex);
  if (code == 0) return;
  if (code == recorded_code_ && index == recorded_index_ && error_epoch_ == recorded_epoch_) return;
  recorded_code_ = code;
  recorded_index_ = index;
  recorded_epoch_ = error_epoch_;

  std::string bin;
  if (code == kErrTailRange) {
    bin = "error.tail_range";
  } else if (code == kErrAxiWrite) {
    bin = "axi_write_error.store";
  } else if (code == kErrAxiRead) {
    const uint64_t address = model.ring_base() + uint64_t{kDescriptorBytes} * index;
    const DescriptorWords words = ring_entry(session_.expected, address);
    const Descriptor d = decode(words);
    const std::string request = d.attention() ? classify_attention_error(d, index)
                                : d.roi()     ? classify_roi_error(d, index)
                                              : classify_read_error(d, index);
    if (!request.empty()) bin = "axi_read_error." + request;
  } else {
    bin = std::string("error.code.") + error_name(code);
    if (code == kErrRoiRecord)
      add_pending(model.read(reg::kErrRoi) == 0 ? "error.roi_record.first" : "error.roi_record.later", true);
  }
  if (bin.empty()) {
    session_.log.note("cover: read error at descriptor %u in no request class", index);
    return;
  }
  add_pending(bin, true);
}

void CoverTracker::checked(bool passed) {
  const std::vector<Descriptor> completed = std::move(completed_);
  const std::vector<std::string> changes = std::move(completed_changes_);
  completed_changes_.clear();
  const std::vector<std::pair<Descriptor, PointCensus>> attention = std::move(completed_attention_);
  const std::vector<RoiCompleted> roi = std::move(completed_roi_);
  completed_.clear();
  completed_attention_.clear();
  completed_roi_.clear();
  if (!passed || session_.log.failed()) return;
  for (const Descriptor& d : completed) count_layer(d);
  for (const std::string& change : changes) CoverPoints::instance().hit(change);
  for (const auto& [d, points] : attention) count_attention(d, points);
  for (const RoiCompleted& layer : roi) count_roi(layer.d, layer.census, layer.all_groups, layer.group_by_group);
  record_error();
  count_ecc();

  // an event counts once a layer after it has completed and matched, with the block not halted
  const unsigned now = session_.model.completed();
  std::vector<Pending> waiting;
  for (Pending& pending : pending_) {
    if (!pending.baseline_set) {
      pending.baseline_set = true;
      pending.completed_at = now;
      waiting.push_back(pending);
    } else if (now > pending.completed_at && !session_.model.halted()) {
      CoverPoints::instance().hit(pending.bin);
    } else {
      waiting.push_back(pending);
    }
  }
  pending_ = waiting;
}

void CoverTracker::count_ecc() {
  const Model& model = session_.model;
  const uint32_t status = model.read(reg::kEccStatus);
  static const char* const kReports[] = {"ecc.corrected.activation", "ecc.corrected.weight",
                                         "ecc.uncorrectable.activation", "ecc.uncorrectable.weight"};
  for (unsigned bit = 0; bit < 4; ++bit)
    if (status >> bit & 1) CoverPoints::instance().hit(kReports[bit]);

  // each injection once, when its site is known
  const uint32_t injected = model.read(reg::kEccInjectLoc);
  if (injected != 0 && !model.injection_site_pending() && injected != injection_seen_) {
    injection_seen_ = injected;
    CoverPoints::instance().hit(injected & ecc::kLocMemWeight ? "ecc.injection.weight" : "ecc.injection.activation");
  }
}

void CoverTracker::finish() {
  if (session_.log.failed()) return;
  if (session_.tb.axi.statistics().max_reads_in_flight == 16) CoverPoints::instance().hit("axi.reads_in_flight.16");
  for (const Pending& pending : pending_)
    session_.log.note("cover: %s seen but no layer completed after it", pending.bin.c_str());
}

}  // namespace kb
