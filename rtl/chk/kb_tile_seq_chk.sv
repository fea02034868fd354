module kb_tile_seq_chk
  import kb_pkg::*;
(
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic                       cmd_all_clear_i,
  input logic                       cmd_seq_compute_valid_i,
  input kb_compute_t                cmd_seq_compute_i,
  input logic                       cmd_seq_compute_ready_o,
  input logic                       seq_agen_step_valid_o,
  input kb_step_t                   seq_agen_step_o,
  input logic                       seq_agen_step_ready_i,
  input logic                       seq_wspad_rd_valid_o,
  input logic                       seq_wspad_rd_buffer_o,
  input logic        [WgtAddrW-1:0] seq_wspad_rd_addr_o,
  input logic                       seq_mac_shadow_we_o,
  input logic        [         3:0] seq_mac_shadow_row_o,
  input logic                       mac_seq_swap_i,
  input logic                       seq_gather_wgt_ready_o,
  input logic                       gather_seq_pass_pop_i,
  input logic                       seq_cmd_w_free_o,
  input logic                       seq_cmd_w_free_buffer_o
  /* verilator lint_on UNUSEDSIGNAL */
);

  // Passes the walker has emitted and the gather has not yet claimed. The walker runs ahead
  // by at most the sample queue and the pipeline before it.
  localparam int unsigned PassSlots = 1024;
  localparam int unsigned PassPtrW = $clog2(PassSlots);
  localparam int unsigned SeqW = 8;
  localparam int unsigned BlockW = 5;
  localparam int unsigned ComputeSlots = 1 << SeqW;

  typedef struct packed {
    logic [SeqW-1:0]   compute;
    logic [BlockW-1:0] block;
  } pass_id_t;

  logic                    compute_accept;
  logic                    compute_stall;
  logic                    step_stall;
  logic                    prev_rd_valid_q;
  logic                    prev_rd_buffer_q;
  logic     [WgtAddrW-1:0] prev_rd_addr_q;
  logic                    step_fire;
  logic                    load_start;

  logic     [    SeqW-1:0] accept_seq_q;
  logic                    accept_w_buffer_q  [ComputeSlots];
  logic     [         5:0] accept_blocks_q    [ComputeSlots];

  logic     [    SeqW-1:0] walk_seq_q;
  logic     [  BlockW-1:0] walk_block_q;
  logic                    walk_new_compute_q;
  pass_id_t                walk_pass;

  pass_id_t                pass_q             [   PassSlots];
  logic     [  PassPtrW:0] pass_wr_q;
  logic     [  PassPtrW:0] pass_rd_q;

  logic     [  PixelW-1:0] last_pixel_q;
  logic     [    SeqW-1:0] free_seq_q;
  pass_id_t                loaded_q;
  logic                    claimed_q;

  assign compute_accept = cmd_seq_compute_valid_i && cmd_seq_compute_ready_o;
  assign step_fire = seq_agen_step_valid_o && seq_agen_step_ready_i;
  assign compute_stall = cmd_seq_compute_valid_i && !cmd_seq_compute_ready_o && !cmd_all_clear_i;
  assign step_stall = seq_agen_step_valid_o && !seq_agen_step_ready_i && !cmd_all_clear_i;
  assign load_start = seq_wspad_rd_valid_o && (seq_wspad_rd_addr_o[3:0] == '0);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // compute input contract
  a_compute_held :
  assert property (compute_stall |=> cmd_seq_compute_valid_i && $stable(cmd_seq_compute_i));

  a_compute_blocks :
  assert property (cmd_seq_compute_valid_i
                   |-> cmd_seq_compute_i.blocks != '0 && cmd_seq_compute_i.blocks <= 6'd32);

  a_compute_tile :
  assert property (cmd_seq_compute_valid_i
                   |-> cmd_seq_compute_i.tile_w != '0 && cmd_seq_compute_i.tile_h != '0
                   && 16'(cmd_seq_compute_i.tile_w) * 16'(cmd_seq_compute_i.tile_h) <= 16'd128);

  a_compute_kernel :
  assert property (cmd_seq_compute_valid_i
                   |-> cmd_seq_compute_i.kernel_h inside {[3'd1 : 3'd7]}
                   && cmd_seq_compute_i.kernel_w inside {[3'd1 : 3'd7]}
                   && cmd_seq_compute_i.stride_h inside {2'd1, 2'd2}
                   && cmd_seq_compute_i.stride_w inside {2'd1, 2'd2}
                   && cmd_seq_compute_i.dil_h inside {[3'd1 : 3'd4]}
                   && cmd_seq_compute_i.dil_w inside {[3'd1 : 3'd4]});

  a_compute_first_tap :
  assert property (cmd_seq_compute_valid_i
                   |-> 8'(cmd_seq_compute_i.first_tap)
                   < 8'(cmd_seq_compute_i.kernel_h) * 8'(cmd_seq_compute_i.kernel_w));

  // step output handshake
  a_step_held :
  assert property (step_stall |=> seq_agen_step_valid_o && $stable(seq_agen_step_o));

  a_step_known :
  assert property (seq_agen_step_valid_o |-> !$isunknown(seq_agen_step_o));

  a_step_pixel_zero_at_pass_start :
  assert property (seq_agen_step_valid_o && seq_agen_step_o.tag.pass_start
                   |-> seq_agen_step_o.tag.pixel == '0);

  a_step_pixel_order :
  assert property (step_fire && !seq_agen_step_o.tag.pass_start
                   |-> seq_agen_step_o.tag.pixel == last_pixel_q + 1'b1);

  // weight reads and shadow writes
  a_read_rows_consecutive :
  assert property (prev_rd_valid_q && (prev_rd_addr_q[3:0] != '1)
                   |-> seq_wspad_rd_valid_o && (seq_wspad_rd_addr_o == prev_rd_addr_q + 1'b1)
                   && (seq_wspad_rd_buffer_o == prev_rd_buffer_q));

  a_shadow_write_follows_read :
  assert property (seq_mac_shadow_we_o == prev_rd_valid_q);

  a_shadow_row :
  assert property (seq_mac_shadow_we_o |-> seq_mac_shadow_row_o == prev_rd_addr_q[3:0]);

  a_no_write_to_claimed_shadow :
  assert property (seq_mac_shadow_we_o |-> !claimed_q);

  // shadow ownership
  a_claim_with_ready :
  assert property (gather_seq_pass_pop_i |-> seq_gather_wgt_ready_o);

  a_ready_drops_on_claim :
  assert property (gather_seq_pass_pop_i && !cmd_all_clear_i |=> !seq_gather_wgt_ready_o);

  a_swap_after_claim :
  assert property (mac_seq_swap_i |-> claimed_q);

  a_load_after_swap :
  assert property (load_start |-> !claimed_q || mac_seq_swap_i);

  // Each claim takes the block of the oldest unclaimed pass, so the block swapped in is the
  // pass's own.
  a_claimed_block :
  assert property (gather_seq_pass_pop_i
                   |-> pass_wr_q != pass_rd_q && loaded_q == pass_q[pass_rd_q[PassPtrW-1:0]]);

  a_pass_slots :
  assert property ((pass_wr_q - pass_rd_q) <= (PassPtrW + 1)'(PassSlots));

  // buffer of each weight read and release
  a_read_buffer :
  assert property (seq_wspad_rd_valid_o |-> seq_wspad_rd_buffer_o == accept_w_buffer_q[free_seq_q]);

  a_read_block :
  assert property (seq_wspad_rd_valid_o
                   |-> 6'(seq_wspad_rd_addr_o[WgtAddrW-1:4]) < accept_blocks_q[free_seq_q]);

  a_free_buffer :
  assert property (seq_cmd_w_free_o
                   |-> seq_cmd_w_free_buffer_o == accept_w_buffer_q[free_seq_q]
                   && free_seq_q != accept_seq_q);

  a_free_after_last_read :
  assert property (seq_cmd_w_free_o
                   |-> prev_rd_valid_q && (prev_rd_addr_q[3:0] == '1)
                   && (6'(prev_rd_addr_q[WgtAddrW-1:4]) + 1'b1 == accept_blocks_q[free_seq_q]));

  c_claim_in_last_write :
  cover property (gather_seq_pass_pop_i && seq_mac_shadow_we_o);

  c_swap_and_load :
  cover property (mac_seq_swap_i && load_start);

  // previous weight read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_rd_valid_q  <= 1'b0;
      prev_rd_buffer_q <= 1'b0;
      prev_rd_addr_q   <= '0;
    end else begin
      prev_rd_valid_q  <= seq_wspad_rd_valid_o && !cmd_all_clear_i;
      prev_rd_buffer_q <= seq_wspad_rd_buffer_o;
      prev_rd_addr_q   <= seq_wspad_rd_addr_o;
    end
  end

  // reference model of passes and loads
  always_comb begin
    walk_pass.compute = walk_new_compute_q ? walk_seq_q + 1'b1 : walk_seq_q;
    walk_pass.block   = walk_new_compute_q ? '0 : walk_block_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_seq_q <= '0;
      walk_seq_q <= '1;
      walk_block_q <= '0;
      walk_new_compute_q <= 1'b1;
      pass_wr_q <= '0;
      pass_rd_q <= '0;
      free_seq_q <= '0;
      loaded_q <= '0;
      claimed_q <= 1'b0;
      last_pixel_q <= '0;
    end else if (cmd_all_clear_i) begin
      accept_seq_q <= '0;
      walk_seq_q <= '1;
      walk_block_q <= '0;
      walk_new_compute_q <= 1'b1;
      pass_wr_q <= '0;
      pass_rd_q <= '0;
      free_seq_q <= '0;
      loaded_q <= '0;
      claimed_q <= 1'b0;
      last_pixel_q <= '0;
    end else begin
      if (compute_accept) begin
        accept_w_buffer_q[accept_seq_q] <= cmd_seq_compute_i.w_buffer;
        accept_blocks_q[accept_seq_q] <= cmd_seq_compute_i.blocks;
        accept_seq_q <= accept_seq_q + 1'b1;
      end

      if (step_fire) begin
        last_pixel_q <= seq_agen_step_o.tag.pixel;
      end
      if (step_fire && seq_agen_step_o.tag.pass_start) begin
        pass_q[pass_wr_q[PassPtrW-1:0]] <= walk_pass;
        pass_wr_q <= pass_wr_q + 1'b1;
        walk_seq_q <= walk_pass.compute;
        walk_block_q <= walk_pass.block;
        walk_new_compute_q <= 1'b0;
      end
      if (step_fire && seq_agen_step_o.tag.instr_last) begin
        walk_new_compute_q <= 1'b1;
      end

      if (load_start) begin
        loaded_q.compute <= free_seq_q;
        loaded_q.block   <= seq_wspad_rd_addr_o[WgtAddrW-1:4];
      end
      if (seq_cmd_w_free_o) begin
        free_seq_q <= free_seq_q + 1'b1;
      end

      if (gather_seq_pass_pop_i) begin
        pass_rd_q <= pass_rd_q + 1'b1;
        claimed_q <= 1'b1;
      end else if (mac_seq_swap_i) begin
        claimed_q <= 1'b0;
      end
    end
  end

endmodule
