module kb_cmd_fetch_chk
  import kb_pkg::*;
(
    // a checker reads only some fields of its wide ports
    // verilator lint_off UNUSEDSIGNAL
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    cmd_all_clear_i,
    input logic                    client_fetch_hold_i,
    input logic                    dma_cmd_desc_valid_i,
    input logic                    dma_cmd_desc_last_i,
    input logic                    own_beat,
    input logic                    pick_record,
    input logic                    shown_q,
    input logic                    shown_record_q,
    input logic                    cmd_dma_desc_valid_o,
    input logic                    roi_fetch_read_valid_i,
    input logic                    pending_q,
    input logic                    request_q,
    input logic                    desc_valid_q,
    input logic     [         2:0] beat_q,
    input logic     [AxiAddrW-1:0] cmd_dma_desc_addr_o,
    input logic                    table_phase_q,
    input logic                    codebook_phase_q,
    input logic                    decode_fetch_ready_i,
    input logic                    fetch_decode_valid_o,
    input kb_desc_t                fetch_decode_desc_o,
    input logic                    desc_taken,
    input logic                    sched_fetch_run_i,
    input logic                    spad_fetch_init_busy_i,
    input logic                    start
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // beats of the own reads only for the one in flight, eight of them or one of a codebook,
  // into a free slot
  a_beat_expected :
  assert property (own_beat && !cmd_all_clear_i |-> pending_q);

  a_last_is_eighth :
  assert property (own_beat && pending_q && !codebook_phase_q
      |-> dma_cmd_desc_last_i == (beat_q == 3'd7));

  a_codebook_one_beat :
  assert property (own_beat && pending_q && codebook_phase_q |-> dma_cmd_desc_last_i);

  a_slot_free :
  assert property (pending_q |-> !desc_valid_q);

  a_one_read :
  assert property (!(request_q && pending_q));

  a_address_aligned :
  assert property (request_q && !pick_record |-> (cmd_dma_desc_addr_o[3:0] == '0)
      && (codebook_phase_q || (cmd_dma_desc_addr_o[6:4] == '0)));

  // a request shown on the port keeps its source until taken
  a_source_held :
  assert property (shown_q |-> (pick_record == shown_record_q) && cmd_dma_desc_valid_o);

  a_record_first :
  assert property (!shown_q && roi_fetch_read_valid_i |-> pick_record);

  // the level table is read when the decoder takes its descriptor, from its base aligned down
  // to 128 bytes
  a_table_only_attn :
  assert property (table_phase_q |-> fetch_decode_desc_o.ctrl.opcode == OpAttn);

  a_table_address :
  assert property (request_q && !pick_record && table_phase_q |-> cmd_dma_desc_addr_o == {
    fetch_decode_desc_o.in_base_hi.hi, fetch_decode_desc_o.in_base_lo[31:7], 7'b0
  });

  a_table_after_take :
  assert property (fetch_decode_valid_o && decode_fetch_ready_i && !cmd_all_clear_i
      && (fetch_decode_desc_o.ctrl.opcode == OpAttn) |=> request_q && table_phase_q);

  a_no_table_otherwise :
  assert property ($rose(table_phase_q) |-> $past(desc_valid_q && decode_fetch_ready_i));

  // The codebook of a weighted mode is read when the decoder takes its descriptor, from its
  // base aligned down to 16 bytes, whatever the rest of the descriptor holds.
  logic codebook_expected;

  assign codebook_expected = (fetch_decode_desc_o.ctrl.opcode inside {OpConv, OpDwConv, OpDeform,
      OpMatmul}) && (fetch_decode_desc_o.ctrl.codebook inside {CodebookIndex4, CodebookIndex2});

  a_one_phase :
  assert property (!(table_phase_q && codebook_phase_q));

  a_codebook_only_weights :
  assert property (codebook_phase_q |-> codebook_expected);

  a_codebook_address :
  assert property (request_q && !pick_record && codebook_phase_q |-> cmd_dma_desc_addr_o == {
    fetch_decode_desc_o.codebook_base_hi.hi, fetch_decode_desc_o.codebook_base_lo[31:4], 4'b0
  });

  a_codebook_after_take :
  assert property (fetch_decode_valid_o && decode_fetch_ready_i && !cmd_all_clear_i
      && codebook_expected |=> request_q && codebook_phase_q);

  a_no_codebook_otherwise :
  assert property ($rose(codebook_phase_q) |-> $past(desc_valid_q && decode_fetch_ready_i));

  c_codebook_beat :
  cover property (own_beat && pending_q && codebook_phase_q);

  // A descriptor goes to the decoder only in a handshake, never while a switch is pending or
  // the block drains. An offered valid stays until taken, unless the hold, a drain or a clear
  // withdraws it, and the descriptor then stays in the slot, unchanged, until it is taken or
  // cleared. The decoder copies it in the cycle after the take, so it holds for that cycle too.
  a_take_is_handshake :
  assert property (desc_taken == (fetch_decode_valid_o && decode_fetch_ready_i));

  a_no_take_in_hold :
  assert property (fetch_decode_valid_o |-> desc_valid_q && !client_fetch_hold_i
      && sched_fetch_run_i);

  a_valid_held :
  assert property (fetch_decode_valid_o && !decode_fetch_ready_i && !cmd_all_clear_i
      |=> fetch_decode_valid_o || client_fetch_hold_i || !sched_fetch_run_i);

  a_slot_held :
  assert property (desc_valid_q && !desc_taken && !cmd_all_clear_i |=> desc_valid_q && $stable(
      fetch_decode_desc_o
  ));

  a_desc_kept_after_take :
  assert property (desc_taken |=> $stable(fetch_decode_desc_o));

  // nothing is read from the ring while the scratchpads initialize
  a_no_start_in_init :
  assert property (spad_fetch_init_busy_i |-> !start && !request_q && !pending_q);

endmodule
