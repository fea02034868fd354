module fv_fifo #(
    parameter  int unsigned Depth  = 3,
    parameter  int unsigned Width  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clr_i,
    input logic              in_valid_i,
    input logic [ Width-1:0] in_data_i,
    input logic              out_ready_i,
    input logic [CountW+1:0] mark_i
);

  // output latency of the RAM form: write, read, buffer
  localparam int unsigned LatencyMax = 3;
  localparam int unsigned SeqW = CountW + 2;
  localparam int unsigned WaitW = 3;

  logic              in_ready;
  logic              out_valid;
  logic [ Width-1:0] out_data;
  logic [CountW-1:0] count;
  logic              push;
  logic              pop;

  logic [  SeqW-1:0] pushed_q;
  logic [  SeqW-1:0] popped_q;
  logic              marked_q;
  logic [ Width-1:0] marked_data_q;
  logic [ WaitW-1:0] wait_q;
  logic              init_q = 1'b1;

  logic [  SeqW-1:0] mark_q;

  kb_fifo #(
      .T    (logic [Width-1:0]),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // reset in the first cycle only, clr_i clears later
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // the chosen push is a free constant
  always_ff @(posedge clk_i) begin
    mark_q <= mark_i;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (mark_i == mark_q);
    end
  end

  // sequence numbers of pushes and pops, and the data of one chosen push
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
      marked_q <= 1'b0;
      wait_q   <= '0;
    end else if (clr_i) begin
      pushed_q <= '0;
      popped_q <= '0;
      marked_q <= 1'b0;
      wait_q   <= '0;
    end else begin
      pushed_q <= pushed_q + SeqW'(push);
      popped_q <= popped_q + SeqW'(pop);
      if (push && (pushed_q == mark_i)) begin
        marked_q <= 1'b1;
      end else if (pop && (popped_q == mark_i)) begin
        marked_q <= 1'b0;
      end
      wait_q <= ((count != '0) && !out_valid) ? wait_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && (pushed_q == mark_i)) begin
      marked_data_q <= in_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      a_count_matches : assert (count == CountW'(pushed_q - popped_q));
      a_no_push_when_full : assert (!push || (count < CountW'(Depth)));
      a_ready_when_room : assert (in_ready == (count != CountW'(Depth)));
      a_no_pop_when_empty : assert (!out_valid || (count != '0));
      a_pop_in_order :
      assert (!(pop && (popped_q == mark_i)) || (marked_q && (out_data == marked_data_q)));
      a_out_progress : assert (wait_q <= WaitW'(LatencyMax));
    end
  end

endmodule
