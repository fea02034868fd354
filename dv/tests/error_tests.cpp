#include <cinttypes>
#include <functional>
#include <string>

#include "common.h"

using namespace kb;

namespace {

struct BadDescriptor {
  const char* name;
  ErrorCode code;
  std::function<void(LayerShape&)> shape;
  std::function<void(Descriptor&)> fields;
  std::function<void(DescriptorWords&)> words;
};

LayerShape tiny() {
  LayerShape shape;
  shape.in_w = 4;
  shape.in_h = 3;
  shape.in_c = 16;
  shape.out_c = 27;
  shape.tile_w = 4;
  shape.tile_h = 4;
  shape.irq_en = false;
  return shape;
}

void deformable(LayerShape& shape) {
  shape.mode = Opcode::kDeformable;
  shape.offset_src_mem = true;
  shape.mask_en = true;
}

void matmul(LayerShape& shape) {
  shape.mode = Opcode::kMatmul;
  shape.kernel_h = shape.kernel_w = 1;
  shape.pad_top = shape.pad_left = 0;
}

void depthwise(LayerShape& shape) {
  shape.mode = Opcode::kDepthwise;
  shape.out_c = shape.in_c;
}

std::vector<BadDescriptor> bad_descriptors() {
  auto none_shape = [](LayerShape&) {};
  auto none_fields = [](Descriptor&) {};
  auto none_words = [](DescriptorWords&) {};
  return {
      {"opcode 6", kErrOpcode, none_shape, [](Descriptor& d) { d.opcode = 6; }, none_words},
      {"opcode 15", kErrOpcode, none_shape, [](Descriptor& d) { d.opcode = 15; }, none_words},
      {"ctrl bit 7", kErrReserved, none_shape, none_fields, [](DescriptorWords& w) { w[0] |= 1u << 7; }},
      {"ctrl bit 24", kErrReserved, none_shape, none_fields, [](DescriptorWords& w) { w[0] |= 1u << 24; }},
      {"geom bit 31", kErrReserved, none_shape, none_fields, [](DescriptorWords& w) { w[1] |= 1u << 31; }},
      {"in_size bit 12", kErrReserved, none_shape, none_fields, [](DescriptorWords& w) { w[2] |= 1u << 12; }},
      {"word 7", kErrReserved, none_shape, none_fields, [](DescriptorWords& w) { w[7] = 1; }},
      {"in_base bit 40", kErrReserved, none_shape, none_fields, [](DescriptorWords& w) { w[9] |= 1u << 8; }},
      {"word 31", kErrReserved, none_shape, none_fields, [](DescriptorWords& w) { w[31] = 0x80000000u; }},
      {"kernel 0", kErrKernel, none_shape, [](Descriptor& d) { d.kernel_w = 0; }, none_words},
      {"depthwise 3x5", kErrKernel, [](LayerShape& s) { depthwise(s); s.kernel_w = 5; }, none_fields, none_words},
      {"deformable 5x5", kErrKernel, [](LayerShape& s) { deformable(s); s.kernel_h = s.kernel_w = 5; }, none_fields, none_words},
      {"matmul 3x3", kErrKernel, [](LayerShape& s) { matmul(s); }, [](Descriptor& d) { d.kernel_h = d.kernel_w = 3; }, none_words},
      {"stride 3", kErrStride, none_shape, [](Descriptor& d) { d.stride_w = 3; }, none_words},
      {"stride 0", kErrStride, none_shape, [](Descriptor& d) { d.stride_h = 0; }, none_words},
      {"matmul stride 2", kErrStride, [](LayerShape& s) { matmul(s); }, [](Descriptor& d) { d.stride_h = 2; }, none_words},
      {"dilation 0", kErrDilation, none_shape, [](Descriptor& d) { d.dil_w = 0; }, none_words},
      {"dilation 5", kErrDilation, none_shape, [](Descriptor& d) { d.dil_h = 5; }, none_words},
      {"matmul dilation 2", kErrDilation, [](LayerShape& s) { matmul(s); }, [](Descriptor& d) { d.dil_w = 2; }, none_words},
      {"in_w 0", kErrSize, none_shape, [](Descriptor& d) { d.in_w = 0; }, none_words},
      {"out_c 0", kErrSize, none_shape, [](Descriptor& d) { d.out_c = 0; }, none_words},
      {"out_h 0", kErrSize, none_shape, [](Descriptor& d) { d.out_h = 0; }, none_words},
      {"matmul padding", kErrSize, [](LayerShape& s) { matmul(s); }, [](Descriptor& d) { d.pad_left = 1; }, none_words},
      {"matmul out_w", kErrSize, [](LayerShape& s) { matmul(s); }, [](Descriptor& d) { d.out_w = d.in_w - 1; }, none_words},
      {"depthwise out_c", kErrChannels, [](LayerShape& s) { depthwise(s); }, [](Descriptor& d) { d.out_c = 32; }, none_words},
      {"depthwise int4", kErrWeightWidth, [](LayerShape& s) { depthwise(s); }, [](Descriptor& d) { d.wgt_int4 = true; }, none_words},
      {"groups 8", kErrOffsetGroups, [](LayerShape& s) { deformable(s); }, [](Descriptor& d) { d.offset_groups_log2 = 3; }, none_words},
      {"deformable in_c 24", kErrOffsetGroups, [](LayerShape& s) { deformable(s); s.in_c = 24; }, none_fields, none_words},
      {"deformable in_c 16 with 2 groups", kErrOffsetGroups, [](LayerShape& s) { deformable(s); s.groups_log2 = 1; }, none_fields, none_words},
      {"conv mask", kErrOffsetGroups, none_shape, [](Descriptor& d) { d.mask_en = true; }, none_words},
      {"conv memory offsets", kErrOffsetGroups, none_shape, [](Descriptor& d) { d.offset_src_mem = true; }, none_words},
      {"conv groups", kErrOffsetGroups, none_shape, [](Descriptor& d) { d.offset_groups_log2 = 1; }, none_words},
      {"tile 0", kErrTileShape, none_shape, [](Descriptor& d) { d.tile_h = 0; }, none_words},
      {"tile 144", kErrTileShape, none_shape, [](Descriptor& d) { d.tile_w = 16; d.tile_h = 9; }, none_words},
      {"deformable tile x groups", kErrTileShape, [](LayerShape& s) { deformable(s); s.in_c = 64; s.groups_log2 = 2; s.tile_w = 8; s.tile_h = 8; }, none_fields, none_words},
      {"pool odd tile", kErrTileShape, [](LayerShape& s) { s.pool = kPool1x2; s.in_w = 6; }, [](Descriptor& d) { d.tile_w = 3; }, none_words},
      {"pool odd out_h", kErrPool, [](LayerShape& s) { s.pool = kPool2x1; }, [](Descriptor& d) { d.out_h = 3; }, none_words},
      {"pool with offsets", kErrPool, [](LayerShape& s) { s.out_offsets = true; s.pool = kPool1x2; s.in_w = 6; }, none_fields, none_words},
      {"clip", kErrClip, none_shape, [](Descriptor& d) { d.clip_min = 10; d.clip_max = -10; }, none_words},
      {"offsets from depthwise", kErrOutputMode, [](LayerShape& s) { depthwise(s); }, [](Descriptor& d) { d.out_offsets = true; }, none_words},
      {"offsets out_c 28", kErrOutputMode, [](LayerShape& s) { s.out_offsets = true; s.out_c = 28; }, none_fields, none_words},
      {"wgt_base", kErrAlign, none_shape, [](Descriptor& d) { d.wgt_base += 16; }, none_words},
      {"par_base", kErrAlign, none_shape, [](Descriptor& d) { d.par_base += 8; }, none_words},
      {"ofs_wgt_base", kErrAlign, [](LayerShape& s) { deformable(s); s.offset_src_mem = false; }, [](Descriptor& d) { d.ofs_wgt_base += 16; }, none_words},
      {"deformable pixel stride", kErrDeformLayout, [](LayerShape& s) { deformable(s); }, [](Descriptor& d) { d.in_pixel_stride = 32; d.in_row_stride *= 2; }, none_words},
      {"deformable in_base", kErrDeformLayout, [](LayerShape& s) { deformable(s); }, [](Descriptor& d) { d.in_base += 4; }, none_words},
      {"deformable pad value", kErrDeformPad, [](LayerShape& s) { deformable(s); }, [](Descriptor& d) { d.pad_value = 1; }, none_words},
      {"window int8", kErrTileFit, [](LayerShape& s) { s.kernel_h = s.kernel_w = 7; s.dil_h = s.dil_w = 4; s.stride_w = 2; }, [](Descriptor& d) { d.tile_w = 128; d.tile_h = 1; }, none_words},
      {"window int4", kErrTileFit, [](LayerShape& s) { s.int4 = true; s.kernel_h = s.kernel_w = 7; s.dil_h = s.dil_w = 4; s.stride_w = s.stride_h = 2; }, [](Descriptor& d) { d.tile_w = 16; d.tile_h = 8; }, none_words},
  };
}

}  // namespace

