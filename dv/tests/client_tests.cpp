#include <algorithm>
#include <cinttypes>

#include "common.h"

using namespace kb;

namespace {

LayerShape small_convolution(Random& random, unsigned tiles_w) {
  LayerShape shape;
  shape.in_w = 4 * tiles_w;
  shape.in_h = 4;
  shape.in_c = 8 + random.below(20);
  shape.out_c = 8 + random.below(40);
  shape.tile_w = 4;
  shape.tile_h = 4;
  shape.irq_en = false;
  return shape;
}

std::vector<DescriptorWords> encode_all(const std::vector<Descriptor>& layers) {
  std::vector<DescriptorWords> words;
  for (const Descriptor& d : layers) words.push_back(encode(d));
  return words;
}

// a ring of layers of one shape each, the interrupt from the last
std::vector<Descriptor> build_ring(Session& session, unsigned count, unsigned tiles_w) {
  std::vector<Descriptor> layers;
  for (unsigned index = 0; index < count; ++index) {
    LayerShape shape = small_convolution(session.random, tiles_w);
    shape.irq_en = index + 1 == count;
    layers.push_back(session.build(shape));
  }
  return layers;
}

// the cycle of the first write burst into each layer's output since the given burst
std::vector<uint64_t> first_stores(const Session& session, const std::vector<Descriptor>& layers, size_t from) {
  std::vector<uint64_t> cycles(layers.size(), 0);
  for (size_t index = from; index < session.write_bursts().size(); ++index) {
    const BusEvent& event = session.write_bursts()[index];
    for (size_t layer = 0; layer < layers.size(); ++layer) {
      const ByteRange span = output_span(session, layers[layer]);
      if (cycles[layer] == 0 && event.address >= span.low && event.address < span.high) cycles[layer] = event.cycle;
    }
  }
  return cycles;
}

}  // namespace

// client 1 alone, then client 0 alone; each interrupt and register set stays with its client
KB_TEST(client1_smoke, "ci") {
  Session session(context);
  session.start_clients(3, 3);
  LayerShape depthwise = small_convolution(session.random, 2);
  depthwise.mode = Opcode::kDepthwise;
  depthwise.out_c = depthwise.in_c;
  LayerShape last = small_convolution(session.random, 3);
  last.irq_en = true;
  session.submit(std::vector<DescriptorWords>{encode(session.build(depthwise)), encode(session.build(last))}, 1);
  if (!session.wait_idle() || !session.check("client 1 alone")) return;
  if (!session.tb.irq(1) || session.tb.irq(0))
    context.log.error("irq_o[1] %d and irq_o[0] %d after client 1's ring, expected 1 and 0", session.tb.irq(1),
                      session.tb.irq(0));
  session.write_client(1, reg::kIntStatus, reg::kIntDone);

  LayerShape zero = small_convolution(session.random, 2);
  zero.irq_en = true;
  session.submit(session.build(zero), 0);
  if (!session.wait_idle() || !session.check("client 0 after client 1")) return;
  if (session.tb.irq(1) || !session.tb.irq(0))
    context.log.error("irq_o[1] %d and irq_o[0] %d after client 0's ring, expected 0 and 1", session.tb.irq(1),
                      session.tb.irq(0));
}

