module kb_agen
  import kb_pkg::*;
  import kb_gather_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            cmd_all_clear_i,
    input  logic            seq_agen_step_valid_i,
    input  kb_step_t        seq_agen_step_i,
    input  kb_deform_step_t seq_agen_deform_i,
    input  kb_attn_step_t   seq_agen_attn_i,
    output logic            seq_agen_step_ready_o,
    input  logic            seq_agen_ref_req_valid_i,
    input  kb_ref_request_t seq_agen_ref_req_i,
    output logic            seq_agen_ref_req_ready_o,
    output logic            agen_seq_ref_valid_o,
    output kb_ref_point_t   agen_seq_ref_o,
    input  logic            agen_seq_ref_ready_i,
    output logic            agen_gather_sample_valid_o,
    output kb_sample_t      agen_gather_sample_o,
    output kb_gather_line_t agen_gather_line_o,
    input  logic            agen_gather_sample_ready_i,
    input  logic            dma_spad_wr_valid_i,
    input  kb_dma_wr_t      dma_spad_wr_i,
    input  logic            vpu_agen_ofs_wr_valid_i,
    input  kb_ofs_wr_t      vpu_agen_ofs_wr_i,
    output logic            agen_cmd_o_free_o,
    output logic            agen_cmd_o_free_half_o
);

  typedef struct packed {
    kb_step_tag_t          tag;
    logic                  in_image;
    logic [HalfWidthW-1:0] y;
    logic [HalfWidthW-1:0] x;
    logic [GroupW-1:0]     group;
    logic                  int4;
    logic                  second_absent;
    logic [HalfWidthW-1:0] half_width;
    logic [PlaneW-1:0]     plane;
    logic [7:0]            pad_value;
  } agen_pos_t;

  logic                       pos_valid_q;
  agen_pos_t                  pos_q;
  agen_pos_t                  pos_d;
  logic                       pos_ready;
  logic                       pos_enable;
  logic                       inside_y;
  logic                       inside_x;
  logic signed     [PosW-1:0] window_y;
  logic signed     [PosW-1:0] window_x;

  logic                       integer_valid;
  logic                       integer_ready;
  logic                       integer_busy;
  logic                       deform_valid;
  logic                       deform_ready;
  logic                       deform_busy;
  logic                       deform_sample_valid;
  kb_sample_t                 deform_sample;
  kb_gather_line_t            deform_line;

  logic                       sample_valid_q;
  kb_sample_t                 sample_q;
  kb_sample_t                 sample_d;
  logic                       sample_ready;
  logic                       sample_enable;
  kb_act_loc_t                first_loc;
  kb_act_loc_t                second_loc;

  // position stage: image test and window coordinates
  assign inside_y = !seq_agen_step_i.pos_y[PosW-1] && ($unsigned(
      seq_agen_step_i.pos_y
  ) < PosW'(seq_agen_step_i.in_h));
  assign inside_x = !seq_agen_step_i.pos_x[PosW-1] && ($unsigned(
      seq_agen_step_i.pos_x
  ) < PosW'(seq_agen_step_i.in_w));
  assign window_y = seq_agen_step_i.pos_y - seq_agen_step_i.window_y;
  assign window_x = seq_agen_step_i.pos_x - seq_agen_step_i.window_x;

  always_comb begin
    pos_d.tag = seq_agen_step_i.tag;
    pos_d.in_image = inside_y && inside_x;
    pos_d.y = window_y[HalfWidthW-1:0];
    pos_d.x = window_x[HalfWidthW-1:0];
    pos_d.group = seq_agen_step_i.group;
    pos_d.int4 = seq_agen_step_i.int4;
    pos_d.second_absent = seq_agen_step_i.second_absent;
    pos_d.half_width = seq_agen_step_i.half_width;
    pos_d.plane = seq_agen_step_i.plane;
    pos_d.pad_value = seq_agen_step_i.pad_value;
  end

  // Integer and deformable steps take paths of different depth, so a step for one path waits
  // until the other is empty and samples leave in step order.
  assign integer_busy = pos_valid_q || sample_valid_q;
  assign integer_valid = seq_agen_step_valid_i && !seq_agen_step_i.deform && !deform_busy;
  assign deform_valid = seq_agen_step_valid_i && seq_agen_step_i.deform && !integer_busy;
  assign seq_agen_step_ready_o = seq_agen_step_i.deform ? (deform_ready && !integer_busy)
      : (integer_ready && !deform_busy);

  assign pos_ready = !pos_valid_q || sample_ready;
  assign pos_enable = integer_valid && pos_ready;
  assign integer_ready = pos_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_valid_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      pos_valid_q <= 1'b0;
    end else if (pos_ready) begin
      pos_valid_q <= integer_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pos_enable) begin
      pos_q <= pos_d;
    end
  end

  // bank stage: one lane, or two for the group pair of an INT4 step
  assign first_loc = kb_act_map(
      pos_q.tag.a_buffer, pos_q.x, pos_q.y, pos_q.group, pos_q.half_width, pos_q.plane
  );
  assign second_loc = kb_act_map(
      pos_q.tag.a_buffer, pos_q.x, pos_q.y, pos_q.group + 1'b1, pos_q.half_width, pos_q.plane
  );

  always_comb begin
    sample_d = '0;
    sample_d.tag = pos_q.tag;
    sample_d.lane[0].en = pos_q.in_image;
    sample_d.lane[0].bank = first_loc.bank[1:0];
    sample_d.lane[0].addr = first_loc.addr;
    sample_d.lane[1].en = pos_q.in_image && pos_q.int4 && !pos_q.second_absent;
    sample_d.lane[1].bank = second_loc.bank[1:0];
    sample_d.lane[1].addr = second_loc.addr;
    sample_d.corner_valid = {2'b00, sample_d.lane[1].en, pos_q.in_image};
    sample_d.integer_pos = 1'b1;
    sample_d.int4 = pos_q.int4;
    sample_d.pad = !pos_q.in_image;
    sample_d.pad_value = pos_q.pad_value;
    sample_d.hit = 1'b1;
  end

  assign sample_ready  = !sample_valid_q || agen_gather_sample_ready_i;
  assign sample_enable = pos_valid_q && sample_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_valid_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      sample_valid_q <= 1'b0;
    end else if (sample_ready) begin
      sample_valid_q <= pos_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_enable) begin
      sample_q <= sample_d;
    end
  end

  // deformable path
  kb_agen_deform u_deform (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .cmd_all_clear_i           (cmd_all_clear_i),
      .seq_agen_step_valid_i     (deform_valid),
      .seq_agen_step_i           (seq_agen_step_i),
      .seq_agen_deform_i         (seq_agen_deform_i),
      .seq_agen_attn_i           (seq_agen_attn_i),
      .seq_agen_step_ready_o     (deform_ready),
      .seq_agen_ref_req_valid_i  (seq_agen_ref_req_valid_i),
      .seq_agen_ref_req_i        (seq_agen_ref_req_i),
      .seq_agen_ref_req_ready_o  (seq_agen_ref_req_ready_o),
      .agen_seq_ref_valid_o      (agen_seq_ref_valid_o),
      .agen_seq_ref_o            (agen_seq_ref_o),
      .agen_seq_ref_ready_i      (agen_seq_ref_ready_i),
      .agen_gather_sample_valid_o(deform_sample_valid),
      .agen_gather_sample_o      (deform_sample),
      .agen_gather_line_o        (deform_line),
      .agen_gather_sample_ready_i(agen_gather_sample_ready_i),
      .dma_spad_wr_valid_i       (dma_spad_wr_valid_i),
      .dma_spad_wr_i             (dma_spad_wr_i),
      .vpu_agen_ofs_wr_valid_i   (vpu_agen_ofs_wr_valid_i),
      .vpu_agen_ofs_wr_i         (vpu_agen_ofs_wr_i),
      .agen_cmd_o_free_o         (agen_cmd_o_free_o),
      .agen_cmd_o_free_half_o    (agen_cmd_o_free_half_o),
      .deform_busy_o             (deform_busy)
  );

  // at most one path holds samples
  assign agen_gather_sample_valid_o = sample_valid_q || deform_sample_valid;
  assign agen_gather_sample_o = deform_sample_valid ? deform_sample : sample_q;
  assign agen_gather_line_o = deform_sample_valid ? deform_line : '0;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{
    seq_agen_step_i.tap,
    seq_agen_step_i.mask_en,
    window_y[PosW-1:HalfWidthW],
    window_x[PosW-1:HalfWidthW],
    first_loc.bank[2],
    second_loc.bank[2]
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
