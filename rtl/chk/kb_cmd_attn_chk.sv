module kb_cmd_attn_chk
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    // a checker reads only some fields of its wide ports
    // verilator lint_off UNUSEDSIGNAL
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            cmd_all_clear_i,
    input logic                            walk_attn_start_i,
    input kb_resume_t                      walk_attn_resume_i,
    input logic                            walk_attn_cut_i,
    input kb_layer_t                       walk_attn_layer_i,
    input logic          [LoadClasses-1:0] sched_attn_load_ready_i,
    input logic          [LoadClasses-1:0] attn_sched_load_valid_o,
    input logic                            attn_sched_compute_valid_o,
    input kb_compute_t                     attn_sched_compute_o,
    input logic                            sched_attn_compute_ready_i,
    input logic                            attn_sched_post_valid_o,
    input logic                            sched_attn_post_ready_i,
    input logic                            attn_sched_store_valid_o,
    input kb_cmd_store_t                   attn_sched_store_o,
    input logic                            sched_attn_store_ready_i,
    input logic                            attn_tile_next_o,
    input logic                            attn_walk_cut_o,
    input kb_resume_t                      attn_walk_resume_o,
    input logic                            attn_walk_busy_o,
    input logic          [GroupCountW-1:0] group_q,
    input logic          [GroupCountW-1:0] group_last_index,
    input logic                            tile_final,
    input logic          [       DimW-1:0] tile_row_q,
    input logic          [       DimW-1:0] tile_column_q
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || cmd_all_clear_i);

  logic            tile_taken;
  logic            store_taken;
  logic            unit_open_q;
  logic            unit_done_q;
  logic            layer_done_q;
  logic            first_tile_q;
  kb_attn_resume_t start_q;
  kb_attn_resume_t cut_resume;

  assign tile_taken = attn_sched_compute_valid_o && sched_attn_compute_ready_i
      && !attn_sched_compute_o.level_entry;
  assign store_taken = attn_sched_store_valid_o && sched_attn_store_ready_i;
  assign cut_resume = kb_attn_resume_t'(attn_walk_resume_o);

  // A query tile is open from its first record load to its STORE.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_open_q  <= 1'b0;
      unit_done_q  <= 1'b0;
      layer_done_q <= 1'b0;
      first_tile_q <= 1'b0;
    end else if (cmd_all_clear_i || walk_attn_start_i) begin
      unit_open_q  <= 1'b0;
      unit_done_q  <= 1'b0;
      layer_done_q <= 1'b0;
      first_tile_q <= walk_attn_start_i;
    end else begin
      if (attn_sched_load_valid_o[LoadPof] && sched_attn_load_ready_i[LoadPof]) begin
        unit_open_q <= 1'b1;
      end
      if (store_taken) begin
        unit_open_q  <= 1'b0;
        unit_done_q  <= 1'b1;
        layer_done_q <= attn_sched_store_o.desc_last;
      end
      if (tile_taken) begin
        first_tile_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_attn_start_i) begin
      start_q <= kb_attn_resume_t'(walk_attn_resume_i);
    end
  end

  // a cut falls between two tiles, after at least one, and never after the layer's last
  a_cut_at_boundary :
  assert property (attn_walk_cut_o |-> !unit_open_q && unit_done_q && !layer_done_q);

  a_cut_requested :
  assert property (attn_walk_cut_o |-> $past(walk_attn_cut_i));

  a_cut_ends_walk :
  assert property (attn_walk_cut_o |=> !attn_walk_busy_o);

  a_cut_position :
  assert property (attn_walk_cut_o |-> (GroupCountW'(cut_resume.group) <= group_last_index)
      && ((cut_resume.group != start_q.group) || (cut_resume.row != start_q.row)
      || (cut_resume.column != start_q.column)));

  // the first tile after a start is the saved one
  a_resume_first_tile :
  assert property (tile_taken && first_tile_q |-> (group_q == GroupCountW'(start_q.group))
      && (tile_row_q == start_q.row) && (tile_column_q == start_q.column));

  // neither a resume nor a cut steps the tiles past the group's last one
  a_tile_within_group :
  assert property (attn_tile_next_o |-> !tile_final);

  a_group_within_layer :
  assert property (attn_walk_busy_o |-> group_q <= group_last_index);

  c_cut_group_change :
  cover property (attn_walk_cut_o && (cut_resume.row == '0) && (cut_resume.column == '0));

  c_cut_within_group :
  cover property (attn_walk_cut_o && ((cut_resume.row != '0) || (cut_resume.column != '0)));

  c_resume_group_change :
  cover property (tile_taken && first_tile_q && (start_q.group != '0) && (start_q.row == '0)
      && (start_q.column == '0));

  c_resume_within_group :
  cover property (tile_taken && first_tile_q && ((start_q.row != '0) || (start_q.column != '0)));

endmodule
