module kb_agen_ref
  import kb_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               cmd_all_clear_i,
    input  logic                               seq_agen_ref_req_valid_i,
    input  kb_ref_request_t                    seq_agen_ref_req_i,
    output logic                               seq_agen_ref_req_ready_o,
    output logic                               ref_rd_want_o,
    output logic                               ref_rd_half_o,
    output logic            [OfsHalfAddrW-1:0] ref_rd_addr_o,
    input  logic                               ref_rd_grant_i,
    input  logic            [    OfsWordW-1:0] even_rd_data_i,
    input  logic            [    OfsWordW-1:0] odd_rd_data_i,
    output logic                               agen_seq_ref_valid_o,
    output kb_ref_point_t                      agen_seq_ref_o,
    input  logic                               agen_seq_ref_ready_i
);

  localparam int unsigned Slots = OfsWordW / $bits(kb_ref_point_t);
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned HeldW = $clog2(Slots + 1);
  localparam int unsigned QueriesW = 8;

  logic                                half_q;
  logic [OfsHalfAddrW-1:0]             addr_q;
  logic [    QueriesW-1:0]             unread_q;
  logic [       Slots-1:0][RefW*2-1:0] word_q;
  logic [       SlotW-1:0]             slot_q;
  logic [       HeldW-1:0]             held_q;
  logic                                fresh_q;

  logic                                take;
  logic [       HeldW-1:0]             held_left;
  logic [       HeldW-1:0]             word_count;
  logic                                capture;
  logic [       Slots-1:0][RefW*2-1:0] fresh_word;
  logic                                issue;

  // A request is taken once every word of the previous one has been read.
  assign seq_agen_ref_req_ready_o = (unread_q == '0);

  assign fresh_word = half_q ? odd_rd_data_i : even_rd_data_i;
  assign word_count = (unread_q > QueriesW'(Slots)) ? HeldW'(Slots) : HeldW'(unread_q);

  // The word just read bypasses the register when the register is empty, so a query per
  // cycle leaves without a gap between words.
  assign agen_seq_ref_valid_o = (held_q != '0) || fresh_q;
  assign agen_seq_ref_o = (held_q != '0) ? word_q[slot_q] : fresh_word[0];
  assign take = agen_seq_ref_valid_o && agen_seq_ref_ready_i;
  assign held_left = (held_q != '0) ? held_q - HeldW'(take) : '0;

  // The next word is read while at most one query is left, and dropped and read again if that
  // query is still there when the word arrives.
  assign capture = fresh_q && (held_left == '0);
  assign ref_rd_want_o = (unread_q != '0) && !fresh_q && (held_left <= HeldW'(1));
  assign issue = ref_rd_want_o && ref_rd_grant_i;
  assign ref_rd_half_o = half_q;
  assign ref_rd_addr_o = addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= issue;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q   <= 1'b0;
      addr_q   <= '0;
      unread_q <= '0;
    end else if (cmd_all_clear_i) begin
      half_q   <= 1'b0;
      addr_q   <= '0;
      unread_q <= '0;
    end else if (seq_agen_ref_req_valid_i && seq_agen_ref_req_ready_o) begin
      half_q   <= seq_agen_ref_req_i.o_half;
      addr_q   <= seq_agen_ref_req_i.word;
      unread_q <= seq_agen_ref_req_i.queries;
    end else if (capture) begin
      addr_q   <= addr_q + 1'b1;
      unread_q <= unread_q - QueriesW'(word_count);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      held_q <= '0;
    end else if (cmd_all_clear_i) begin
      slot_q <= '0;
      held_q <= '0;
    end else if (capture) begin
      slot_q <= SlotW'(take && (held_q == '0));
      held_q <= word_count - HeldW'(take && (held_q == '0));
    end else if (take) begin
      slot_q <= slot_q + 1'b1;
      held_q <= held_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      word_q <= fresh_word;
    end
  end

endmodule
