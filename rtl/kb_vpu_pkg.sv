package kb_vpu_pkg;
  import kb_pkg::PixelW;
  import kb_pkg::AccW;

  // offset and mask records
  localparam int unsigned RecordChannels = 27;
  localparam int unsigned OffsetChannels = 18;
  localparam int unsigned RecordBytes = 48;
  localparam int unsigned WordBytes = 16;
  localparam int unsigned WordsPerRecord = RecordBytes / WordBytes;
  localparam int unsigned LaneCount = 16;
  localparam int unsigned LaneW = 16;
  localparam int unsigned StrobeBytes = 4;
  localparam int unsigned StrobesPerWord = WordBytes / StrobeBytes;

  // The packer holds three words, because one channel group of 16 lanes writes at most 35
  // bytes and can leave a partly filled word behind.
  localparam int unsigned PackWords = 3;
  localparam int unsigned PackBytes = PackWords * WordBytes;
  localparam int unsigned PackStrobes = PackWords * StrobesPerWord;
  localparam int unsigned OffsetW = $clog2(PackBytes);

  // A store run that starts inside a word (the second POST of four offset groups starts at
  // byte 116) is shifted by 12 bytes, so that its first byte opens a store element.
  localparam int unsigned ShiftedSkew = 12;

  // phase index {shifted, offset_groups_log2, channel group}
  localparam int unsigned ChannelGroupW = 3;
  localparam int unsigned PhaseW = 1 + 2 + ChannelGroupW;
  localparam int unsigned PhaseCount = 1 << PhaseW;
  localparam int unsigned PlaceW = 1 + ChannelGroupW;
  localparam int unsigned PlaceCount = 1 << PlaceW;

  typedef struct packed {
    logic [1:0]             words;
    logic                   tail;
    logic [1:0]             record;
    logic [1:0]             part;
    logic [LaneCount-1:0]   used;
    logic [LaneCount-1:0]   mask;
    logic [PackStrobes-1:0] strobe;
  } kb_vpu_phase_t;

  typedef logic [PlaceCount-1:0][LaneCount-1:0][OffsetW-1:0] kb_vpu_offsets_t;

  // table functions below run at elaboration only, for the localparams
  // verilator coverage_off

  // first byte of output channel k in its pixel's records
  function automatic int channel_byte(input int k);
    int j;
    j = k % RecordChannels;
    return RecordBytes * (k / RecordChannels) + ((j < OffsetChannels) ? 2 * j : j + OffsetChannels);
  endfunction

  // one past the last byte of channel k, with the three zero bytes after the last mask
  function automatic int channel_end(input int k);
    int j;
    j = k % RecordChannels;
    if (j < OffsetChannels) begin
      return channel_byte(k) + 2;
    end
    if (j == RecordChannels - 1) begin
      return RecordBytes * (k / RecordChannels + 1);
    end
    return channel_byte(k) + 1;
  endfunction

  function automatic kb_vpu_phase_t phase_entry(input int index);
    kb_vpu_phase_t entry;
    int shifted;
    int group;
    int channels;
    int first_channel;
    int last_channel;
    int skew;
    int first;
    int stop;
    int base;
    int word;
    int lane_first;
    int lane_stop;
    entry = '0;
    shifted = index >> (PhaseW - 1);
    group = index % (1 << ChannelGroupW);
    channels = RecordChannels << ((index >> ChannelGroupW) % 4);
    first_channel = LaneCount * group;
    if (first_channel >= channels) begin
      return entry;
    end
    last_channel = first_channel + LaneCount - 1;
    if (last_channel > channels - 1) begin
      last_channel = channels - 1;
    end
    skew = (shifted != 0) ? ShiftedSkew : 0;
    first = channel_byte(first_channel) + skew;
    stop = channel_end(last_channel) + skew;
    base = WordBytes * (first / WordBytes);
    word = channel_byte(first_channel) / WordBytes;
    entry.words = 2'(stop / WordBytes - first / WordBytes);
    entry.tail = (stop % WordBytes) != 0;
    entry.record = 2'(word / WordsPerRecord);
    entry.part = 2'(word % WordsPerRecord);
    for (int l = 0; l < LaneCount; l++) begin
      entry.used[l] = (first_channel + l) < channels;
      entry.mask[l] = ((first_channel + l) % RecordChannels) >= OffsetChannels;
    end
    for (int s = 0; s < PackStrobes; s++) begin
      lane_first = base + StrobeBytes * s;
      lane_stop = lane_first + StrobeBytes;
      entry.strobe[s] = (lane_stop > first) && (lane_first < stop);
    end
    return entry;
  endfunction

  function automatic logic [PhaseCount-1:0][$bits(kb_vpu_phase_t)-1:0] phase_table();
    logic [PhaseCount-1:0][$bits(kb_vpu_phase_t)-1:0] table_bits;
    for (int p = 0; p < PhaseCount; p++) begin
      table_bits[p] = phase_entry(p);
    end
    return table_bits;
  endfunction

  // Byte of the packer window that each lane's value starts at. Only lanes of dropped
  // channels can reach past the window. They are clamped to keep the index in range and
  // are masked where the lanes are placed.
  function automatic kb_vpu_offsets_t lane_offsets();
    kb_vpu_offsets_t offsets;
    int skew;
    int first;
    int offset;
    for (int p = 0; p < PlaceCount; p++) begin
      skew  = ((p >> ChannelGroupW) != 0) ? ShiftedSkew : 0;
      first = channel_byte(LaneCount * (p % (1 << ChannelGroupW))) + skew;
      for (int l = 0; l < LaneCount; l++) begin
        offset = channel_byte(LaneCount * (p % (1 << ChannelGroupW)) + l) + skew -
            WordBytes * (first / WordBytes);
        offsets[p][l] = OffsetW'((offset > PackBytes - 2) ? PackBytes - 2 : offset);
      end
    end
    return offsets;
  endfunction

  // verilator coverage_on

  localparam logic [PhaseCount-1:0][$bits(kb_vpu_phase_t)-1:0] PhaseTable = phase_table();
  localparam kb_vpu_offsets_t LaneOffsets = lane_offsets();

  function automatic kb_vpu_phase_t kb_vpu_phase(input logic [PhaseW-1:0] phase);
    return kb_vpu_phase_t'(PhaseTable[phase]);
  endfunction

  // packer input beside the lane values
  typedef struct packed {
    logic              offsets;
    logic              to_store;
    logic              pixel_first;
    logic              group_last;
    logic              post_last;
    logic              o_last;
    logic [PhaseW-1:0] phase;
    logic [PixelW-1:0] pixel;
  } kb_vpu_pack_t;

  // requantization multiply, signed accumulator value by unsigned multiplier
  localparam int unsigned MultW = 16;
  localparam int unsigned ProductW = AccW + MultW;
  localparam int unsigned ProductRows = MultW + 1;

  // Each partial-product row holds the value with its sign bit inverted, which reads it as
  // unsigned plus 2^31. The offsets of the sixteen rows are taken back by one constant row.
  localparam logic [ProductW-1:0] ProductCorrection = -(ProductW'((1 << MultW) - 1) << (AccW - 1));

  typedef struct packed {
    logic [ProductW-1:0] sum;
    logic [ProductW-1:0] carry;
  } kb_vpu_product_t;

  function automatic int unsigned product_rows_at(input int unsigned level);
    int unsigned count;
    count = ProductRows;
    for (int unsigned l = 0; l < level; l++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  // runs at elaboration only, for ProductLevels
  // verilator coverage_off
  function automatic int unsigned product_levels();
    int unsigned levels;
    levels = 0;
    while (product_rows_at(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction
  // verilator coverage_on

  localparam int unsigned ProductLevels = product_levels();

  // partial products and a carry-save tree of 3:2 rows
  function automatic kb_vpu_product_t kb_vpu_multiply(input logic [AccW-1:0] value,
                                                      input logic [MultW-1:0] mult);
    logic            [ProductW-1:0] level   [ProductLevels+1][ProductRows];
    logic            [    AccW-1:0] row;
    logic            [ProductW-1:0] a;
    logic            [ProductW-1:0] b;
    logic            [ProductW-1:0] c;
    kb_vpu_product_t                product;
    for (int l = 0; l <= ProductLevels; l++) begin
      for (int i = 0; i < ProductRows; i++) begin
        level[l][i] = '0;
      end
    end

    for (int j = 0; j < MultW; j++) begin
      row = value & {AccW{mult[j]}};
      level[0][j] = ProductW'({!row[AccW-1], row[AccW-2:0]}) << j;
    end
    level[0][ProductRows-1] = ProductCorrection;

    for (int l = 0; l < ProductLevels; l++) begin
      for (int k = 0; k < product_rows_at(l) / 3; k++) begin
        a = level[l][3*k];
        b = level[l][3*k+1];
        c = level[l][3*k+2];
        level[l+1][2*k] = a ^ b ^ c;
        level[l+1][2*k+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end
      for (int i = 0; i < product_rows_at(l) % 3; i++) begin
        level[l+1][2*(product_rows_at(l)/3)+i] = level[l][3*(product_rows_at(l)/3)+i];
      end
    end

    product.sum   = level[ProductLevels][0];
    product.carry = level[ProductLevels][1];
    return product;
  endfunction

endpackage
