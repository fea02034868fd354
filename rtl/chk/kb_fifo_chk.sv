module kb_fifo_chk #(
    parameter  int unsigned Width  = 1,
    parameter  int unsigned Depth  = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clr_i,
    input logic              in_valid_i,
    input logic              in_ready_o,
    input logic [ Width-1:0] in_data_i,
    input logic              out_valid_o,
    input logic              out_ready_i,
    input logic [ Width-1:0] out_data_o,
    input logic [CountW-1:0] count_o
);

  // output latency of the RAM form: write, read, buffer
  localparam int unsigned LatencyMax = 3;

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // known controls
  a_controls_known :
  assert property (!$isunknown({clr_i, in_valid_i, out_ready_i, in_ready_o, out_valid_o}));

  a_count_known :
  assert property (!$isunknown(count_o));

  // no push when full, no pop when empty
  a_no_push_when_full :
  assert property (push |-> count_o < CountW'(Depth));

  a_ready_when_room :
  assert property (in_ready_o == (count_o != CountW'(Depth)));

  a_no_pop_when_empty :
  assert property (out_valid_o |-> count_o != '0);

  // count follows pushes and pops
  a_count_step :
  assert property (!clr_i |=> count_o == $past(count_o) + $past(push) - $past(pop));

  a_count_cleared :
  assert property (clr_i |=> count_o == '0);

  // output held until taken
  a_out_held :
  assert property (out_valid_o && !out_ready_i && !clr_i |=> out_valid_o);

  a_out_data_held :
  assert property (out_valid_o && !out_ready_i && !clr_i |=> $stable(out_data_o));

  a_out_progress :
  assert property (count_o != '0 && !clr_i |-> ##[0:LatencyMax] (out_valid_o || clr_i));

  c_full :
  cover property (count_o == CountW'(Depth));

  c_push_pop_full :
  cover property (count_o == CountW'(Depth) && pop ##1 push);

  // every word pushed leaves once, in order
  logic        [Width-1:0] model_q     [$];
  logic        [Width-1:0] model_head;
  int unsigned             model_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q.delete();
    end else if (clr_i) begin
      model_q.delete();
    end else begin
      if (pop && (model_q.size() != 0)) begin
        void'(model_q.pop_front());
      end
      if (push) begin
        model_q.push_back(in_data_i);
      end
    end
  end

  always_comb begin
    model_count = model_q.size();
    model_head  = (model_q.size() != 0) ? model_q[0] : '0;
  end

  a_count_matches_model :
  assert property (int'(count_o) == model_count);

  a_pop_in_order :
  assert property (pop && !clr_i |-> model_count != 0 && out_data_o === model_head);

endmodule
