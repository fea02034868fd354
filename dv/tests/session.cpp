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
      context_(context),
      second_model_(expected, 1) {
  AxiMemoryConfig chosen = config != nullptr ? *config : default_config();
  chosen.allow_unaligned = context.plusarg_number("allow_unaligned", 0) != 0;
  tb.axi.configure(chosen);
  tb.axi.observe_reads([this](uint64_t address, unsigned length, unsigned id) {
    cover.read_issued(address, length, id);
    observe_fetch(address, length);
  });
  tb.axi.observe_writes([this](uint64_t start, const std::vector<uint16_t>& strobes, uint64_t) {
    if (!counting_stores_) return;
    for (size_t beat = 0; beat < strobes.size(); ++beat)
      for (unsigned lane = 0; lane < 16; ++lane)
        if (strobes[beat] >> lane & 1) ++stored_bytes_[start + 16 * beat + lane];
  });
  tb.on_bus = [this](const BusEvent& event) {
    if (event.kind == BusEvent::kWriteAddress) write_bursts_.push_back(event);
  };
  tb.on_apb_done = [this](const ApbTransfer& transfer) {
    cover.apb_done(transfer);
    settle_issued();
  };
  // tests of one client reset the model of client 0 themselves
  tb.on_reset = [this] {
    cover.reset_asserted();
    second_model_.reset();
    issued_.clear();
  };
  for (unsigned client = 0; client < reg::kClients; ++client) {
    Model& each = client_model(client);
    each.on_complete([this, client](unsigned, const Descriptor& descriptor) {
      if (client == 0) cover.layer_completed(descriptor);
      if (counting_stores_) counted_layers_.push_back(descriptor);
    });
    each.on_executed([](unsigned index, const Descriptor& descriptor, const Layer& layer) {
      if (descriptor.roi()) SamplerMonitor::instance().expect_roi(descriptor, layer, index);
    });
  }
  tb.watchdog.set_limit(context.plusarg_number("watchdog", 200000));
}

void Session::observe_fetch(uint64_t address, unsigned length) {
  const uint64_t last = address + 16ull * (length + 1);
  for (unsigned client = 0; client < reg::kClients; ++client) {
    const Model& owner = client_model(client);
    ClientRing& ring = clients_[client];
    const uint64_t base = owner.ring_base();
    const unsigned entries = owner.entries();
    const uint64_t end = base + uint64_t{kDescriptorBytes} * entries;
    if (address >= end || last <= base || ring.fetch_count.empty()) continue;
    if (client == 1 && !two_clients_) continue;
    // A CTRL write of the other client (an abort or a cleared ENABLE) can take away the work that a
    // switch began for, and the switch clear then drops this ring's prefetched entries although the
    // other ring is never fetched.
    const ClientRing& other = clients_[1 - client];
    const uint64_t other_fetches = other.fetches.size() + other.control_writes;

    // only entries from the window start up to the tail may be fetched, each once, unless the
    // other client's ring was fetched in between, which drops what was fetched ahead
    const unsigned tail = owner.tail();
    const unsigned pending = (tail + entries - ring.window_start) % entries;
    for (uint64_t at = std::max(address, base); at < std::min(last, end);
         at = (at / kDescriptorBytes + 1) * kDescriptorBytes) {
      const unsigned index = static_cast<unsigned>((at - base) / kDescriptorBytes);
      const unsigned position = (index + entries - ring.window_start) % entries;
      if (position >= pending) {
        // An abort sets RING_TAIL to RING_HEAD at once, but the block may still present a read up to
        // two cycles after the write's access phase.
        const std::vector<AxiReadRequest>& requests = tb.axi.read_requests();
        if (ring.abort_cycle != 0 && !requests.empty() && requests.back().request_cycle <= ring.abort_cycle + 2)
          return;
        log.error("ring: client %u fetch of entry %u outside the pending entries %u to %u", client, index,
                  ring.window_start, tail);
        return;
      }
      if ((at - base) % kDescriptorBytes != 0) continue;
      ring.fetches.push_back({tb.cycle(), index});
      if (++ring.fetch_count[index] > 1 && ring.other_fetches[index] == other_fetches)
        log.error("ring: client %u entry %u fetched %u times", client, index, ring.fetch_count[index]);
      ring.other_fetches[index] = other_fetches;
    }
  }
}

