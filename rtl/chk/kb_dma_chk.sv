module kb_dma_chk
  import kb_pkg::*;
#(
    parameter int unsigned BulkIdsMax = 12,
    localparam int unsigned CountW = $clog2(AxiReadIds + 1)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         cmd_all_clear_i,
    input logic                         cmd_all_abort_i,
    input logic                         axi_arvalid_o,
    input logic                         axi_arready_i,
    input logic       [     AxiIdW-1:0] axi_arid_o,
    input logic       [   AxiAddrW-1:0] axi_araddr_o,
    input logic       [    AxiLenW-1:0] axi_arlen_o,
    input logic       [            2:0] axi_arsize_o,
    input logic       [            1:0] axi_arburst_o,
    input logic       [            3:0] axi_arcache_o,
    input logic       [            2:0] axi_arprot_o,
    input logic                         axi_rvalid_i,
    input logic                         axi_rready_o,
    input logic       [     AxiIdW-1:0] axi_rid_i,
    input logic                         axi_rlast_i,
    input logic                         axi_awvalid_o,
    input logic                         axi_awready_i,
    input logic       [     AxiIdW-1:0] axi_awid_o,
    input logic       [   AxiAddrW-1:0] axi_awaddr_o,
    input logic       [    AxiLenW-1:0] axi_awlen_o,
    input logic       [            2:0] axi_awsize_o,
    input logic       [            1:0] axi_awburst_o,
    input logic       [            3:0] axi_awcache_o,
    input logic       [            2:0] axi_awprot_o,
    input logic                         axi_wvalid_o,
    input logic                         axi_wready_i,
    input logic       [   AxiDataW-1:0] axi_wdata_o,
    input logic       [   AxiStrbW-1:0] axi_wstrb_o,
    input logic                         axi_wlast_o,
    input logic                         axi_bvalid_i,
    input logic                         axi_bready_o,
    input logic                         cmd_dma_desc_valid_i,
    input logic                         dma_cmd_desc_ready_o,
    input logic       [CmdReadLenW-1:0] cmd_dma_desc_len_i,
    input logic       [CmdReadTagW-1:0] cmd_dma_desc_tag_i,
    input logic                         dma_cmd_desc_valid_o,
    input logic                         dma_cmd_desc_last_o,
    input logic       [CmdReadTagW-1:0] dma_cmd_desc_tag_o,
    input logic                         gather_dma_line_valid_i,
    input logic       [   AxiAddrW-1:0] gather_dma_line_addr_i,
    input logic                         dma_gather_line_valid_o,
    input logic                         dma_spad_wr_valid_o,
    input kb_dma_wr_t                   dma_spad_wr_o,
    input logic                         dma_cmd_error_o,
    input logic                         dma_cmd_idle_o,
    input logic       [     CountW-1:0] bulk_count,
    input logic       [            4:0] dma_host_reads_o
);

  localparam int unsigned PageBeats = 256;
  localparam int unsigned WritesMax = 64;
  localparam int unsigned WriteCountW = $clog2(WritesMax + 1);

  logic                   ar_fire;
  logic                   r_last_fire;
  logic                   aw_fire;
  logic                   w_fire;
  logic                   b_fire;
  logic [ AxiReadIds-1:0] reads_out_q;
  logic [WriteCountW-1:0] writes_out_q;
  logic                   error_seen_q;
  logic                   drain_seen_q;
  localparam int unsigned CmdReadTags = 1 << CmdReadTagW;

  logic [CmdReadLenW-1:0] desc_beat_q [CmdReadTags];
  logic [CmdReadLenW-1:0] desc_len_q  [CmdReadTags];
  logic [CmdReadTags-1:0] desc_open_q;
  logic [    AxiLenW-1:0] w_beat_q;
  logic [    AxiLenW-1:0] w_len_q     [          $];

  assign ar_fire = axi_arvalid_o && axi_arready_i;
  assign r_last_fire = axi_rvalid_i && axi_rready_o && axi_rlast_i;
  assign aw_fire = axi_awvalid_o && axi_awready_i;
  assign w_fire = axi_wvalid_o && axi_wready_i;
  assign b_fire = axi_bvalid_i && axi_bready_o;

  // reads and writes on the bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_out_q  <= '0;
      writes_out_q <= '0;
    end else begin
      for (int i = 0; i < AxiReadIds; i++) begin
        if (ar_fire && (axi_arid_o == AxiIdW'(i))) begin
          reads_out_q[i] <= 1'b1;
        end else if (r_last_fire && (axi_rid_i == AxiIdW'(i))) begin
          reads_out_q[i] <= 1'b0;
        end
      end
      writes_out_q <= writes_out_q + WriteCountW'(aw_fire) - WriteCountW'(b_fire);
    end
  end

  // burst lengths for wlast
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_len_q.delete();
      w_beat_q <= '0;
    end else begin
      if (aw_fire) begin
        w_len_q.push_back(axi_awlen_o);
      end
      if (w_fire && (w_len_q.size() != 0)) begin
        if (w_beat_q == w_len_q[0]) begin
          void'(w_len_q.pop_front());
          w_beat_q <= '0;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
    end
  end

  // error and drain history, until the next clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_seen_q <= 1'b0;
      drain_seen_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      error_seen_q <= 1'b0;
      drain_seen_q <= 1'b0;
    end else begin
      error_seen_q <= error_seen_q || dma_cmd_error_o;
      drain_seen_q <= drain_seen_q || dma_cmd_error_o || cmd_all_abort_i;
    end
  end

  // Each tag has one command-processor read in flight at most, so its beats are counted
  // against the length of its last request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_open_q <= '0;
      for (int t = 0; t < CmdReadTags; t++) begin
        desc_beat_q[t] <= '0;
        desc_len_q[t]  <= '0;
      end
    end else if (cmd_all_clear_i) begin
      desc_open_q <= '0;
      for (int t = 0; t < CmdReadTags; t++) begin
        desc_beat_q[t] <= '0;
      end
    end else begin
      if (cmd_dma_desc_valid_i && dma_cmd_desc_ready_o) begin
        desc_open_q[cmd_dma_desc_tag_i] <= 1'b1;
        desc_len_q[cmd_dma_desc_tag_i]  <= cmd_dma_desc_len_i;
      end
      if (dma_cmd_desc_valid_o) begin
        desc_beat_q[dma_cmd_desc_tag_o] <= dma_cmd_desc_last_o ? '0
            : desc_beat_q[dma_cmd_desc_tag_o] + 1'b1;
        if (dma_cmd_desc_last_o) begin
          desc_open_q[dma_cmd_desc_tag_o] <= 1'b0;
        end
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  // Quiet in the first cycle after reset. The pins in reset are checked by the testbench at
  // the ports, because a simulation started from random state only resets these flops at the
  // first clock edge.
  a_reset_quiet :
  assert property (@(posedge clk_i) disable iff (1'b0) $rose(
      rst_ni
  ) |-> !axi_arvalid_o && !axi_awvalid_o && !axi_wvalid_o && !axi_rready_o && !axi_bready_o);

  default disable iff (!rst_ni);

  // valid held and payload stable until ready
  a_ar_held :
  assert property (axi_arvalid_o && !axi_arready_i |=> axi_arvalid_o && $stable(
      {axi_arid_o, axi_araddr_o, axi_arlen_o, axi_arsize_o, axi_arburst_o, axi_arcache_o,
       axi_arprot_o}
  ));

  a_aw_held :
  assert property (axi_awvalid_o && !axi_awready_i |=> axi_awvalid_o && $stable(
      {axi_awid_o, axi_awaddr_o, axi_awlen_o, axi_awsize_o, axi_awburst_o, axi_awcache_o,
       axi_awprot_o}
  ));

  a_w_held :
  assert property (axi_wvalid_o && !axi_wready_i |=> axi_wvalid_o && $stable(
      {axi_wdata_o, axi_wstrb_o, axi_wlast_o}
  ));

  // fixed burst attributes
  a_ar_attributes :
  assert property (axi_arvalid_o |-> axi_arsize_o == 3'd4 && axi_arburst_o == 2'b01
                   && axi_arcache_o == 4'b0011 && axi_arprot_o == 3'b000);

  a_aw_attributes :
  assert property (axi_awvalid_o |-> axi_awsize_o == 3'd4 && axi_awburst_o == 2'b01
                   && axi_awcache_o == 4'b0011 && axi_awprot_o == 3'b000 && axi_awid_o == '0);

  // no burst crosses a 4 KiB page
  a_ar_page :
  assert property (axi_arvalid_o |-> (32'(axi_araddr_o[11:4]) + 32'(axi_arlen_o)) < PageBeats);

  a_aw_page :
  assert property (axi_awvalid_o |-> (32'(axi_awaddr_o[11:4]) + 32'(axi_awlen_o)) < PageBeats);

  // one read per ID, and few enough bulk reads to leave IDs for line reads
  a_id_free :
  assert property (axi_arvalid_o |-> !reads_out_q[axi_arid_o]);

  a_r_known_id :
  assert property (axi_rvalid_i |-> reads_out_q[axi_rid_i]);

  a_bulk_ids :
  assert property (bulk_count <= CountW'(BulkIdsMax));

  // write data follows its address, wlast on the last beat
  a_w_after_aw :
  assert property (w_fire |-> w_len_q.size() != 0);

  a_wlast :
  assert property (w_fire && (w_len_q.size() != 0) |-> axi_wlast_o == (w_beat_q == w_len_q[0]));

  a_b_expected :
  assert property (b_fire |-> writes_out_q != '0);

  // nothing on chip once an error is reported, until the clear
  a_no_write_on_error :
  assert property (dma_cmd_error_o || error_seen_q |-> !dma_spad_wr_valid_o
                   && !dma_cmd_desc_valid_o && !dma_gather_line_valid_o);

  a_error_pulse :
  assert property (dma_cmd_error_o |=> !dma_cmd_error_o);

  // idle means nothing on the bus
  a_idle :
  assert property (dma_cmd_idle_o |-> !axi_arvalid_o && !axi_awvalid_o && !axi_wvalid_o
                   && reads_out_q == '0 && writes_out_q == '0);

  // a command-processor read comes back as the beats it asked for, on its own tag
  a_desc_last :
  assert property (dma_cmd_desc_valid_o |-> desc_open_q[dma_cmd_desc_tag_o]
      && (dma_cmd_desc_last_o == (desc_beat_q[dma_cmd_desc_tag_o] == desc_len_q[dma_cmd_desc_tag_o])));

  a_desc_tag_single :
  assert property (cmd_dma_desc_valid_i && dma_cmd_desc_ready_o |-> !desc_open_q[cmd_dma_desc_tag_i]
      || (dma_cmd_desc_valid_o && dma_cmd_desc_last_o && (dma_cmd_desc_tag_o == cmd_dma_desc_tag_i)));

  // interface assumptions checked as assertions
  a_line_aligned :
  assert property (gather_dma_line_valid_i |-> !$isunknown(
      gather_dma_line_addr_i
  ) && gather_dma_line_addr_i[3:0] == '0);

  a_clear_when_idle :
  assert property (cmd_all_clear_i |-> dma_cmd_idle_o);

  a_wide_weight :
  assert property (dma_spad_wr_valid_o |-> dma_spad_wr_o.wide == (dma_spad_wr_o.dst == DstWgt));

  a_write_known :
  assert property (dma_spad_wr_valid_o |-> !$isunknown(dma_spad_wr_o));

  a_narrow_zero :
  assert property (dma_spad_wr_valid_o && !dma_spad_wr_o.wide |-> dma_spad_wr_o.data[255:128] == '0);

  // coverage of the drain cases
  c_full_ids :
  cover property (reads_out_q == '1);

  c_abort_full :
  cover property (cmd_all_abort_i && reads_out_q == '1);

  c_drain_write :
  cover property (drain_seen_q && w_fire && axi_wstrb_o == '0);

  c_page_split_read :
  cover property (ar_fire && axi_araddr_o[11:4] == 8'hff && axi_arlen_o == '0);

  // reads in flight as the host counts them, one for each ID on the bus
  a_reads_in_flight :
  assert property (int'(dma_host_reads_o) == $countones(reads_out_q));

endmodule
