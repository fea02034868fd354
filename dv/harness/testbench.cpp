#include "testbench.h"

#include <cinttypes>
#include <cstdio>
#include <string>
#include <utility>

#include "Vkb_top.h"
#include "ram_upset.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#if VM_TRACE_FST
#include "verilated_fst_c.h"
#endif

namespace kb {

namespace {

void unpack(AxiBeat& beat, const VlWide<4>& wide) {
  for (unsigned word = 0; word < 4; ++word)
    for (unsigned byte = 0; byte < 4; ++byte)
      beat[word * 4 + byte] = static_cast<uint8_t>(wide[word] >> (8 * byte));
}

void pack(VlWide<4>& wide, const AxiBeat& beat) {
  for (unsigned word = 0; word < 4; ++word) {
    uint32_t value = 0;
    for (unsigned byte = 0; byte < 4; ++byte) value |= uint32_t{beat[word * 4 + byte]} << (8 * byte);
    wide[word] = value;
  }
}

// the fault outputs, read as low while the top level lacks them
template <typename Top>
auto fault_pins(const Top& top, int) -> decltype(top.ecc_ce_o, top.ecc_ue_o, std::pair<bool, bool>()) {
  return {top.ecc_ce_o != 0, top.ecc_ue_o != 0};
}
template <typename Top>
std::pair<bool, bool> fault_pins(const Top&, long) {
  return {false, false};
}

}  // namespace

Testbench::Testbench(const TestOptions& options, Log& log_in)
    : log(log_in),
      axi(memory, log_in, options.seed ^ 0x41584931ull),
      apb(log_in),
      context_(std::make_unique<VerilatedContext>()) {
  log.attach_clock(&cycle_);
  context_->fatalOnError(false);
  std::vector<std::string> arguments{"kb_top_tb"};
  for (const auto& plusarg : options.plusargs) arguments.push_back(plusarg);
  std::vector<const char*> pointers;
  for (const auto& argument : arguments) pointers.push_back(argument.c_str());
  context_->commandArgs(static_cast<int>(pointers.size()), pointers.data());
  context_->randReset(options.random_init ? 2 : 0);
  context_->randSeed(static_cast<int>(options.seed & 0x7fffffff));
#if VM_TRACE_FST
  if (!options.trace_file.empty()) context_->traceEverOn(true);
#endif
  top_ = std::make_unique<Vkb_top>(context_.get(), "kb_top");
  spad_forget_models();
#if VM_TRACE_FST
  if (!options.trace_file.empty()) {
    trace_ = new VerilatedFstC;
    top_->trace(trace_, 99);
    trace_->open(options.trace_file.c_str());
  }
#endif

  // an edge on rst_ni, as the flops start from random state and react to edges only
  top_->clk_i = 0;
  top_->rst_ni = 1;
  drive();
  top_->eval();
  top_->rst_ni = 0;
  top_->eval();
  axi.reset();
  apb.reset();
}

Testbench::~Testbench() {
#if VM_TRACE_FST
  if (trace_ != nullptr) {
    trace_->close();
    delete trace_;
  }
#endif
  top_->final();
#if VM_COVERAGE
  // one file per test, numbered beside the one the run names, as each test has its own context
  static unsigned written = 0;
  if (*context_->commandArgsPlusMatch("verilator+coverage+file+") != '\0') {
    std::string file = context_->coverageFilename();
    const std::string::size_type dot = file.rfind(".dat");
    file.insert(dot == std::string::npos ? file.size() : dot, "_" + std::to_string(written++));
    context_->coveragep()->write(file);
  }
#endif
}

bool Testbench::in_reset() const { return top_->rst_ni == 0; }

bool Testbench::irq() const { return top_->irq_o != 0; }

// a one-bit irq_o serves client 0 alone
bool Testbench::irq(unsigned client) const { return (top_->irq_o >> client & 1) != 0; }

void Testbench::bus_event(BusEvent::Kind kind, uint64_t address, unsigned beats) {
  const BusEvent event{kind, cycle_, address, beats};
  if (bus_tracing_) bus_trace_.push_back(event);
  if (on_bus) on_bus(event);
}

void Testbench::drive() {
  const AxiSubordinatePins& axi_pins = axi.outputs();
  top_->axi_awready_i = axi_pins.awready;
  top_->axi_wready_i = axi_pins.wready;
  top_->axi_bvalid_i = axi_pins.bvalid;
  top_->axi_bid_i = axi_pins.bid;
  top_->axi_bresp_i = axi_pins.bresp;
  top_->axi_arready_i = axi_pins.arready;
  top_->axi_rvalid_i = axi_pins.rvalid;
  top_->axi_rid_i = axi_pins.rid;
  pack(top_->axi_rdata_i, axi_pins.rdata);
  top_->axi_rresp_i = axi_pins.rresp;
  top_->axi_rlast_i = axi_pins.rlast;

  const ApbManagerPins apb_pins = apb.outputs(in_reset());
  top_->apb_psel_i = apb_pins.psel;
  top_->apb_penable_i = apb_pins.penable;
  top_->apb_pwrite_i = apb_pins.pwrite;
  top_->apb_paddr_i = apb_pins.paddr;
  top_->apb_pwdata_i = apb_pins.pwdata;
  top_->apb_pstrb_i = apb_pins.pstrb;
  top_->apb_pprot_i = apb_pins.pprot;
}

void Testbench::sample_faults(bool resetting) {
  const std::pair<bool, bool> pins = fault_pins(*top_, 0);
  ecc_ce_ = pins.first;
  ecc_ue_ = pins.second;
  if (!ecc_ce_ && !ecc_ue_) return;
  if (resetting || cycle_ < release_cycle_ + 2) {
    // flops start random and take the power-on reset at the first clock edge, as for irq_o
    if (!reset_seen_) return;
    log.error("reset: ecc_ce_o %d ecc_ue_o %d while the block is in reset", ecc_ce_, ecc_ue_);
    return;
  }
  ecc_ce_cycles_ += ecc_ce_;
  ecc_ue_cycles_ += ecc_ue_;
  if (on_ecc_fault) on_ecc_fault(cycle_, ecc_ce_, ecc_ue_);
}

void Testbench::sample(AxiManagerPins& axi_pins, ApbSubordinatePins& apb_pins) const {
  axi_pins.awvalid = top_->axi_awvalid_o;
  axi_pins.awid = top_->axi_awid_o;
  axi_pins.awaddr = top_->axi_awaddr_o;
  axi_pins.awlen = top_->axi_awlen_o;
  axi_pins.awsize = top_->axi_awsize_o;
  axi_pins.awburst = top_->axi_awburst_o;
  axi_pins.awlock = top_->axi_awlock_o;
  axi_pins.awcache = top_->axi_awcache_o;
  axi_pins.awprot = top_->axi_awprot_o;
  axi_pins.wvalid = top_->axi_wvalid_o;
  unpack(axi_pins.wdata, top_->axi_wdata_o);
  axi_pins.wstrb = top_->axi_wstrb_o;
  axi_pins.wlast = top_->axi_wlast_o;
  axi_pins.bready = top_->axi_bready_o;
  axi_pins.arvalid = top_->axi_arvalid_o;
  axi_pins.arid = top_->axi_arid_o;
  axi_pins.araddr = top_->axi_araddr_o;
  axi_pins.arlen = top_->axi_arlen_o;
  axi_pins.arsize = top_->axi_arsize_o;
  axi_pins.arburst = top_->axi_arburst_o;
  axi_pins.arlock = top_->axi_arlock_o;
  axi_pins.arcache = top_->axi_arcache_o;
  axi_pins.arprot = top_->axi_arprot_o;
  axi_pins.rready = top_->axi_rready_o;

  apb_pins.prdata = top_->apb_prdata_o;
  apb_pins.pready = top_->apb_pready_o;
  apb_pins.pslverr = top_->apb_pslverr_o;
}

void Testbench::dump() {
#if VM_TRACE_FST
  if (trace_ != nullptr) trace_->dump(time_);
#endif
}

void Testbench::step(uint64_t cycles) {
  for (uint64_t count = 0; count < cycles && !halted_; ++count) {
    // inputs change in the low phase, outputs settle before the edge
    drive();
    top_->clk_i = 0;
    top_->eval();
    dump();
    time_ += 5;
    context_->time(time_);

    AxiManagerPins axi_pins;
    ApbSubordinatePins apb_pins;
    sample(axi_pins, apb_pins);
    const bool resetting = in_reset();
    check_reset_rules(apb_pins, resetting);
    sample_faults(resetting);
    const AxiSubordinatePins axi_out = axi.outputs();
    watch_bus(axi_pins, axi_out, resetting);
    const bool handshake = (axi_pins.arvalid && axi_out.arready) ||
                           (axi_pins.awvalid && axi_out.awready) ||
                           (axi_pins.wvalid && axi_out.wready) ||
                           (axi_out.rvalid && axi_pins.rready) ||
                           (axi_out.bvalid && axi_pins.bready);

    top_->clk_i = 1;
    top_->eval();
    dump();
    time_ += 5;
    context_->time(time_);

    // flops that start random react to the power-on reset only at the first clock edge
    if (resetting && !reset_seen_) {
      axi.reset();
      apb.reset();
    } else {
      axi.clock(axi_pins, resetting, cycle_);
      if (apb.clock(apb_pins, resetting, cycle_) && on_apb_done) on_apb_done(apb.last());
    }
    if (resetting) reset_seen_ = true;
    const bool irq_now = irq();
    if (irq_now && !irq_previous_) irq_rise_cycle_ = cycle_;
    for (unsigned client = 0; client < 2; ++client) {
      const bool level = irq(client);
      if (level && !client_irq_previous_[client]) client_irq_rise_cycle_[client] = cycle_;
      client_irq_previous_[client] = level;
    }
    // only the block's own traffic counts, so register polling cannot hide a hang
    if (handshake || irq_now != irq_previous_ || resetting)
      watchdog.progress(cycle_);
    irq_previous_ = irq_now;

    if (watchdog.expired(cycle_)) {
      log.error("watchdog: no progress for %" PRIu64 " cycles (reads in flight %u, writes %u)",
                watchdog.limit(), axi.reads_in_flight(), axi.writes_in_flight());
      halted_ = true;
    }
    if (context_->gotError() || context_->gotFinish()) {
      log.error("simulation stopped by an RTL assertion or $finish");
      halted_ = true;
    }
    ++cycle_;
  }
}

void Testbench::watch_bus(const AxiManagerPins& manager, const AxiSubordinatePins& subordinate,
                          bool resetting) {
  if (resetting) {
    for (auto& queue : open_reads_) queue.clear();
    open_writes_.clear();
    early_strobes_.clear();
    unanswered_writes_.clear();
    return;
  }

  if (subordinate.rvalid && manager.rready && subordinate.rlast) {
    auto& queue = open_reads_[subordinate.rid & 15];
    if (!queue.empty()) {
      bus_event(BusEvent::kReadDone, queue.front().address, queue.front().beats);
      queue.pop_front();
    }
  }
  if (subordinate.bvalid && manager.bready && !unanswered_writes_.empty()) {
    bus_event(BusEvent::kWriteDone, unanswered_writes_.front().address, unanswered_writes_.front().beats);
    unanswered_writes_.pop_front();
  }

  if (manager.arvalid && subordinate.arready) {
    const unsigned beats = manager.arlen + 1u;
    open_reads_[manager.arid & 15].push_back({manager.araddr, beats, 0, 0, 0});
    bus_event(BusEvent::kReadAddress, manager.araddr, beats);
    check_read_burst(manager.araddr, beats);
  }
  if (manager.awvalid && subordinate.awready) {
    const unsigned beats = manager.awlen + 1u;
    open_writes_.push_back({manager.awaddr, beats, 0, 0, 0});
    unanswered_writes_.push_back({manager.awaddr, beats, 0, 0, 0});
    bus_event(BusEvent::kWriteAddress, manager.awaddr, beats);
  }
  if (manager.wvalid && subordinate.wready) early_strobes_.push_back(manager.wstrb);
  // write data may lead its address, so beats wait until the burst is known
  while (!early_strobes_.empty() && !open_writes_.empty()) {
    check_write_beat(early_strobes_.front());
    early_strobes_.pop_front();
  }
}

void Testbench::check_read_burst(uint64_t address, unsigned beats) {
  const uint64_t start = address & ~uint64_t{15};
  unsigned outside = 0;
  uint64_t first = 0;
  for (unsigned beat = 0; beat < beats; ++beat) {
    const uint64_t low = start + 16ull * beat;
    if (memory.touches_region(low, low + 16)) continue;
    if (outside++ == 0) first = low;
  }
  if (outside == 0) return;
  log.error("bounds: read burst at 0x%010" PRIx64 " of %u bytes, %u of its beats outside the declared regions, "
            "the first at 0x%010" PRIx64 " (16 bytes) %s",
            address, 16 * beats, outside, first, memory.nearest_region(first, first + 16).c_str());
}

void Testbench::check_write_beat(uint16_t strobe) {
  OpenBurst& burst = open_writes_.front();
  const uint64_t start = (burst.address & ~uint64_t{15}) + 16ull * burst.beat;
  for (unsigned lane = 0; lane < 16; ++lane) {
    if (!(strobe >> lane & 1) || memory.inside_regions(start + lane, start + lane + 1)) continue;
    if (burst.bytes_outside++ == 0) burst.first_outside = start + lane;
  }
  if (++burst.beat < burst.beats) return;
  if (burst.bytes_outside != 0)
    log.error("bounds: write burst at 0x%010" PRIx64 " of %u bytes, %u of its strobed bytes outside the declared "
              "regions, the first at 0x%010" PRIx64 " %s",
              burst.address, 16 * burst.beats, burst.bytes_outside, burst.first_outside,
              memory.nearest_region(burst.first_outside, burst.first_outside + 1).c_str());
  open_writes_.pop_front();
}

void Testbench::check_reset_rules(const ApbSubordinatePins& apb_pins, bool resetting) {
  // the block leaves reset on the second rising edge after rst_ni rises; an access phase
  // already under way then waits one more cycle, every later one completes at once
  const bool block_in_reset = resetting || cycle_ < release_cycle_ + 2;
  const ApbManagerPins request = apb.outputs(resetting);
  const bool access = request.psel && request.penable;
  if (block_in_reset) {
    if (!reset_seen_) return;
    if (apb_pins.pready || apb_pins.pslverr || irq())
      log.error("reset: pready %d pslverr %d irq %d while the block is in reset", apb_pins.pready,
                apb_pins.pslverr, irq());
  } else if (access && cycle_ == release_cycle_ + 2 && apb_pins.pready) {
    log.error("apb: no wait state for a transfer set up in reset");
  } else if (access && cycle_ > release_cycle_ + 2 && !apb_pins.pready) {
    log.error("apb: wait state in an access phase %llu cycles after the reset release",
              static_cast<unsigned long long>(cycle_ - release_cycle_));
  }
}

void Testbench::assert_reset() {
  if (on_reset) on_reset();
  reset_seen_ = top_->rst_ni != 0 || reset_seen_;
  top_->rst_ni = 0;
  top_->eval();
  axi.reset();
  apb.reset();
}

void Testbench::release_reset() {
  top_->rst_ni = 1;
  top_->eval();
  release_cycle_ = cycle_;
}

void Testbench::reset(unsigned cycles) {
  assert_reset();
  step(cycles);
  release_reset();
}

uint64_t Testbench::issue_read(uint16_t address) {
  return apb.issue(false, address, 0, 0, cycle_);
}

uint64_t Testbench::issue_write(uint16_t address, uint32_t data, uint8_t strobe) {
  return apb.issue(true, address, data, strobe, cycle_);
}

uint32_t Testbench::read(uint16_t address, bool* slverr) {
  const uint64_t ticket = issue_read(address);
  wait_until([&] { return apb.done(ticket); }, 1000, "APB read");
  if (!apb.done(ticket)) return 0;
  const ApbTransfer& transfer = apb.result(ticket);
  if (slverr != nullptr) *slverr = transfer.slverr;
  return transfer.read_data;
}

void Testbench::write(uint16_t address, uint32_t data, uint8_t strobe, bool* slverr) {
  const uint64_t ticket = issue_write(address, data, strobe);
  wait_until([&] { return apb.done(ticket); }, 1000, "APB write");
  if (slverr != nullptr && apb.done(ticket)) *slverr = apb.result(ticket).slverr;
}

bool Testbench::wait_until(const std::function<bool()>& condition, uint64_t limit,
                           const char* what) {
  const uint64_t start = cycle_;
  while (!condition()) {
    if (halted_) return false;
    if (cycle_ - start >= limit) {
      log.error("timeout after %" PRIu64 " cycles waiting for %s", limit, what);
      return false;
    }
    step();
  }
  return true;
}

}  // namespace kb
