#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "cover_points.h"
#include "descriptor.h"
#include "model.h"
#include "random.h"
#include "registry.h"
#include "stimulus.h"

namespace kb {

// one descriptor read seen on the read address channel
struct FetchRecord {
  uint64_t cycle;
  unsigned index;
};

// The block under test, its reference model and the expected memory image. Client 0 is the
// default everywhere, so a test of one client reads as it did before the second client.
class Session {
 public:
  explicit Session(TestContext& context, const AxiMemoryConfig* config = nullptr);
  ~Session();

  Testbench tb;
  Memory expected;
  // client 0 and the global registers
  Model model;
  Random random;
  Stimulus stimulus;
  Log& log;
  CoverTracker cover;

  Model& client_model(unsigned client) { return client == 0 ? model : second_model_; }
  const Model& client_model(unsigned client) const { return client == 0 ? model : second_model_; }

  // reset, ring of 2^size_log2 entries, interrupts and ENABLE on
  void start(unsigned size_log2 = 4);
  // the same for both clients, with CLIENT_CTRL at its reset value, and store counting on
  void start_clients(unsigned size_log2 = 4, unsigned second_size_log2 = 4);
  void setup_ring(uint64_t base, unsigned size_log2, unsigned client = 0);
  // HIGH0, HIGH1 and PREEMPT of CLIENT_CTRL
  void client_control(bool high0, bool high1, bool preempt = true);

  // both sides; the response and, when compare is set, the read value must agree. Addresses of
  // client 1's half go to its model.
  uint32_t read(uint16_t address, bool compare = true);
  void write(uint16_t address, uint32_t data, uint8_t strobe = 0xf);
  uint32_t read_client(unsigned client, uint16_t offset, bool compare = true) {
    return read(reg::client_address(client, offset), compare);
  }
  void write_client(unsigned client, uint16_t offset, uint32_t data, uint8_t strobe = 0xf) {
    write(reg::client_address(client, offset), data, strobe);
  }
  // Writes that do not wait: the model takes each one when its access phase completes. write_at
  // steps until the access phase falls in the given cycle, so the register changes at the edge
  // that ends it; the APB port must be idle and the cycle still ahead.
  uint64_t issue_write(uint16_t address, uint32_t data, uint8_t strobe = 0xf);
  uint64_t write_at(uint64_t access_cycle, uint16_t address, uint32_t data, uint8_t strobe = 0xf);

  // memory in both images
  void poke(uint64_t address, const void* data, uint64_t bytes) { stimulus.poke(address, data, bytes); }
  void poke8(uint64_t address, uint8_t value) { stimulus.poke(address, &value, 1); }
  uint64_t allocate(uint64_t bytes, uint64_t align, uint64_t offset = 0, const std::string& name = "buffer") {
    return stimulus.allocate(bytes, align, offset, name);
  }

  Descriptor build(const LayerShape& shape) { return stimulus.build(shape); }
  void place(unsigned index, const DescriptorWords& words, unsigned client = 0);
  // writes descriptors from the client's tail on and returns the new tail, without a doorbell
  unsigned prepare(const std::vector<DescriptorWords>& ring, unsigned client = 0);
  // RING_TAIL of the client, waiting for the write, or in an exact cycle (see write_at)
  void doorbell(unsigned client, unsigned tail);
  uint64_t doorbell_at(unsigned client, unsigned tail, uint64_t access_cycle);
  // writes descriptors from the tail on and rings the doorbell once
  void submit(const std::vector<DescriptorWords>& ring, unsigned client = 0);
  void submit(const Descriptor& descriptor, unsigned client = 0) {
    submit(std::vector<DescriptorWords>{encode(descriptor)}, client);
  }

  // a CTRL write with ERR_CLR or ABORT that the test gave the block alone: every entry may be
  // fetched again
  void allow_refetch();

  // polls STATUS until neither busy nor aborting, of both clients once client 1 is in use
  bool wait_idle(uint64_t limit = 4000000);
  bool wait_client_idle(unsigned client, uint64_t limit = 4000000);
  // registers, interrupts and memory image against the model, and the stores when counted
  bool check(const char* label = "end");

  // Store counting: from now on every strobed byte written is counted, and check() wants each
  // output byte of every layer completed since then written exactly once per layer, and no
  // other byte written, apart from the undefined outputs of errors and aborts.
  void count_stores();
  bool check_stores(const char* label);

  // stepping until a point of the block's traffic; false and an error at the limit
  bool run_until(const std::function<bool()>& condition, uint64_t limit, const char* what) {
    return tb.wait_until(condition, limit, what);
  }
  bool run_until_cycle(uint64_t cycle);
  // the n-th write burst from now whose address falls in [low, high), at its address handshake
  bool run_until_write_burst(uint64_t low, uint64_t high, unsigned n, uint64_t limit = 4000000);
  // the k-th descriptor fetch of the client's ring from now, at its address handshake
  bool run_until_fetch(unsigned client, unsigned k, uint64_t limit = 4000000);
  // every descriptor fetch of the client's ring since its ring was set up
  const std::vector<FetchRecord>& fetches(unsigned client) const { return clients_[client].fetches; }
  // access-phase cycle of the client's last RING_TAIL write
  uint64_t doorbell_cycle(unsigned client) const { return clients_[client].doorbell_cycle; }
  // address handshakes of every write burst since construction
  const std::vector<BusEvent>& write_bursts() const { return write_bursts_; }

  // utilization as the performance section defines it, from the cycle counts
  double utilization(uint64_t macs, uint64_t first_fetch_cycle, uint64_t irq_cycle) const;

  const std::vector<DescriptorWords>& submitted(unsigned client = 0) const { return clients_[client].submitted; }
  bool two_clients() const { return two_clients_; }

 private:
  struct ClientRing {
    std::vector<DescriptorWords> submitted;
    std::vector<unsigned> fetch_count;
    // fetches of the other ring when this entry was last fetched
    std::vector<uint64_t> other_fetches;
    unsigned window_start = 0;
    std::vector<FetchRecord> fetches;
    // CTRL writes of this client, which may end a switch without a fetch of this ring
    uint64_t control_writes = 0;
    // access phase of the last ABORT write of this client
    uint64_t abort_cycle = 0;
    uint64_t doorbell_cycle = 0;
  };
  struct IssuedWrite {
    uint64_t ticket;
    uint16_t address;
    uint32_t data;
    uint8_t strobe;
  };

  void write_case(const std::string& first_wrong);
  std::string locate(uint64_t address) const;
  void observe_fetch(uint64_t address, unsigned length);
  void before_write(uint16_t address, uint32_t data);
  void finish_write(const ApbTransfer& transfer);
  void settle_issued();
  void check_client_registers(unsigned client);

  TestContext& context_;
  Model second_model_;
  std::array<ClientRing, reg::kClients> clients_;
  std::deque<IssuedWrite> issued_;
  bool two_clients_ = false;
  bool case_written_ = false;

  bool counting_stores_ = false;
  std::unordered_map<uint64_t, uint32_t> stored_bytes_;
  std::vector<Descriptor> counted_layers_;
  std::vector<BusEvent> write_bursts_;
};

}  // namespace kb
