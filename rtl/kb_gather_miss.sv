module kb_gather_miss
  import kb_pkg::*;
  import kb_gather_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         cmd_all_clear_i,
    input  logic                                         cmd_all_abort_i,
    input  logic                                         agen_gather_sample_valid_i,
    input  kb_sample_t                                   agen_gather_sample_i,
    input  kb_gather_line_t                              agen_gather_line_i,
    output logic                                         agen_gather_sample_ready_o,
    output logic                                         miss_queue_sample_valid_o,
    output kb_sample_t                                   miss_queue_sample_o,
    input  logic                                         miss_queue_sample_ready_i,
    input  logic                                         queue_miss_head_hit_i,
    input  logic            [   SlotW-1:0]               queue_miss_head_slot_i,
    output logic                                         miss_queue_head_ready_o,
    input  logic                                         queue_miss_pop_i,
    output logic            [         3:0][ActWordW-1:0] miss_gather_rd_data_o,
    output logic                                         gather_dma_line_valid_o,
    output logic            [AxiAddrW-1:0]               gather_dma_line_addr_o,
    output logic                                         gather_dma_line_beats_o,
    output logic            [LineTagW-1:0]               gather_dma_line_tag_o,
    input  logic                                         gather_dma_line_ready_i,
    input  logic                                         dma_gather_line_valid_i,
    input  logic            [LineTagW-1:0]               dma_gather_line_tag_i,
    input  logic                                         dma_gather_line_beat_i,
    input  logic            [ActWordW-1:0]               dma_gather_line_data_i
);

  localparam int unsigned ColumnRow = CoordW + GroupW;
  localparam int unsigned BaseRow = ColumnRow + 1;
  localparam int unsigned ProductRows = BaseRow + 1;
  localparam int unsigned FirstPixelRow = 2;
  localparam int unsigned Rows = 2;
  localparam logic [LinePixels-1:0] ExtentSecond = 2'b10;
  localparam logic [LinePixels-1:0] ExtentBoth = 2'b11;
  localparam logic [UserW-1:0] UserOne = UserW'(1);
  localparam int unsigned LineFlopBits = PoolEntries * ActWordW / 2;

  typedef struct packed {
    kb_sample_t sample;
    logic                            y0_odd;
    logic [Rows-1:0]                 need_row;
    logic [Rows-1:0][LinePixels-1:0] extent_row;
    logic [LineAddrW-1:0]            address_sum;
    logic [LineAddrW-1:0]            address_carry;
    logic [LineAddrW-1:0]            row_stride;
  } product_t;

  typedef struct packed {
    logic [LineAddrW-1:0] sum;
    logic [LineAddrW-1:0] carry;
  } redundant_t;

  typedef struct packed {
    kb_sample_t sample;
    logic                         y0_odd;
    logic [LinePools-1:0]         need;
    kb_line_key_t [LinePools-1:0] key;
  } lookup_t;

  typedef struct packed {
    lookup_t                          line;
    logic [LinePools-1:0]             matched;
    logic [LinePools-1:0][EntryW-1:0] match;
  } alloc_t;

  function automatic redundant_t compress(logic [LineAddrW-1:0] a, logic [LineAddrW-1:0] b,
                                          logic [LineAddrW-1:0] c);
    redundant_t result;
    result.sum   = a ^ b ^ c;
    result.carry = LineAddrW'(((a & b) | (a & c) | (b & c)) << 1);
    return result;
  endfunction

  // 25 rows to two in seven levels of 3:2 compressors, modulo 2^LineAddrW like the address
  function automatic redundant_t reduce_rows(logic [ProductRows-1:0][LineAddrW-1:0] rows);
    logic       [LineAddrW-1:0] level_1[17];
    logic       [LineAddrW-1:0] level_2[12];
    logic       [LineAddrW-1:0] level_3[ 8];
    logic       [LineAddrW-1:0] level_4[ 6];
    logic       [LineAddrW-1:0] level_5[ 4];
    redundant_t                 step;
    for (int j = 0; j < 8; j++) begin
      step = compress(rows[3*j], rows[3*j+1], rows[3*j+2]);
      level_1[2*j] = step.sum;
      level_1[2*j+1] = step.carry;
    end
    level_1[16] = rows[24];
    for (int j = 0; j < 5; j++) begin
      step = compress(level_1[3*j], level_1[3*j+1], level_1[3*j+2]);
      level_2[2*j] = step.sum;
      level_2[2*j+1] = step.carry;
    end
    level_2[10] = level_1[15];
    level_2[11] = level_1[16];
    for (int j = 0; j < 4; j++) begin
      step = compress(level_2[3*j], level_2[3*j+1], level_2[3*j+2]);
      level_3[2*j] = step.sum;
      level_3[2*j+1] = step.carry;
    end
    for (int j = 0; j < 2; j++) begin
      step = compress(level_3[3*j], level_3[3*j+1], level_3[3*j+2]);
      level_4[2*j] = step.sum;
      level_4[2*j+1] = step.carry;
    end
    level_4[4] = level_3[6];
    level_4[5] = level_3[7];
    for (int j = 0; j < 2; j++) begin
      step = compress(level_4[3*j], level_4[3*j+1], level_4[3*j+2]);
      level_5[2*j] = step.sum;
      level_5[2*j+1] = step.carry;
    end
    step = compress(level_5[0], level_5[1], level_5[2]);
    return compress(step.sum, step.carry, level_5[3]);
  endfunction

  // pipeline registers
  logic                                                             valid_q1;
  product_t                                                         product_q1;
  product_t                                                         product_d1;
  logic                                                             valid_q2;
  lookup_t                                                          lookup_q2;
  lookup_t                                                          lookup_d2;
  logic                                                             valid_q3;
  alloc_t                                                           alloc_q3;
  alloc_t                                                           alloc_d3;
  logic                                                             free_q1;
  logic                                                             free_q2;
  logic                                                             free_q3;
  logic          [ProductRows-1:0][  LineAddrW-1:0]                 term_d1;
  redundant_t                                                       address_d1;
  logic          [  LineAddrW-1:0]                                  addr_row_d2        [Rows];

  // line table
  kb_line_key_t  [  LinePools-1:0][PoolEntries-1:0]                 key_q;
  logic          [  LinePools-1:0][PoolEntries-1:0][     UserW-1:0] users_q;
  logic          [  LinePools-1:0][PoolEntries-1:0][LinePixels-1:0] arrived_q;
  logic          [  LinePools-1:0][PoolEntries-1:0]                 live;
  logic          [  LinePools-1:0][PoolEntries-1:0]                 held;
  logic          [  LinePools-1:0][PoolEntries-1:0]                 key_match;
  logic          [  LinePools-1:0]                                  lookup_any;
  logic          [  LinePools-1:0][     EntryW-1:0]                 lookup_index;
  logic          [  LinePools-1:0]                                  bypass;

  // allocation
  logic                                                             alloc_miss;
  logic          [  LinePools-1:0]                                  entry_live;
  logic          [  LinePools-1:0]                                  new_line;
  logic          [  LinePools-1:0]                                  free_entry_any;
  logic          [  LinePools-1:0][     EntryW-1:0]                 free_entry;
  logic                                                             free_slot_any;
  logic          [      SlotW-1:0]                                  free_slot;
  logic                                                             resources_ok;
  logic                                                             alloc_fire;
  logic          [  LinePools-1:0]                                  line_alloc;
  logic          [  LinePools-1:0]                                  line_merge;
  kb_miss_slot_t                                                    slot_new;

  // slots and release
  logic          [  MissSlots-1:0]                                  slot_valid_q;
  kb_miss_slot_t [  MissSlots-1:0]                                  slot_q;
  kb_miss_slot_t                                                    head_slot;
  logic          [  MissSlots-1:0][  LinePools-1:0]                 slot_line_ok_q;
  logic          [  LinePools-1:0]                                  slot_line_ok_new;
  logic                                                             release_miss;
  logic          [  LinePools-1:0]                                  line_release;
  logic          [  LinePools-1:0]                                  line_read_q;
  logic          [  LinePools-1:0][     EntryW-1:0]                 line_read_entry_q;
  logic                                                             line_read_y0_odd_q;
  logic                                                             read_y0_odd_q;

  // line arrivals
  logic          [  LinePools-1:0]                                  beat_pool;
  logic          [     EntryW-1:0]                                  beat_entry;
  logic                                                             beat_pixel;
  logic          [  LinePools-1:0][PoolEntries-1:0][LinePixels-1:0] done_by_beat;
  logic          [  LinePools-1:0]                                  beat_done;

  // line RAM, one bank per pool and pixel
  logic          [  LinePools-1:0][ LinePixels-1:0][  ActWordW-1:0] bank_rd_data;

  // line requests
  logic          [  LinePools-1:0]                                  request_valid;
  logic          [  LinePools-1:0]                                  request_pop;
  logic          [  LinePools-1:0][     EntryW-1:0]                 request_entry;
  logic          [  LinePools-1:0][       EntryW:0]                 request_count;
  logic          [  LinePools-1:0]                                  request_space;
  logic                                                             request_load;
  logic                                                             request_pick;
  logic                                                             request_any;
  logic                                                             request_rr_q;
  logic                                                             request_valid_q;
  logic                                                             pick_valid_q;
  logic          [   LineTagW-1:0]                                  pick_tag_q;
  logic                                                             pick_load;
  logic                                                             pick_move;
  logic          [   LineTagW-1:0]                                  request_tag_q;
  logic          [  LineAddrW-1:0]                                  request_addr_q;
  logic                                                             request_beats_q;
  kb_line_key_t                                                     request_key;

  // product stage: base + x0 + y0 x row stride + group x group stride in carry-save form
  // The multiplies end without a carry-propagate add, which the address stage does anyway.
  // The sign row of y0 adds the complement of its stride, and its +1 sits in bit 0 of
  // row 1, which is free. A line whose pixel x0 lies left of the image is read from x0 + 1,
  // and that +1 sits in bit 0 of row 2, so the key names the first pixel read and the line
  // request needs no add.
  always_comb begin
    term_d1 = '0;
    for (int i = 0; i < CoordW - 1; i++) begin
      term_d1[i] = agen_gather_line_i.y0[i] ? LineAddrW'(agen_gather_line_i.row_stride) << i : '0;
    end
    term_d1[CoordW-1] = agen_gather_line_i.y0[CoordW-1] ?
        ~(LineAddrW'(agen_gather_line_i.row_stride) << (CoordW - 1)) : '0;
    term_d1[1][0] = agen_gather_line_i.y0[CoordW-1];
    for (int j = 0; j < GroupW; j++) begin
      term_d1[CoordW+j] = agen_gather_line_i.group[j] ?
          LineAddrW'(agen_gather_line_i.group_stride) << j : '0;
    end
    term_d1[ColumnRow] = {
      {(LineAddrW - CoordW) {agen_gather_line_i.x0[CoordW-1]}}, agen_gather_line_i.x0
    };
    term_d1[BaseRow] = agen_gather_line_i.in_base;
    term_d1[FirstPixelRow][0] = (agen_gather_line_i.in_image[1:0] == ExtentSecond)
        || (agen_gather_line_i.in_image[3:2] == ExtentSecond);
  end

  assign address_d1 = reduce_rows(term_d1);

  always_comb begin
    logic miss;
    miss = !agen_gather_sample_i.hit;
    product_d1.sample = agen_gather_sample_i;
    product_d1.y0_odd = agen_gather_line_i.y0[0];
    product_d1.need_row[0] = miss && (|agen_gather_sample_i.corner_valid[1:0]);
    product_d1.need_row[1] = miss && (|agen_gather_sample_i.corner_valid[3:2]);
    product_d1.extent_row[0] = agen_gather_line_i.in_image[1:0];
    product_d1.extent_row[1] = agen_gather_line_i.in_image[3:2];
    product_d1.address_sum = address_d1.sum;
    product_d1.address_carry = address_d1.carry;
    product_d1.row_stride = LineAddrW'(agen_gather_line_i.row_stride);
  end

  assign free_q1 = !valid_q1 || free_q2;
  assign agen_gather_sample_ready_o = free_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
    end else if (cmd_all_clear_i) begin
      valid_q1 <= 1'b0;
    end else if (free_q1) begin
      valid_q1 <= agen_gather_sample_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (free_q1 && agen_gather_sample_valid_i) begin
      product_q1 <= product_d1;
    end
  end

  // address stage: row y0 and row y0 + 1, sorted into the even and odd pool
  assign addr_row_d2[0] = product_q1.address_sum + product_q1.address_carry;
  assign addr_row_d2[1] = product_q1.address_sum + product_q1.address_carry + product_q1.row_stride;

  always_comb begin
    lookup_d2.sample = product_q1.sample;
    lookup_d2.y0_odd = product_q1.y0_odd;
    for (int p = 0; p < LinePools; p++) begin
      if (product_q1.y0_odd == p[0]) begin
        lookup_d2.need[p] = product_q1.need_row[0];
        lookup_d2.key[p].addr = addr_row_d2[0];
        lookup_d2.key[p].extent = product_q1.extent_row[0];
      end else begin
        lookup_d2.need[p] = product_q1.need_row[1];
        lookup_d2.key[p].addr = addr_row_d2[1];
        lookup_d2.key[p].extent = product_q1.extent_row[1];
      end
    end
  end

  assign free_q2 = !valid_q2 || free_q3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q2 <= 1'b0;
    end else if (cmd_all_clear_i) begin
      valid_q2 <= 1'b0;
    end else if (free_q2) begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (free_q2 && valid_q1) begin
      lookup_q2 <= lookup_d2;
    end
  end

  // lookup stage: compare with every entry in use, or take the entry allocated this cycle
  always_comb begin
    for (int p = 0; p < LinePools; p++) begin
      for (int i = 0; i < PoolEntries; i++) begin
        live[p][i] = (users_q[p][i] != '0);
        held[p][i] = &(arrived_q[p][i] | ~key_q[p][i].extent);
        key_match[p][i] = live[p][i] && (key_q[p][i] == lookup_q2.key[p]);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < LinePools; p++) begin
      lookup_any[p]   = |key_match[p];
      lookup_index[p] = '0;
      for (int i = 0; i < PoolEntries; i++) begin
        lookup_index[p] = lookup_index[p] | (key_match[p][i] ? EntryW'(i) : '0);
      end
      bypass[p] = line_alloc[p] && (alloc_q3.line.key[p] == lookup_q2.key[p]);
    end
  end

  always_comb begin
    alloc_d3.line = lookup_q2;
    for (int p = 0; p < LinePools; p++) begin
      alloc_d3.matched[p] = bypass[p] || lookup_any[p];
      alloc_d3.match[p]   = bypass[p] ? free_entry[p] : lookup_index[p];
    end
  end

  assign free_q3 = !valid_q3 || alloc_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q3 <= 1'b0;
    end else if (cmd_all_clear_i) begin
      valid_q3 <= 1'b0;
    end else if (free_q3) begin
      valid_q3 <= valid_q2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (free_q3 && valid_q2) begin
      alloc_q3 <= alloc_d3;
    end
  end

  // allocation stage: merge onto a live entry, or allocate one, and take a slot
  always_comb begin
    free_entry_any = '0;
    free_entry = '0;
    for (int p = 0; p < LinePools; p++) begin
      for (int i = PoolEntries - 1; i >= 0; i--) begin
        if (!live[p][i]) begin
          free_entry_any[p] = 1'b1;
          free_entry[p] = EntryW'(i);
        end
      end
    end
  end

  always_comb begin
    free_slot_any = 1'b0;
    free_slot = '0;
    for (int s = MissSlots - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) begin
        free_slot_any = 1'b1;
        free_slot = SlotW'(s);
      end
    end
  end

  // A registered match whose entry has been freed since the lookup is dropped, and the line
  // is allocated again, because the entry may be handed to another line in this cycle.
  assign alloc_miss = !alloc_q3.line.sample.hit;

  always_comb begin
    for (int p = 0; p < LinePools; p++) begin
      entry_live[p] = alloc_q3.matched[p] && live[p][alloc_q3.match[p]];
      new_line[p]   = alloc_q3.line.need[p] && !entry_live[p];
    end
  end

  // A miss waits here while the block drains after an abort or an error, so no slot or line
  // is allocated and no read is queued for the DMA.
  assign resources_ok = !alloc_miss || (!cmd_all_abort_i && free_slot_any
      && (!new_line[0] || free_entry_any[0]) && (!new_line[1] || free_entry_any[1]));
  assign miss_queue_sample_valid_o = valid_q3 && resources_ok;
  assign alloc_fire = miss_queue_sample_valid_o && miss_queue_sample_ready_i;

  always_comb begin
    for (int p = 0; p < LinePools; p++) begin
      line_alloc[p] = alloc_fire && alloc_miss && new_line[p];
      line_merge[p] = alloc_fire && alloc_miss && alloc_q3.line.need[p] && entry_live[p];
      slot_new.entry[p] = new_line[p] ? free_entry[p] : alloc_q3.match[p];
    end
    slot_new.need   = alloc_q3.line.need;
    slot_new.y0_odd = alloc_q3.line.y0_odd;
  end

  always_comb begin
    miss_queue_sample_o = alloc_q3.line.sample;
    miss_queue_sample_o.slot = alloc_miss ? free_slot : '0;
  end

  // Each slot keeps a flag per pool, set when its line is not needed or has arrived, so the
  // head's readiness is one lookup of flops and the pop is not decided through the line table.
  always_comb begin
    for (int p = 0; p < LinePools; p++) begin
      slot_line_ok_new[p] = !alloc_q3.line.need[p] || (entry_live[p]
          && (held[p][alloc_q3.match[p]] || (beat_done[p] && (beat_entry == alloc_q3.match[p]))));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_line_ok_q <= '0;
    end else if (cmd_all_clear_i) begin
      slot_line_ok_q <= '0;
    end else begin
      for (int s = 0; s < MissSlots; s++) begin
        for (int p = 0; p < LinePools; p++) begin
          if (alloc_fire && alloc_miss && (free_slot == SlotW'(s))) begin
            slot_line_ok_q[s][p] <= slot_line_ok_new[p];
          end else if (beat_done[p] && (slot_q[s].entry[p] == beat_entry)) begin
            slot_line_ok_q[s][p] <= 1'b1;
          end
        end
      end
    end
  end

  // release of the miss at the head
  assign head_slot = slot_q[queue_miss_head_slot_i];
  assign miss_queue_head_ready_o = queue_miss_head_hit_i
      || (&slot_line_ok_q[queue_miss_head_slot_i]);

  assign release_miss = queue_miss_pop_i && !queue_miss_head_hit_i;

  always_comb begin
    for (int p = 0; p < LinePools; p++) begin
      line_release[p] = release_miss && head_slot.need[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else if (cmd_all_clear_i) begin
      slot_valid_q <= '0;
    end else begin
      for (int s = 0; s < MissSlots; s++) begin
        if (alloc_fire && alloc_miss && (free_slot == SlotW'(s))) begin
          slot_valid_q[s] <= 1'b1;
        end else if (release_miss && (queue_miss_head_slot_i == SlotW'(s))) begin
          slot_valid_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < MissSlots; s++) begin
      if (alloc_fire && alloc_miss && (free_slot == SlotW'(s))) begin
        slot_q[s] <= slot_new;
      end
    end
  end

  // user counts: a merge and a release of one entry in one cycle cancel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      users_q <= '0;
    end else if (cmd_all_clear_i) begin
      users_q <= '0;
    end else begin
      for (int p = 0; p < LinePools; p++) begin
        for (int i = 0; i < PoolEntries; i++) begin
          if (line_alloc[p] && (free_entry[p] == EntryW'(i))) begin
            users_q[p][i] <= UserOne;
          end else begin
            users_q[p][i] <= users_q[p][i]
                + UserW'(line_merge[p] && (alloc_q3.match[p] == EntryW'(i)))
                - UserW'(line_release[p] && (head_slot.entry[p] == EntryW'(i)));
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < LinePools; p++) begin
      for (int i = 0; i < PoolEntries; i++) begin
        if (line_alloc[p] && (free_entry[p] == EntryW'(i))) begin
          key_q[p][i] <= alloc_q3.line.key[p];
        end
      end
    end
  end

  // line arrivals; a one-beat line of pixel x0 + 1 writes that pixel
  assign beat_entry = dma_gather_line_tag_i[EntryW-1:0];
  assign beat_pixel = (key_q[dma_gather_line_tag_i[EntryW]][beat_entry].extent == ExtentSecond)
      || dma_gather_line_beat_i;

  always_comb begin
    for (int p = 0; p < LinePools; p++) begin
      beat_pool[p] = dma_gather_line_valid_i && (dma_gather_line_tag_i[EntryW] == p[0]);
    end
  end

  // The beat that completes its line. Whether the first or the second beat would complete
  // an entry is known from its flops, so the beat's tag only selects the answer.
  always_comb begin
    for (int p = 0; p < LinePools; p++) begin
      for (int i = 0; i < PoolEntries; i++) begin
        done_by_beat[p][i][0] = &(arrived_q[p][i] | ~key_q[p][i].extent
            | ((key_q[p][i].extent == ExtentSecond) ? ExtentSecond : ~ExtentSecond));
        done_by_beat[p][i][1] = &(arrived_q[p][i] | ~key_q[p][i].extent | ExtentSecond);
      end
      beat_done[p] = beat_pool[p] && done_by_beat[p][beat_entry][dma_gather_line_beat_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else if (cmd_all_clear_i) begin
      arrived_q <= '0;
    end else begin
      for (int p = 0; p < LinePools; p++) begin
        for (int i = 0; i < PoolEntries; i++) begin
          if (line_alloc[p] && (free_entry[p] == EntryW'(i))) begin
            arrived_q[p][i] <= '0;
          end else if (beat_pool[p] && (beat_entry == EntryW'(i))) begin
            arrived_q[p][i][beat_pixel] <= 1'b1;
          end
        end
      end
    end
  end

  // The line RAM is read in the cycle after the release, so the corner words of a miss arrive
  // two cycles after its pop, as those of a hit do. No beat writes a released entry in that
  // cycle, because its line had arrived and a new owner has no request out yet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_read_q <= '0;
    end else begin
      line_read_q <= line_release;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_miss) begin
      line_read_entry_q  <= head_slot.entry;
      line_read_y0_odd_q <= head_slot.y0_odd;
    end
  end

  // line RAM, corner words the cycle after the read
  // The banks sit at the flop limit of the wrapper, and register-file macros take a
  // fraction of the cell area of 4,096 flops, so the limit is lowered for them.
  for (genvar p = 0; p < LinePools; p++) begin : g_pool
    for (genvar x = 0; x < LinePixels; x++) begin : g_pixel
      kb_ram_1r1w #(
          .Depth   (PoolEntries),
          .Width   (ActWordW),
          .FlopBits(LineFlopBits)
      ) u_line_ram (
          .clk_i    (clk_i),
          .rd_en_i  (line_read_q[p]),
          .rd_addr_i(line_read_entry_q[p]),
          .rd_data_o(bank_rd_data[p][x]),
          .wr_en_i  (beat_pool[p] && (beat_pixel == x[0])),
          .wr_addr_i(beat_entry),
          .wr_data_i(dma_gather_line_data_i)
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_y0_odd_q <= 1'b0;
    end else if (line_read_q != '0) begin
      read_y0_odd_q <= line_read_y0_odd_q;
    end
  end

  always_comb begin
    for (int r = 0; r < Rows; r++) begin
      for (int x = 0; x < LinePixels; x++) begin
        miss_gather_rd_data_o[LinePixels*r+x] = bank_rd_data[r[0]^read_y0_odd_q][x];
      end
    end
  end

  // line requests, one queue of new entries per pool
  for (genvar p = 0; p < LinePools; p++) begin : g_request
    kb_fifo #(
        .T    (logic [EntryW-1:0]),
        .Depth(PoolEntries)
    ) u_request_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (cmd_all_clear_i),
        .in_valid_i (line_alloc[p]),
        .in_ready_o (request_space[p]),
        .in_data_i  (free_entry[p]),
        .out_valid_o(request_valid[p]),
        .out_ready_i(request_pop[p]),
        .out_data_o (request_entry[p]),
        .count_o    (request_count[p])
    );
  end

  // The pick registers the tag of a queue head, and the key is read in the next cycle, so
  // the pick, the queue's read and the table's read never meet in one cycle. A drain moves
  // nothing into the request register, and a request already offered stays until the DMA
  // takes it.
  assign request_load = !request_valid_q || gather_dma_line_ready_i;
  assign pick_move = pick_valid_q && request_load && !cmd_all_abort_i;
  assign pick_load = (!pick_valid_q || pick_move) && !cmd_all_abort_i;
  assign request_any = |request_valid;
  assign request_pick = (&request_valid) ? request_rr_q : request_valid[1];
  assign request_pop[0] = pick_load && request_valid[0] && !request_pick;
  assign request_pop[1] = pick_load && request_valid[1] && request_pick;

  // pick between the pools
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      request_rr_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      pick_valid_q <= 1'b0;
      request_rr_q <= 1'b0;
    end else if (pick_load) begin
      pick_valid_q <= request_any;
      if (request_any) begin
        request_rr_q <= !request_pick;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_load && request_any) begin
      pick_tag_q <= {request_pick, request_entry[request_pick]};
    end
  end

  // request register
  assign request_key = key_q[pick_tag_q[EntryW]][pick_tag_q[EntryW-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      request_valid_q <= 1'b0;
    end else if (request_load) begin
      request_valid_q <= pick_move;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_move) begin
      request_tag_q   <= pick_tag_q;
      request_addr_q  <= request_key.addr;
      request_beats_q <= (request_key.extent == ExtentBoth);
    end
  end

  assign gather_dma_line_valid_o = request_valid_q;
  assign gather_dma_line_addr_o  = {request_addr_q, {LineAlignW{1'b0}}};
  assign gather_dma_line_beats_o = request_beats_q;
  assign gather_dma_line_tag_o   = request_tag_q;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_signals;
  assign unused_signals = ^{request_count, request_space};
  // verilator lint_on UNUSEDSIGNAL

endmodule