void Session::start(unsigned size_log2) {
  tb.reset();
  model.reset();
  write(reg::kIntEnable, reg::kIntDone | reg::kIntError | reg::kIntAborted);
  const uint64_t base = allocate(uint64_t{kDescriptorBytes} << size_log2, 128, 0, "descriptor ring");
  setup_ring(base, size_log2);
  write(reg::kCtrl, reg::kCtrlEnable);
  if (context_.plusarg_number("count_stores", 0) != 0) count_stores();
}

void Session::start_clients(unsigned size_log2, unsigned second_size_log2) {
  two_clients_ = true;
  tb.reset();
  model.reset();
  second_model_.reset();
  count_stores();
  for (unsigned client = 0; client < reg::kClients; ++client) {
    const unsigned size = client == 0 ? size_log2 : second_size_log2;
    write_client(client, reg::kIntEnable, reg::kIntDone | reg::kIntError | reg::kIntAborted);
    const uint64_t base = allocate(uint64_t{kDescriptorBytes} << size, 128, 0,
                                   client == 0 ? "descriptor ring of client 0" : "descriptor ring of client 1");
    setup_ring(base, size, client);
    write_client(client, reg::kCtrl, reg::kCtrlEnable);
  }
}

void Session::setup_ring(uint64_t base, unsigned size_log2, unsigned client) {
  if (client != 0) two_clients_ = true;
  write_client(client, reg::kRingBaseLo, static_cast<uint32_t>(base));
  write_client(client, reg::kRingBaseHi, static_cast<uint32_t>(base >> 32));
  write_client(client, reg::kRingSize, size_log2);
  ClientRing& ring = clients_[client];
  ring.fetch_count.assign(1u << size_log2, 0);
  ring.other_fetches.assign(1u << size_log2, 0);
  ring.window_start = 0;
}

void Session::client_control(bool high0, bool high1, bool preempt) {
  write(reg::kClientCtrl, (high0 ? reg::kClientCtrlHigh0 : 0) | (high1 ? reg::kClientCtrlHigh1 : 0) |
                              (preempt ? reg::kClientCtrlPreempt : 0));
}

uint32_t Session::read(uint16_t address, bool compare) {
  const uint64_t ticket = tb.issue_read(address);
  tb.wait_until([&] { return tb.apb_done(ticket); }, 1000, "APB read");
  if (!tb.apb_done(ticket)) return 0;
  const ApbTransfer& transfer = tb.apb_result(ticket);
  const bool dut_error = transfer.slverr;
  const uint32_t value = transfer.read_data;
  const unsigned client = address >> 11 & 1;
  Model& owner = client_model(client);
  const uint16_t offset = address & 0x7ff;
  // the read data is taken in the setup phase
  const uint64_t out_of_reset = tb.release_cycle() + 2;
  const uint64_t setup = transfer.setup_cycle;
  owner.set_cycles_out_of_reset(setup > out_of_reset ? setup - out_of_reset : 0);
  bool model_error = false;
  owner.read(offset, &model_error);
  if (dut_error != model_error)
    log.error("apb: read 0x%03x pslverr %d, expected %d", address, dut_error, model_error);
  else if (compare && !owner.accepts(offset, value))
    log.error("apb: read 0x%03x gave 0x%08x, expected %s", address, value, owner.expectation(offset).c_str());
  return value;
}

void Session::before_write(uint16_t address, uint32_t data) {
  const unsigned client = address >> 11 & 1;
  const uint16_t offset = address & 0x7fc;
  const Model& owner = client_model(client);
  ClientRing& ring = clients_[client];
  // entries may be fetched again once rung anew, or after an error or abort
  if (offset == reg::kRingTail && !ring.fetch_count.empty()) {
    for (unsigned index = owner.tail(); index != (data & 0xfff) % owner.entries();
         index = (index + 1) % owner.entries())
      ring.fetch_count[index] = 0;
  }
  if (offset == reg::kCtrl && (data & (reg::kCtrlAbort | reg::kCtrlErrClr)))
    std::fill(ring.fetch_count.begin(), ring.fetch_count.end(), 0);
  if (offset == reg::kCtrl) ++ring.control_writes;
}

