#include "model_checks.h"

#include <array>
#include <cstdarg>
#include <cstdio>
#include <functional>

#include "layer.h"
#include "model.h"

namespace kb {

namespace {

std::string result(bool pass, const char* format, ...) {
  char text[300];
  va_list arguments;
  va_start(arguments, format);
  std::vsnprintf(text, sizeof text, format, arguments);
  va_end(arguments);
  return std::string(pass ? "PASS " : "FAIL ") + text;
}

// a codebook and the index of every real weight, output channels fastest: taps x in_c x out_c,
// or taps x in_c for a depthwise layer
struct CodedWeights {
  std::vector<int8_t> codebook;
  std::vector<uint8_t> indices;
  unsigned zero_index = 0;

  int8_t value(size_t at) const { return codebook[indices[at]]; }
};

// one used entry is zero for the padding weights; with extremes set two others are -128 and 127
CodedWeights draw_coded(Random& random, const Descriptor& d, bool extremes) {
  const unsigned used = d.codebook == kCodebookIndex2 ? 4 : kCodebookEntries;
  CodedWeights coded;
  coded.codebook.resize(kCodebookEntries);
  for (int8_t& entry : coded.codebook) entry = static_cast<int8_t>(random.byte());
  coded.zero_index = random.below(used);
  coded.codebook[coded.zero_index] = 0;
  if (extremes) {
    coded.codebook[(coded.zero_index + 1) % used] = -128;
    coded.codebook[(coded.zero_index + 2) % used] = 127;
  }
  const size_t count = d.mode() == Opcode::kDepthwise ? size_t{d.taps()} * d.in_c
                                                      : size_t{d.taps()} * d.in_c * d.out_c;
  coded.indices.resize(count);
  for (uint8_t& index : coded.indices) index = static_cast<uint8_t>(random.below(used));
  return coded;
}

std::vector<uint8_t> pack_coded(const Descriptor& d, const CodedWeights& coded) {
  const unsigned bits = d.index_bits();
  const unsigned taps = d.taps();
  std::vector<uint8_t> bytes(d.weight_bytes(), 0);
  if (d.mode() == Opcode::kDepthwise) {
    const unsigned stride = d.depthwise_bytes();
    for (unsigned g = 0; g < (d.in_c + 15) / 16; ++g)
      for (unsigned t = 0; t < taps; ++t)
        for (unsigned i = 0; i < 16; ++i) {
          const unsigned c = 16 * g + i;
          const unsigned index = c < d.in_c ? coded.indices[size_t{t} * d.in_c + c] : coded.zero_index;
          put_codebook_index(&bytes[stride * (size_t{g} * taps + t)], i, bits, index);
        }
    return bytes;
  }
  const unsigned input_blocks = d.input_blocks();
  for (unsigned og = 0; og < d.output_groups(); ++og)
    for (unsigned ib = 0; ib < input_blocks; ++ib)
      for (unsigned t = 0; t < taps; ++t) {
        uint8_t* block = &bytes[size_t{d.block_bytes()} * ((size_t{og} * input_blocks + ib) * taps + t)];
        for (unsigned row = 0; row < 16; ++row)
          for (unsigned column = 0; column < 32; ++column) {
            const unsigned c = 16 * ib + row;
            const unsigned n = 32 * og + column;
            const bool real = c < d.in_c && n < d.out_c;
            const unsigned index = real ? coded.indices[(size_t{t} * d.in_c + c) * d.out_c + n] : coded.zero_index;
            put_codebook_index(block, 32 * row + column, bits, index);
          }
      }
  return bytes;
}

// INT8 layout of weights in the model's order
std::vector<uint8_t> pack_plain(const Descriptor& d, const std::vector<int8_t>& weights) {
  const unsigned taps = d.taps();
  std::vector<uint8_t> bytes(d.weight_bytes(), 0);
  if (d.mode() == Opcode::kDepthwise) {
    for (unsigned c = 0; c < d.in_c; ++c)
      for (unsigned t = 0; t < taps; ++t)
        bytes[(size_t{c / 16} * taps + t) * 16 + c % 16] = static_cast<uint8_t>(weights[size_t{t} * d.in_c + c]);
    return bytes;
  }
  const unsigned input_blocks = d.input_blocks();
  for (unsigned t = 0; t < taps; ++t)
    for (unsigned c = 0; c < d.in_c; ++c)
      for (unsigned n = 0; n < d.out_c; ++n) {
        const size_t block = (size_t{n / 32} * input_blocks + c / 16) * taps + t;
        bytes[kWeightBlockBytes * block + 32 * (c % 16) + n % 32] =
            static_cast<uint8_t>(weights[(size_t{t} * d.in_c + c) * d.out_c + n]);
      }
  return bytes;
}

// a plain layer from the stimulus turned into a codebook layer: indices at wgt_base, the codebook
// in a region of its own
Descriptor make_coded(Random& random, Stimulus& stimulus, Descriptor d, unsigned field, bool extremes,
                      CodedWeights* coded) {
  d.codebook = field;
  *coded = draw_coded(random, d, extremes);
  d.codebook_base = stimulus.allocate(kCodebookBytes, kCodebookAlign, 0, "codebook");
  stimulus.poke(d.codebook_base, coded->codebook.data(), kCodebookBytes);
  const std::vector<uint8_t> packed = pack_coded(d, *coded);
  stimulus.poke(d.wgt_base, packed.data(), packed.size());
  return d;
}

LayerShape layer(Opcode mode, unsigned kernel, unsigned in_c, unsigned out_c) {
  LayerShape shape;
  shape.mode = mode;
  shape.kernel_h = shape.kernel_w = kernel;
  shape.pad_top = shape.pad_left = kernel / 2;
  shape.in_w = 9;
  shape.in_h = 7;
  shape.in_c = in_c;
  shape.out_c = out_c;
  shape.tile_w = 8;
  shape.tile_h = 4;
  shape.zero_point = 2;
  shape.placement = Placement::kPacked;
  return shape;
}

LayerShape matmul(unsigned rows, unsigned in_c, unsigned out_c) {
  LayerShape shape = layer(Opcode::kMatmul, 1, in_c, out_c);
  shape.in_w = rows;
  shape.in_h = 1;
  shape.in_layout = Layout::kInterleaved;
  shape.tile_w = 16;
  shape.tile_h = 1;
  return shape;
}

// the codebook layer against its decode computed directly from the drawn indices, and against
// the plain INT8 layer of the same weights, output for output
void decode_case(Random& random, Memory& memory, Stimulus& stimulus, const char* name, const LayerShape& shape,
                 unsigned field, std::vector<std::string>& lines) {
  const Descriptor plain_drawn = stimulus.build(shape);
  CodedWeights coded;
  const Descriptor d = make_coded(random, stimulus, plain_drawn, field, true, &coded);
  const unsigned bits = d.index_bits();
  const ErrorCode code = validate(encode(d));
  if (code != kErrNone) {
    lines.push_back(result(false, "codebook %s %u-bit: invalid descriptor (%s)", name, bits, error_name(code)));
    return;
  }
  const Descriptor round_trip = decode(encode(d));
  if (round_trip.codebook != field || round_trip.codebook_base != d.codebook_base) {
    lines.push_back(result(false, "codebook %s %u-bit: field or base lost in the encoding", name, bits));
    return;
  }

  std::vector<int8_t> direct(coded.indices.size());
  for (size_t at = 0; at < direct.size(); ++at) direct[at] = coded.value(at);
  Descriptor plain = plain_drawn;
  plain.wgt_base = stimulus.allocate(plain.weight_bytes(), 32, 0, "plain weights");
  const std::vector<uint8_t> plain_bytes = pack_plain(plain, direct);
  stimulus.poke(plain.wgt_base, plain_bytes.data(), plain_bytes.size());

  Layer coded_layer(d, memory);
  Layer plain_layer(plain, memory);
  size_t wrong = direct.size();
  for (size_t at = 0; at < direct.size() && wrong == direct.size(); ++at)
    if (coded_layer.data().weights[at] != direct[at]) wrong = at;
  if (wrong != direct.size()) {
    lines.push_back(result(false, "codebook %s %u-bit decode: weight %zu is %d, the codebook gives %d", name, bits,
                           wrong, coded_layer.data().weights[wrong], direct[wrong]));
  } else {
    lines.push_back(result(true, "codebook %s %u-bit decode: %zu weights, %zu bytes from %zu of INT8", name, bits,
                           direct.size(), static_cast<size_t>(d.weight_bytes()),
                           static_cast<size_t>(plain.weight_bytes())));
  }

  Memory coded_image = memory;
  Memory plain_image = memory;
  coded_layer.execute(coded_image);
  plain_layer.execute(plain_image);
  uint64_t address = 0;
  const bool same_sums = coded_layer.data().accumulators == plain_layer.data().accumulators;
  const bool same_memory = !coded_image.first_difference(plain_image, &address);
  lines.push_back(result(same_sums && same_memory, "codebook %s %u-bit against INT8: %s", name, bits,
                         !same_sums     ? "accumulators differ"
                         : same_memory ? "same accumulators and output"
                                       : "output memory differs"));
}

// bytes 0, 1, 2 and so on at wgt_base pin the index fields to the byte order of the block
void layout_cases(Memory& memory, Stimulus& stimulus, std::vector<std::string>& lines) {
  for (unsigned field : {kCodebookIndex4, kCodebookIndex2}) {
    LayerShape shape = layer(Opcode::kConv, 1, 16, 32);
    Descriptor d = stimulus.build(shape);
    d.codebook = field;
    d.codebook_base = stimulus.allocate(kCodebookBytes, kCodebookAlign, 0, "codebook");
    int8_t codebook[kCodebookEntries];
    for (unsigned entry = 0; entry < kCodebookEntries; ++entry) codebook[entry] = static_cast<int8_t>(10 * entry + 3);
    stimulus.poke(d.codebook_base, codebook, kCodebookBytes);
    std::vector<uint8_t> counting(d.block_bytes());
    for (size_t at = 0; at < counting.size(); ++at) counting[at] = static_cast<uint8_t>(at);
    stimulus.poke(d.wgt_base, counting.data(), counting.size());

    // weight (r, c) is field 32r + c: the closed forms of byte k holding the value k
    const Layer coded(d, memory);
    unsigned wrong = 0;
    for (unsigned r = 0; r < 16; ++r)
      for (unsigned c = 0; c < 32; ++c) {
        unsigned index = 0;
        if (field == kCodebookIndex4) {
          index = c % 2 == 0 ? c / 2 : r;
        } else {
          const unsigned fields[4] = {(c / 4) % 4, (2 * r + c / 16) % 4, (r / 2) % 4, r / 8};
          index = fields[c % 4];
        }
        wrong += coded.data().weights[size_t{r} * 32 + c] != codebook[index];
      }
    lines.push_back(result(wrong == 0, "codebook layout %u-bit block: %u of 512 weights from the wrong field",
                           d.index_bits(), wrong));
  }

  // depthwise, 4-bit: the 8 bytes of tap t hold 16t + k, so channel i takes i / 2 when even and t when odd
  LayerShape shape = layer(Opcode::kDepthwise, 3, 16, 16);
  Descriptor d = stimulus.build(shape);
  d.codebook = kCodebookIndex4;
  d.codebook_base = stimulus.allocate(kCodebookBytes, kCodebookAlign, 0, "codebook");
  int8_t codebook[kCodebookEntries];
  for (unsigned entry = 0; entry < kCodebookEntries; ++entry) codebook[entry] = static_cast<int8_t>(-7 * entry - 1);
  stimulus.poke(d.codebook_base, codebook, kCodebookBytes);
  std::vector<uint8_t> counting(d.weight_bytes());
  for (size_t at = 0; at < counting.size(); ++at) counting[at] = static_cast<uint8_t>(16 * (at / 8) + at % 8);
  stimulus.poke(d.wgt_base, counting.data(), counting.size());
  const Layer coded(d, memory);
  unsigned wrong = 0;
  for (unsigned t = 0; t < 9; ++t)
    for (unsigned i = 0; i < 16; ++i)
      wrong += coded.data().weights[size_t{t} * 16 + i] != codebook[i % 2 == 0 ? i / 2 : t];
  lines.push_back(result(wrong == 0, "codebook layout 4-bit depthwise: %u of 144 weights from the wrong field", wrong));
}

using Edit = std::function<void(DescriptorWords&)>;

Edit set_field(unsigned value) {
  return [value](DescriptorWords& w) { w[0] = (w[0] & ~(3u << kCodebookShift)) | (value << kCodebookShift); };
}
Edit set_bits(unsigned index, uint32_t bits) {
  return [index, bits](DescriptorWords& w) { w[index] |= bits; };
}
Edit set_word(unsigned index, uint32_t value) {
  return [index, value](DescriptorWords& w) { w[index] = value; };
}
Edit coded_at(unsigned value, uint64_t base) {
  return [value, base](DescriptorWords& w) {
    set_field(value)(w);
    w[30] = static_cast<uint32_t>(base);
    w[31] = static_cast<uint32_t>(base >> 32) & 0xff;
  };
}
Edit join(std::vector<Edit> edits) {
  return [edits](DescriptorWords& w) {
    for (const Edit& edit : edits) edit(w);
  };
}

struct ValidityCase {
  const char* name;
  const DescriptorWords* base;
  Edit edit;
  ErrorCode code;
};

void validity_cases(Random& random, Stimulus& stimulus, std::vector<std::string>& lines) {
  const DescriptorWords conv = encode(stimulus.build(layer(Opcode::kConv, 3, 20, 40)));
  const DescriptorWords depthwise = encode(stimulus.build(layer(Opcode::kDepthwise, 5, 24, 24)));
  const DescriptorWords matrix = encode(stimulus.build(matmul(16, 64, 40)));
  LayerShape deformable_shape = layer(Opcode::kDeformable, 3, 32, 32);
  deformable_shape.margin = 2;
  const DescriptorWords deformable = encode(stimulus.build(deformable_shape));
  const DescriptorWords attention = encode(stimulus.build_attention(AttentionShape{}));
  const DescriptorWords roi = encode(stimulus.build_roi(RoiShape{}));
  const uint64_t aligned = 0x12'3456'7890ull + 16 * random.below(1000);
  const uint32_t int4 = 1u << 4;

  const std::vector<ValidityCase> cases = {
      {"convolution, 4-bit", &conv, coded_at(1, aligned), kErrNone},
      {"convolution, 2-bit, base bit 39", &conv, coded_at(2, 0x80'0000'0000ull), kErrNone},
      {"depthwise, 4-bit", &depthwise, coded_at(1, aligned), kErrNone},
      {"deformable, 2-bit", &deformable, coded_at(2, aligned), kErrNone},
      {"matrix multiply, 4-bit", &matrix, coded_at(1, aligned), kErrNone},

      {"convolution, field 3", &conv, set_field(3), kErrCodebookField},
      {"convolution, field 3 with a base", &conv, coded_at(3, aligned + 8), kErrCodebookField},
      {"convolution, field 3 with INT4", &conv, join({set_field(3), set_bits(0, int4)}), kErrCodebookField},
      {"attention, field 3", &attention, set_field(3), kErrCodebookField},
      {"ROI, field 3", &roi, set_field(3), kErrCodebookField},

      {"convolution, 4-bit with INT4", &conv, join({coded_at(1, aligned), set_bits(0, int4)}), kErrCodebookWidth},
      {"convolution, 2-bit with INT4", &conv, join({coded_at(2, aligned), set_bits(0, int4)}), kErrCodebookWidth},
      {"depthwise, 4-bit with INT4", &depthwise, join({coded_at(1, aligned), set_bits(0, int4)}), kErrCodebookWidth},
      {"attention, 2-bit with INT4", &attention, join({coded_at(2, aligned), set_bits(0, int4)}), kErrCodebookWidth},

      {"attention, 4-bit", &attention, coded_at(1, aligned), kErrCodebookMode},
      {"attention, 2-bit", &attention, coded_at(2, aligned), kErrCodebookMode},
      {"ROI, 4-bit", &roi, coded_at(1, aligned), kErrCodebookMode},
      {"ROI, 2-bit", &roi, coded_at(2, aligned), kErrCodebookMode},
      {"attention, 4-bit, base off 8", &attention, coded_at(1, aligned + 8), kErrCodebookMode},

      {"convolution, 4-bit, base off 8", &conv, coded_at(1, aligned + 8), kErrCodebookAlign},
      {"matrix multiply, 2-bit, base off 1", &matrix, coded_at(2, aligned + 1), kErrCodebookAlign},
      {"deformable, 4-bit, base off 4", &deformable, coded_at(1, aligned + 4), kErrCodebookAlign},
      {"convolution, 2-bit, base off 4, weights off 16", &conv,
       join({coded_at(2, aligned + 4), set_word(18, conv[18] + 16)}), kErrCodebookAlign},

      {"convolution, 4-bit with ctrl bit 24", &conv, join({coded_at(1, aligned), set_bits(0, 1u << 24)}), kErrReserved},
      {"convolution, field 3 with ctrl bit 27", &conv, join({set_field(3), set_bits(0, 1u << 27)}), kErrReserved},
      {"convolution, 4-bit with word 31 bit 8", &conv, join({coded_at(1, aligned), set_bits(31, 1u << 8)}),
       kErrReserved},
      {"convolution, field 3 with word 31 bit 31", &conv, join({set_field(3), set_bits(31, 1u << 31)}), kErrReserved},
      {"attention, 4-bit with word 31 bit 8", &attention, join({coded_at(1, aligned), set_bits(31, 1u << 8)}),
       kErrReserved},
      {"convolution, plain with word 30 bit 4", &conv, set_word(30, 0x10), kErrReserved},
      {"convolution, plain with word 31 bit 0", &conv, set_word(31, 1), kErrReserved},
      {"opcode 6, field 3", &conv, join({set_field(3), [](DescriptorWords& w) { w[0] = (w[0] & ~0xfu) | 6; }}),
       kErrOpcode},

      {"convolution, 4-bit, kernel 0", &conv, join({coded_at(1, aligned), [](DescriptorWords& w) { w[1] &= ~7u; }}),
       kErrKernel},
      {"depthwise, 2-bit, out_c 16", &depthwise,
       join({coded_at(2, aligned), [](DescriptorWords& w) { w[3] = (w[3] & 0xfff) | (16u << 16); }}), kErrChannels},
      {"convolution, 4-bit, weights off 16", &conv, join({coded_at(1, aligned), set_word(18, conv[18] + 16)}),
       kErrAlign},

      // the shipped reserved-bit cases keep their result
      {"reserved: convolution with word 31 0x80000000", &conv, set_word(31, 0x80000000u), kErrReserved},
      {"reserved: ROI with word 30 nonzero", &roi, set_word(30, 0x40), kErrReserved},
      {"reserved: attention with word 31 1", &attention, set_word(31, 1), kErrReserved},
      {"reserved: convolution with ctrl bit 24", &conv, set_bits(0, 1u << 24), kErrReserved},
  };

  for (const DescriptorWords* base : {&conv, &depthwise, &matrix, &deformable, &attention, &roi})
    if (validate(*base) != kErrNone) {
      lines.push_back(result(false, "validity: a base layer is refused with %s", error_name(validate(*base))));
      return;
    }
  for (const ValidityCase& item : cases) {
    DescriptorWords words = *item.base;
    item.edit(words);
    const ErrorCode code = validate(words);
    lines.push_back(result(code == item.code, "validity %s: %s, expected %s", item.name, error_name(code),
                           error_name(item.code)));
  }

  // the codebook is read for opcodes 0 to 3 with field 1 or 2, valid or not
  struct FetchCase {
    const char* name;
    const DescriptorWords* base;
    Edit edit;
    bool read;
  };
  const std::vector<FetchCase> fetches = {
      {"convolution, 4-bit", &conv, coded_at(1, aligned), true},
      {"matrix multiply, 2-bit", &matrix, coded_at(2, aligned), true},
      {"depthwise, 4-bit with INT4", &depthwise, join({coded_at(1, aligned), set_bits(0, int4)}), true},
      {"convolution, 2-bit, base off 8", &conv, coded_at(2, aligned + 8), true},
      {"convolution, plain", &conv, coded_at(0, 0), false},
      {"convolution, field 3", &conv, coded_at(3, aligned), false},
      {"attention, 4-bit", &attention, coded_at(1, aligned), false},
      {"ROI, 2-bit", &roi, coded_at(2, aligned), false},
      {"opcode 6, 4-bit", &conv, join({coded_at(1, aligned), [](DescriptorWords& w) { w[0] = (w[0] & ~0xfu) | 6; }}),
       false},
  };
  for (const FetchCase& item : fetches) {
    DescriptorWords words = *item.base;
    item.edit(words);
    lines.push_back(result(fetches_codebook(words) == item.read, "codebook read for %s: %s", item.name,
                           fetches_codebook(words) ? "read" : "not read"));
  }
  DescriptorWords words = conv;
  coded_at(2, aligned + 8)(words);
  lines.push_back(result(codebook_address(words) == aligned, "codebook read address of a base off 8: 0x%010llx",
                         static_cast<unsigned long long>(codebook_address(words))));
}

struct RingOutcome {
  unsigned code;
  unsigned index;
  unsigned roi;
  unsigned head;
};

// the model on a copy of memory, a ring of these descriptors and read errors on these ranges
RingOutcome run_ring(const Memory& memory, const std::vector<DescriptorWords>& ring,
                     const std::vector<ByteRange>& errors, bool optional_reads_taken = false) {
  Memory image = memory;
  constexpr uint64_t kRingBase = 0xf0'0000'0000ull;
  for (size_t index = 0; index < ring.size(); ++index)
    for (unsigned word = 0; word < kDescriptorWords; ++word)
      image.write32(kRingBase + kDescriptorBytes * index + 4 * word, ring[index][word]);
  Model model(image);
  model.reset();
  model.set_optional_reads_taken(optional_reads_taken);
  model.write(reg::kRingBaseLo, static_cast<uint32_t>(kRingBase));
  model.write(reg::kRingBaseHi, static_cast<uint32_t>(kRingBase >> 32));
  model.write(reg::kRingSize, 3);
  for (const ByteRange& range : errors) model.add_error_range(range.low, range.high, true, false);
  model.write(reg::kCtrl, reg::kCtrlEnable);
  model.write(reg::kRingTail, static_cast<uint32_t>(ring.size()));
  return {model.read(reg::kErrCode), model.read(reg::kErrIndex), model.read(reg::kErrRoi), model.head()};
}

std::string describe(const RingOutcome& outcome) {
  char text[80];
  std::snprintf(text, sizeof text, "%s at %u, ROI %u, head %u", error_name(outcome.code), outcome.index, outcome.roi,
                outcome.head);
  return text;
}

void model_cases(Random& random, Memory& memory, Stimulus& stimulus, std::vector<std::string>& lines) {
  auto check = [&](const char* name, const RingOutcome& outcome, unsigned code, unsigned index, unsigned roi,
                   unsigned head) {
    const bool pass = outcome.code == code && outcome.index == index && outcome.roi == roi && outcome.head == head;
    lines.push_back(result(pass, "model %s: %s", name, describe(outcome).c_str()));
  };

  CodedWeights coded;
  const Descriptor d = make_coded(random, stimulus, stimulus.build(layer(Opcode::kConv, 3, 20, 40)), kCodebookIndex4,
                                  false, &coded);
  const DescriptorWords words = encode(d);
  const ByteRange codebook{d.codebook_base + 3, d.codebook_base + 4};
  check("codebook layer", run_ring(memory, {words, words}, {}), kErrNone, 0, 0, 2);
  check("AXI error on the codebook read", run_ring(memory, {words}, {codebook}), kErrAxiRead, 0, 0, 0);

  // read before the check, so the AXI error is recorded and not the width error
  DescriptorWords invalid = words;
  invalid[0] |= 1u << 4;
  check("AXI error on the codebook of an invalid layer", run_ring(memory, {invalid}, {codebook}), kErrAxiRead, 0, 0, 0);

  DescriptorWords field3 = words;
  field3[0] |= 3u << kCodebookShift;
  check("field 3 with an error at its base", run_ring(memory, {field3}, {codebook}), kErrCodebookField, 0, 0, 0);

  // the compressed weights end before the INT8 size, and nothing past them is read
  const ByteRange beyond{d.wgt_base + d.weight_bytes(), d.wgt_base + d.weight_bytes() + 16};
  check("error past the compressed weights", run_ring(memory, {words}, {beyond}), kErrNone, 0, 0, 1);
  const ByteRange last{d.wgt_base + d.weight_bytes() - 1, d.wgt_base + d.weight_bytes()};
  check("error on the last weight byte", run_ring(memory, {words}, {last}), kErrAxiRead, 0, 0, 0);

  // a failing ROI record, with an error on the read of a record after it that the block did not
  // make, or made and had answered before the record error
  RoiShape shape;
  shape.rois = 5;
  const Descriptor roi = stimulus.build_roi(shape);
  for (unsigned failing : {0u, 2u}) {
    RoiRecordWords record_words;
    for (unsigned word = 0; word < kRoiRecordWords; ++word)
      record_words[word] = memory.read32(roi.record_address(failing) + 4 * word);
    const RoiRecord good = decode_record(record_words);
    RoiRecord broken = good;
    broken.width_bins = roi.out_w + 1;
    stimulus.set_roi_record(roi, failing, broken);
    char name[100];
    std::snprintf(name, sizeof name, "record error at ROI %u", failing);
    check(name, run_ring(memory, {encode(roi)}, {}), kErrRoiRecord, 0, failing, 0);
    for (unsigned later : {1u, 2u}) {
      const ByteRange record{roi.record_address(failing + later) + 8, roi.record_address(failing + later) + 12};
      std::snprintf(name, sizeof name, "record error at ROI %u, error on record %u not read", failing, failing + later);
      check(name, run_ring(memory, {encode(roi)}, {record}), kErrRoiRecord, 0, failing, 0);
      std::snprintf(name, sizeof name, "record error at ROI %u, error on record %u read", failing, failing + later);
      check(name, run_ring(memory, {encode(roi)}, {record}, true), kErrAxiRead, 0, 0, 0);
    }
    const ByteRange beyond{roi.record_address(failing + 3), roi.record_address(failing + 3) + 4};
    std::snprintf(name, sizeof name, "record error at ROI %u, error on record %u", failing, failing + 3);
    check(name, run_ring(memory, {encode(roi)}, {beyond}, true), kErrRoiRecord, 0, failing, 0);
    stimulus.set_roi_record(roi, failing, good);
  }
}

}  // namespace

std::vector<std::string> codebook_checks(Random& random, Memory& memory, Stimulus& stimulus) {
  std::vector<std::string> lines;
  for (unsigned field : {kCodebookIndex4, kCodebookIndex2}) {
    decode_case(random, memory, stimulus, "convolution 3x3 20 to 40", layer(Opcode::kConv, 3, 20, 40), field, lines);
    LayerShape strided = layer(Opcode::kConv, 5, 33, 7);
    strided.kernel_w = 3;
    strided.stride_h = strided.stride_w = 2;
    strided.dil_h = 2;
    strided.pad_value = -9;
    decode_case(random, memory, stimulus, "convolution 5x3 stride 2 33 to 7", strided, field, lines);
    decode_case(random, memory, stimulus, "convolution 1x1 64 to 64", layer(Opcode::kConv, 1, 64, 64), field, lines);
    LayerShape offsets = layer(Opcode::kConv, 3, 16, 54);
    offsets.groups_log2 = 1;
    offsets.out_offsets = true;
    decode_case(random, memory, stimulus, "convolution with offset output", offsets, field, lines);
    decode_case(random, memory, stimulus, "depthwise 3x3 40", layer(Opcode::kDepthwise, 3, 40, 40), field, lines);
    decode_case(random, memory, stimulus, "depthwise 5x5 16", layer(Opcode::kDepthwise, 5, 16, 16), field, lines);
    LayerShape fused = layer(Opcode::kDeformable, 3, 32, 40);
    fused.groups_log2 = 1;
    fused.mask_en = true;
    fused.margin = 3;
    decode_case(random, memory, stimulus, "deformable with fused offsets", fused, field, lines);
    LayerShape from_memory = layer(Opcode::kDeformable, 3, 16, 24);
    from_memory.offset_src_mem = true;
    from_memory.margin = 3;
    decode_case(random, memory, stimulus, "deformable with memory offsets", from_memory, field, lines);
    decode_case(random, memory, stimulus, "matrix multiply 16 x 512 to 70", matmul(16, 512, 70), field, lines);
  }
  layout_cases(memory, stimulus, lines);
  validity_cases(random, stimulus, lines);
  model_cases(random, memory, stimulus, lines);
  return lines;
}

bool dump_codebook_layers(Random& random, Memory& memory, Stimulus& stimulus, const std::string& folder,
                          unsigned* count) {
  bool good = true;
  *count = 0;
  for (unsigned field : {kCodebookIndex4, kCodebookIndex2}) {
    const std::string bits = field == kCodebookIndex4 ? "4" : "2";
    LayerShape wide = layer(Opcode::kConv, 3, 40, 35);
    wide.pad_value = -3;
    wide.stride_w = 2;
    LayerShape dilated = layer(Opcode::kConv, 5, 24, 48);
    dilated.kernel_w = 3;
    dilated.dil_h = dilated.dil_w = 2;
    dilated.in_w = 13;
    dilated.in_h = 11;
    unsigned index = 0;
    for (const LayerShape& shape : {wide, dilated}) {
      CodedWeights coded;
      const Descriptor d = make_coded(random, stimulus, stimulus.build(shape), field, false, &coded);
      Layer layer(d, memory);
      layer.execute(memory);
      good &= layer.dump(folder + "/conv_codebook" + bits + "_" + std::to_string(index++) + "_");
      ++*count;
    }

    // one scale and no bias, as QLinearMatMul has
    index = 0;
    for (const auto& dims : {std::array<unsigned, 3>{16, 512, 64}, std::array<unsigned, 3>{7, 100, 33}}) {
      const Descriptor plain = stimulus.build(matmul(dims[0], dims[1], dims[2]));
      CodedWeights coded;
      const Descriptor d = make_coded(random, stimulus, plain, field, false, &coded);
      const double rms = 74.0 * 74.0 * __builtin_sqrt(double(dims[1]));
      const unsigned shift = 24;
      const uint16_t multiplier = static_cast<uint16_t>(40.0 / rms * (1 << shift));
      stimulus.uniform_parameters(d.par_base, d.out_c, 0, multiplier, shift);
      Layer layer(d, memory);
      layer.execute(memory);
      good &= layer.dump(folder + "/matmul_codebook" + bits + "_" + std::to_string(index++) + "_");
      ++*count;
    }
  }
  return good;
}

}  // namespace kb