// every validity rule: recorded once the earlier layer completes, then cleared and repaired
KB_TEST(decode_errors, "ci") {
  Session session(context);
  session.start(3);
  const std::vector<BadDescriptor> cases = bad_descriptors();
  const bool every = context.plusarg_number("every", 0) != 0;
  for (size_t index = 0; index < cases.size() && !session.tb.halted(); ++index) {
    const BadDescriptor& bad = cases[index];
    LayerShape shape = tiny();
    bad.shape(shape);
    Descriptor descriptor = session.build(shape);
    bad.fields(descriptor);
    DescriptorWords words = encode(descriptor);
    bad.words(words);
    const ErrorCode code = validate(words);
    if (code != bad.code) {
      context.log.error("%s: model gives %s, the case wants %s", bad.name, error_name(code), error_name(bad.code));
      continue;
    }
    const unsigned bad_index = (session.model.tail() + 1) % session.model.entries();
    session.submit({encode(session.build(tiny())), words});
    if (!session.wait_idle()) break;
    const unsigned errors = context.log.errors();
    session.check(bad.name);
    if (context.log.errors() != errors) context.log.note("case %s (%s)", bad.name, error_name(bad.code));

    // cleared alone, the same descriptor fails again
    if (every || index % 8 == 0) {
      session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
      session.wait_idle();
      session.check("cleared without repair");
    }

    // repaired in memory and cleared, it runs
    session.place(bad_index, encode(session.build(tiny())));
    session.write(reg::kIntStatus, reg::kIntError);
    session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
    if (!session.wait_idle()) break;
    session.check("repaired");
  }
}

