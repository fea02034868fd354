module kb_dma_walk_chk
  import kb_dma_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        split_valid_q,
    input logic                        run_take,
    input logic                        emit,
    input logic                        run_final_q,
    input logic                        in_last_elem_q,
    input logic        [    BeatW-1:0] past_last_q,
    input logic        [RunBytesW-1:0] left_q,
    input logic        [      PageW:0] to_page_q,
    input logic                        split_empty,
    input logic        [RunBytesW-1:0] run_last_start,
    input logic signed [  RunBytesW:0] before_page_q
);

  // bytes from the burst start to the start of the run's last element
  logic signed [RunBytesW:0] before_last;
  logic signed [RunBytesW:0] page_room;

  assign page_room = $signed((RunBytesW + 1)'(to_page_q));

  always_ff @(posedge clk_i) begin
    if (run_take) begin
      before_last <= $signed({1'b0, run_last_start});
    end else if (emit && !run_final_q) begin
      before_last <= before_page_q;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // split decisions kept in flops match the counts they follow
  a_run_final :
  assert property (split_valid_q |->
      run_final_q == (split_empty || (left_q <= RunBytesW'(to_page_q))));

  a_in_last_elem :
  assert property (split_valid_q |-> in_last_elem_q == (before_last <= page_room));

  a_past_last :
  assert property (split_valid_q |-> past_last_q == BeatW'(to_page_q) - BeatW'(before_last));

endmodule
