module kb_tile_seq_chk
  import kb_pkg::*;
  import kb_gather_pkg::*;
#(
    parameter int unsigned PopToCopy = 4
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           cmd_all_clear_i,
    input logic                           cmd_seq_compute_valid_i,
    input kb_compute_t                    cmd_seq_compute_i,
    input logic                           cmd_seq_compute_ready_o,
    input logic                           seq_agen_step_valid_o,
    input kb_step_t                       seq_agen_step_o,
    input kb_deform_step_t                seq_agen_deform_o,
    input logic                           seq_agen_step_ready_i,
    input logic                           seq_wspad_rd_valid_o,
    input logic                           seq_wspad_rd_buffer_o,
    input logic            [WgtAddrW-1:0] seq_wspad_rd_addr_o,
    input logic            [WgtWordW-1:0] wspad_seq_rd_data_i,
    input logic                           seq_mac_shadow_we_o,
    input logic            [         3:0] seq_mac_shadow_row_o,
    input logic            [WgtWordW-1:0] seq_mac_shadow_data_o,
    input logic                           mac_seq_swap_i,
    input logic                           seq_gather_wgt_ready_o,
    input logic                           gather_seq_pass_pop_i,
    input logic                           seq_cmd_w_free_o,
    input logic                           seq_cmd_w_free_buffer_o,
    input kb_attn_step_t                  seq_agen_attn_o,
    input logic                           agen_seq_ref_valid_i,
    input kb_ref_point_t                  agen_seq_ref_i,
    input logic                           agen_seq_ref_ready_o,
    input logic                           feed_row_issue,
    input logic                           feed_unit
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Passes the walker has emitted and the gather has not yet claimed. The walker runs ahead
  // by at most the sample queue and the pipeline before it.
  localparam int unsigned PassSlots = 1024;
  localparam int unsigned PassPtrW = $clog2(PassSlots);
  localparam int unsigned SeqW = 8;
  localparam int unsigned BlockW = 5;
  localparam int unsigned RowW = 4;
  localparam int unsigned ComputeSlots = 1 << SeqW;
  localparam int unsigned HalfW = WgtWordW / 2;
  localparam int unsigned ByteW = 8;
  localparam int unsigned MirrorSlots = 2 * TilePixels;
  localparam int unsigned MirrorW = $clog2(MirrorSlots);
  localparam int unsigned MirrorCountW = MirrorW + 1;
  // a row slot reaches the shadow registers two cycles after it issues
  localparam int unsigned ReadToLand = 2;
  localparam int unsigned ReadyRow = ArrayRows + ReadToLand - PopToCopy;

  typedef struct packed {
    logic [SeqW-1:0]   compute;
    logic [BlockW-1:0] block;
    logic              replay;
  } pass_id_t;

  typedef struct packed {
    logic         w_buffer;
    logic [5:0]   blocks;
    logic         unit;
    logic         depthwise;
    logic         group_odd;
    logic [2:0]   dw_position;
    logic         pair;
    logic [6:0]   taps;
    kb_codebook_e codebook;
    kb_codebook_t entries;
  } feed_ref_t;

  // what a replay step repeats of its live step, with the accumulator buffer inverted
  typedef struct packed {
    logic [PixelW-1:0]      pixel;
    logic                   c_buffer;
    logic                   pass_start;
    logic                   first_pass;
    logic                   a_buffer;
    logic                   stage_low;
    logic                   acc_map_low;
    logic signed [PosW-1:0] pos_y;
    logic signed [PosW-1:0] pos_x;
    logic [GroupW-1:0]      group;
    logic [TapW-1:0]        tap;
    logic                   int4;
    logic                   second_absent;
    logic [1:0]             ofs_group;
  } mirror_t;

  typedef struct packed {
    logic [SeqW-1:0] compute;
    logic            first;
    logic            last;
    logic [RowW-1:0] row;
    logic            depthwise;
    logic            unit;
    logic [5:0]      element;
    logic            half;
    kb_codebook_e    codebook;
    kb_codebook_t    entries;
  } write_ref_t;

  logic                        loop_valid;
  logic                        entry_valid;
  kb_codebook_t                held_entries_q;
  logic                        held_seen_q;
  logic                        last_attn_q;
  logic                        compute_accept;
  logic                        compute_stall;
  logic                        step_stall;
  logic                        step_fire;
  logic                        load_start;
  feed_ref_t                   accept_q               [ComputeSlots];
  feed_ref_t                   read_cmd;
  logic         [    SeqW-1:0] accept_seq_q;

  logic         [    SeqW-1:0] walk_seq_q;
  logic         [  BlockW-1:0] walk_block_q;
  logic                        walk_new_compute_q;
  pass_id_t                    walk_pass;

  pass_id_t                    pass_q                 [   PassSlots];
  logic         [  PassPtrW:0] pass_wr_q;
  logic         [  PassPtrW:0] pass_rd_q;
  logic         [  PixelW-1:0] last_pixel_q;

  // deformable steps
  // the pass tags and the offset group of the two steps may differ
  // verilator lint_off UNUSEDSIGNAL
  mirror_t                     low_step_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                        low_replay_q;
  logic                        low_replay_write_q;
  logic                        low_pending_q;
  logic                        step_first;
  logic                        last_live_q;
  logic                        last_replay_q;
  mirror_t                     step_mirror;
  mirror_t                     mirror_q               [ MirrorSlots];
  logic         [   MirrorW:0] mirror_len_q;
  logic         [ MirrorW-1:0] mirror_wr_q;
  logic         [ MirrorW-1:0] mirror_rd_q;
  logic         [ MirrorW-1:0] mirror_wr;
  logic         [ MirrorW-1:0] mirror_rd;

  // read order model
  logic         [    SeqW-1:0] read_seq_q;
  logic         [  BlockW-1:0] read_block_q;
  logic         [    RowW-1:0] read_row_q;
  logic         [         6:0] read_tap_q;
  logic                        read_second_q;
  logic         [         5:0] read_unit;
  logic         [  BlockW-1:0] read_bank_block;
  logic         [         6:0] read_passes;
  logic         [WgtAddrW-1:0] read_addr;
  int unsigned                 read_rows_per_word;
  int unsigned                 read_elements_per_word;
  logic                        read_slot;
  logic                        read_expected;
  logic                        read_last_row;
  logic                        read_last_block;
  logic                        read_final;
  logic                        read_final_read;
  logic                        prev_read_q;
  logic                        prev_fetch_q;
  logic                        fetch_read_q;
  logic                        prev_final_q;
  write_ref_t                  write_ref;
  write_ref_t                  write_q;
  write_ref_t                  lookup_q;
  logic         [WgtWordW-1:0] lookup_word_q;
  logic         [    SeqW-1:0] free_seq_q;

  // rows written, by compute
  logic         [    SeqW-1:0] written_seq_q;
  logic                        last_write_q;
  kb_codebook_e                last_write_codebook_q;
  logic                        last_write_unit_q;
  kb_codebook_e                written_codebook;
  kb_codebook_e                written_next_codebook;
  kb_codebook_t                written_entries;
  kb_codebook_t                written_next_entries;

  // shadow model
  logic         [WgtWordW-1:0] write_expect;
  logic         [      RowW:0] shadow_rows_q;
  pass_id_t                    loaded_q;
  logic                        loaded_pending_q;
  logic         [ PopToCopy:0] pop_age_q;
  logic                        copy_now;

  assign entry_valid = cmd_seq_compute_i.level_entry || cmd_seq_compute_i.roi_entry
      || cmd_seq_compute_i.codebook_entry;
  assign loop_valid = cmd_seq_compute_valid_i && (cmd_seq_compute_i.op != OpAttn)
      && (cmd_seq_compute_i.op != OpRoi) && !cmd_seq_compute_i.codebook_entry;
  assign compute_accept = cmd_seq_compute_valid_i && cmd_seq_compute_ready_o && !entry_valid;
  assign step_fire = seq_agen_step_valid_o && seq_agen_step_ready_i;
  assign compute_stall = cmd_seq_compute_valid_i && !cmd_seq_compute_ready_o && !cmd_all_clear_i;
  assign step_stall = seq_agen_step_valid_o && !seq_agen_step_ready_i && !cmd_all_clear_i;

  // expected read of the compute in the feeder
  assign read_cmd = accept_q[read_seq_q];
  assign read_unit = 6'(read_block_q) + 6'(read_cmd.dw_position);

  // A pair's passes k of the first group and n + k of the second alternate.
  assign read_bank_block = !read_cmd.pair ? read_block_q
      : read_block_q[0] ? BlockW'(read_cmd.blocks) + (read_block_q >> 1) : read_block_q >> 1;
  assign read_passes = read_cmd.pair ? {read_cmd.blocks, 1'b0} : 7'(read_cmd.blocks);
  // A word holds one, two or four rows of a block, and a compressed block takes its words from
  // the start of its own share of the bank. Depthwise elements of 16, 8 or 4 bytes lie in the
  // bank as in memory, two, four or eight to a word, from the compute's first position on.
  always_comb begin
    case (read_cmd.codebook)
      CodebookIndex4: read_rows_per_word = 2;
      CodebookIndex2: read_rows_per_word = 4;
      default: read_rows_per_word = 1;
    endcase
  end

  assign read_elements_per_word = (WgtWordW / ByteW) / (ChanPerGroup / read_rows_per_word);
  assign read_slot = (int'(read_row_q) % read_rows_per_word) == 0;
  assign read_addr = read_cmd.depthwise ? WgtAddrW'(int'(read_unit) / read_elements_per_word) :
      WgtAddrW'(int'(read_bank_block) * (ArrayRows / read_rows_per_word)
                + int'(read_row_q) / read_rows_per_word);
  assign read_expected = feed_row_issue && !read_cmd.unit && read_slot;
  assign read_last_row = (read_row_q == '1);
  assign read_last_block = (7'(read_block_q) + 1'b1 == read_passes);
  assign read_final = feed_row_issue && read_last_row && read_last_block;
  assign read_final_read = read_expected && read_last_block
      && (int'(read_row_q) + read_rows_per_word == ArrayRows);
  assign load_start = feed_row_issue && (read_row_q == '0);

  assign write_ref.compute = read_seq_q;
  assign write_ref.first = (read_block_q == '0) && (read_row_q == '0);
  assign write_ref.last = read_final;
  assign write_ref.row = read_row_q;
  assign write_ref.depthwise = read_cmd.depthwise;
  assign write_ref.unit = read_cmd.unit;
  assign write_ref.element = read_unit;
  assign write_ref.half = read_cmd.group_odd ^ read_second_q;
  assign write_ref.codebook = read_cmd.codebook;
  assign write_ref.entries = read_cmd.entries;

  // the compute tags of a row are not part of its data
  // verilator lint_off UNUSEDSIGNAL
  // Expected shadow row from the word read for it. Field n of a compressed block is the index
  // of the weight that the INT8 block holds at byte n = 32r + c, low bits first; a depthwise
  // element holds the index of channel i in its field i, and element k of a word starts at
  // field 16k.
  function automatic logic [WgtWordW-1:0] expected_row(input write_ref_t w,
                                                       input logic [WgtWordW-1:0] word);
    logic [WgtWordW-1:0] row;
    int unsigned bits;
    int unsigned fields;
    int unsigned field;
    int unsigned index;
    int unsigned column;
    row = '0;
    column = ChanPerGroup * int'(w.half) + int'(w.row);
    bits = (w.codebook == CodebookIndex4) ? 4 : 2;
    fields = WgtWordW / bits;
    if (w.unit) begin
      row[ByteW*column+:ByteW] = 8'd1;
    end else if ((w.codebook == CodebookPlain) && w.depthwise) begin
      row[ByteW*column+:ByteW] = word[HalfW*int'(w.element[0])+ByteW*int'(w.row)+:ByteW];
    end else if (w.codebook == CodebookPlain) begin
      row = word;
    end else if (w.depthwise) begin
      field = (int'(w.element) % (fields / ChanPerGroup)) * ChanPerGroup + int'(w.row);
      index = int'(word >> (field * bits)) & ((1 << bits) - 1);
      row[ByteW*column+:ByteW] = w.entries[index];
    end else begin
      for (int unsigned c = 0; c < ArrayCols; c++) begin
        field = (ArrayCols * int'(w.row) + c) % fields;
        index = int'(word >> (field * bits)) & ((1 << bits) - 1);
        row[ByteW*c+:ByteW] = w.entries[index];
      end
    end
    return row;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign write_expect = expected_row(lookup_q, lookup_word_q);
  assign written_codebook = accept_q[written_seq_q].codebook;
  assign written_next_codebook = accept_q[written_seq_q+1'b1].codebook;
  assign written_entries = accept_q[written_seq_q].entries;
  assign written_next_entries = accept_q[written_seq_q+1'b1].entries;

  // the array copies the claimed block PopToCopy cycles after the pop
  assign copy_now = pop_age_q[PopToCopy-1];

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // compute input contract
  a_compute_held :
  assert property (compute_stall |=> cmd_seq_compute_valid_i && $stable(cmd_seq_compute_i));

  a_compute_blocks :
  assert property (loop_valid
                   |-> cmd_seq_compute_i.blocks != '0 && cmd_seq_compute_i.blocks <= 6'd32);

  a_compute_tile :
  assert property (loop_valid
                   |-> cmd_seq_compute_i.tile_w != '0 && cmd_seq_compute_i.tile_h != '0
                   && 16'(cmd_seq_compute_i.tile_w) * 16'(cmd_seq_compute_i.tile_h) <= 16'd128);

  a_compute_kernel :
  assert property (loop_valid
                   |-> cmd_seq_compute_i.kernel_h inside {[3'd1 : 3'd7]}
                   && cmd_seq_compute_i.kernel_w inside {[3'd1 : 3'd7]}
                   && cmd_seq_compute_i.stride_h inside {2'd1, 2'd2}
                   && cmd_seq_compute_i.stride_w inside {2'd1, 2'd2}
                   && cmd_seq_compute_i.dil_h inside {[3'd1 : 3'd4]}
                   && cmd_seq_compute_i.dil_w inside {[3'd1 : 3'd4]});

  a_compute_first_tap :
  assert property (loop_valid
                   |-> 8'(cmd_seq_compute_i.first_tap)
                   < 8'(cmd_seq_compute_i.kernel_h) * 8'(cmd_seq_compute_i.kernel_w));

  // A depthwise chunk starts at tap 0 of one of the two groups of its slice, so its first
  // weight vector and its first accumulator half share the group parity.
  a_compute_depthwise :
  assert property (cmd_seq_compute_valid_i && (cmd_seq_compute_i.op == OpDwConv)
                   |-> !cmd_seq_compute_i.int4 && (cmd_seq_compute_i.first_tap == '0)
                   && (cmd_seq_compute_i.first_group <= GroupW'(1))
                   && (cmd_seq_compute_i.kernel_h == cmd_seq_compute_i.kernel_w)
                   && (cmd_seq_compute_i.kernel_h inside {3'd3, 3'd5}));

  a_compute_pair :
  assert property (cmd_seq_compute_valid_i && cmd_seq_compute_i.pair
                   |-> cmd_seq_compute_i.op == OpDeform && cmd_seq_compute_i.deform_phase
                   && cmd_seq_compute_i.blocks <= 6'd16);

  a_compute_int4_deform :
  assert property (cmd_seq_compute_valid_i && cmd_seq_compute_i.int4
                   && cmd_seq_compute_i.deform_phase
                   |-> !cmd_seq_compute_i.first_group[0]);

  a_compute_group_odd :
  assert property (loop_valid && (cmd_seq_compute_i.op != OpDwConv)
                   |-> !cmd_seq_compute_i.group_odd && (cmd_seq_compute_i.dw_position == '0));

  // The tap count is odd, so a depthwise chunk's first position has the parity of its group
  // in every width.
  a_compute_dw_position :
  assert property (loop_valid && (cmd_seq_compute_i.op == OpDwConv)
                   |-> cmd_seq_compute_i.group_odd == cmd_seq_compute_i.dw_position[0]);

  // codebooks: an entry is never held, and a compute states the index width of its own weights
  a_codebook_entry_taken :
  assert property (cmd_seq_compute_valid_i && cmd_seq_compute_i.codebook_entry
                   |-> cmd_seq_compute_ready_o && !cmd_seq_compute_i.level_entry
                   && !cmd_seq_compute_i.roi_entry);

  a_compute_codebook :
  assert property (cmd_seq_compute_valid_i && !entry_valid
                   |-> cmd_seq_compute_i.codebook inside {CodebookPlain, CodebookIndex4, CodebookIndex2}
                   && (cmd_seq_compute_i.codebook == CodebookPlain || !(cmd_seq_compute_i.int4
                   || cmd_seq_compute_i.op inside {OpAttn, OpRoi}
                   || (cmd_seq_compute_i.op == OpDeform && !cmd_seq_compute_i.deform_phase))));

  a_codebook_after_entry :
  assert property (cmd_seq_compute_valid_i && !entry_valid
                   && cmd_seq_compute_i.codebook != CodebookPlain
                   |-> held_seen_q);

  // step output handshake
  a_step_held :
  assert property (step_stall |=> seq_agen_step_valid_o && $stable(seq_agen_step_o));

  a_step_known :
  assert property (seq_agen_step_valid_o |-> !$isunknown(seq_agen_step_o));

  a_step_pass_start_at_pixel_zero :
  assert property (seq_agen_step_valid_o && !seq_agen_step_o.tag.stage_low
                   && !seq_agen_step_o.tag.attn
                   |-> seq_agen_step_o.tag.pass_start == (seq_agen_step_o.tag.pixel == '0));

  a_step_pixel_order :
  assert property (step_fire && !step_first && !low_pending_q && !seq_agen_step_o.tag.attn
                   && !last_attn_q
                   |-> seq_agen_step_o.tag.pixel == last_pixel_q + 1'b1);

  // deformable INT4: the even group's step, then the odd group's step of the same pixel
  a_acc_map_low :
  assert property (seq_agen_step_valid_o && !seq_agen_step_o.tag.attn
                   |-> seq_agen_step_o.tag.acc_map_low
                   == (seq_agen_step_o.int4 && seq_agen_step_o.deform));

  a_stage_low_tags :
  assert property (seq_agen_step_valid_o && seq_agen_step_o.tag.stage_low
                   |-> seq_agen_step_o.tag.acc_map_low && !seq_agen_step_o.tag.pass_start
                   && !seq_agen_step_o.tag.first_pass && !seq_agen_step_o.tag.c_done
                   && !seq_agen_step_o.tag.a_done && !seq_agen_step_o.tag.instr_last
                   && !seq_agen_step_o.second_absent && !seq_agen_step_o.group[0]
                   && !seq_agen_deform_o.o_done);

  a_stage_low_partner :
  assert property (step_fire && low_pending_q
                   |-> !seq_agen_step_o.tag.stage_low
                   && step_mirror.pixel == low_step_q.pixel
                   && step_mirror.c_buffer == low_step_q.c_buffer
                   && step_mirror.group == (low_step_q.group | GroupW'(1))
                   && step_mirror.tap == low_step_q.tap
                   && step_mirror.pos_y == low_step_q.pos_y
                   && step_mirror.pos_x == low_step_q.pos_x
                   && step_mirror.a_buffer == low_step_q.a_buffer
                   && step_mirror.acc_map_low == low_step_q.acc_map_low
                   && step_mirror.int4 == low_step_q.int4
                   && seq_agen_step_o.tag.replay == low_replay_q
                   && seq_agen_step_o.tag.replay_write == low_replay_write_q);

  a_stage_low_before_partner :
  assert property (step_fire && seq_agen_step_o.tag.acc_map_low && !seq_agen_step_o.tag.stage_low
                   && !seq_agen_step_o.tag.attn
                   |-> low_pending_q);

  // pairs: every live pass is followed by its replay pass, which repeats it step by step
  a_replay_tags :
  assert property (seq_agen_step_valid_o
                   && (seq_agen_step_o.tag.replay || seq_agen_step_o.tag.replay_write)
                   |-> seq_agen_step_o.deform
                   && !(seq_agen_step_o.tag.replay && seq_agen_step_o.tag.replay_write));

  a_replay_after_live :
  assert property (step_fire && step_first && last_live_q |-> seq_agen_step_o.tag.replay);

  a_replay_pass_whole :
  assert property (step_fire && step_first && last_replay_q
                   |-> MirrorCountW'(mirror_rd_q) + 1'b1 == MirrorCountW'(mirror_len_q));

  a_live_contiguous :
  assert property (step_fire && !step_first && last_live_q |-> seq_agen_step_o.tag.replay_write);

  a_replay_contiguous :
  assert property (step_fire && seq_agen_step_o.tag.replay
                   |-> (step_first ? last_live_q : last_replay_q));

  a_replay_mirror :
  assert property (step_fire && seq_agen_step_o.tag.replay
                   |-> MirrorCountW'(mirror_rd) < MirrorCountW'(mirror_len_q)
                   && step_mirror == mirror_q[mirror_rd]);

  a_replay_last :
  assert property (step_fire && seq_agen_step_o.tag.replay && seq_agen_step_o.tag.instr_last
                   |-> MirrorCountW'(mirror_rd) + 1'b1 == MirrorCountW'(mirror_len_q));

  a_live_not_last :
  assert property (seq_agen_step_valid_o && seq_agen_step_o.tag.replay_write
                   |-> !seq_agen_step_o.tag.instr_last);

  a_o_done_last :
  assert property (seq_agen_step_valid_o && seq_agen_deform_o.o_done
                   |-> seq_agen_step_o.tag.instr_last && seq_agen_step_o.deform);

  a_ofs_group_range :
  assert property (seq_agen_step_valid_o && seq_agen_step_o.deform
                   |-> 3'(seq_agen_deform_o.ofs_group)
                   < (3'd1 << seq_agen_deform_o.offset_groups_log2));

  a_step_second_absent :
  assert property (seq_agen_step_valid_o && seq_agen_step_o.second_absent |-> seq_agen_step_o.int4);

  // weight reads in block and row order, one per word
  a_read_order :
  assert property (feed_row_issue && !read_cmd.unit
                   |-> read_seq_q != accept_seq_q && seq_wspad_rd_valid_o == read_slot
                   && (!read_slot || (seq_wspad_rd_addr_o == read_addr
                   && seq_wspad_rd_buffer_o == read_cmd.w_buffer)));

  a_unit_reads_nothing :
  assert property (feed_row_issue && read_cmd.unit
                   |-> read_seq_q != accept_seq_q && feed_unit && !seq_wspad_rd_valid_o);

  a_read_is_row :
  assert property (seq_wspad_rd_valid_o |-> feed_row_issue);

  a_read_rows_consecutive :
  assert property (read_row_q != '0 && !cmd_all_clear_i |-> feed_row_issue);

  a_shadow_write_follows_read :
  assert property (seq_mac_shadow_we_o == prev_fetch_q);

  a_shadow_row :
  assert property (seq_mac_shadow_we_o |-> seq_mac_shadow_row_o == lookup_q.row);

  // every row is expanded with the codebook and width of its own compute
  a_shadow_data :
  assert property (seq_mac_shadow_we_o |-> seq_mac_shadow_data_o == write_expect);

  // shadow ownership: a new block is written only after the array copied the claimed one,
  // and a claimed block is complete before its copy
  a_load_after_claim :
  assert property (load_start |-> !loaded_pending_q);

  a_load_after_copy :
  assert property (seq_mac_shadow_we_o && (lookup_q.row == '0)
                   |-> !gather_seq_pass_pop_i && !(|pop_age_q[PopToCopy-2:0]));

  a_copy_complete :
  assert property (copy_now |-> shadow_rows_q == (RowW + 1)'(ArrayRows));

  a_claim_with_ready :
  assert property (gather_seq_pass_pop_i |-> seq_gather_wgt_ready_o && loaded_pending_q);

  // Ready rises with the slot of row 15, whose row lands one edge before the copy of a pass
  // claimed in that cycle, and the next block's first slot follows the claim at once, so
  // passes of 16 or more pixels never wait.
  a_ready_timing :
  assert property (seq_gather_wgt_ready_o
                   == (loaded_pending_q && (!feed_row_issue || read_row_q >= RowW'(ReadyRow))));

  a_load_at_once :
  assert property (pop_age_q[PopToCopy-1-ReadToLand] && (read_seq_q != accept_seq_q)
                   && !cmd_all_clear_i
                   |-> load_start);

  a_ready_drops_on_claim :
  assert property (gather_seq_pass_pop_i && !cmd_all_clear_i |=> !seq_gather_wgt_ready_o);

  a_swap_latency :
  assert property (mac_seq_swap_i == pop_age_q[PopToCopy]);

  // Each claim takes the block of the oldest unclaimed pass, so the block swapped in is the
  // pass's own.
  a_claimed_block :
  assert property (gather_seq_pass_pop_i
                   |-> pass_wr_q != pass_rd_q && loaded_q == pass_q[pass_rd_q[PassPtrW-1:0]]);

  a_pass_slots :
  assert property ((pass_wr_q - pass_rd_q) <= (PassPtrW + 1)'(PassSlots));

  // buffer release at the last bank read of a compute
  a_free_after_last_read :
  assert property (seq_cmd_w_free_o == (prev_final_q && !accept_q[free_seq_q].unit));

  a_free_buffer :
  assert property (seq_cmd_w_free_o |-> seq_cmd_w_free_buffer_o == accept_q[free_seq_q].w_buffer);

  // an ROI entry held until every step of the previous ROI has left the sequencer
  c_roi_entry_wait :
  cover property (cmd_seq_compute_valid_i && cmd_seq_compute_i.roi_entry
                  && !cmd_seq_compute_ready_o);

  c_claim_before_last_write :
  cover property (gather_seq_pass_pop_i && seq_wspad_rd_valid_o);

  c_load_at_copy :
  cover property (copy_now && load_start);

  c_depthwise_odd :
  cover property (load_start && read_cmd.depthwise && read_cmd.group_odd);

  // a 2-bit depthwise chunk that starts in the upper half of its word
  c_depthwise_upper_position :
  cover property (load_start && read_cmd.depthwise && (read_cmd.codebook == CodebookIndex2)
                  && read_cmd.dw_position[2]);

  c_depthwise_second :
  cover property (load_start && read_cmd.depthwise && read_second_q);

  c_pair_second_group :
  cover property (load_start && read_cmd.pair && read_block_q[0]);

  c_stage_low_pass_start :
  cover property (step_fire && low_pending_q && seq_agen_step_o.tag.pass_start);

  c_replay_one_pixel :
  cover property (step_fire && step_first && last_replay_q && mirror_len_q == MirrorCountW'(1));

  c_codebook_index4 :
  cover property (seq_mac_shadow_we_o && lookup_q.codebook == CodebookIndex4
                  && !lookup_q.depthwise);

  c_codebook_index2 :
  cover property (seq_mac_shadow_we_o && lookup_q.codebook == CodebookIndex2
                  && !lookup_q.depthwise);

  c_codebook_depthwise_index4 :
  cover property (seq_mac_shadow_we_o && lookup_q.codebook == CodebookIndex4 && lookup_q.depthwise);

  c_codebook_depthwise_index2 :
  cover property (seq_mac_shadow_we_o && lookup_q.codebook == CodebookIndex2 && lookup_q.depthwise);

  // first row of a compute in the cycle after the last row of another
  c_codebook_behind_plain :
  cover property (seq_mac_shadow_we_o && lookup_q.first && lookup_q.codebook != CodebookPlain
                  && last_write_q && last_write_codebook_q == CodebookPlain && !last_write_unit_q);

  c_plain_behind_codebook :
  cover property (seq_mac_shadow_we_o && lookup_q.first && lookup_q.codebook == CodebookPlain
                  && !lookup_q.unit && last_write_q && last_write_codebook_q != CodebookPlain);

  c_two_codebooks :
  cover property (accept_seq_q - written_seq_q == SeqW'(2)
                  && written_codebook != CodebookPlain && written_next_codebook != CodebookPlain
                  && written_entries != written_next_entries);

  // rows of a compute expanded while the next compute, with another codebook, is read
  c_codebook_rows_after_pop :
  cover property (seq_mac_shadow_we_o && lookup_q.codebook != CodebookPlain
                  && lookup_q.compute != read_seq_q && read_seq_q != accept_seq_q
                  && read_cmd.codebook != CodebookPlain && read_cmd.entries != lookup_q.entries);

  // reference model of computes, passes and reads
  always_comb begin
    walk_pass.compute = walk_new_compute_q ? walk_seq_q + 1'b1 : walk_seq_q;
    walk_pass.block   = walk_new_compute_q ? '0 : walk_block_q + 1'b1;
    walk_pass.replay  = seq_agen_step_o.tag.replay;
  end

  // the first step of a pass is its pixel 0, the even group's step in deformable INT4
  assign step_first = (seq_agen_step_o.tag.pixel == '0)
      && (seq_agen_step_o.tag.stage_low || !seq_agen_step_o.tag.acc_map_low);
  assign mirror_wr = step_first ? '0 : mirror_wr_q + 1'b1;
  assign mirror_rd = step_first ? '0 : mirror_rd_q + 1'b1;

  always_comb begin
    step_mirror.pixel = seq_agen_step_o.tag.pixel;
    step_mirror.c_buffer = seq_agen_step_o.tag.c_buffer ^ seq_agen_step_o.tag.replay;
    step_mirror.pass_start = seq_agen_step_o.tag.pass_start;
    step_mirror.first_pass = seq_agen_step_o.tag.first_pass;
    step_mirror.a_buffer = seq_agen_step_o.tag.a_buffer;
    step_mirror.stage_low = seq_agen_step_o.tag.stage_low;
    step_mirror.acc_map_low = seq_agen_step_o.tag.acc_map_low;
    step_mirror.pos_y = seq_agen_step_o.pos_y;
    step_mirror.pos_x = seq_agen_step_o.pos_x;
    step_mirror.group = seq_agen_step_o.group;
    step_mirror.tap = seq_agen_step_o.tap;
    step_mirror.int4 = seq_agen_step_o.int4;
    step_mirror.second_absent = seq_agen_step_o.second_absent;
    step_mirror.ofs_group = seq_agen_deform_o.ofs_group;
  end

  always_ff @(posedge clk_i) begin
    if (step_fire && seq_agen_step_o.tag.replay_write) begin
      mirror_q[mirror_wr] <= step_mirror;
    end
    if (step_fire && seq_agen_step_o.tag.stage_low) begin
      low_step_q <= step_mirror;
      low_replay_q <= seq_agen_step_o.tag.replay;
      low_replay_write_q <= seq_agen_step_o.tag.replay_write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_pending_q <= 1'b0;
      last_live_q   <= 1'b0;
      last_replay_q <= 1'b0;
      mirror_len_q  <= '0;
      mirror_wr_q   <= '0;
      mirror_rd_q   <= '0;
    end else if (cmd_all_clear_i) begin
      low_pending_q <= 1'b0;
      last_live_q   <= 1'b0;
      last_replay_q <= 1'b0;
      mirror_len_q  <= '0;
      mirror_wr_q   <= '0;
      mirror_rd_q   <= '0;
    end else if (step_fire) begin
      low_pending_q <= seq_agen_step_o.tag.stage_low;
      last_live_q   <= seq_agen_step_o.tag.replay_write;
      last_replay_q <= seq_agen_step_o.tag.replay;
      if (seq_agen_step_o.tag.replay_write) begin
        mirror_wr_q  <= mirror_wr;
        mirror_len_q <= MirrorCountW'(mirror_wr) + 1'b1;
      end
      if (seq_agen_step_o.tag.replay) begin
        mirror_rd_q <= mirror_rd;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (compute_accept) begin
      accept_q[accept_seq_q] <= '{
          w_buffer: cmd_seq_compute_i.w_buffer,
          blocks: (cmd_seq_compute_i.op inside {OpAttn, OpRoi}) ? 6'd1 : cmd_seq_compute_i.blocks,
          unit: cmd_seq_compute_i.op inside {OpAttn, OpRoi},
          depthwise: cmd_seq_compute_i.op == OpDwConv,
          group_odd:
          (
          cmd_seq_compute_i.op inside {OpAttn, OpRoi}
          ) ?
          cmd_seq_compute_i.first_group[0]
          :
          cmd_seq_compute_i.group_odd,
          dw_position: cmd_seq_compute_i.dw_position,
          pair: cmd_seq_compute_i.pair,
          taps: 7'(cmd_seq_compute_i.kernel_h) * 7'(cmd_seq_compute_i.kernel_w),
          codebook:
          (
          cmd_seq_compute_i.op inside {OpAttn, OpRoi}
          ) ?
          CodebookPlain
          :
          cmd_seq_compute_i.codebook,
          entries: held_entries_q
      };
    end
    if (cmd_seq_compute_valid_i && cmd_seq_compute_ready_o && cmd_seq_compute_i.codebook_entry) begin
      held_entries_q <= kb_entry_codebook(cmd_seq_compute_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_seen_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      held_seen_q <= 1'b0;
    end else if (cmd_seq_compute_valid_i && cmd_seq_compute_i.codebook_entry) begin
      held_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_seq_q <= '0;
      walk_seq_q <= '1;
      walk_block_q <= '0;
      walk_new_compute_q <= 1'b1;
      pass_wr_q <= '0;
      pass_rd_q <= '0;
      last_pixel_q <= '0;
    end else if (cmd_all_clear_i) begin
      accept_seq_q <= '0;
      walk_seq_q <= '1;
      walk_block_q <= '0;
      walk_new_compute_q <= 1'b1;
      pass_wr_q <= '0;
      pass_rd_q <= '0;
      last_pixel_q <= '0;
    end else begin
      if (compute_accept) begin
        accept_seq_q <= accept_seq_q + 1'b1;
      end
      if (step_fire) begin
        last_pixel_q <= seq_agen_step_o.tag.pixel;
      end
      if (step_fire && seq_agen_step_o.tag.pass_start) begin
        pass_q[pass_wr_q[PassPtrW-1:0]] <= walk_pass;
        pass_wr_q <= pass_wr_q + 1'b1;
        walk_seq_q <= walk_pass.compute;
        walk_block_q <= walk_pass.block;
        walk_new_compute_q <= 1'b0;
      end
      if (step_fire && seq_agen_step_o.tag.instr_last) begin
        walk_new_compute_q <= 1'b1;
      end
      if (gather_seq_pass_pop_i) begin
        pass_rd_q <= pass_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_seq_q <= '0;
      read_block_q <= '0;
      read_row_q <= '0;
      read_tap_q <= '0;
      read_second_q <= 1'b0;
      prev_read_q <= 1'b0;
      prev_fetch_q <= 1'b0;
      fetch_read_q <= 1'b0;
      prev_final_q <= 1'b0;
      write_q <= '0;
      lookup_q <= '0;
      free_seq_q <= '0;
      written_seq_q <= '0;
      last_write_q <= 1'b0;
      last_write_codebook_q <= CodebookPlain;
      last_write_unit_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      read_seq_q <= '0;
      read_block_q <= '0;
      read_row_q <= '0;
      read_tap_q <= '0;
      read_second_q <= 1'b0;
      prev_read_q <= 1'b0;
      prev_fetch_q <= 1'b0;
      fetch_read_q <= 1'b0;
      prev_final_q <= 1'b0;
      free_seq_q <= '0;
      written_seq_q <= '0;
      last_write_q <= 1'b0;
    end else begin
      prev_read_q  <= feed_row_issue;
      prev_fetch_q <= prev_read_q;
      fetch_read_q <= read_expected;
      prev_final_q <= read_final_read;
      last_write_q <= seq_mac_shadow_we_o;
      if (prev_read_q) begin
        lookup_q <= write_q;
      end
      if (seq_mac_shadow_we_o) begin
        last_write_codebook_q <= lookup_q.codebook;
        last_write_unit_q <= lookup_q.unit;
      end
      if (seq_mac_shadow_we_o && lookup_q.last) begin
        written_seq_q <= written_seq_q + 1'b1;
      end
      if (feed_row_issue) begin
        write_q <= write_ref;
        read_row_q <= read_row_q + 1'b1;
        if (read_last_row) begin
          read_block_q <= read_last_block ? '0 : read_block_q + 1'b1;
          if (read_last_block || (read_tap_q + 1'b1 == read_cmd.taps)) begin
            read_tap_q <= '0;
          end else begin
            read_tap_q <= read_tap_q + 1'b1;
          end
          if (read_last_block) begin
            read_second_q <= 1'b0;
          end else if (read_tap_q + 1'b1 == read_cmd.taps) begin
            read_second_q <= !read_second_q;
          end
        end
        if (read_final_read) begin
          free_seq_q <= read_seq_q;
        end
        if (read_final) begin
          read_seq_q <= read_seq_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_read_q) begin
      lookup_word_q <= wspad_seq_rd_data_i;
    end
  end

  // shadow contents and claims
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_rows_q <= '0;
      loaded_q <= '0;
      loaded_pending_q <= 1'b0;
      pop_age_q <= '0;
    end else if (cmd_all_clear_i) begin
      shadow_rows_q <= '0;
      loaded_q <= '0;
      loaded_pending_q <= 1'b0;
      pop_age_q <= '0;
    end else begin
      pop_age_q <= {pop_age_q[PopToCopy-1:0], gather_seq_pass_pop_i};
      if (seq_mac_shadow_we_o) begin
        shadow_rows_q <= (lookup_q.row == '0) ? (RowW + 1)'(1) : shadow_rows_q + 1'b1;
      end
      if (load_start) begin
        loaded_q.compute <= read_seq_q;
        loaded_q.block   <= read_block_q;
        loaded_q.replay  <= read_cmd.pair && read_block_q[0];
        loaded_pending_q <= 1'b1;
      end else if (gather_seq_pass_pop_i) begin
        loaded_pending_q <= 1'b0;
      end
    end
  end

  // attention: each compute keeps the level table of its layer, and each query the reference
  // point taken for it before its first step
  localparam int unsigned AttnSlots = 8;
  localparam int unsigned AttnSlotW = $clog2(AttnSlots);
  localparam int unsigned RefSlots = 512;
  localparam int unsigned RefSlotW = $clog2(RefSlots);

  typedef struct packed {
    logic [AttnLevelW-1:0] levels_last;
    logic [AttnPointW-1:0] points_last;
    logic [7:0]            tile_w;
  } attn_shape_t;

  kb_level_t     [AttnLevels-1:0] table_q;
  kb_level_t     [AttnLevels-1:0] compute_table_q     [AttnSlots];
  attn_shape_t                    compute_shape_q     [AttnSlots];
  logic          [ AttnSlotW-1:0] attn_accept_q;
  logic          [ AttnSlotW-1:0] attn_step_q;
  kb_ref_point_t                  ref_q               [ RefSlots];
  logic          [    RefSlotW:0] ref_wr_q;
  logic          [    RefSlotW:0] ref_rd_q;
  logic          [AttnPointW-1:0] exp_point_q;
  logic          [AttnLevelW-1:0] exp_level_q;
  logic          [    PixelW-1:0] exp_query_q;
  logic          [OfsHalfAddrW:0] exp_record_q;
  logic                           attn_step;
  logic                           attn_compute_accept;
  logic                           level_accept;
  kb_level_t                      step_level;
  attn_shape_t                    step_shape;
  kb_ref_point_t                  step_ref;
  logic                           exp_point_last;
  logic                           exp_step_last;
  logic signed   [  AttnPosW-1:0] exp_base_y;
  logic signed   [  AttnPosW-1:0] exp_base_x;

  assign attn_step = seq_agen_step_valid_o && seq_agen_step_o.tag.attn && !seq_agen_step_o.tag.roi;
  assign level_accept = cmd_seq_compute_valid_i && cmd_seq_compute_ready_o
      && cmd_seq_compute_i.level_entry;
  assign attn_compute_accept = compute_accept && (cmd_seq_compute_i.op == OpAttn);
  assign step_level = compute_table_q[attn_step_q][seq_agen_attn_o.level];
  assign step_shape = compute_shape_q[attn_step_q];
  assign step_ref = ref_q[ref_rd_q[RefSlotW-1:0]];
  assign exp_point_last = (exp_point_q == step_shape.points_last)
      && (exp_level_q == step_shape.levels_last);
  assign exp_step_last = exp_point_last && (8'(exp_query_q) + 1'b1 == step_shape.tile_w);
  assign exp_base_y = AttnPosW'(((32'(step_ref.ry) * 32'(step_level.height) + 512) >> 10) - 32);
  assign exp_base_x = AttnPosW'(((32'(step_ref.rx) * 32'(step_level.width) + 512) >> 10) - 32);

  a_attn_own_table :
  assert property (attn_step
                   |-> seq_agen_step_o.in_w == step_level.width
                   && seq_agen_step_o.in_h == step_level.height
                   && seq_agen_step_o.window_x == PosW'(step_level.window_x)
                   && seq_agen_step_o.window_y == PosW'(step_level.window_y)
                   && seq_agen_step_o.half_width == step_level.half_width
                   && seq_agen_attn_o.spad_base == step_level.spad_base
                   && seq_agen_deform_o.window_w == step_level.window_w
                   && seq_agen_deform_o.window_h == step_level.window_h
                   && seq_agen_deform_o.in_base == step_level.line_base
                   && seq_agen_deform_o.in_row_stride == step_level.line_row_stride
                   && seq_agen_deform_o.in_group_stride == step_level.line_group_stride);

  a_attn_order :
  assert property (attn_step
                   |-> seq_agen_attn_o.point == exp_point_q && seq_agen_attn_o.level == exp_level_q
                   && seq_agen_step_o.tag.pixel == exp_query_q
                   && seq_agen_attn_o.record == exp_record_q
                   && seq_agen_step_o.tag.point_last == exp_point_last
                   && seq_agen_step_o.tag.instr_last == exp_step_last
                   && seq_agen_step_o.tag.first_pass
                   && seq_agen_step_o.tag.pass_start == (exp_point_last && exp_query_q == '0));

  a_attn_point_count :
  assert property (attn_step
                   |-> 8'(seq_agen_step_o.tag.query_last_point) + 1'b1
                   == (8'(step_shape.levels_last) + 1'b1) * (8'(step_shape.points_last) + 1'b1));

  a_attn_reference_first :
  assert property (attn_step |-> ref_wr_q != ref_rd_q);

  a_attn_base :
  assert property (attn_step
                   |-> seq_agen_attn_o.base_y == exp_base_y && seq_agen_attn_o.base_x == exp_base_x);

  a_attn_step_shape :
  assert property (attn_step
                   |-> seq_agen_step_o.deform && seq_agen_step_o.mask_en && !seq_agen_step_o.int4
                   && !seq_agen_step_o.tag.replay && !seq_agen_step_o.tag.replay_write
                   && !seq_agen_step_o.tag.stage_low);

  a_level_entry_idle :
  assert property (level_accept |-> attn_accept_q == attn_step_q);

  for (genvar k = 0; k < AttnLevels; k++) begin : g_attn_shape
    c_attn_levels :
    cover property (attn_compute_accept && cmd_seq_compute_i.levels_last == AttnLevelW'(k));

    c_attn_points :
    cover property (attn_compute_accept && cmd_seq_compute_i.points_last == AttnPointW'(k));
  end

  c_attn_table_wait :
  cover property (cmd_seq_compute_valid_i && cmd_seq_compute_i.level_entry
                  && !cmd_seq_compute_ready_o);

  always_ff @(posedge clk_i) begin
    if (level_accept) begin
      table_q[cmd_seq_compute_i.level] <= kb_entry_level(cmd_seq_compute_i);
    end
    if (attn_compute_accept) begin
      compute_table_q[attn_accept_q] <= table_q;
      compute_shape_q[attn_accept_q] <= '{
          levels_last: cmd_seq_compute_i.levels_last,
          points_last: cmd_seq_compute_i.points_last,
          tile_w: cmd_seq_compute_i.tile_w
      };
    end
    if (agen_seq_ref_valid_i && agen_seq_ref_ready_o) begin
      ref_q[ref_wr_q[RefSlotW-1:0]] <= agen_seq_ref_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attn_accept_q <= '0;
      attn_step_q <= '0;
      ref_wr_q <= '0;
      ref_rd_q <= '0;
      exp_point_q <= '0;
      exp_level_q <= '0;
      exp_query_q <= '0;
      exp_record_q <= '0;
      last_attn_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      attn_accept_q <= '0;
      attn_step_q <= '0;
      ref_wr_q <= '0;
      ref_rd_q <= '0;
      exp_point_q <= '0;
      exp_level_q <= '0;
      exp_query_q <= '0;
      exp_record_q <= '0;
      last_attn_q <= 1'b0;
    end else begin
      if (attn_compute_accept) begin
        attn_accept_q <= attn_accept_q + 1'b1;
      end
      if (agen_seq_ref_valid_i && agen_seq_ref_ready_o) begin
        ref_wr_q <= ref_wr_q + 1'b1;
      end
      if (step_fire) begin
        last_attn_q <= seq_agen_step_o.tag.attn;
      end
      if (step_fire && seq_agen_step_o.tag.attn && !seq_agen_step_o.tag.roi) begin
        exp_record_q <= exp_step_last ? '0 : exp_record_q + 1'b1;
        if (exp_point_q != step_shape.points_last) begin
          exp_point_q <= exp_point_q + 1'b1;
        end else begin
          exp_point_q <= '0;
          if (!exp_point_last) begin
            exp_level_q <= exp_level_q + 1'b1;
          end else begin
            exp_level_q <= '0;
            ref_rd_q <= ref_rd_q + 1'b1;
            if (exp_step_last) begin
              exp_query_q <= '0;
              attn_step_q <= attn_step_q + 1'b1;
            end else begin
              exp_query_q <= exp_query_q + 1'b1;
            end
          end
        end
      end
    end
  end

endmodule