namespace {

enum class Fault { kWeightRead, kInputRead, kParameterRead, kDescriptorRead, kStore };

void axi_error(TestContext& context, Fault fault, AxiResponse response) {
  Session session(context);
  session.start(2);
  LayerShape shape;
  shape.in_w = 14;
  shape.in_h = 9;
  shape.in_c = 40;
  shape.out_c = 50;
  shape.tile_w = 7;
  shape.tile_h = 3;
  LayerShape before = shape;
  before.in_w = 5;
  const Descriptor first = session.build(before);
  // the fence keeps the faulty layer's loads behind the first layer, so the index is known
  shape.fence = true;
  const Descriptor d = session.build(shape);
  shape.fence = false;
  uint64_t low = 0;
  bool writes = false;
  switch (fault) {
    case Fault::kWeightRead: low = d.wgt_base + kWeightBlockBytes * 5; break;
    case Fault::kInputRead: low = d.in_base + 5ull * d.in_row_stride + 7ull * d.in_pixel_stride; break;
    case Fault::kParameterRead: low = d.par_base + 8 * 40; break;
    case Fault::kDescriptorRead: low = session.model.ring_base() + 32; break;
    case Fault::kStore:
      low = d.out_base + 6ull * d.out_row_stride + 3ull * d.out_pixel_stride;
      writes = true;
      break;
  }
  const uint64_t high = low + 4;
  session.tb.axi.add_error_range(low, high, !writes, writes, response);
  session.model.add_error_range(low, high, !writes, writes);
  session.submit({encode(first), encode(d)});
  if (!session.wait_idle()) return;
  session.check("after the error");
  if (!session.tb.axi.idle()) context.log.error("memory still has transactions after the drain");

  // the failed layer runs again once the fault is gone and the error cleared
  session.tb.axi.clear_error_ranges();
  session.model.clear_error_ranges();
  session.write(reg::kIntStatus, reg::kIntError);
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  if (!session.wait_idle()) return;
  session.model.clear_undefined();
  session.check("rerun");

  // and a new ring runs correctly
  session.write(reg::kCtrl, 0);
  const uint64_t base = session.allocate(kDescriptorBytes * 8, 128);
  session.setup_ring(base, 3);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  LayerShape next = shape;
  next.out_c = 33;
  run_layers(session, {next, before}, "new ring");
}

}  // namespace

