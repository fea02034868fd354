module kb_dma_walk
  import kb_pkg::*;
  import kb_dma_pkg::*;
#(
    parameter bit Elements = 1'b1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clr_i,
    input  logic                           box_valid_i,
    input  kb_dma_box_t                    box_i,
    input  logic          [ LoadSlotW-1:0] box_tag_i,
    output logic                           box_ready_o,
    input  logic          [SplitSlots-1:0] split_free_i,
    output logic                           burst_valid_o,
    output kb_dma_burst_t                  burst_o,
    input  logic                           burst_ready_i,
    output logic                           busy_o
);

  localparam int unsigned Dims = 4;
  localparam int unsigned DivW = PageW + 1;

  typedef enum logic [1:0] {
    IterIdle,
    IterSetup,
    IterPrime,
    IterRun
  } iter_state_e;

  typedef struct packed {
    logic       contiguous;
    logic       any;
    logic [1:0] dim;
  } step_t;

  // box iterator
  iter_state_e                    iter_state_q;
  kb_dma_box_t                    box_q;
  logic          [ LoadSlotW-1:0] tag_q;
  logic          [      IdxW-1:0] last_index_q      [Dims];
  logic          [      IdxW-1:0] index_q           [Dims];
  logic          [  AxiAddrW-1:0] level_addr_q      [Dims];
  logic          [     SizeW-1:0] size_body_q;
  logic          [     SizeW-1:0] size_tail_q;
  logic          [ RunBytesW-1:0] span_body_q;
  logic          [ RunBytesW-1:0] span_tail_q;
  logic                           box_empty;
  logic                           setup_done;
  logic                           run_step;
  logic                           group_last;
  logic                           contiguous;
  logic                           contiguous_body_q;
  logic                           contiguous_tail_q;
  logic          [  AxiAddrW-1:0] level_step_q      [Dims];
  logic          [  AxiAddrW-1:0] step_base         [Dims];
  logic          [  AxiAddrW-1:0] step_next         [Dims];
  logic          [          31:0] stride            [Dims];
  logic          [     SizeW-1:0] run_elem_size;
  logic          [     SizeW-1:0] run_last_size;
  logic          [     SizeW-1:0] single_size;
  logic          [ RunBytesW-1:0] run_last_start;
  logic          [      Dims-1:0] at_last_next;
  step_t                          step_q;
  logic          [           1:0] step_dim;
  logic                           step_any;
  kb_dma_run_t                    run_next;

  // run queue between iterator and splitter
  logic                           run_push;
  logic                           run_room;
  logic                           run_valid;
  kb_dma_run_t                    run_q;
  logic                           run_take;
  logic          [           1:0] run_count;
  logic          [      Dims-1:0] at_last_q;
  logic          [      Dims-1:0] single_q;

  // splitter
  logic                           split_valid_q;
  kb_dma_run_t                    split_run_q;
  logic          [  AxiAddrW-1:0] pos_q;
  logic          [ RunBytesW-1:0] left_q;
  logic                           first_q;
  logic          [ RunBytesW-1:0] left_page_q;
  logic signed   [   RunBytesW:0] before_page_q;
  logic          [       PageW:0] to_page_q;
  logic          [     BeatW-1:0] past_last;
  logic                           run_final_q;
  logic                           in_last_elem_q;
  logic          [     BeatW-1:0] past_last_q;
  logic          [       PageW:0] run_to_page;
  logic                           run_final_next;
  logic                           run_in_last_elem;
  logic          [      IdxW-1:0] elem_q;
  logic          [     BeatW-1:0] skip_q;
  logic                           tail_q;
  logic          [SplitSlotW-1:0] tail_slot_q;
  logic                           run_final;
  logic          [ RunBytesW-1:0] burst_bytes;
  logic          [ RunBytesW+1:0] beat_span;
  logic                           in_last_elem;
  logic                           need_div;
  logic          [      IdxW-1:0] elem_next;
  logic          [     BeatW-1:0] skip_next;
  logic                           head_needed;
  logic          [SplitSlots-1:0] split_busy_q;
  logic                           split_free_any;
  logic          [SplitSlotW-1:0] split_pick;
  logic                           emit;
  logic                           out_free;
  kb_dma_burst_t                  burst_next;
  logic                           unused_run;

  // divider for splits inside a run
  logic                           div_busy_q;
  logic                           div_done_q;
  logic          [           3:0] div_count_q;
  logic          [      DivW-1:0] div_num_q;
  logic          [      DivW-1:0] div_quo_q;
  logic          [     SizeW-1:0] div_rem_q;
  logic          [       SizeW:0] div_trial;
  logic                           div_start;

  // output register
  logic                           out_valid_q;
  kb_dma_burst_t                  out_q;

  // iterator setup
  assign box_empty = (box_q.count0 == '0) || (box_q.count1 == '0) || (box_q.count2 == '0)
      || (box_q.count3 == '0);
  assign setup_done = (iter_state_q == IterSetup) && run_room;
  assign box_ready_o = (iter_state_q == IterIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iter_state_q <= IterIdle;
    end else if (clr_i) begin
      iter_state_q <= IterIdle;
    end else begin
      unique case (iter_state_q)
        IterIdle: begin
          if (box_valid_i) begin
            iter_state_q <= IterSetup;
          end
        end
        IterSetup: begin
          if (setup_done) begin
            iter_state_q <= box_empty ? IterIdle : IterPrime;
          end
        end
        IterPrime: begin
          iter_state_q <= IterRun;
        end
        IterRun: begin
          if (run_step && !step_any) begin
            iter_state_q <= IterIdle;
          end
        end
        // unreachable, the four states fill the encoding
        // verilator coverage_off
        default: iter_state_q <= IterIdle;
        // verilator coverage_on
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (box_ready_o && box_valid_i) begin
      box_q <= box_i;
      tag_q <= box_tag_i;
    end
  end

  // derived sizes, taken in the setup cycle
  always_ff @(posedge clk_i) begin
    if (iter_state_q == IterSetup) begin
      size_body_q <= kb_dma_size(box_q.elem_bytes);
      size_tail_q <= kb_dma_size(box_q.elem_last_bytes);
      span_body_q <= RunBytesW'(RunBytesW'(box_q.count0 - 1'b1) * RunBytesW'(kb_dma_size(
          box_q.elem_bytes
      )));
      span_tail_q <= RunBytesW'(RunBytesW'(box_q.count0 - 1'b1) * RunBytesW'(kb_dma_size(
          box_q.elem_last_bytes
      )));
      contiguous_body_q <= (box_q.count0 > IdxW'(1)) && (box_q.stride0 == 32'(kb_dma_size(
          box_q.elem_bytes
      )));
      contiguous_tail_q <= (box_q.count0 > IdxW'(1)) && (box_q.stride0 == 32'(kb_dma_size(
          box_q.elem_last_bytes
      )));
      last_index_q[0] <= box_q.count0 - 1'b1;
      last_index_q[1] <= box_q.count1 - 1'b1;
      last_index_q[2] <= box_q.count2 - 1'b1;
      last_index_q[3] <= box_q.count3 - 1'b1;
    end
  end

  // run shape
  always_comb begin
    unique case (box_q.group_dim)
      2'd1: group_last = at_last_q[1];
      2'd2: group_last = at_last_q[2];
      2'd3: group_last = at_last_q[3];
      default: group_last = 1'b0;
    endcase
  end

  assign run_elem_size = group_last ? size_tail_q : size_body_q;
  assign run_last_size = (group_last || (box_q.group_dim == 2'd0)) ? size_tail_q : size_body_q;
  assign run_last_start = group_last ? span_tail_q : span_body_q;
  assign single_size = ((box_q.group_dim == 2'd0) && at_last_q[0]) ? size_tail_q : run_elem_size;

  always_comb begin
    run_next = '0;
    run_next.tag = tag_q;
    run_next.i1 = MapIdxW'(index_q[1]);
    run_next.i2 = MapIdxW'(index_q[2]);
    run_next.i3 = MapIdxW'(index_q[3]);
    if (iter_state_q == IterSetup) begin
      run_next.empty = 1'b1;
      run_next.box_last = 1'b1;
    end else if (contiguous) begin
      run_next.addr = level_addr_q[1];
      run_next.bytes = run_last_start + RunBytesW'(run_last_size);
      run_next.last_start = run_last_start;
      run_next.elem_size = run_elem_size;
      run_next.last_size = run_last_size;
      run_next.i0 = '0;
      run_next.i0_last = last_index_q[0];
      run_next.count = box_q.count0;
      run_next.box_last = !step_any;
    end else begin
      run_next.addr = level_addr_q[0];
      run_next.bytes = RunBytesW'(single_size);
      run_next.last_start = '0;
      run_next.elem_size = single_size;
      run_next.last_size = single_size;
      run_next.i0 = index_q[0];
      run_next.i0_last = index_q[0];
      run_next.count = IdxW'(1);
      run_next.box_last = !step_any;
    end
  end

  // The next step is chosen a cycle ahead from the index flags it will see, so that a step only
  // selects among registers.
  assign run_step = (iter_state_q == IterRun) && run_room;

  function automatic step_t choose_step(input logic [Dims-1:0] at_last);
    step_t choice;
    logic  group_at_last;
    unique case (box_q.group_dim)
      2'd1: group_at_last = at_last[1];
      2'd2: group_at_last = at_last[2];
      2'd3: group_at_last = at_last[3];
      default: group_at_last = 1'b0;
    endcase
    choice.contiguous = group_at_last ? contiguous_tail_q : contiguous_body_q;
    choice.any = 1'b0;
    choice.dim = 2'd0;
    for (int d = Dims - 1; d >= 0; d--) begin
      if (!at_last[d] && !(choice.contiguous && d == 0)) begin
        choice.any = 1'b1;
        choice.dim = 2'(d);
      end
    end
    return choice;
  endfunction

  always_comb begin
    at_last_next = at_last_q;
    for (int d = 0; d < Dims; d++) begin
      if (d < int'(step_dim)) begin
        at_last_next[d] = single_q[d];
      end else if (d == int'(step_dim)) begin
        at_last_next[d] = (index_q[d] + 1'b1 == last_index_q[d]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (iter_state_q == IterPrime) begin
      step_q <= choose_step(at_last_q);
    end else if (run_step && step_any) begin
      step_q <= choose_step(at_last_next);
    end
  end

  assign contiguous = step_q.contiguous;
  assign step_any   = step_q.any;
  assign step_dim   = step_q.dim;

  // One adder a level serves the steps and, in the priming cycle, the first stride from the
  // base, so that no add sits behind the setup's load of the base.
  always_comb begin
    for (int d = 0; d < Dims; d++) begin
      step_base[d] = (iter_state_q == IterPrime) ? level_step_q[d] : level_step_q[step_dim];
      step_next[d] = kb_dma_add_stride(step_base[d], stride[d]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (iter_state_q == IterSetup) begin
      for (int d = 0; d < Dims; d++) begin
        index_q[d] <= '0;
        level_addr_q[d] <= box_q.base;
        level_step_q[d] <= box_q.base;
        at_last_q[d] <= (box_count(d) == IdxW'(1));
        single_q[d] <= (box_count(d) == IdxW'(1));
      end
    end else if (iter_state_q == IterPrime) begin
      for (int d = 0; d < Dims; d++) begin
        level_step_q[d] <= step_next[d];
      end
    end else if (run_step && step_any) begin
      at_last_q <= at_last_next;
      for (int d = 0; d < Dims; d++) begin
        if (d < int'(step_dim)) begin
          index_q[d] <= '0;
          level_addr_q[d] <= level_step_q[step_dim];
          level_step_q[d] <= step_next[d];
        end else if (d == int'(step_dim)) begin
          index_q[d] <= index_q[d] + 1'b1;
          level_addr_q[d] <= level_step_q[step_dim];
          level_step_q[d] <= step_next[d];
        end
      end
    end
  end

  // every call has a constant index, so the case is folded and its counters never run
  // verilator coverage_off
  function automatic logic [IdxW-1:0] box_count(input int dim);
    unique case (dim)
      0: return box_q.count0;
      1: return box_q.count1;
      2: return box_q.count2;
      default: return box_q.count3;
    endcase
  endfunction
  // verilator coverage_on

  // each level keeps its next address ready, so a step only picks a register
  assign stride[0] = box_q.stride0;
  assign stride[1] = box_q.stride1;
  assign stride[2] = box_q.stride2;
  assign stride[3] = box_q.stride3;

  // runs queue up ahead of the splitter, so that the step never waits on a split decision
  assign run_push  = run_step || (setup_done && box_empty);

  kb_fifo #(
      .T    (kb_dma_run_t),
      .Depth(2)
  ) u_run_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (run_push),
      .in_ready_o (run_room),
      .in_data_i  (run_next),
      .out_valid_o(run_valid),
      .out_ready_i(run_take),
      .out_data_o (run_q),
      .count_o    (run_count)
  );

  // splitter at page boundaries
  assign unused_run = ^split_run_q;
  assign out_free = !out_valid_q || burst_ready_i;
  // The page room, the distance to the last element and the compares on them come from flops,
  // because the emit decision that they feed enables every register of the burst. A burst that
  // is not the run's last ends at the page, so the counts that follow it are kept ready, one
  // page room lower, in left_page_q and before_page_q, and the compares are made on those.
  assign run_final = run_final_q;
  assign burst_bytes = run_final ? left_q : RunBytesW'(to_page_q);
  assign past_last = past_last_q;
  assign beat_span = (RunBytesW + 2)'(pos_q[BeatW-1:0]) + (RunBytesW + 2)'(burst_bytes) - 1'b1;
  assign in_last_elem = in_last_elem_q;
  assign run_to_page = (PageW + 1)'(PageBytes) - {1'b0, run_q.addr[PageW-1:0]};
  assign run_final_next = run_q.empty || (run_q.bytes <= RunBytesW'(run_to_page));
  assign run_in_last_elem = (run_q.last_start <= RunBytesW'(run_to_page));
  assign need_div = Elements && !run_final && !in_last_elem;

  always_comb begin
    if (in_last_elem) begin
      elem_next = split_run_q.i0_last;
      skip_next = BeatW'(past_last);
    end else begin
      elem_next = elem_q + IdxW'(div_quo_q);
      skip_next = BeatW'(div_rem_q);
    end
  end

  assign head_needed = Elements && !run_final && (skip_next != '0);
  assign split_free_any = !(&split_busy_q);
  assign split_pick = split_busy_q[0] ? SplitSlotW'(1) : SplitSlotW'(0);
  assign emit = split_valid_q && out_free && (!need_div || div_done_q)
      && (!head_needed || split_free_any);
  assign run_take = run_valid && (!split_valid_q || emit && run_final);

  always_comb begin
    burst_next = '0;
    burst_next.addr = pos_q;
    burst_next.len = split_run_q.empty ? '0 : AxiLenW'(beat_span >> BeatW);
    burst_next.i0 = elem_q;
    burst_next.i0_last = split_run_q.i0_last;
    burst_next.i1 = split_run_q.i1;
    burst_next.i2 = split_run_q.i2;
    burst_next.i3 = split_run_q.i3;
    burst_next.elem_size = split_run_q.elem_size;
    burst_next.last_size = split_run_q.last_size;
    burst_next.offset = $signed({1'b0, pos_q[BeatW-1:0]}) - $signed({1'b0, skip_q});
    burst_next.tail = tail_q;
    burst_next.tail_slot = tail_slot_q;
    burst_next.run_first = first_q;
    burst_next.run_count = split_run_q.count;
    burst_next.box_last = split_run_q.box_last && run_final;
    burst_next.empty = split_run_q.empty;
    burst_next.tag = split_run_q.tag;
    if (run_final) begin
      burst_next.i0_stop = split_run_q.i0_last;
    end else begin
      burst_next.i0_stop = (skip_next != '0) ? elem_next : elem_next - 1'b1;
      burst_next.head = head_needed;
      burst_next.head_slot = split_pick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
    end else if (clr_i) begin
      split_valid_q <= 1'b0;
    end else if (run_take) begin
      split_valid_q <= 1'b1;
    end else if (emit && run_final) begin
      split_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_take) begin
      split_run_q <= run_q;
      pos_q <= run_q.addr;
      left_q <= run_q.bytes;
      first_q <= 1'b1;
      to_page_q <= run_to_page;
      run_final_q <= run_final_next;
      in_last_elem_q <= run_in_last_elem;
      past_last_q <= BeatW'(run_to_page) - BeatW'(run_q.last_start);
      left_page_q <= run_q.bytes + RunBytesW'(run_q.addr[PageW-1:0]) - RunBytesW'(PageBytes);
      before_page_q <= $signed(
          {1'b0, run_q.last_start} + (RunBytesW + 1)'(run_q.addr[PageW-1:0])
          - (RunBytesW + 1)'(PageBytes)
      );
      elem_q <= run_q.i0;
      skip_q <= '0;
      tail_q <= 1'b0;
      tail_slot_q <= '0;
    end else if (emit && !run_final) begin
      pos_q <= {pos_q[AxiAddrW-1:PageW] + 1'b1, PageW'(0)};
      left_q <= left_page_q;
      first_q <= 1'b0;
      left_page_q <= left_page_q - RunBytesW'(PageBytes);
      before_page_q <= before_page_q - $signed((RunBytesW + 1)'(PageBytes));
      to_page_q <= (PageW + 1)'(PageBytes);
      run_final_q <= split_run_q.empty || (left_page_q <= RunBytesW'(PageBytes));
      in_last_elem_q <= (before_page_q <= $signed((RunBytesW + 1)'(PageBytes)));
      past_last_q <= BeatW'(PageBytes) - BeatW'(before_page_q);
      elem_q <= elem_next;
      skip_q <= skip_next;
      tail_q <= head_needed;
      tail_slot_q <= split_pick;
    end
  end

  // split slot ownership, released by the read side once both halves are in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_busy_q <= '0;
    end else if (clr_i) begin
      split_busy_q <= '0;
    end else begin
      for (int s = 0; s < SplitSlots; s++) begin
        if (emit && head_needed && (split_pick == SplitSlotW'(s))) begin
          split_busy_q[s] <= 1'b1;
        end else if (split_free_i[s]) begin
          split_busy_q[s] <= 1'b0;
        end
      end
    end
  end

  // restoring divide of the bytes past the element start by the element size
  assign div_start = split_valid_q && need_div && !div_busy_q && !div_done_q;
  assign div_trial = {div_rem_q, div_num_q[DivW-1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_busy_q  <= 1'b0;
      div_done_q  <= 1'b0;
      div_count_q <= '0;
    end else if (clr_i) begin
      div_busy_q  <= 1'b0;
      div_done_q  <= 1'b0;
      div_count_q <= '0;
    end else if (div_start) begin
      div_busy_q  <= 1'b1;
      div_count_q <= 4'(DivW - 1);
    end else if (div_busy_q) begin
      div_count_q <= div_count_q - 1'b1;
      if (div_count_q == '0) begin
        div_busy_q <= 1'b0;
        div_done_q <= 1'b1;
      end
    end else if (emit) begin
      div_done_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (div_start) begin
      div_num_q <= DivW'(skip_q) + DivW'(burst_bytes);
      div_quo_q <= '0;
      div_rem_q <= '0;
    end else if (div_busy_q) begin
      div_num_q <= {div_num_q[DivW-2:0], 1'b0};
      if (div_trial >= {1'b0, split_run_q.elem_size}) begin
        div_rem_q <= SizeW'(div_trial - {1'b0, split_run_q.elem_size});
        div_quo_q <= {div_quo_q[DivW-2:0], 1'b1};
      end else begin
        div_rem_q <= SizeW'(div_trial);
        div_quo_q <= {div_quo_q[DivW-2:0], 1'b0};
      end
    end
  end

  // burst output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (clr_i) begin
      out_valid_q <= 1'b0;
    end else if (emit) begin
      out_valid_q <= 1'b1;
    end else if (burst_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      out_q <= burst_next;
    end
  end

  assign burst_valid_o = out_valid_q;
  assign burst_o = out_q;
  assign busy_o = (iter_state_q != IterIdle) || (run_count != '0) || split_valid_q || out_valid_q;

endmodule
