module kb_dma_rd_ctx_chk
  import kb_pkg::*;
#(
    parameter int unsigned BeatBits  = 1,
    parameter int unsigned OwnerBits = 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  clear,
    input logic                  run_i,
    input logic                  axi_rvalid_i,
    input logic                  axi_rready_o,
    input logic                  head_pop,
    input logic [  BeatBits-1:0] beat_in,
    input logic                  head_valid_q,
    input logic [  BeatBits-1:0] head_q,
    input logic [    AxiIdW-1:0] head_id,
    input logic [AxiReadIds-1:0] head_select_q,
    input logic                  spare_valid_q,
    input logic [  BeatBits-1:0] spare_q,
    input logic [    AxiIdW-1:0] spare_id,
    input logic [AxiReadIds-1:0] spare_select_q,
    input logic                  alloc_valid_i,
    input logic [    AxiIdW-1:0] alloc_id_i,
    input logic [ OwnerBits-1:0] alloc_owner,
    input logic                  work,
    input logic [ OwnerBits-1:0] head_owner
);

  logic                push;
  logic [BeatBits-1:0] beat_in_last;
  logic [BeatBits-1:0] head_last;
  logic [BeatBits-1:0] spare_last;

  assign push = axi_rvalid_i && axi_rready_o;

  // Copies of last cycle's beats, kept here rather than sampled with $past, because the
  // simulator loses the sampled copy of a bound struct signal.
  always_ff @(posedge clk_i) begin
    beat_in_last <= beat_in;
    head_last    <= head_q;
    spare_last   <= spare_q;
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // known controls
  a_controls_known :
  assert property (!$isunknown(
      {clear, run_i, axi_rvalid_i, axi_rready_o, head_pop, head_valid_q, spare_valid_q}
  ));

  // ready from flops, and only with room
  a_ready_from_spare :
  assert property (axi_rready_o == (!spare_valid_q && run_i));

  a_spare_behind_head :
  assert property (spare_valid_q |-> head_valid_q);

  a_no_pop_when_empty :
  assert property (head_pop |-> head_valid_q);

  // one-hot copies of the IDs
  a_head_select :
  assert property (head_valid_q |-> head_select_q == (AxiReadIds)'(1) << head_id);

  a_spare_select :
  assert property (spare_valid_q |-> spare_select_q == (AxiReadIds)'(1) << spare_id);

  // head held until popped, beats kept in order
  a_head_held :
  assert property (head_valid_q && !head_pop && !clear |=> head_valid_q && (head_q == head_last));

  a_spare_moves_up :
  assert property (head_pop && spare_valid_q && !clear |=> head_valid_q && (head_q == spare_last));

  a_push_to_head :
  assert property (push && !clear && (!head_valid_q || (head_pop && !spare_valid_q)) |=>
      head_valid_q && (head_q == beat_in_last));

  a_push_to_spare :
  assert property (push && !clear && head_valid_q && !head_pop |=> spare_valid_q
      && (spare_q == beat_in_last));

  a_cleared :
  assert property (clear |=> !head_valid_q && !spare_valid_q);

  // every beat is worked with the context of the request that took its ID
  logic [OwnerBits-1:0] owner_q[AxiReadIds];

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      owner_q[alloc_id_i] <= alloc_owner;
    end
  end

  a_beat_owner :
  assert property (work |-> head_owner == owner_q[head_id]);

endmodule