KB_TEST(axi_error_weight_load, "ci") { axi_error(context, Fault::kWeightRead, kAxiSlverr); }
KB_TEST(axi_error_input_load, "ci") { axi_error(context, Fault::kInputRead, kAxiDecerr); }
KB_TEST(axi_error_parameter_load, "ci") { axi_error(context, Fault::kParameterRead, kAxiSlverr); }
KB_TEST(axi_error_descriptor_fetch, "ci") { axi_error(context, Fault::kDescriptorRead, kAxiDecerr); }
KB_TEST(axi_error_store, "ci") { axi_error(context, Fault::kStore, kAxiSlverr); }

// abort with the memory holding every read back, so the reads pile up
KB_TEST(abort_reads_outstanding, "ci") {
  Session session(context);
  session.start(3);
  session.model.set_auto_run(false);
  LayerShape shape;
  shape.in_w = 30;
  shape.in_h = 16;
  shape.in_c = 64;
  shape.out_c = 64;
  shape.tile_w = 16;
  shape.tile_h = 8;
  const Descriptor d = session.build(shape);
  session.submit(d);
  session.tb.wait_until([&] { return session.tb.axi.statistics().read_beats >= kDescriptorBytes / 16; }, 5000,
                        "descriptor fetch");
  session.tb.axi.pause_reads(true);

  // wait until the block has loads out and issues no further read
  session.tb.wait_until([&] { return session.tb.axi.reads_in_flight() > 0; }, 5000, "first load");
  unsigned outstanding = 0;
  unsigned quiet = 0;
  while (quiet < 300 && outstanding < 16 && !session.tb.halted()) {
    session.tb.step();
    quiet = session.tb.axi.reads_in_flight() == outstanding ? quiet + 1 : 0;
    outstanding = session.tb.axi.reads_in_flight();
  }
  context.log.note("abort with %u reads outstanding", outstanding);
  if (outstanding == 0) context.log.error("no read outstanding at the abort");
  session.tb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  const uint32_t status = session.tb.read(reg::kStatus);
  if (!(status & reg::kStatusAborting)) context.log.error("STATUS.ABORTING clear during the abort");
  session.tb.step(500);
  session.tb.axi.pause_reads(false);
  if (!session.wait_idle()) return;
  if (!session.tb.axi.idle()) context.log.error("memory still has transactions after the abort");

  const unsigned head = session.tb.read(reg::kRingHead);
  session.model.run((head + session.model.entries() - session.model.head()) % session.model.entries());
  session.model.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.model.set_auto_run(true);
  session.check("aborted");

  // the block is usable again
  session.write(reg::kIntStatus, reg::kIntAborted);
  LayerShape after;
  after.in_w = 6;
  after.in_h = 5;
  run_layers(session, {after}, "after abort");
}

KB_TEST(abort_idle, "ci") {
  Session session(context);
  session.start(2);
  session.write(reg::kCtrl, 0);
  LayerShape shape;
  shape.in_w = 4;
  shape.in_h = 4;
  session.submit(session.build(shape));
  session.write(reg::kCtrl, reg::kCtrlAbort);
  session.tb.step(50);
  session.check("idle abort");
  session.write(reg::kCtrl, reg::kCtrlEnable);
  session.write(reg::kIntStatus, 7);
  run_layers(session, {shape}, "after abort");
}

