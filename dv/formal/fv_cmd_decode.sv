module fv_cmd_decode
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    cmd_all_clear_i,
    input logic                    fetch_decode_valid_i,
    input kb_desc_t                fetch_decode_desc_i,
    input logic                    fetch_decode_table_valid_i,
    input logic     [AxiDataW-1:0] fetch_decode_table_data_i,
    input logic                    walk_decode_ready_i
);

  logic      decode_fetch_ready;
  logic      decode_walk_valid;
  kb_layer_t decode_walk_layer;
  logic      init_q = 1'b1;

  kb_cmd_decode u_dut (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .cmd_all_clear_i           (cmd_all_clear_i),
      .fetch_decode_valid_i      (fetch_decode_valid_i),
      .fetch_decode_desc_i       (fetch_decode_desc_i),
      .decode_fetch_ready_o      (decode_fetch_ready),
      .fetch_decode_table_valid_i(fetch_decode_table_valid_i),
      .fetch_decode_table_data_i (fetch_decode_table_data_i),
      .decode_walk_valid_o       (decode_walk_valid),
      .decode_walk_layer_o       (decode_walk_layer),
      .walk_decode_ready_i       (walk_decode_ready_i)
  );

  // reset in the first cycle
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

endmodule
