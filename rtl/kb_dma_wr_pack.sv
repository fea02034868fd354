module kb_dma_wr_pack
  import kb_pkg::*;
  import kb_dma_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clr_i,
    input  logic             hold_i,
    input  logic             run_valid_i,
    input  kb_dma_pack_run_t run_i,
    output logic             run_ready_o,
    input  logic             word_valid_i,
    input  kb_store_word_t   word_i,
    output logic             word_ready_o,
    output logic             beat_valid_o,
    output kb_dma_wbeat_t    beat_o,
    input  logic             beat_ready_i,
    output logic             busy_o
);

  localparam int unsigned SpanW = BeatW + 2;

  logic [   BeatW-1:0] pos_q;
  logic [    IdxW-1:0] elem_q;
  logic [AxiDataW-1:0] acc_data_q;
  logic [AxiStrbW-1:0] acc_strb_q;
  logic                flush_q;

  logic                step;
  logic                last_elem;
  logic [   SizeW-1:0] size;
  logic [   BeatW-1:0] pos;
  logic [   SpanW-1:0] end_pos;
  logic [AxiDataW-1:0] rotated;
  logic [AxiStrbW-1:0] first_lanes;
  logic [AxiStrbW-1:0] spill_lanes;
  logic [AxiDataW-1:0] beat_data;
  logic [AxiStrbW-1:0] beat_strb;
  logic [AxiDataW-1:0] spill_data;
  logic                beat_full;
  logic                unused_word_last;

  assign unused_word_last = word_i.last;
  assign step = !hold_i && !flush_q && run_valid_i && word_valid_i && beat_ready_i;
  assign word_ready_o = !hold_i && !flush_q && run_valid_i && beat_ready_i;
  assign last_elem = (elem_q == run_i.last_index);
  assign size = last_elem ? run_i.last_size : run_i.elem_size;
  assign pos = (elem_q == '0) ? run_i.offset : pos_q;
  assign end_pos = SpanW'(pos) + SpanW'(size);
  assign beat_full = (end_pos >= SpanW'(BeatBytes));

  // lanes of this element in the open beat and in the next one
  always_comb begin
    rotated = AxiDataW'({word_i.data, word_i.data} << {pos, 3'b000} >> AxiDataW);
    for (int b = 0; b < AxiStrbW; b++) begin
      first_lanes[b] = (b >= int'(pos)) && (b < int'(end_pos));
      spill_lanes[b] = (b + AxiStrbW < int'(end_pos));
    end
    for (int b = 0; b < AxiStrbW; b++) begin
      beat_data[8*b+:8]  = first_lanes[b] ? rotated[8*b+:8] : acc_data_q[8*b+:8];
      spill_data[8*b+:8] = spill_lanes[b] ? rotated[8*b+:8] : 8'h00;
    end
    beat_strb = acc_strb_q | first_lanes;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
      elem_q <= '0;
      acc_strb_q <= '0;
      flush_q <= 1'b0;
    end else if (clr_i) begin
      pos_q <= '0;
      elem_q <= '0;
      acc_strb_q <= '0;
      flush_q <= 1'b0;
    end else if (flush_q) begin
      if (beat_ready_i && !hold_i) begin
        flush_q <= 1'b0;
        acc_strb_q <= '0;
        pos_q <= '0;
      end
    end else if (step) begin
      elem_q <= last_elem ? '0 : elem_q + 1'b1;
      if (beat_full) begin
        pos_q <= BeatW'(end_pos);
        acc_strb_q <= spill_lanes;
        flush_q <= last_elem && (spill_lanes != '0);
      end else if (last_elem) begin
        pos_q <= '0;
        acc_strb_q <= '0;
      end else begin
        pos_q <= BeatW'(end_pos);
        acc_strb_q <= beat_strb;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      acc_data_q <= beat_full ? spill_data : beat_data;
    end
  end

  // a beat leaves when it fills, at the end of a run, or as the spill of a run's last element
  always_comb begin
    beat_valid_o = 1'b0;
    beat_o.data  = beat_data;
    beat_o.strb  = beat_strb;
    if (flush_q) begin
      beat_valid_o = !hold_i;
      beat_o.data  = acc_data_q;
      beat_o.strb  = acc_strb_q;
    end else if (step) begin
      beat_valid_o = beat_full || last_elem;
    end
  end

  assign run_ready_o = step && last_elem;
  assign busy_o = flush_q || (elem_q != '0);

endmodule