// reset while reads and writes are in flight, an access right after it, then a layer
KB_TEST(reset_mid_traffic, "ci") {
  Session session(context);
  session.start(3);
  LayerShape shape;
  shape.in_w = 24;
  shape.in_h = 12;
  shape.in_c = 32;
  shape.out_c = 40;
  const Descriptor d = session.build(shape);
  session.model.set_auto_run(false);
  session.submit(d);
  session.tb.wait_until(
      [&] {
        const AxiMemory& axi = session.tb.axi;
        return axi.statistics().write_beats > 4 && (axi.reads_in_flight() > 0 || axi.writes_in_flight() > 0);
      },
      200000, "stores in flight");
  context.log.note("reset with %u reads and %u writes in flight", session.tb.axi.reads_in_flight(),
                   session.tb.axi.writes_in_flight());
  session.tb.assert_reset();
  session.tb.step(3);
  session.model.reset();
  session.model.set_auto_run(true);
  session.model.mark_undefined(d);
  const uint64_t ticket = session.tb.issue_read(reg::kId);
  session.tb.release_reset();
  session.tb.wait_until([&] { return session.tb.apb_done(ticket); }, 20, "first access");
  if (session.tb.apb_done(ticket) && session.tb.apb_result(ticket).read_data != reg::kIdValue)
    context.log.error("ID read right after reset gave 0x%08x", session.tb.apb_result(ticket).read_data);
  for (uint16_t address = 0; address <= reg::kPerfCtrl; address += 4) session.read(address);
  if (session.tb.irq()) context.log.error("irq_o high after reset");

  const uint64_t base = session.allocate(kDescriptorBytes * 4, 128);
  session.write(reg::kIntEnable, 7);
  session.setup_ring(base, 2);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  LayerShape after = shape;
  after.out_c = 20;
  run_layers(session, {after}, "layer after reset");
}

// with ERR_CODE clear, a refused tail records the value merged under the strobes
KB_TEST(error_tail_merged_index, "ci") {
  Session session(context);
  session.start(4);
  session.write(reg::kCtrl, 0);
  struct RefusedTail {
    uint32_t tail;
    uint32_t data;
    uint8_t strobe;
  };
  const RefusedTail cases[] = {
      {5, 0x00001000, 0x2}, {9, 0x00ab0000, 0x4}, {3, 0x12000000, 0x8}, {14, 0x00000110, 0x3}};
  for (const RefusedTail& refused : cases) {
    session.write(reg::kRingTail, refused.tail);
    session.write(reg::kRingTail, refused.data, refused.strobe);
    session.read(reg::kErrCode);
    session.read(reg::kErrIndex);
    session.check("refused tail");
    session.write(reg::kCtrl, reg::kCtrlErrClr);
  }

  session.write(reg::kRingTail, 0);
  session.write(reg::kIntStatus, reg::kIntError);
  session.write(reg::kCtrl, reg::kCtrlEnable);
  run_layers(session, {tiny()}, "layer after the refused tails");
}

// ERR_CLR in the short drain of an abort while halted clears HALTED with the error registers
KB_TEST(error_clear_in_abort_drain, "ci") {
  Session session(context);
  session.start(3);
  Descriptor bad = session.build(tiny());
  bad.opcode = 6;
  session.submit({encode(session.build(tiny())), encode(bad)});
  if (!session.wait_idle()) return;
  session.check("halted");

  // both writes queued, so the second follows the first on the next transfer
  const uint64_t abort = session.tb.issue_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  const uint64_t clear = session.tb.issue_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  if (!session.tb.wait_until([&] { return session.tb.apb_done(clear); }, 100, "the two CTRL writes")) return;
  const uint64_t gap = session.tb.apb_result(clear).done_cycle - session.tb.apb_result(abort).done_cycle;
  if (gap > 3) context.log.error("ERR_CLR came %" PRIu64 " cycles after the abort, past the drain", gap);
  session.model.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.model.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  if (!session.wait_idle()) return;
  session.check("cleared in the drain");

  // processing resumes at RING_HEAD
  session.write(reg::kIntStatus, reg::kIntError | reg::kIntAborted);
  run_layers(session, {tiny()}, "layer after the clear");
}

