// The decoder's states are named inside it, so the properties are bound there.
module fv_cmd_decode_props (
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_all_clear_i,
    input logic fetch_decode_valid_i,
    input logic decode_fetch_ready_o,
    input logic layer_valid_q,
    input logic idle,
    input logic idle_next,
    input logic check
);

  logic take;
  logic take_q;

  assign take = fetch_decode_valid_i && decode_fetch_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
    end else begin
      take_q <= take && !cmd_all_clear_i;
    end
  end

  // The ready follows the state alone, the decoder leaves idle only on a handshake, and its
  // check step follows one.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_ready_in_idle : assert (decode_fetch_ready_o == (idle && !layer_valid_q));
      a_idle_left_on_take : assert (!idle || take || idle_next);
      a_check_after_take : assert (!check || take_q);
    end
  end

endmodule

bind kb_cmd_decode fv_cmd_decode_props u_props (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cmd_all_clear_i     (cmd_all_clear_i),
    .fetch_decode_valid_i(fetch_decode_valid_i),
    .decode_fetch_ready_o(decode_fetch_ready_o),
    .layer_valid_q       (layer_valid_q),
    .idle                (state_q == StIdle),
    .idle_next           (state_d == StIdle),
    .check               (state_q == StCheck)
);
