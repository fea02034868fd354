#include "session.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <filesystem>

#include "sampler_monitor.h"

namespace kb {

namespace {

AxiMemoryConfig default_config() { return AxiMemoryConfig{}; }

}  // namespace

Session::Session(TestContext& context, const AxiMemoryConfig* config)
    : tb(context.options, context.log),
      model(expected),
      random(context.options.seed * 0x2545f4914f6cdd1dull + 17),
      stimulus(random, {&tb.memory, &expected}, context.options.seed * 0x9e3779b97f4a7c15ull + 5),
      log(context.log),
      cover(*this),
      context_(context) {
  AxiMemoryConfig chosen = config != nullptr ? *config : default_config();
  chosen.allow_unaligned = context.plusarg_number("allow_unaligned", 0) != 0;
  tb.axi.configure(chosen);
  tb.axi.observe_reads([this](uint64_t address, unsigned length, unsigned id) {
    cover.read_issued(address, length, id);
    observe_fetch(address, length);
  });
  tb.on_apb_done = [this](const ApbTransfer& transfer) { cover.apb_done(transfer); };
  tb.on_reset = [this] { cover.reset_asserted(); };
  model.on_complete([this](unsigned, const Descriptor& descriptor) { cover.layer_completed(descriptor); });
  model.on_executed([](unsigned index, const Descriptor& descriptor, const Layer& layer) {
    if (descriptor.roi()) SamplerMonitor::instance().expect_roi(descriptor, layer, index);
  });
  tb.watchdog.set_limit(context.plusarg_number("watchdog", 200000));
}

void Session::observe_fetch(uint64_t address, unsigned length) {
  const uint64_t base = model.ring_base();
  const unsigned entries = model.entries();
  const uint64_t end = base + uint64_t{kDescriptorBytes} * entries;
  const uint64_t last = address + 16ull * (length + 1);
  if (address >= end || last <= base || fetch_count_.empty()) return;

  // only entries from the window start up to the tail may be fetched, each once
  const unsigned tail = model.tail();
  const unsigned pending = (tail + entries - window_start_) % entries;
  for (uint64_t at = std::max(address, base); at < std::min(last, end);
       at = (at / kDescriptorBytes + 1) * kDescriptorBytes) {
    const unsigned index = static_cast<unsigned>((at - base) / kDescriptorBytes);
    const unsigned position = (index + entries - window_start_) % entries;
    if (position >= pending) {
      log.error("ring: fetch of entry %u outside the pending entries %u to %u", index, window_start_,
                tail);
      return;
    }
    if ((at - base) % kDescriptorBytes == 0 && ++fetch_count_[index] > 1)
      log.error("ring: entry %u fetched %u times", index, fetch_count_[index]);
  }
}

void Session::start(unsigned size_log2) {
  tb.reset();
  model.reset();
  write(reg::kIntEnable, reg::kIntDone | reg::kIntError | reg::kIntAborted);
  const uint64_t base = allocate(uint64_t{kDescriptorBytes} << size_log2, 128, 0, "descriptor ring");
  setup_ring(base, size_log2);
  write(reg::kCtrl, reg::kCtrlEnable);
}

void Session::setup_ring(uint64_t base, unsigned size_log2) {
  write(reg::kRingBaseLo, static_cast<uint32_t>(base));
  write(reg::kRingBaseHi, static_cast<uint32_t>(base >> 32));
  write(reg::kRingSize, size_log2);
  fetch_count_.assign(1u << size_log2, 0);
  window_start_ = 0;
}

uint32_t Session::read(uint16_t address, bool compare) {
  const uint64_t ticket = tb.issue_read(address);
  tb.wait_until([&] { return tb.apb_done(ticket); }, 1000, "APB read");
  if (!tb.apb_done(ticket)) return 0;
  const ApbTransfer& transfer = tb.apb_result(ticket);
  const bool dut_error = transfer.slverr;
  const uint32_t value = transfer.read_data;
  // the read data is taken in the setup phase
  const uint64_t out_of_reset = tb.release_cycle() + 2;
  const uint64_t setup = transfer.setup_cycle;
  model.set_cycles_out_of_reset(setup > out_of_reset ? setup - out_of_reset : 0);
  bool model_error = false;
  model.read(address, &model_error);
  if (dut_error != model_error)
    log.error("apb: read 0x%03x pslverr %d, expected %d", address, dut_error, model_error);
  else if (compare && !model.accepts(address, value))
    log.error("apb: read 0x%03x gave 0x%08x, expected %s", address, value, model.expectation(address).c_str());
  return value;
}

void Session::write(uint16_t address, uint32_t data, uint8_t strobe) {
  // entries may be fetched again once rung anew, or after an error or abort
  if (address == reg::kRingTail && !fetch_count_.empty()) {
    for (unsigned index = model.tail(); index != (data & 0xfff) % model.entries();
         index = (index + 1) % model.entries())
      fetch_count_[index] = 0;
  }
  if (address == reg::kCtrl && (data & (reg::kCtrlAbort | reg::kCtrlErrClr)))
    std::fill(fetch_count_.begin(), fetch_count_.end(), 0);
  bool dut_error = false;
  tb.write(address, data, strobe, &dut_error);
  bool model_error = false;
  model.write(address, data, strobe, &model_error);
  if (dut_error != model_error)
    log.error("apb: write 0x%03x = 0x%08x pslverr %d, expected %d", address, data, dut_error,
              model_error);
}

void Session::place(unsigned index, const DescriptorWords& words) {
  const uint64_t address = model.ring_base() + uint64_t{kDescriptorBytes} * index;
  uint8_t bytes[kDescriptorBytes];
  for (unsigned word = 0; word < kDescriptorWords; ++word)
    for (unsigned byte = 0; byte < 4; ++byte) bytes[4 * word + byte] = static_cast<uint8_t>(words[word] >> (8 * byte));
  poke(address, bytes, kDescriptorBytes);
}

void Session::submit(const std::vector<DescriptorWords>& ring) {
  unsigned tail = model.tail();
  for (const auto& words : ring) {
    place(tail, words);
    submitted_.push_back(words);
    tail = (tail + 1) % model.entries();
  }
  write(reg::kRingTail, tail);
}

bool Session::wait_idle(uint64_t limit) {
  const uint64_t start = tb.cycle();
  while (tb.cycle() - start < limit) {
    if (tb.halted()) return false;
    const uint32_t status = tb.read(reg::kStatus);
    if ((status & (reg::kStatusBusy | reg::kStatusAborting)) == 0) {
      tb.step(4);
      window_start_ = model.head();
      return true;
    }
    tb.step(60);
  }
  log.error("timeout: block still busy after %" PRIu64 " cycles", limit);
  return false;
}

bool Session::check(const char* label) {
  if (tb.halted()) return false;
  const unsigned errors_before = log.errors();
  static const uint16_t kRegisters[] = {reg::kCtrl,       reg::kStatus,     reg::kIntStatus,
                                        reg::kIntEnable,  reg::kRingBaseLo, reg::kRingBaseHi,
                                        reg::kRingSize,   reg::kRingHead,   reg::kRingTail,
                                        reg::kErrCode,    reg::kErrIndex};
  for (uint16_t address : kRegisters) read(address);
  // ERR_ROI came with ROI alignment and is compared where a test has used that mode
  bool roi = false;
  for (const auto& words : submitted_) roi = roi || decode(words).roi();
  if (roi) read(reg::kErrRoi);
  for (uint16_t address : {reg::kEccStatus, reg::kEccCeLoc, reg::kEccUeLoc, reg::kEccCeCount, reg::kEccInject,
                           reg::kEccInjectLoc})
    read(address);
  tb.step(2);
  if (model.irq_known() && tb.irq() != model.irq())
    log.error("%s: irq_o %d, expected %d", label, tb.irq(), model.irq());

  // a fault output pulses for every cycle with an event, and never without a corrupted read
  const Model::EccTally& tally = model.ecc_tally();
  if (tb.ecc_ce_cycles() == 0 && tally.corrected_certain > 0)
    log.error("%s: ecc_ce_o never high, but %u corrupted words were read", label, tally.corrected_certain);
  if (tb.ecc_ce_cycles() > 0 && tally.corrected_possible == 0)
    log.error("%s: ecc_ce_o high in %" PRIu64 " cycles without a corrected read", label, tb.ecc_ce_cycles());
  if (tb.ecc_ue_cycles() == 0 && tally.uncorrectable_certain > 0)
    log.error("%s: ecc_ue_o never high, but %u uncorrectable words were read", label, tally.uncorrectable_certain);
  if (tb.ecc_ue_cycles() > 0 && tally.uncorrectable_possible == 0)
    log.error("%s: ecc_ue_o high in %" PRIu64 " cycles without an uncorrectable read", label, tb.ecc_ue_cycles());

  // bytes the specification leaves undefined take the block's value
  for (const ByteRange& range : model.undefined_ranges())
    for (uint64_t address = range.low; address < range.high; ++address)
      expected.write8(address, tb.memory.read8(address));

  uint64_t address = 0;
  if (expected.first_difference(tb.memory, &address)) {
    unsigned wrong = 0;
    uint64_t scan = address;
    while (wrong < 1000000 && expected.first_difference_in(tb.memory, scan, Memory::kAddressMask + 1, &scan)) {
      ++wrong;
      ++scan;
    }
    log.error("%s: memory differs at 0x%010" PRIx64 ": 0x%02x, expected 0x%02x (%u bytes differ)",
              label, address, tb.memory.read8(address), expected.read8(address), wrong);
    char text[300];
    std::snprintf(text, sizeof text, "0x%010" PRIx64 " got 0x%02x expected 0x%02x, %s", address,
                  tb.memory.read8(address), expected.read8(address), locate(address).c_str());
    log.note("first wrong byte: %s", text);
    write_case(text);
  }
  cover.checked(log.errors() == errors_before);
  return log.errors() == errors_before;
}

Session::~Session() {
  cover.finish();
  // any failure leaves a case file behind, not only a wrong output byte
  if (log.failed() && !case_written_) write_case("none");
}

std::string Session::locate(uint64_t address) const {
  std::string where = "outside every output tensor";
  unsigned index = 0;
  for (const auto& words : submitted_) {
    const Descriptor d = decode(words);
    if (validate(words) == kErrNone) {
      const Layer layer(d, expected);
      const std::vector<ByteRange> ranges = layer.output_ranges();
      for (size_t element = 0; element < ranges.size(); ++element) {
        if (address < ranges[element].low || address >= ranges[element].high) continue;
        const unsigned lane = static_cast<unsigned>(address - ranges[element].low);
        char text[200];
        if (d.roi()) {
          const unsigned groups = d.channel_groups();
          const size_t bin = element / groups;
          std::snprintf(text, sizeof text, "descriptor %u, ROI %zu bin (%zu, %zu) channel %zu", index,
                        bin / (size_t{d.out_w} * d.out_h), bin % d.out_w, bin / d.out_w % d.out_h,
                        16 * (element % groups) + lane);
        } else if (d.out_offsets) {
          const unsigned groups = d.groups();
          std::snprintf(text, sizeof text,
                        "descriptor %u, offset record of pixel (%zu, %zu) group %zu, byte %u", index,
                        element / groups % d.out_w, element / groups / d.out_w, element % groups, lane);
        } else {
          const unsigned groups = (d.out_c + 15) / 16;
          const bool pool_x = d.pool == kPool1x2 || d.pool == kPool2x2;
          const unsigned width = pool_x ? d.out_w / 2 : d.out_w;
          std::snprintf(text, sizeof text, "descriptor %u, output pixel (%zu, %zu) channel %zu", index,
                        element / groups % width, element / groups / width, 16 * (element % groups) + lane);
        }
        where = text;
      }
    }
    ++index;
  }
  return where;
}

void Session::write_case(const std::string& first_wrong) {
  if (case_written_) return;
  case_written_ = true;
  const std::string directory = context_.plusarg("case_dir", ".");
  std::error_code ignored;
  std::filesystem::create_directories(directory, ignored);
  const std::string path = directory + "/" + context_.options.name + "_" +
                           std::to_string(context_.options.seed) + ".case";
  FILE* file = std::fopen(path.c_str(), "w");
  if (file == nullptr) return;
  std::fprintf(file, "test %s\nseed %" PRIu64 "\nrerun +test=%s +seed=%" PRIu64 "\n",
               context_.options.name.c_str(), context_.options.seed, context_.options.name.c_str(),
               context_.options.seed);
  std::fprintf(file, "first error %s\n", log.first_error().c_str());
  std::fprintf(file, "first wrong byte %s\n", first_wrong.c_str());
  unsigned index = 0;
  for (const auto& words : submitted_) {
    std::fprintf(file, "descriptor %u", index++);
    for (unsigned word = 0; word < kDescriptorWords; ++word)
      std::fprintf(file, "%s%08x", word % 8 == 0 ? "\n  " : " ", words[word]);
    std::fprintf(file, "\n");

    // the records of an ROI layer are inputs in memory, so the first few go with the case
    const Descriptor d = decode(words);
    if (!d.roi()) continue;
    for (unsigned roi = 0; roi < d.rois && roi < 8; ++roi) {
      std::fprintf(file, "  record %u", roi);
      for (unsigned word = 0; word < kRoiRecordWords; ++word)
        std::fprintf(file, " %08x", expected.read32(d.record_address(roi) + 4 * word));
      std::fprintf(file, "\n");
    }
  }
  std::fclose(file);
  log.note("case written to %s", path.c_str());
}

double Session::utilization(uint64_t macs, uint64_t first_fetch_cycle, uint64_t irq_cycle) const {
  if (irq_cycle <= first_fetch_cycle) return 0;
  return double(macs) / (512.0 * double(irq_cycle - first_fetch_cycle));
}

}  // namespace kb
