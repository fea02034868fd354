module kb_vpu_pack
  import kb_pkg::*;
  import kb_vpu_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         cmd_all_clear_i,
    input  logic                                         vpu_pack_valid_i,
    input  kb_vpu_pack_t                                 vpu_pack_i,
    input  logic         [     LaneCount-1:0][LaneW-1:0] vpu_pack_lane_i,
    output logic                                         pack_out_valid_o,
    output logic                                         pack_out_store_o,
    output logic                                         pack_out_last_o,
    output logic                                         pack_out_o_last_o,
    output logic         [      OfsAddrW-1:0]            pack_out_addr_o,
    output logic         [StrobesPerWord-1:0]            pack_out_strobe_o,
    output logic         [      OfsWordW-1:0]            pack_out_data_o
);

  localparam int unsigned RecordW = 2;
  localparam int unsigned PartW = 2;
  localparam int unsigned PushW = 2;

  logic [            1:0] phase_words;
  logic                   phase_tail;
  logic [            1:0] phase_record;
  logic [            1:0] phase_part;
  logic [  LaneCount-1:0] phase_used;
  logic [PackStrobes-1:0] phase_strobe;
  logic [ PlaceCount-1:0] place_hot;
  logic [8*PackBytes-1:0] placed;
  logic [PackStrobes-1:0] placed_strobe;
  logic [8*PackBytes-1:0] kept;
  logic [PackStrobes-1:0] kept_strobe;
  logic [      PushW-1:0] arrive_words;
  logic                   push;
  logic                   update;

  // packer state, word 0 is the next to leave
  logic [8*PackBytes-1:0] window_q;
  logic [PackStrobes-1:0] strobe_q;
  logic [      PushW-1:0] pushes_q;
  logic [    RecordW-1:0] record_q;
  logic [      PartW-1:0] part_q;
  logic [     PixelW-1:0] pixel_q;
  logic [            1:0] groups_log2_q;
  logic                   store_q;
  logic                   final_q;
  logic                   o_last_q;

  assign phase_words = kb_vpu_phase(vpu_pack_i.phase).words;
  assign phase_tail = kb_vpu_phase(vpu_pack_i.phase).tail;
  assign phase_record = kb_vpu_phase(vpu_pack_i.phase).record;
  assign phase_part = kb_vpu_phase(vpu_pack_i.phase).part;
  assign phase_used = kb_vpu_phase(vpu_pack_i.phase).used;
  assign phase_strobe = kb_vpu_phase(vpu_pack_i.phase).strobe;
  assign push = (pushes_q != '0);
  assign update = vpu_pack_valid_i || push;

  always_comb begin
    place_hot = '0;
    place_hot[{vpu_pack_i.phase[PhaseW-1], vpu_pack_i.phase[ChannelGroupW-1:0]}] = 1'b1;
  end

  // lane placement
  always_comb begin
    placed = '0;
    placed_strobe = '0;
    if (vpu_pack_i.offsets) begin
      for (int p = 0; p < PlaceCount; p++) begin
        for (int l = 0; l < LaneCount; l++) begin
          placed[8*LaneOffsets[p][l]+:LaneW] |= {LaneW{place_hot[p] && phase_used[l]}}
              & vpu_pack_lane_i[l];
        end
      end
      placed_strobe = phase_strobe;
    end else begin
      for (int l = 0; l < LaneCount; l++) begin
        placed[8*l+:8] = vpu_pack_lane_i[l][7:0];
      end
      placed_strobe[StrobesPerWord-1:0] = '1;
    end
  end

  // A group arrives only once the words before its partial first word have left, so the
  // partial word is at position 0 after this cycle's push.
  always_comb begin
    if (vpu_pack_i.pixel_first) begin
      kept = '0;
      kept_strobe = '0;
    end else if (push) begin
      kept = {{WordBytes{8'h00}}, window_q[8*PackBytes-1:8*WordBytes]};
      kept_strobe = {{StrobesPerWord{1'b0}}, strobe_q[PackStrobes-1:StrobesPerWord]};
    end else begin
      kept = window_q;
      kept_strobe = strobe_q;
    end
  end

  assign arrive_words = !vpu_pack_i.offsets ? PushW'(1)
      : phase_words + PushW'(vpu_pack_i.group_last && phase_tail);

  always_ff @(posedge clk_i) begin
    if (vpu_pack_valid_i) begin
      window_q <= kept | placed;
      strobe_q <= kept_strobe | placed_strobe;
    end else if (push) begin
      window_q <= {{WordBytes{8'h00}}, window_q[8*PackBytes-1:8*WordBytes]};
      strobe_q <= {{StrobesPerWord{1'b0}}, strobe_q[PackStrobes-1:StrobesPerWord]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushes_q <= '0;
    end else if (cmd_all_clear_i) begin
      pushes_q <= '0;
    end else if (update) begin
      pushes_q <= pushes_q - PushW'(push) + (vpu_pack_valid_i ? arrive_words : '0);
    end
  end

  // word position of word 0 in the pixel's records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
      part_q   <= '0;
    end else if (vpu_pack_valid_i && vpu_pack_i.pixel_first) begin
      record_q <= phase_record;
      part_q   <= phase_part;
    end else if (push) begin
      if (part_q == PartW'(WordsPerRecord - 1)) begin
        record_q <= record_q + 1'b1;
        part_q   <= '0;
      end else begin
        part_q <= part_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pixel_q       <= '0;
      groups_log2_q <= '0;
      store_q       <= 1'b0;
      final_q       <= 1'b0;
      o_last_q      <= 1'b0;
    end else if (cmd_all_clear_i) begin
      final_q <= 1'b0;
    end else if (vpu_pack_valid_i) begin
      pixel_q       <= vpu_pack_i.pixel;
      groups_log2_q <= vpu_pack_i.phase[ChannelGroupW+:2];
      store_q       <= vpu_pack_i.to_store;
      final_q       <= vpu_pack_i.post_last;
      o_last_q      <= vpu_pack_i.o_last;
    end
  end

  // outgoing word
  assign pack_out_valid_o  = push;
  assign pack_out_store_o  = store_q;
  assign pack_out_last_o   = final_q && (pushes_q == PushW'(1));
  assign pack_out_o_last_o = o_last_q;
  assign pack_out_addr_o   = {(pixel_q << groups_log2_q) + PixelW'(record_q), part_q};
  assign pack_out_strobe_o = strobe_q[StrobesPerWord-1:0];
  assign pack_out_data_o   = window_q[8*WordBytes-1:0];

endmodule
