module kb_cmd_fetch
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           cmd_all_clear_i,
    input  kb_host_cfg_t                   client_fetch_cfg_i,
    input  logic         [   RingIdxW-1:0] client_fetch_head_i,
    input  logic                           client_fetch_hold_i,
    input  logic                           sched_fetch_run_i,
    input  logic                           spad_fetch_init_busy_i,
    output logic                           cmd_dma_desc_valid_o,
    output logic         [   AxiAddrW-1:0] cmd_dma_desc_addr_o,
    output logic         [CmdReadLenW-1:0] cmd_dma_desc_len_o,
    output logic         [CmdReadTagW-1:0] cmd_dma_desc_tag_o,
    input  logic                           cmd_dma_desc_ready_i,
    input  logic                           dma_cmd_desc_valid_i,
    input  logic         [   AxiDataW-1:0] dma_cmd_desc_data_i,
    input  logic                           dma_cmd_desc_last_i,
    input  logic         [CmdReadTagW-1:0] dma_cmd_desc_tag_i,
    input  logic                           roi_fetch_read_valid_i,
    input  logic         [   AxiAddrW-1:0] roi_fetch_read_addr_i,
    input  logic                           roi_fetch_read_slot_i,
    output logic                           fetch_roi_read_ready_o,
    output logic                           fetch_roi_beat_valid_o,
    output logic                           fetch_roi_beat_slot_o,
    output logic         [   AxiDataW-1:0] fetch_roi_beat_data_o,
    output logic                           fetch_decode_valid_o,
    output kb_desc_t                       fetch_decode_desc_o,
    input  logic                           decode_fetch_ready_i,
    output logic                           fetch_decode_table_valid_o,
    output logic         [   AxiDataW-1:0] fetch_decode_table_data_o,
    output logic                           fetch_busy_o
);

  localparam int unsigned BeatW = $clog2(DescBeats);
  localparam int unsigned BaseW = AxiAddrW - 7;
  localparam int unsigned OpcodeW = 4;
  localparam int unsigned InBaseBeat = 2;
  localparam int unsigned CodebookBeat = 7;
  localparam int unsigned CodebookLsb = 64;
  localparam logic [CmdReadTagW-1:0] TagOwn = CmdReadTagW'(0);
  localparam logic [CmdReadTagW-1:0] TagRecord = CmdReadTagW'(1);

  logic [ RingIdxW-1:0]               index_q;
  logic [ RingIdxW-1:0]               index_mask;
  logic                               request_q;
  logic [ AxiAddrW-1:0]               address_q;
  logic                               pending_q;
  logic [    BeatW-1:0]               beat_q;
  logic [DescBeats-1:0][AxiDataW-1:0] desc_q;
  logic                               table_phase_q;
  logic                               codebook_phase_q;
  logic                               desc_valid_q;
  logic                               attn;
  logic [    BaseW-1:0]               table_base;
  logic                               table_start;
  logic                               table_done;
  logic                               codebook;
  logic [LineAddrW-1:0]               codebook_line;
  logic                               codebook_start;
  logic                               read_done;
  logic                               start;
  logic                               accepted;
  logic                               beat;
  logic                               desc_done;
  logic                               desc_taken;
  logic                               own_beat;
  logic                               pick_record;
  logic                               shown_q;
  logic                               shown_record_q;

  assign index_mask = RingIdxW'((RingIdxW + 1)'(1) << client_fetch_cfg_i.ring_size_log2) - 1'b1;

  // One descriptor read at a time, into a free slot. The first waits for the scratchpads to
  // finish their initialization, so that the window of a layer never includes it.
  assign start = !request_q && !pending_q && !desc_valid_q && sched_fetch_run_i
      && !spad_fetch_init_busy_i && client_fetch_cfg_i.enable
      && (index_q != client_fetch_cfg_i.ring_tail);
  assign accepted = request_q && !pick_record && cmd_dma_desc_ready_i;
  assign own_beat = dma_cmd_desc_valid_i && (dma_cmd_desc_tag_i == TagOwn);
  assign beat = own_beat && pending_q;
  assign read_done = beat && dma_cmd_desc_last_i;
  assign desc_taken = fetch_decode_valid_o && decode_fetch_ready_i;

  // An attention descriptor's level table is read when the decoder takes the descriptor, and
  // its beats go straight to the decoder, which checks each level as it arrives. The read is
  // aligned down to 128 bytes so that it never crosses 4 KiB, and a misaligned base is refused
  // by the decoder. The next descriptor read waits for the table.
  assign attn = (desc_q[0][OpcodeW-1:0] == OpcodeW'(OpAttn));
  assign table_base = desc_q[InBaseBeat][AxiAddrW-1:7];
  assign table_start = desc_taken && attn;
  assign table_done = read_done && (table_phase_q || codebook_phase_q);
  assign desc_done = read_done && !table_phase_q && !codebook_phase_q;

  // A codebook is one beat from its base aligned down to 16 bytes, read when the decoder takes
  // a descriptor of a weighted mode with a codebook, before any rule is applied. Its beat goes
  // to the decoder on the table port.
  assign codebook = kb_codebook_read(
      fetch_decode_desc_o.ctrl.opcode, fetch_decode_desc_o.ctrl.codebook
  );
  assign codebook_line = {
    desc_q[CodebookBeat][CodebookLsb+32+:8],
    desc_q[CodebookBeat][CodebookLsb+LineAlignW+:32-LineAlignW]
  };
  assign codebook_start = desc_taken && codebook;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (cmd_all_clear_i) begin
      index_q <= client_fetch_head_i;
    end else if (start) begin
      index_q <= (index_q + 1'b1) & index_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_q <= '0;
    end else if (start) begin
      address_q <= {BaseW'(client_fetch_cfg_i.ring_base + BaseW'(index_q)), 7'b0};
    end else if (table_start) begin
      address_q <= {table_base, 7'b0};
    end else if (codebook_start) begin
      address_q <= {codebook_line, LineAlignW'(0)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_phase_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      table_phase_q <= 1'b0;
    end else if (table_start) begin
      table_phase_q <= 1'b1;
    end else if (table_done) begin
      table_phase_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      codebook_phase_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      codebook_phase_q <= 1'b0;
    end else if (codebook_start) begin
      codebook_phase_q <= 1'b1;
    end else if (table_done) begin
      codebook_phase_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      request_q <= 1'b0;
    end else if (start || table_start || codebook_start) begin
      request_q <= 1'b1;
    end else if (accepted) begin
      request_q <= 1'b0;
    end
  end

  // beats arrive in address order without backpressure
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      beat_q    <= '0;
    end else if (cmd_all_clear_i) begin
      pending_q <= 1'b0;
      beat_q    <= '0;
    end else begin
      if (accepted) begin
        pending_q <= 1'b1;
      end else if (read_done) begin
        pending_q <= 1'b0;
      end
      if (beat) begin
        beat_q <= read_done ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat && !table_phase_q && !codebook_phase_q) begin
      desc_q[beat_q] <= dma_cmd_desc_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      desc_valid_q <= 1'b0;
    end else if (desc_done) begin
      desc_valid_q <= 1'b1;
    end else if (desc_taken) begin
      desc_valid_q <= 1'b0;
    end
  end

  // ROI record reads share the port and go first. A request once shown stays until taken.
  assign pick_record = shown_q ? shown_record_q : roi_fetch_read_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q        <= 1'b0;
      shown_record_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      shown_q        <= 1'b0;
      shown_record_q <= 1'b0;
    end else begin
      shown_q        <= cmd_dma_desc_valid_o && !cmd_dma_desc_ready_i;
      shown_record_q <= pick_record;
    end
  end

  assign cmd_dma_desc_valid_o = pick_record ? roi_fetch_read_valid_i : request_q;
  assign cmd_dma_desc_addr_o = pick_record ? roi_fetch_read_addr_i : address_q;
  assign cmd_dma_desc_len_o = pick_record ? CmdReadLenW'(RoiRecordBeats - 1)
      : codebook_phase_q ? '0 : CmdReadLenW'(DescBeats - 1);
  assign cmd_dma_desc_tag_o = pick_record ? TagRecord + CmdReadTagW'(roi_fetch_read_slot_i)
      : TagOwn;
  assign fetch_roi_read_ready_o = pick_record && cmd_dma_desc_ready_i;

  // record beats, tagged by slot
  assign fetch_roi_beat_valid_o = dma_cmd_desc_valid_i && (dma_cmd_desc_tag_i != TagOwn);
  assign fetch_roi_beat_slot_o = (dma_cmd_desc_tag_i != TagRecord);
  assign fetch_roi_beat_data_o = dma_cmd_desc_data_i;

  // Nothing goes to the decoder while a switch is pending or the block drains. A drain that
  // abandons a switch lowers the hold, and a descriptor taken then would raise its level-table
  // or codebook read in the drain, so it waits instead and the drain's clear drops it.
  assign fetch_decode_valid_o = desc_valid_q && !client_fetch_hold_i && sched_fetch_run_i;
  assign fetch_decode_desc_o = kb_desc_t'(desc_q);
  assign fetch_decode_table_valid_o = beat && (table_phase_q || codebook_phase_q);
  assign fetch_decode_table_data_o = dma_cmd_desc_data_i;
  assign fetch_busy_o = request_q || pending_q;

endmodule