// SLVERR on a read held across an abort: recorded at the end of the abort drain
KB_TEST(axi_error_in_abort_drain, "ci") {
  Session session(context);
  session.start(3);
  session.model.set_auto_run(false);
  LayerShape shape = tiny();
  shape.in_w = 12;
  shape.in_h = 8;
  shape.tile_w = 6;
  const Descriptor d = session.build(shape);
  const uint64_t low = d.in_base;
  session.tb.axi.add_error_range(low, low + 4, true, false, kAxiSlverr);
  session.model.add_error_range(low, low + 4, true, false);
  session.submit(d);

  // hold every read after the descriptor fetch until the failing one is out
  const AxiMemory& axi = session.tb.axi;
  if (!session.tb.wait_until([&] { return axi.statistics().read_beats >= kDescriptorBytes / 16; }, 5000,
                             "descriptor fetch"))
    return;
  session.tb.axi.pause_reads(true);
  auto failing_read_out = [&] {
    for (const AxiReadRequest& request : axi.read_requests())
      if (request.address <= low && low < request.address + uint64_t{request.length + 1u} * 16) return true;
    return false;
  };
  if (!session.tb.wait_until(failing_read_out, 5000, "the read of the failing address")) return;
  session.tb.step(20);

  session.tb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.tb.step(200);
  const uint32_t held = session.tb.read(reg::kStatus);
  if (!(held & reg::kStatusAborting)) context.log.error("STATUS.ABORTING clear while the reads are held");
  if (axi.statistics().read_error_beats != 0) context.log.error("the error response came before the abort");
  session.tb.axi.pause_reads(false);

  // nothing of the error shows before the drain ends
  for (unsigned poll = 0; poll < 2000; ++poll) {
    const uint32_t error_code = session.tb.read(reg::kErrCode);
    const uint32_t int_status = session.tb.read(reg::kIntStatus);
    const uint32_t status = session.tb.read(reg::kStatus);
    if (!(status & reg::kStatusAborting)) break;
    if (error_code != 0 || (int_status & reg::kIntError) || (status & reg::kStatusHalted)) {
      context.log.error("error recorded while STATUS.ABORTING is set (ERR_CODE 0x%02x, INT_STATUS 0x%x, "
                        "STATUS 0x%x)",
                        error_code, int_status, status);
      break;
    }
  }
  if (!session.wait_idle()) return;
  if (!axi.idle()) context.log.error("memory still has transactions after the drain");
  if (axi.statistics().read_error_beats == 0) context.log.error("no error response was given");

  // the model takes the error of the first descriptor, then the abort while halted
  session.model.run(1);
  session.model.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  session.model.set_auto_run(true);
  session.check("error in the abort drain");

  session.tb.axi.clear_error_ranges();
  session.model.clear_error_ranges();
  session.write(reg::kIntStatus, reg::kIntError | reg::kIntAborted);
  session.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlErrClr);
  run_layers(session, {tiny()}, "layer after the drain");
}

