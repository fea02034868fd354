module kb_act_spad_chk
  import kb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   dma_spad_wr_valid_i,
    input kb_dma_wr_t                             dma_spad_wr_i,
    input logic                                   gather_spad_rd_valid_i,
    input logic                                   gather_spad_rd_buffer_i,
    input kb_act_lane_t   [3:0]                   gather_spad_rd_lane_i,
    input logic           [3:0][    ActWordW-1:0] spad_gather_rd_data_o,
    input logic                                   cmd_spad_draining_i,
    input kb_ecc_inject_t                         host_spad_inject_i,
    input kb_ecc_taken_t                          spad_host_inject_taken_o,
    input kb_ecc_event_t                          spad_all_ecc_event_o,
    input logic                                   spad_all_init_busy_o,
    input logic           [3:0][ActCodewords-1:0] pair_ce_read,
    input logic           [3:0][ActCodewords-1:0] pair_ue_read,
    input logic           [3:0][    ActWordW-1:0] pair_raw_data,
    input logic           [3:0][   ActCheckW-1:0] pair_raw_check
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned Pairs = ActBanksPerBuf;
  localparam int unsigned InitCountW = $clog2(ActBankWords + 1);

  logic act_write;

  assign act_write = dma_spad_wr_valid_i && (dma_spad_wr_i.dst == DstAct);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_write_known :
  assert property (dma_spad_wr_valid_i |-> !$isunknown(
      {dma_spad_wr_i.dst, dma_spad_wr_i.bank, dma_spad_wr_i.addr}
  ));

  a_write_range :
  assert property (act_write |-> dma_spad_wr_i.addr[10:ActAddrW] == '0);

  a_read_known :
  assert property (gather_spad_rd_valid_i |-> !$isunknown(
      {gather_spad_rd_buffer_i, gather_spad_rd_lane_i}
  ));

  // The scoreboard never lets a load fill the buffer that a compute reads. A popped hit whose
  // corners are all outside the image enables no lane and reads nothing, and an ROI COMPUTE
  // with an empty window names no buffer, so only an enabled lane counts as a read.
  logic read_any;

  always_comb begin
    read_any = 1'b0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      read_any = read_any || gather_spad_rd_lane_i[l].en;
    end
  end

  a_write_other_buffer :
  assert property (act_write && gather_spad_rd_valid_i && read_any
                   |-> dma_spad_wr_i.bank[ActBankW-1] != gather_spad_rd_buffer_i);

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    a_write_read_apart :
    assert property (act_write && gather_spad_rd_valid_i && gather_spad_rd_lane_i[l].en
                     |-> dma_spad_wr_i.bank
                     != {gather_spad_rd_buffer_i, gather_spad_rd_lane_i[l].bank});

    for (genvar m = l + 1; m < Lanes; m++) begin : g_other
      a_lanes_distinct :
      assert property (gather_spad_rd_valid_i && gather_spad_rd_lane_i[l].en
                       && gather_spad_rd_lane_i[m].en
                       |-> gather_spad_rd_lane_i[l].bank != gather_spad_rd_lane_i[m].bank);
    end
  end

  c_write_during_read :
  cover property (act_write && gather_spad_rd_valid_i);

  // initialization length, for the shadow below
  logic [InitCountW-1:0] init_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_cycles_q <= '0;
    end else if (init_cycles_q < InitCountW'(ActBankWords)) begin
      init_cycles_q <= init_cycles_q + 1'b1;
    end
  end

  a_init_length :
  assert property (spad_all_init_busy_o == (init_cycles_q < InitCountW'(ActBankWords)));

  // no descriptor is fetched before the initialization ends, so no load or compute runs
  a_idle_during_init :
  assert property (spad_all_init_busy_o |-> !act_write && !(gather_spad_rd_valid_i && read_any));

  // injection
  a_inject_location :
  assert property (spad_host_inject_taken_o.valid
                   |-> spad_host_inject_taken_o.loc.bank == dma_spad_wr_i.bank
                   && spad_host_inject_taken_o.loc.word == dma_spad_wr_i.addr[ActAddrW-1:0]
                   && spad_host_inject_taken_o.loc.codeword == host_spad_inject_i.codeword);

  // Shadow of every written word. A read returns it, corrected, in every codeword that is not
  // flagged uncorrectable, two cycles after the read.
  logic [ActWordW-1:0] shadow[ActBanks][ActBankWords];
  logic [Lanes-1:0] expect_valid_q;
  logic [Lanes-1:0][1:0] expect_bank_q;
  logic [Lanes-1:0][ActWordW-1:0] expect_data_q;

  always_ff @(posedge clk_i) begin
    if (spad_all_init_busy_o) begin
      for (int unsigned b = 0; b < ActBanks; b++) begin
        shadow[b][init_cycles_q[ActAddrW-1:0]] <= '0;
      end
    end else if (act_write) begin
      shadow[dma_spad_wr_i.bank][dma_spad_wr_i.addr[ActAddrW-1:0]] <=
          dma_spad_wr_i.data[ActWordW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= '0;
    end else begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        expect_valid_q[l] <= gather_spad_rd_valid_i && gather_spad_rd_lane_i[l].en;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (gather_spad_rd_valid_i && gather_spad_rd_lane_i[l].en) begin
        expect_bank_q[l] <= gather_spad_rd_lane_i[l].bank;
        expect_data_q[l] <= shadow[{
          gather_spad_rd_buffer_i, gather_spad_rd_lane_i[l].bank
        }][gather_spad_rd_lane_i[l].addr];
      end
    end
  end

  function automatic logic [EccCheckW-1:0] code_of(logic [EccDataW-1:0] data);
    for (int unsigned i = 0; i < EccCheckW; i++) begin
      code_of[i] = ^(data & EccCheckRows[i]);
    end
  endfunction

  // Stored bits that differ from the codeword of the written word decide the outcome. Beyond two
  // the code promises nothing, so such reads are not checked. A lane's raw word and flags are
  // those of the bank pair that it read.
  logic [Lanes-1:0][ActWordW-1:0] lane_raw_data;
  logic [Lanes-1:0][ActCheckW-1:0] lane_raw_check;
  logic [Lanes-1:0][ActCodewords-1:0] lane_ce_read;
  logic [Lanes-1:0][ActCodewords-1:0] lane_ue_read;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      lane_raw_data[l]  = pair_raw_data[expect_bank_q[l]];
      lane_raw_check[l] = pair_raw_check[expect_bank_q[l]];
      lane_ce_read[l]   = expect_valid_q[l] ? pair_ce_read[expect_bank_q[l]] : '0;
      lane_ue_read[l]   = expect_valid_q[l] ? pair_ue_read[expect_bank_q[l]] : '0;
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_read
    for (genvar k = 0; k < ActCodewords; k++) begin : g_codeword
      logic        [EccDataW-1:0] written;
      logic        [EccDataW-1:0] read_data;
      logic        [EccCodeW-1:0] upset;
      int unsigned                upsets;

      assign written = expect_data_q[l][k*EccDataW+:EccDataW];
      assign read_data = lane_raw_data[l][k*EccDataW+:EccDataW];
      assign upset = {lane_raw_check[l][k*EccCheckW+:EccCheckW], read_data} ^ {code_of(
          written
      ), written};
      assign upsets = $countones(upset);

      // flags in the decode cycle, the corrected word a cycle later from the output register
      logic                corrected_due_q;
      logic                as_read_due_q;
      logic [EccDataW-1:0] written_q;
      logic [EccDataW-1:0] read_data_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          corrected_due_q <= 1'b0;
          as_read_due_q   <= 1'b0;
        end else begin
          corrected_due_q <= expect_valid_q[l] && upsets <= 2 && !lane_ue_read[l][k];
          as_read_due_q   <= expect_valid_q[l] && upsets == 2;
        end
      end

      always_ff @(posedge clk_i) begin
        written_q   <= written;
        read_data_q <= read_data;
      end

      a_read_corrected :
      assert property (corrected_due_q
                       |-> spad_gather_rd_data_o[l][k*EccDataW+:EccDataW] == written_q);

      a_clean_read :
      assert property (expect_valid_q[l] && upsets == 0
                       |-> !lane_ce_read[l][k] && !lane_ue_read[l][k]);

      a_single_corrected :
      assert property (expect_valid_q[l] && upsets == 1
                       |-> lane_ce_read[l][k] && !lane_ue_read[l][k]);

      a_double_flagged :
      assert property (expect_valid_q[l] && upsets == 2
                       |-> lane_ue_read[l][k] && !lane_ce_read[l][k]);

      a_double_as_read :
      assert property (as_read_due_q
                       |-> spad_gather_rd_data_o[l][k*EccDataW+:EccDataW] == read_data_q);
    end

    a_lane_without_read :
    assert property ($past(
        gather_spad_rd_valid_i, 2
    ) && !$past(
        expect_valid_q[l]
    ) |-> spad_gather_rd_data_o[l] == '0);
  end

  for (genvar p = 0; p < Pairs; p++) begin : g_pair
    logic read_by_lane;

    always_comb begin
      read_by_lane = 1'b0;
      for (int unsigned l = 0; l < Lanes; l++) begin
        read_by_lane = read_by_lane || (expect_valid_q[l] && expect_bank_q[l] == 2'(p));
      end
    end

    a_flags_issued :
    assert property ((pair_ce_read[p] != '0 || pair_ue_read[p] != '0) |-> read_by_lane);
  end

  // error events
  logic ecc_error;

  assign ecc_error = spad_all_ecc_event_o.ce || spad_all_ecc_event_o.ue;

  a_event_issued :
  assert property (ecc_error |-> $past(gather_spad_rd_valid_i && read_any, 2));

  a_event_count :
  assert property (spad_all_ecc_event_o.ce == (spad_all_ecc_event_o.ce_count != '0)
                   && spad_all_ecc_event_o.ce_count <= EccEventCountW'(Lanes * ActCodewords));

  a_event_drain :
  assert property (spad_all_ecc_event_o.drain == (ecc_error && $past(cmd_spad_draining_i, 2)));

  a_event_buffer :
  assert property (ecc_error |-> (spad_all_ecc_event_o.ce ? spad_all_ecc_event_o.ce_loc.bank[ActBankW-1]
                   : spad_all_ecc_event_o.ue_loc.bank[ActBankW-1]) == $past(
      gather_spad_rd_buffer_i, 2
  ));

  c_ce :
  cover property (spad_all_ecc_event_o.ce);

  c_ue :
  cover property (spad_all_ecc_event_o.ue);

  c_ce_and_ue :
  cover property (spad_all_ecc_event_o.ce && spad_all_ecc_event_o.ue);

  c_lane0_error :
  cover property (lane_ce_read[0] != '0 || lane_ue_read[0] != '0);

  c_lane1_error :
  cover property (lane_ce_read[1] != '0 || lane_ue_read[1] != '0);

  c_lane2_error :
  cover property (lane_ce_read[2] != '0 || lane_ue_read[2] != '0);

  c_lane3_error :
  cover property (lane_ce_read[3] != '0 || lane_ue_read[3] != '0);

  c_error_draining :
  cover property (ecc_error && spad_all_ecc_event_o.drain);

  c_arm_during_init :
  cover property (spad_all_init_busy_o && host_spad_inject_i.arm
                  && host_spad_inject_i.mem == EccMemAct);

  c_inject_taken :
  cover property (spad_host_inject_taken_o.valid);

endmodule
