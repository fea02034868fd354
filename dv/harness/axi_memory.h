#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "log.h"
#include "memory.h"
#include "random.h"

namespace kb {

using AxiBeat = std::array<uint8_t, 16>;

enum AxiResponse : uint8_t {
  kAxiOkay = 0,
  kAxiExOkay = 1,
  kAxiSlverr = 2,
  kAxiDecerr = 3,
};

// outputs of the manager (the block), sampled before the clock edge
struct AxiManagerPins {
  bool awvalid = false;
  uint8_t awid = 0;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  uint8_t awlock = 0;
  uint8_t awcache = 0;
  uint8_t awprot = 0;
  bool wvalid = false;
  AxiBeat wdata{};
  uint16_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  uint8_t arid = 0;
  uint64_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  uint8_t arlock = 0;
  uint8_t arcache = 0;
  uint8_t arprot = 0;
  bool rready = false;
};

struct AxiSubordinatePins {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint8_t rid = 0;
  AxiBeat rdata{};
  uint8_t rresp = 0;
  bool rlast = false;
};

struct AxiMemoryConfig {
  // first read beat after the AR handshake, and B after the last W beat
  unsigned read_latency_min = 20;
  unsigned read_latency_max = 400;
  unsigned write_latency_min = 20;
  unsigned write_latency_max = 400;
  unsigned ar_ready_percent = 70;
  unsigned aw_ready_percent = 70;
  unsigned w_ready_percent = 70;
  unsigned r_gap_percent = 20;
  unsigned b_gap_percent = 20;
  // every read returns its first beat exactly fixed_latency cycles after AR,
  // every B comes fixed_latency cycles after the last W, no backpressure
  bool fixed = false;
  unsigned fixed_latency = 200;
  // diagnosis only: accept bursts that start inside a 16-byte beat
  bool allow_unaligned = false;
};

struct AxiStatistics {
  uint64_t cycles = 0;
  uint64_t read_bursts = 0;
  uint64_t read_beats = 0;
  uint64_t write_bursts = 0;
  uint64_t write_beats = 0;
  uint64_t read_error_beats = 0;
  uint64_t write_error_bursts = 0;
  unsigned max_reads_in_flight = 0;
  uint64_t reads_in_flight_sum = 0;
  uint64_t late_first_beats = 0;
  uint64_t interleaved_beats = 0;
  uint64_t requested_read_beats = 0;
  uint64_t first_ar_cycle = 0;
  uint64_t last_b_cycle = 0;
  bool seen_ar = false;
};

// one accepted AR, with the cycle in which its arvalid rose
struct AxiReadRequest {
  uint64_t address;
  unsigned length;
  unsigned id;
  uint64_t request_cycle;
  uint64_t accept_cycle;
};

// one AR whose beats touch a counted range
struct AxiCountedBurst {
  uint64_t address;
  unsigned beats;         // arlen + 1
  unsigned beats_inside;  // beats whose 16-byte unit overlaps the range
  uint64_t accept_cycle;
};

// read beats that a test counts in [low, high), for instance a layer's weights
struct AxiReadCounter {
  uint64_t low = 0;
  uint64_t high = 0;
  // R handshakes of beats whose 16-byte unit overlaps the range, error beats included
  uint64_t beats = 0;
  // sum of beats_inside over the bursts, counted at the AR handshake
  uint64_t requested_beats = 0;
  std::vector<AxiCountedBurst> bursts;
};

// bytes written with their strobe on in [low, high), whatever the response
struct AxiWriteWatch {
  uint64_t low = 0;
  uint64_t high = 0;
  uint64_t bytes = 0;
  uint64_t first_address = 0;
  uint64_t first_cycle = 0;
};

class AxiMemory {
 public:
  AxiMemory(Memory& memory, Log& log, uint64_t seed);

  void configure(const AxiMemoryConfig& config) { config_ = config; }
  const AxiMemoryConfig& config() const { return config_; }

  // bursts touching [low, high) answer with the given response
  void add_error_range(uint64_t low, uint64_t high, bool reads, bool writes, AxiResponse response);
  void clear_error_ranges() { error_ranges_.clear(); }
  // read bursts touching [low, high) return their first beat this many cycles later than drawn
  void add_delay_range(uint64_t low, uint64_t high, unsigned cycles) { delay_ranges_.push_back({low, high, cycles}); }
  void clear_delay_ranges() { delay_ranges_.clear(); }

  // told of every AR handshake: address, length minus one, ID
  void observe_reads(std::function<void(uint64_t, unsigned, unsigned)> observer) {
    read_observer_ = std::move(observer);
  }

  // told of every write burst as its last beat arrives: first beat address, the strobe of each
  // beat and the cycle, whatever the response
  void observe_writes(std::function<void(uint64_t, const std::vector<uint16_t>&, uint64_t)> observer) {
    write_observer_ = std::move(observer);
  }