void Session::finish_write(const ApbTransfer& transfer) {
  const unsigned client = transfer.address >> 11 & 1;
  const uint16_t offset = transfer.address & 0x7ff;
  if ((offset & 0x7fc) == reg::kRingTail) clients_[client].doorbell_cycle = transfer.done_cycle;
  if ((offset & 0x7fc) == reg::kCtrl && (transfer.data & reg::kCtrlAbort) && (transfer.strobe & 1))
    clients_[client].abort_cycle = transfer.done_cycle;
  bool model_error = false;
  client_model(client).write(offset, transfer.data, transfer.strobe, &model_error);
  // an accepted ring write starts the fetch bookkeeping again from entry 0
  const uint16_t which = offset & 0x7fc;
  if (!model_error && (which == reg::kRingBaseLo || which == reg::kRingBaseHi || which == reg::kRingSize)) {
    ClientRing& ring = clients_[client];
    ring.fetch_count.assign(client_model(client).entries(), 0);
    ring.other_fetches.assign(client_model(client).entries(), 0);
    ring.window_start = 0;
  }
  if (transfer.slverr != model_error)
    log.error("apb: write 0x%03x = 0x%08x pslverr %d, expected %d", transfer.address, transfer.data,
              transfer.slverr, model_error);
}

void Session::write(uint16_t address, uint32_t data, uint8_t strobe) {
  before_write(address, data);
  const uint64_t ticket = tb.issue_write(address, data, strobe);
  tb.wait_until([&] { return tb.apb_done(ticket); }, 1000, "APB write");
  if (!tb.apb_done(ticket)) return;
  finish_write(tb.apb_result(ticket));
}

uint64_t Session::issue_write(uint16_t address, uint32_t data, uint8_t strobe) {
  before_write(address, data);
  const uint64_t ticket = tb.issue_write(address, data, strobe);
  issued_.push_back({ticket, address, data, strobe});
  return ticket;
}

uint64_t Session::write_at(uint64_t access_cycle, uint16_t address, uint32_t data, uint8_t strobe) {
  // the setup phase takes the cycle before the access phase
  if (tb.cycle() + 1 > access_cycle || tb.apb.busy())
    log.error("apb: write 0x%03x wanted in cycle %" PRIu64 ", but the cycle is %" PRIu64 " and the port %s", address,
              access_cycle, tb.cycle(), tb.apb.busy() ? "busy" : "idle");
  while (tb.cycle() + 1 < access_cycle && !tb.halted()) tb.step();
  return issue_write(address, data, strobe);
}

void Session::settle_issued() {
  while (!issued_.empty() && tb.apb_done(issued_.front().ticket)) {
    const ApbTransfer& transfer = tb.apb_result(issued_.front().ticket);
    issued_.pop_front();
    if (transfer.aborted) continue;
    finish_write(transfer);
  }
}

void Session::allow_refetch() {
  for (ClientRing& ring : clients_) std::fill(ring.fetch_count.begin(), ring.fetch_count.end(), 0);
}

void Session::place(unsigned index, const DescriptorWords& words, unsigned client) {
  const uint64_t address = client_model(client).ring_base() + uint64_t{kDescriptorBytes} * index;
  uint8_t bytes[kDescriptorBytes];
  for (unsigned word = 0; word < kDescriptorWords; ++word)
    for (unsigned byte = 0; byte < 4; ++byte) bytes[4 * word + byte] = static_cast<uint8_t>(words[word] >> (8 * byte));
  poke(address, bytes, kDescriptorBytes);
}

unsigned Session::prepare(const std::vector<DescriptorWords>& ring, unsigned client) {
  const Model& owner = client_model(client);
  unsigned tail = owner.tail();
  for (const auto& words : ring) {
    place(tail, words, client);
    clients_[client].submitted.push_back(words);
    tail = (tail + 1) % owner.entries();
  }
  return tail;
}

void Session::doorbell(unsigned client, unsigned tail) { write_client(client, reg::kRingTail, tail); }

uint64_t Session::doorbell_at(unsigned client, unsigned tail, uint64_t access_cycle) {
  return write_at(access_cycle, reg::client_address(client, reg::kRingTail), tail);
}