namespace {

// one tile and one output group, so the layer has one load of each class
LayerShape one_tile_layer() {
  LayerShape shape;
  shape.in_w = 6;
  shape.in_h = 5;
  shape.in_c = 16;
  shape.out_c = 32;
  shape.tile_w = 6;
  shape.tile_h = 5;
  shape.placement = Placement::kPacked;
  return shape;
}

constexpr unsigned kLoadLatency = 30;

struct LoadClass {
  const char* name;
  ByteRange range;
  // last read beat of the load, 0 when none came
  uint64_t last_beat = 0;
};

std::vector<LoadClass> load_classes(const Descriptor& d) {
  const uint64_t input_end = d.in_base + uint64_t{d.in_w - 1} * d.in_pixel_stride +
                             uint64_t{d.in_h - 1} * d.in_row_stride +
                             uint64_t{(d.in_c + 15) / 16 - 1} * d.in_group_stride + 16;
  return {{"activation", {d.in_base, input_end}},
          {"weight", {d.wgt_base, d.wgt_base + d.weight_bytes()}},
          {"parameter", {d.par_base, d.par_base + uint64_t{kParameterBytes} * 32 * d.output_groups()}}};
}

struct AbortRun {
  bool stopped = false;
  std::vector<LoadClass> loads;
};

// Rings the layer on a memory of fixed latency and, unless aim is 0, writes CTRL.ABORT with its
// access phase in cycle aim. An aborted run checks the outcome of the abort and then runs a layer.
AbortRun abort_run(TestContext& context, uint64_t aim, const char* label) {
  AbortRun run;
  AxiMemoryConfig memory;
  memory.fixed = true;
  memory.fixed_latency = kLoadLatency;
  Session session(context, &memory);
  session.start(3);
  const Descriptor d = session.build(one_tile_layer());
  const unsigned index = session.model.tail();
  if (aim != 0) session.model.set_auto_run(false);
  session.tb.trace_bus(true);
  session.tb.axi.clear_read_requests();
  session.submit(d);

  bool idle = true;
  if (aim == 0) {
    idle = session.wait_idle() && session.check(label);
  } else {
    const uint64_t ticket = session.write_at(aim, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
    session.allow_refetch();
    if (session.tb.wait_until([&] { return session.tb.apb_done(ticket); }, 50, "the abort write") &&
        session.tb.apb_result(ticket).done_cycle != aim)
      context.log.error("%s: the abort's access phase came in cycle %" PRIu64 ", not %" PRIu64, label,
                        session.tb.apb_result(ticket).done_cycle, aim);
    idle = session.wait_idle();
  }
  run.stopped = session.tb.halted();
  run.loads = load_classes(d);
  for (LoadClass& load : run.loads) load.last_beat = last_read_beat(session, load.range.low, load.range.high);
  if (aim == 0 || !idle) return run;

  // no request later than two cycles after the write, nothing left, the tail at the head
  expect_no_read_after(session, aim, "the abort", label);
  if (!session.tb.axi.idle()) context.log.error("%s: memory still has transactions after the abort", label);
  const uint32_t head = session.tb.read(reg::kRingHead);
  const uint32_t tail = session.tb.read(reg::kRingTail);
  const uint32_t status = session.tb.read(reg::kStatus);
  const uint32_t interrupts = session.tb.read(reg::kIntStatus);
  if (head != index || tail != head || (status & reg::kStatusAborting) || !(interrupts & reg::kIntAborted))
    context.log.error("%s: RING_HEAD %u, RING_TAIL %u, STATUS 0x%x, INT_STATUS 0x%x; expected both at %u, ABORTING "
                      "clear and ABORTED set",
                      label, head, tail, status, interrupts, index);
  session.model.set_auto_run(true);
  session.check(label);

  session.write(reg::kIntStatus, reg::kIntAborted);
  run_layers(session, {one_tile_layer()}, "layer after the abort");
  return run;
}

}  // namespace

// An abort written from three cycles before to ten after the last read beat of each load class,
// cycle by cycle, so that the drain starts in the cycles in which the load completes. A run
// without an abort gives the cycles, which the fixed latency keeps in every later run.
KB_TEST(abort_load_done, "ci") {
  const AbortRun rehearsal = abort_run(context, 0, "no abort");
  if (rehearsal.stopped || context.log.failed()) return;
  unsigned points = 0;
  unsigned stopped = 0;
  for (size_t load = 0; load < rehearsal.loads.size(); ++load) {
    const LoadClass& aimed = rehearsal.loads[load];
    if (aimed.last_beat == 0) {
      context.log.error("the %s load returned no beat", aimed.name);
      continue;
    }
    for (int offset = -3; offset <= 10; ++offset) {
      const std::string label = std::string(aimed.name) + " load, abort at " + std::to_string(offset);
      const AbortRun run =
          abort_run(context, static_cast<uint64_t>(static_cast<int64_t>(aimed.last_beat) + offset), label.c_str());
      ++points;
      stopped += run.stopped;
      const uint64_t last_beat = run.loads[load].last_beat;
      context.log.note("%s: last beat in cycle %" PRIu64 "%s", label.c_str(), last_beat,
                       run.stopped ? ", stopped by an RTL assertion" : "");
      // a beat before the abort does not move, or the run did not reach its cycle
      if (offset > 0 && last_beat != aimed.last_beat)
        context.log.error("%s: the last beat came in cycle %" PRIu64 ", not %" PRIu64, label.c_str(), last_beat,
                          aimed.last_beat);
    }
  }
  context.log.note("%u of %u points stopped by an RTL assertion", stopped, points);
}
