#include "axi_memory.h"

#include <cinttypes>

namespace kb {

namespace {

constexpr unsigned kBeatBytes = 16;
constexpr unsigned kBeatSize = 4;
constexpr unsigned kBurstIncr = 1;
constexpr unsigned kCacheModifiableBufferable = 3;

uint64_t beat_address(uint64_t start, unsigned beat) {
  return beat == 0 ? start : (start & ~uint64_t{kBeatBytes - 1}) + uint64_t{beat} * kBeatBytes;
}

}  // namespace

AxiMemory::AxiMemory(Memory& memory, Log& log, uint64_t seed)
    : memory_(memory), log_(log), random_(seed) {}

void AxiMemory::add_error_range(uint64_t low, uint64_t high, bool reads, bool writes,
                                AxiResponse response) {
  error_ranges_.push_back({low, high, reads, writes, response});
}

uint16_t AxiMemory::read_ids_in_use() const {
  uint16_t in_use = 0;
  for (unsigned id = 0; id < kIds; ++id)
    if (!reads_[id].empty()) in_use |= static_cast<uint16_t>(1u << id);
  return in_use;
}

unsigned AxiMemory::count_reads(uint64_t low, uint64_t high) {
  AxiReadCounter counter;
  counter.low = low;
  counter.high = high;
  read_counters_.push_back(counter);
  return static_cast<unsigned>(read_counters_.size() - 1);
}

void AxiMemory::reset() {
  for (auto& queue : reads_) queue.clear();
  for (auto& queue : responses_) queue.clear();
  writes_.clear();
  w_beats_.clear();
  reads_in_flight_ = 0;
  writes_in_flight_ = 0;
  last_read_id_ = -1;
  last_read_open_ = false;
  out_ = AxiSubordinatePins{};
  previous_valid_ = false;
}

AxiResponse AxiMemory::range_response(uint64_t low, uint64_t high, bool read) const {
  for (const auto& range : error_ranges_) {
    if (read ? !range.reads : !range.writes) continue;
    if (low < range.high && range.low < high) return range.response;
  }
  return kAxiOkay;
}

unsigned AxiMemory::latency(unsigned low, unsigned high) {
  return static_cast<unsigned>(random_.range(low, high));
}

void AxiMemory::check_stability(const AxiManagerPins& manager) {
  if (!previous_valid_) return;
  const AxiManagerPins& before = previous_;

  if (before.arvalid && !out_previous_arready_) {
    if (!manager.arvalid) {
      log_.error("axi: arvalid dropped before arready");
    } else if (manager.arid != before.arid || manager.araddr != before.araddr ||
               manager.arlen != before.arlen || manager.arsize != before.arsize ||
               manager.arburst != before.arburst || manager.arlock != before.arlock ||
               manager.arcache != before.arcache ||
               manager.arprot != before.arprot) {
      log_.error("axi: AR payload changed while arvalid waited (addr 0x%010" PRIx64
                 " -> 0x%010" PRIx64 ")",
                 before.araddr, manager.araddr);
    }
  }

  if (before.awvalid && !out_previous_awready_) {
    if (!manager.awvalid) {
      log_.error("axi: awvalid dropped before awready");
    } else if (manager.awid != before.awid || manager.awaddr != before.awaddr ||
               manager.awlen != before.awlen || manager.awsize != before.awsize ||
               manager.awburst != before.awburst || manager.awlock != before.awlock ||
               manager.awcache != before.awcache ||
               manager.awprot != before.awprot) {
      log_.error("axi: AW payload changed while awvalid waited (addr 0x%010" PRIx64
                 " -> 0x%010" PRIx64 ")",
                 before.awaddr, manager.awaddr);
    }
  }

  if (before.wvalid && !out_previous_wready_) {
    if (!manager.wvalid) {
      log_.error("axi: wvalid dropped before wready");
    } else if (manager.wdata != before.wdata || manager.wstrb != before.wstrb ||
               manager.wlast != before.wlast) {
      log_.error("axi: W payload changed while wvalid waited");
    }
  }
}

bool AxiMemory::check_burst(const char* channel, uint64_t address, unsigned length, unsigned size,
                            unsigned burst, unsigned lock, unsigned cache, unsigned prot) {
  bool good = true;
  if (size != kBeatSize) {
    log_.error("axi: %s size %u, expected 16-byte beats", channel, size);
    good = false;
  }
  if (burst != kBurstIncr) {
    log_.error("axi: %s burst type %u, expected INCR", channel, burst);
    good = false;
  }
  if (lock != 0 || cache != kCacheModifiableBufferable || prot != 0) {
    log_.error("axi: %s lock %u cache %u prot %u, expected 0, 3 and 0", channel, lock, cache, prot);
    good = false;
  }
  const uint64_t last = (address & ~uint64_t{kBeatBytes - 1}) + uint64_t{length + 1} * kBeatBytes - 1;
  if ((address >> 12) != (last >> 12)) {
    log_.error("axi: %s burst 0x%010" PRIx64 " len %u crosses a 4 KiB boundary", channel, address,
               length);
    good = false;
  }
  if (last > Memory::kAddressMask) {
    log_.error("axi: %s burst 0x%010" PRIx64 " runs past the 40-bit space", channel, address);
    good = false;
  }
  return good;
}

void AxiMemory::accept_read(const AxiManagerPins& manager, uint64_t cycle) {
  check_burst("AR", manager.araddr, manager.arlen, manager.arsize, manager.arburst,
              manager.arlock, manager.arcache, manager.arprot);
  if (manager.araddr % kBeatBytes != 0 && !config_.allow_unaligned)
    log_.error("axi: read burst at 0x%010" PRIx64 " not 16-byte aligned", manager.araddr);
  if (!reads_[manager.arid & (kIds - 1)].empty())
    log_.error("axi: read ID %u reused before its last beat", manager.arid);
  if (reads_in_flight_ >= kIds) log_.error("axi: more than 16 reads outstanding");
  unsigned delay = config_.fixed ? config_.fixed_latency : latency(config_.read_latency_min, config_.read_latency_max);
  const uint64_t end = (manager.araddr & ~uint64_t{kBeatBytes - 1}) + kBeatBytes * (manager.arlen + 1u);
  for (const DelayRange& range : delay_ranges_)
    if (manager.araddr < range.high && range.low < end) delay += range.cycles;
  reads_[manager.arid & (kIds - 1)].push_back(
      {manager.araddr, manager.arlen, 0, cycle + delay, cycle});
  read_requests_.push_back({manager.araddr, manager.arlen, manager.arid, ar_request_cycle_, cycle});
  ++reads_in_flight_;
  ++statistics_.read_bursts;
  statistics_.requested_read_beats += manager.arlen + 1u;
  if (reads_in_flight_ > statistics_.max_reads_in_flight)
    statistics_.max_reads_in_flight = reads_in_flight_;
  if (read_observer_) read_observer_(manager.araddr, manager.arlen, manager.arid);
  for (AxiReadCounter& counter : read_counters_) {
    unsigned inside = 0;
    for (unsigned beat = 0; beat <= manager.arlen; ++beat) {
      const uint64_t unit = beat_address(manager.araddr, beat) & ~uint64_t{kBeatBytes - 1};
      inside += unit < counter.high && counter.low < unit + kBeatBytes;
    }
    if (inside == 0) continue;
    counter.bursts.push_back({manager.araddr, manager.arlen + 1u, inside, cycle});
    counter.requested_beats += inside;
  }
  if (!statistics_.seen_ar) {
    statistics_.seen_ar = true;
    statistics_.first_ar_cycle = cycle;
  }
}

void AxiMemory::accept_write_address(const AxiManagerPins& manager) {
  bool good = check_burst("AW", manager.awaddr, manager.awlen, manager.awsize, manager.awburst,
                          manager.awlock, manager.awcache, manager.awprot);
  if (manager.awaddr % kBeatBytes != 0 && !config_.allow_unaligned) {
    log_.error("axi: write burst at 0x%010" PRIx64 " not 16-byte aligned", manager.awaddr);
    good = false;
  }
  if (manager.awid != 0) log_.error("axi: write ID %u, expected 0", manager.awid);
  WriteBurst burst{manager.awid, manager.awaddr, manager.awlen, 0, {}, {}, !good};
  writes_.push_back(std::move(burst));
  ++writes_in_flight_;
}

void AxiMemory::match_write_data(uint64_t cycle) {
  // W may run ahead of AW, so beats wait here until their address arrives
  for (auto& burst : writes_) {
    if (burst.beat > burst.length) continue;
    while (!w_beats_.empty() && burst.beat <= burst.length) {
      const WriteBeat beat = w_beats_.front();
      w_beats_.pop_front();
      const bool last = burst.beat == burst.length;
      if (beat.last != last) {
        log_.error("axi: wlast %d on beat %u of a %u-beat burst at 0x%010" PRIx64, beat.last,
                   burst.beat, burst.length + 1, burst.address);
        burst.protocol_error = true;
      }
      if (burst.beat == 0) {
        const unsigned offset = burst.address % kBeatBytes;
        const uint16_t allowed = static_cast<uint16_t>(0xffffu << offset);
        if (beat.strobe & ~allowed) {
          log_.error("axi: wstrb 0x%04x below the start address 0x%010" PRIx64, beat.strobe,
                     burst.address);
          burst.protocol_error = true;
        }
      }
      burst.data.push_back(beat.data);
      burst.strobes.push_back(beat.strobe);
      ++burst.beat;
      ++statistics_.write_beats;
      if (burst.beat > burst.length) commit_write(burst, cycle);
    }
    if (w_beats_.empty()) break;
  }
  while (!writes_.empty() && writes_.front().beat > writes_.front().length) writes_.pop_front();
}

void AxiMemory::commit_write(WriteBurst& burst, uint64_t cycle) {
  const uint64_t start = burst.address & ~uint64_t{kBeatBytes - 1};
  const uint64_t end = start + uint64_t{burst.length + 1} * kBeatBytes;
  AxiResponse response = range_response(burst.address, end, false);
  if (write_observer_) write_observer_(start, burst.strobes, cycle);
  for (AxiWriteWatch& watch : write_watches_) {
    for (unsigned beat = 0; beat <= burst.length; ++beat)
      for (unsigned lane = 0; lane < kBeatBytes; ++lane) {
        const uint64_t address = start + uint64_t{beat} * kBeatBytes + lane;
        if (!(burst.strobes[beat] >> lane & 1) || address < watch.low || address >= watch.high) continue;
        if (watch.bytes++ == 0) {
          watch.first_address = address;
          watch.first_cycle = cycle;
        }
      }
  }
  if (response == kAxiOkay) {
    for (unsigned beat = 0; beat <= burst.length; ++beat) {
      for (unsigned lane = 0; lane < kBeatBytes; ++lane) {
        if (burst.strobes[beat] >> lane & 1)
          memory_.write8(start + uint64_t{beat} * kBeatBytes + lane, burst.data[beat][lane]);
      }
    }
  } else {
    ++statistics_.write_error_bursts;
  }
  ++statistics_.write_bursts;
  const unsigned delay = config_.fixed
                             ? config_.fixed_latency
                             : latency(config_.write_latency_min, config_.write_latency_max);
  responses_[burst.id & (kIds - 1)].push_back({cycle + delay, response});
}

void AxiMemory::drive_read(uint64_t cycle) {
  if (out_.rvalid) return;
  out_.rvalid = false;
  if (reads_paused_ || hold_release_) return;
  if (!config_.fixed && random_.chance(config_.r_gap_percent)) return;

  // random mode picks any ready ID beat by beat, fixed mode the oldest
  unsigned candidates[kIds];
  unsigned count = 0;
  int oldest = -1;
  for (unsigned id = 0; id < kIds; ++id) {
    if (reads_[id].empty() || reads_[id].front().ready_cycle > cycle) continue;
    candidates[count++] = id;
    if (oldest < 0 || reads_[id].front().accept_cycle < reads_[oldest].front().accept_cycle)
      oldest = static_cast<int>(id);
  }
  if (count == 0) return;
  const unsigned id = config_.fixed ? static_cast<unsigned>(oldest) : candidates[random_.below(count)];

  ReadBurst& burst = reads_[id].front();
  const uint64_t address = beat_address(burst.address, burst.beat);
  const uint64_t aligned = address & ~uint64_t{kBeatBytes - 1};
  out_.rvalid = true;
  out_.rid = static_cast<uint8_t>(id);
  out_.rlast = burst.beat == burst.length;
  out_.rresp = range_response(aligned, aligned + kBeatBytes, true);
  memory_.read(aligned, out_.rdata.data(), kBeatBytes);
  if (out_.rresp != kAxiOkay) {
    // an error beat carries no useful data
    for (auto& byte : out_.rdata) byte = random_.byte();
  }
  if (burst.beat == 0 && config_.fixed && cycle != burst.ready_cycle) ++statistics_.late_first_beats;
}

void AxiMemory::drive_write_response(uint64_t cycle) {
  if (out_.bvalid) return;
  if (!config_.fixed && random_.chance(config_.b_gap_percent)) return;
  unsigned candidates[kIds];
  unsigned count = 0;
  for (unsigned id = 0; id < kIds; ++id) {
    if (!responses_[id].empty() && responses_[id].front().ready_cycle <= cycle)
      candidates[count++] = id;
  }
  if (count == 0) return;
  const unsigned id = config_.fixed ? candidates[0] : candidates[random_.below(count)];
  out_.bvalid = true;
  out_.bid = static_cast<uint8_t>(id);
  out_.bresp = responses_[id].front().response;
}

void AxiMemory::clock(const AxiManagerPins& manager, bool in_reset, uint64_t cycle) {
  if (in_reset) {
    if (manager.arvalid || manager.awvalid || manager.wvalid || manager.rready || manager.bready)
      log_.error("axi: arvalid %d awvalid %d wvalid %d rready %d bready %d during reset",
                 manager.arvalid, manager.awvalid, manager.wvalid, manager.rready,
                 manager.bready);
    reset();
    return;
  }

  check_stability(manager);
  ++statistics_.cycles;
  const bool ar_waiting = previous_valid_ && previous_.arvalid && !out_previous_arready_;
  if (manager.arvalid && !ar_waiting) ar_request_cycle_ = cycle;
  if (hold_release_ && hold_release_()) {
    hold_release_ = nullptr;
    hold_released_cycle_ = cycle;
  }

  // handshakes at this edge; a read that ends here frees its ID for an AR at the same edge
  if (out_.rvalid && manager.rready) {
    ReadBurst& burst = reads_[out_.rid].front();
    if (last_read_open_ && last_read_id_ != out_.rid) ++statistics_.interleaved_beats;
    last_read_id_ = out_.rid;
    last_read_open_ = !out_.rlast;
    ++statistics_.read_beats;
    if (out_.rresp != kAxiOkay) ++statistics_.read_error_beats;
    const uint64_t unit = beat_address(burst.address, burst.beat) & ~uint64_t{kBeatBytes - 1};
    for (AxiReadCounter& counter : read_counters_)
      counter.beats += unit < counter.high && counter.low < unit + kBeatBytes;
    if (++burst.beat > burst.length) {
      reads_[out_.rid].pop_front();
      --reads_in_flight_;
    }
    out_.rvalid = false;
  }
  if (out_.bvalid && manager.bready) {
    responses_[out_.bid].pop_front();
    --writes_in_flight_;
    statistics_.last_b_cycle = cycle;
    out_.bvalid = false;
  }
  if (manager.arvalid && out_.arready) accept_read(manager, cycle);
  if (manager.awvalid && out_.awready) accept_write_address(manager);
  if (manager.wvalid && out_.wready) w_beats_.push_back({manager.wdata, manager.wstrb, manager.wlast});
  match_write_data(cycle);
  statistics_.reads_in_flight_sum += reads_in_flight_;

  // outputs for the next cycle
  out_previous_arready_ = out_.arready;
  out_previous_awready_ = out_.awready;
  out_previous_wready_ = out_.wready;
  previous_ = manager;
  previous_valid_ = true;
  out_.arready = config_.fixed || random_.chance(config_.ar_ready_percent);
  out_.awready = config_.fixed || random_.chance(config_.aw_ready_percent);
  out_.wready = config_.fixed || random_.chance(config_.w_ready_percent);
  drive_read(cycle + 1);
  drive_write_response(cycle + 1);
}

}  // namespace kb