void Session::submit(const std::vector<DescriptorWords>& ring, unsigned client) {
  doorbell(client, prepare(ring, client));
}

bool Session::wait_client_idle(unsigned client, uint64_t limit) {
  const uint64_t start = tb.cycle();
  while (tb.cycle() - start < limit) {
    if (tb.halted()) return false;
    const uint32_t status = tb.read(reg::client_address(client, reg::kStatus));
    if ((status & (reg::kStatusBusy | reg::kStatusAborting)) == 0) {
      tb.step(4);
      clients_[client].window_start = client_model(client).head();
      return true;
    }
    tb.step(60);
  }
  log.error("timeout: client %u still busy after %" PRIu64 " cycles", client, limit);
  return false;
}

bool Session::wait_idle(uint64_t limit) {
  const uint64_t start = tb.cycle();
  if (!wait_client_idle(0, limit)) return false;
  if (!two_clients_) return true;
  // client 0 may start again once client 1 is done, so both are asked once more
  for (;;) {
    const uint64_t used = tb.cycle() - start;
    if (!wait_client_idle(1, limit > used ? limit - used : 1)) return false;
    const uint32_t status = tb.read(reg::client_address(0, reg::kStatus));
    if ((status & (reg::kStatusBusy | reg::kStatusAborting)) == 0) return true;
    const uint64_t spent = tb.cycle() - start;
    if (!wait_client_idle(0, limit > spent ? limit - spent : 1)) return false;
  }
}

bool Session::run_until_cycle(uint64_t cycle) {
  while (tb.cycle() < cycle && !tb.halted()) tb.step();
  return !tb.halted();
}

bool Session::run_until_write_burst(uint64_t low, uint64_t high, unsigned n, uint64_t limit) {
  size_t scanned = write_bursts_.size();
  unsigned seen = 0;
  return tb.wait_until(
      [&] {
        for (; scanned < write_bursts_.size(); ++scanned)
          if (write_bursts_[scanned].address >= low && write_bursts_[scanned].address < high) ++seen;
        return seen >= n;
      },
      limit, "a write burst");
}

bool Session::run_until_fetch(unsigned client, unsigned k, uint64_t limit) {
  const size_t target = clients_[client].fetches.size() + k;
  return tb.wait_until([&] { return clients_[client].fetches.size() >= target; }, limit, "a descriptor fetch");
}

void Session::count_stores() {
  counting_stores_ = true;
  stored_bytes_.clear();
  counted_layers_.clear();
}

bool Session::check_stores(const char* label) {
  if (!counting_stores_) return true;
  std::unordered_map<uint64_t, uint32_t> wanted;
  for (const Descriptor& d : counted_layers_)
    for (const ByteRange& range : Layer(d, expected).output_ranges())
      for (uint64_t address = range.low; address < range.high; ++address) ++wanted[address];
  auto undefined = [&](uint64_t address) {
    for (unsigned client = 0; client < reg::kClients; ++client)
      for (const ByteRange& range : client_model(client).undefined_ranges())
        if (address >= range.low && address < range.high) return true;
    return false;
  };

  unsigned wrong = 0;
  uint64_t first = 0;
  uint32_t first_count = 0;
  uint32_t first_wanted = 0;
  auto note = [&](uint64_t address, uint32_t count, uint32_t want) {
    if (undefined(address)) return;
    if (wrong++ == 0 || address < first) {
      first = address;
      first_count = count;
      first_wanted = want;
    }
  };
  for (const auto& [address, want] : wanted) {
    const auto found = stored_bytes_.find(address);
    const uint32_t count = found == stored_bytes_.end() ? 0 : found->second;
    if (count != want) note(address, count, want);
  }
  for (const auto& [address, count] : stored_bytes_)
    if (wanted.find(address) == wanted.end()) note(address, count, 0);
  if (wrong == 0) return true;
  log.error("%s: stores: %u bytes written a wrong number of times, the lowest 0x%010" PRIx64
            " written %u times, expected %u (%s)",
            label, wrong, first, first_count, first_wanted, locate(first).c_str());
  return false;
}