  // holds every read response back while set, so reads pile up in flight
  void pause_reads(bool pause) { reads_paused_ = pause; }
  // holds read responses back from now until release() holds at a clock edge; beats
  // already on the bus complete
  void hold_reads_until(std::function<bool()> release) {
    hold_release_ = std::move(release);
    hold_released_cycle_ = 0;
  }
  bool reads_held() const { return static_cast<bool>(hold_release_); }
  uint64_t hold_released_cycle() const { return hold_released_cycle_; }

  // every accepted AR since the last clear
  const std::vector<AxiReadRequest>& read_requests() const { return read_requests_; }
  void clear_read_requests() { read_requests_.clear(); }
  // IDs whose bursts are still outstanding
  uint16_t read_ids_in_use() const;

  // counts the read beats in [low, high) from now on and returns the counter's handle; a
  // reset of the block leaves counters as they are
  unsigned count_reads(uint64_t low, uint64_t high);
  const AxiReadCounter& read_counter(unsigned handle) const { return read_counters_.at(handle); }
  void clear_read_counters() { read_counters_.clear(); }

  // records the strobed bytes written in [low, high) from now on and returns the watch's handle
  unsigned watch_writes(uint64_t low, uint64_t high) {
    write_watches_.push_back({low, high});
    return static_cast<unsigned>(write_watches_.size() - 1);
  }
  const AxiWriteWatch& write_watch(unsigned handle) const { return write_watches_.at(handle); }
  void clear_write_watches() { write_watches_.clear(); }

  void reset();
  const AxiSubordinatePins& outputs() const { return out_; }
  void clock(const AxiManagerPins& manager, bool in_reset, uint64_t cycle);

  unsigned reads_in_flight() const { return reads_in_flight_; }
  unsigned writes_in_flight() const { return writes_in_flight_; }
  // write bursts whose address has arrived but none of their data
  unsigned writes_without_data() const {
    unsigned count = 0;
    for (const WriteBurst& burst : writes_) count += burst.beat == 0;
    return count;
  }
  bool idle() const { return reads_in_flight_ == 0 && writes_in_flight_ == 0 && w_beats_.empty(); }
  const AxiStatistics& statistics() const { return statistics_; }
  void clear_statistics() { statistics_ = AxiStatistics{}; }

 private:
  static constexpr unsigned kIds = 16;

  struct ErrorRange {
    uint64_t low;
    uint64_t high;
    bool reads;
    bool writes;
    AxiResponse response;
  };

  struct ReadBurst {
    uint64_t address;
    unsigned length;
    unsigned beat;
    uint64_t ready_cycle;
    uint64_t accept_cycle;
  };

  struct WriteBurst {
    uint8_t id;
    uint64_t address;
    unsigned length;
    unsigned beat;
    std::vector<AxiBeat> data;
    std::vector<uint16_t> strobes;
    bool protocol_error;
  };

  struct WriteBeat {
    AxiBeat data;
    uint16_t strobe;
    bool last;
  };

  struct WriteResponse {
    uint64_t ready_cycle;
    AxiResponse response;
  };

  void check_stability(const AxiManagerPins& manager);
  bool check_burst(const char* channel, uint64_t address, unsigned length, unsigned size,
                   unsigned burst, unsigned lock, unsigned cache, unsigned prot);
  AxiResponse range_response(uint64_t low, uint64_t high, bool read) const;
  void accept_read(const AxiManagerPins& manager, uint64_t cycle);
  void accept_write_address(const AxiManagerPins& manager);
  void match_write_data(uint64_t cycle);
  void commit_write(WriteBurst& burst, uint64_t cycle);
  unsigned latency(unsigned low, unsigned high);
  void drive_read(uint64_t cycle);
  void drive_write_response(uint64_t cycle);

  Memory& memory_;
  Log& log_;
  Random random_;
  AxiMemoryConfig config_;
  struct DelayRange {
    uint64_t low;
    uint64_t high;
    unsigned cycles;
  };

  std::vector<ErrorRange> error_ranges_;
  std::vector<DelayRange> delay_ranges_;
  bool reads_paused_ = false;
  std::function<bool()> hold_release_;
  uint64_t hold_released_cycle_ = 0;
  std::vector<AxiReadRequest> read_requests_;
  std::vector<AxiReadCounter> read_counters_;
  std::vector<AxiWriteWatch> write_watches_;
  uint64_t ar_request_cycle_ = 0;
  std::function<void(uint64_t, unsigned, unsigned)> read_observer_;
  std::function<void(uint64_t, const std::vector<uint16_t>&, uint64_t)> write_observer_;

  std::array<std::deque<ReadBurst>, kIds> reads_;
  std::deque<WriteBurst> writes_;
  std::deque<WriteBeat> w_beats_;
  std::array<std::deque<WriteResponse>, kIds> responses_;
  unsigned reads_in_flight_ = 0;
  unsigned writes_in_flight_ = 0;
  int last_read_id_ = -1;
  bool last_read_open_ = false;

  AxiManagerPins previous_{};
  AxiSubordinatePins out_{};
  bool previous_valid_ = false;
  bool out_previous_arready_ = false;
  bool out_previous_awready_ = false;
  bool out_previous_wready_ = false;
  AxiStatistics statistics_;
};

}  // namespace kb