// reset values of both halves, the refused global offsets of client 1's half, the bits client 1
// lacks, CLIENT_CTRL, and ring registers and errors that stay with their client
KB_TEST(client_registers, "ci") {
  Session session(context);
  session.tb.reset();
  session.model.reset();
  for (unsigned client = 0; client < reg::kClients; ++client)
    for (uint16_t offset = 0x004; offset <= 0x02c; offset += 4) session.read_client(client, offset);
  session.read(reg::kClientCtrl);
  session.read_client(1, reg::kErrRoi);

  // global offsets and unmapped ones in client 1's half
  std::vector<uint16_t> refused = {0x000, 0x058, 0x05c, 0x060, 0x064, 0x068, 0x06c, 0x070, 0x074, 0x100, 0x7fc};
  for (uint16_t offset = reg::kPerfCycles; offset <= reg::kPerfReadsSum; offset += 4) refused.push_back(offset);
  for (uint16_t offset : refused) {
    session.read_client(1, offset);
    session.write_client(1, offset, 0xffffffff);
  }
  session.read(reg::kPerfCtrl);

  // client 1 has no ECC_CE or ECC_CLR
  session.write_client(1, reg::kIntEnable, 0xffffffff);
  session.read_client(1, reg::kIntEnable);
  session.write_client(1, reg::kCtrl, 0xffff'fff9u);
  session.read_client(1, reg::kCtrl);
  session.write_client(1, reg::kCtrl, 0);

  session.write(reg::kClientCtrl, 0xffffffff);
  session.read(reg::kClientCtrl);
  session.write(reg::kClientCtrl, 0, 0x1);
  session.read(reg::kClientCtrl);
  session.write(reg::kClientCtrl, reg::kClientCtrlReset);

  // ring registers and a tail out of range of client 1 touch client 1 alone
  session.write_client(0, reg::kRingSize, 3);
  session.write_client(1, reg::kRingBaseLo, 0x12345abc);
  session.write_client(1, reg::kRingBaseHi, 0x1ff);
  session.write_client(1, reg::kRingSize, 13);
  session.write_client(1, reg::kRingSize, 5);
  session.write_client(1, reg::kRingTail, 40);
  for (unsigned client = 0; client < reg::kClients; ++client)
    for (uint16_t offset = 0x004; offset <= 0x02c; offset += 4) session.read_client(client, offset);
  session.tb.step(2);
  if (!session.tb.irq(1) || session.tb.irq(0))
    context.log.error("irq_o[1] %d and irq_o[0] %d after client 1's tail error, expected 1 and 0",
                      session.tb.irq(1), session.tb.irq(0));
  session.write_client(1, reg::kCtrl, reg::kCtrlErrClr);
  session.write_client(1, reg::kIntStatus, reg::kIntAll);
  session.read_client(1, reg::kErrCode);
  session.read_client(1, reg::kIntStatus);

  // both rings in use, then a full comparison
  for (unsigned client = 0; client < reg::kClients; ++client) {
    session.write_client(client, reg::kIntEnable, reg::kIntDone | reg::kIntError | reg::kIntAborted);
    session.setup_ring(session.allocate(uint64_t{kDescriptorBytes} << 2, 128, 0, "ring"), 2, client);
    session.write_client(client, reg::kCtrl, reg::kCtrlEnable);
  }
  session.count_stores();
  session.submit(session.build(small_convolution(session.random, 2)), 1);
  session.submit(session.build(small_convolution(session.random, 2)), 0);
  if (session.wait_idle()) session.check("both rings");
}

// Equal priorities: both rings of three layers ring together and the layers alternate, one of
// each client at a time. The cost of a switch is the time both rings take beyond their times
// alone, per switch, with a fixed memory latency of 200 cycles.
KB_TEST(client_alternate, "ci") {
  AxiMemoryConfig config;
  config.fixed = true;
  config.fixed_latency = 200;
  Session session(context, &config);
  session.start_clients(3, 3);
  constexpr unsigned kLayers = 3;

  uint64_t alone[2] = {0, 0};
  for (unsigned client = 0; client < reg::kClients; ++client) {
    const std::vector<Descriptor> ring = build_ring(session, kLayers, 3);
    session.submit(encode_all(ring), client);
    const uint64_t start = session.doorbell_cycle(client);
    if (!session.wait_idle()) return;
    alone[client] = session.tb.irq_rise_cycle(client) - start;
    session.write_client(client, reg::kIntStatus, reg::kIntDone);
  }
  if (!session.check("rings alone")) return;

  const std::vector<Descriptor> zero = build_ring(session, kLayers, 3);
  const std::vector<Descriptor> one = build_ring(session, kLayers, 3);
  const size_t from = session.write_bursts().size();
  const unsigned tail = session.prepare(encode_all(one), 1);
  session.submit(encode_all(zero), 0);
  const uint64_t start = session.doorbell_cycle(0);
  session.doorbell(1, tail);
  if (!session.wait_idle()) return;
  const uint64_t both = std::max(session.tb.irq_rise_cycle(0), session.tb.irq_rise_cycle(1)) - start;
  session.check("alternating rings");

  // the first store of each layer, in the order 0, 1, 0, 1, 0, 1
  const std::vector<uint64_t> stores_zero = first_stores(session, zero, from);
  const std::vector<uint64_t> stores_one = first_stores(session, one, from);
  std::vector<uint64_t> order;
  for (unsigned layer = 0; layer < kLayers; ++layer) {
    order.push_back(stores_zero[layer]);
    order.push_back(stores_one[layer]);
  }
  for (size_t index = 1; index < order.size(); ++index)
    if (order[index] <= order[index - 1])
      context.log.error("layer %zu of client %zu stored first in cycle %" PRIu64 ", not after the layer before it in "
                        "the alternation (cycle %" PRIu64 ")",
                        index / 2, index % 2, order[index], order[index - 1]);
  const unsigned switches = 2 * kLayers - 1;
  const int64_t extra = static_cast<int64_t>(both) - static_cast<int64_t>(alone[0] + alone[1]);
  context.log.note("rings alone %" PRIu64 " and %" PRIu64 " cycles, together %" PRIu64 " cycles, %u switches, %" PRId64
                   " cycles a switch",
                   alone[0], alone[1], both, switches, extra / static_cast<int64_t>(switches));
}

// both doorbells during the scratchpad initialization, so that both clients have work when it
// ends: client 0 first on a tie, otherwise the client of high priority
KB_TEST(client_both_doorbells, "ci") {
  Session session(context);
  struct Case {
    bool high0;
    bool high1;
    unsigned first;
  };
  const Case cases[] = {{false, false, 0}, {true, true, 0}, {false, true, 1}, {true, false, 0}};
  for (const Case& each : cases) {
    if (session.tb.halted()) return;
    session.start_clients(2, 2);
    session.client_control(each.high0, each.high1, true);
    const std::vector<Descriptor> zero = build_ring(session, 2, 2);
    const std::vector<Descriptor> one = build_ring(session, 2, 2);
    const unsigned tail_zero = session.prepare(encode_all(zero), 0);
    const unsigned tail_one = session.prepare(encode_all(one), 1);
    const size_t first_before = session.fetches(each.first).size();
    const size_t second_before = session.fetches(1 - each.first).size();
    // the later doorbell belongs to the client that should go first, so the order of the writes
    // cannot decide
    session.doorbell(1 - each.first, each.first == 0 ? tail_one : tail_zero);
    session.doorbell(each.first, each.first == 0 ? tail_zero : tail_one);
    if (session.tb.cycle() >= session.tb.release_cycle() + kEccInitCycles)
      context.log.error("the doorbells came after the scratchpad initialization, in cycle %" PRIu64,
                        session.tb.cycle() - session.tb.release_cycle());
    if (!session.wait_idle()) return;
    char label[60];
    std::snprintf(label, sizeof label, "HIGH0 %d HIGH1 %d", each.high0, each.high1);
    session.check(label);
    const std::vector<FetchRecord>& first = session.fetches(each.first);
    const std::vector<FetchRecord>& second = session.fetches(1 - each.first);
    if (first.size() == first_before || second.size() == second_before)
      context.log.error("%s: a client fetched nothing", label);
    else if (first[first_before].cycle >= second[second_before].cycle)
      context.log.error("%s: client %u fetched first in cycle %" PRIu64 ", client %u in cycle %" PRIu64 ", expected "
                        "client %u first",
                        label, 1 - each.first, second[second_before].cycle, each.first, first[first_before].cycle,
                        each.first);
  }
}

// Client 1, idle, writes its ring registers while client 0 runs a convolution with a codebook
// layer after it whose codebook read is outstanding, and an ROI layer whose records are read.
// Only client 1's pointers may change, and both rings must complete exactly.
KB_TEST(client_ring_write_idle, "ci") {
  Session session(context);
  session.start_clients(3, 3);
  LayerShape first = small_convolution(session.random, 4);
  first.in_h = 12;
  first.tile_h = 4;
  LayerShape coded = small_convolution(session.random, 2);
  coded.codebook = kCodebookIndex4;
  RoiShape roi;
  roi.rois = 4;
  roi.channels = 32;
  const Descriptor convolution = session.build(first);
  const DescriptorWords coded_words = encode(session.build(coded));
  const Descriptor aligned = session.stimulus.build_roi(roi);
  const uint64_t codebook = codebook_address(coded_words) & ~uint64_t{15};
  const uint64_t records = aligned.roi_table_base() & ~uint64_t{15};

  session.tb.axi.clear_read_requests();
  // the codebook answers late, so that it is outstanding when the registers are written
  session.tb.axi.add_delay_range(codebook, codebook + 16, 600);
  session.submit(std::vector<DescriptorWords>{encode(convolution), coded_words, encode(aligned)}, 0);
  auto requested = [&](uint64_t address) {
    for (const AxiReadRequest& request : session.tb.axi.read_requests())
      if (request.address <= address && address < request.address + 16ull * (request.length + 1)) return true;
    return false;
  };
  unsigned writes = 0;
  if (session.run_until([&] { return requested(codebook); }, 2000000, "the codebook read")) {
    session.setup_ring(session.allocate(uint64_t{kDescriptorBytes} << 3, 128, 0, "ring of client 1"), 3, 1);
    writes += 3;
  }
  if (session.run_until([&] { return requested(records); }, 2000000, "the ROI record read")) {
    session.write_client(1, reg::kRingSize, 2);
    session.setup_ring(session.client_model(1).ring_base(), 3, 1);
    writes += 4;
  }
  context.log.note("%u ring register writes of client 1 while client 0 ran", writes);
  session.submit(session.build(small_convolution(session.random, 2)), 1);
  if (session.wait_idle()) session.check("ring writes of the idle client");
}