void Session::check_client_registers(unsigned client) {
  static const uint16_t kRegisters[] = {reg::kCtrl,       reg::kStatus,     reg::kIntStatus,
                                        reg::kIntEnable,  reg::kRingBaseLo, reg::kRingBaseHi,
                                        reg::kRingSize,   reg::kRingHead,   reg::kRingTail,
                                        reg::kErrCode,    reg::kErrIndex};
  for (uint16_t offset : kRegisters) read_client(client, offset);
  // ERR_ROI came with ROI alignment and is compared where a test has used that mode
  bool roi = false;
  for (const auto& words : clients_[client].submitted) roi = roi || decode(words).roi();
  if (roi) read_client(client, reg::kErrRoi);
}

bool Session::check(const char* label) {
  if (tb.halted()) return false;
  const unsigned errors_before = log.errors();
  settle_issued();
  check_client_registers(0);
  if (two_clients_) {
    check_client_registers(1);
    read(reg::kClientCtrl);
  }
  for (uint16_t address : {reg::kEccStatus, reg::kEccCeLoc, reg::kEccUeLoc, reg::kEccCeCount, reg::kEccInject,
                           reg::kEccInjectLoc})
    read(address);
  tb.step(2);
  if (!two_clients_) {
    if (model.irq_known() && tb.irq() != model.irq())
      log.error("%s: irq_o %d, expected %d", label, tb.irq(), model.irq());
  } else {
    for (unsigned client = 0; client < reg::kClients; ++client) {
      const Model& owner = client_model(client);
      if (owner.irq_known() && tb.irq(client) != owner.irq())
        log.error("%s: irq_o[%u] %d, expected %d", label, client, tb.irq(client), owner.irq());
    }
  }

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
  for (unsigned client = 0; client < reg::kClients; ++client)
    for (const ByteRange& range : client_model(client).undefined_ranges())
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
  check_stores(label);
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
  for (unsigned client = 0; client < reg::kClients; ++client) {
    unsigned index = 0;
    for (const auto& words : clients_[client].submitted) {
      const Descriptor d = decode(words);
      if (validate(words) == kErrNone) {
        const Layer layer(d, expected);
        const std::vector<ByteRange> ranges = layer.output_ranges();
        for (size_t element = 0; element < ranges.size(); ++element) {
          if (address < ranges[element].low || address >= ranges[element].high) continue;
          const unsigned lane = static_cast<unsigned>(address - ranges[element].low);
          char text[200];
          char prefix[40] = "";
          if (two_clients_) std::snprintf(prefix, sizeof prefix, "client %u ", client);
          if (d.roi()) {
            const unsigned groups = d.channel_groups();
            const size_t bin = element / groups;
            std::snprintf(text, sizeof text, "%sdescriptor %u, ROI %zu bin (%zu, %zu) channel %zu", prefix, index,
                          bin / (size_t{d.out_w} * d.out_h), bin % d.out_w, bin / d.out_w % d.out_h,
                          16 * (element % groups) + lane);
          } else if (d.out_offsets) {
            const unsigned groups = d.groups();
            std::snprintf(text, sizeof text,
                          "%sdescriptor %u, offset record of pixel (%zu, %zu) group %zu, byte %u", prefix, index,
                          element / groups % d.out_w, element / groups / d.out_w, element % groups, lane);
          } else {
            const unsigned groups = (d.out_c + 15) / 16;
            const bool pool_x = d.pool == kPool1x2 || d.pool == kPool2x2;
            const unsigned width = pool_x ? d.out_w / 2 : d.out_w;
            std::snprintf(text, sizeof text, "%sdescriptor %u, output pixel (%zu, %zu) channel %zu", prefix,
                          index,
                          element / groups % width, element / groups / width, 16 * (element % groups) + lane);
          }
          where = text;
        }
      }
      ++index;
    }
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
  for (unsigned client = 0; client < reg::kClients; ++client) {
    unsigned index = 0;
    for (const auto& words : clients_[client].submitted) {
      if (two_clients_)
        std::fprintf(file, "client %u descriptor %u", client, index++);
      else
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
  }
  std::fclose(file);
  log.note("case written to %s", path.c_str());
}

double Session::utilization(uint64_t macs, uint64_t first_fetch_cycle, uint64_t irq_cycle) const {
  if (irq_cycle <= first_fetch_cycle) return 0;
  return double(macs) / (512.0 * double(irq_cycle - first_fetch_cycle));
}

}  // namespace kb
