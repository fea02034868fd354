module tb_kb_xstart;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned IdleCycles = 64;
  localparam int unsigned RegisterCount = 41;
  localparam logic [11:0] UnmappedOffset = 12'h870;

  typedef struct packed {
    logic [11:0] offset;
    logic [31:0] value;
  } reset_value_t;

  // Offsets and reset values of the register map. STATUS shows ECC_INIT, because the
  // scratchpads initialize for far longer than the idle cycles before the reads.
  localparam reset_value_t ResetValues[RegisterCount] = '{
      '{12'h000, 32'h4b42_0100},
      '{12'h004, 32'h0},
      '{12'h008, 32'h8},
      '{12'h00c, 32'h0},
      '{12'h010, 32'h0},
      '{12'h014, 32'h0},
      '{12'h018, 32'h0},
      '{12'h01c, 32'h0},
      '{12'h020, 32'h0},
      '{12'h024, 32'h0},
      '{12'h028, 32'h0},
      '{12'h02c, 32'h0},
      '{12'h030, 32'h0},
      '{12'h034, 32'h0},
      '{12'h038, 32'h0},
      '{12'h03c, 32'h0},
      '{12'h040, 32'h0},
      '{12'h044, 32'h0},
      '{12'h048, 32'h0},
      '{12'h04c, 32'h0},
      '{12'h050, 32'h0},
      '{12'h054, 32'h0},
      '{12'h058, 32'h0},
      '{12'h05c, 32'h0},
      '{12'h060, 32'h0},
      '{12'h064, 32'h0},
      '{12'h068, 32'h0},
      '{12'h06c, 32'h0},
      '{12'h070, 32'h10},
      '{12'h804, 32'h0},
      '{12'h808, 32'h8},
      '{12'h80c, 32'h0},
      '{12'h810, 32'h0},
      '{12'h814, 32'h0},
      '{12'h818, 32'h0},
      '{12'h81c, 32'h0},
      '{12'h820, 32'h0},
      '{12'h824, 32'h0},
      '{12'h828, 32'h0},
      '{12'h82c, 32'h0},
      '{12'h854, 32'h0}
  };

  logic                clk;
  logic                rst_n;

  logic                apb_psel;
  logic                apb_penable;
  logic                apb_pwrite;
  logic        [ 11:0] apb_paddr;
  logic        [ 31:0] apb_pwdata;
  logic        [  3:0] apb_pstrb;
  logic        [  2:0] apb_pprot;
  logic        [ 31:0] apb_prdata;
  logic                apb_pready;
  logic                apb_pslverr;

  logic        [  3:0] axi_awid;
  logic        [ 39:0] axi_awaddr;
  logic        [  7:0] axi_awlen;
  logic        [  2:0] axi_awsize;
  logic        [  1:0] axi_awburst;
  logic                axi_awlock;
  logic        [  3:0] axi_awcache;
  logic        [  2:0] axi_awprot;
  logic                axi_awvalid;
  logic                axi_awready;
  logic        [127:0] axi_wdata;
  logic        [ 15:0] axi_wstrb;
  logic                axi_wlast;
  logic                axi_wvalid;
  logic                axi_wready;
  logic        [  3:0] axi_bid;
  logic        [  1:0] axi_bresp;
  logic                axi_bvalid;
  logic                axi_bready;
  logic        [  3:0] axi_arid;
  logic        [ 39:0] axi_araddr;
  logic        [  7:0] axi_arlen;
  logic        [  2:0] axi_arsize;
  logic        [  1:0] axi_arburst;
  logic                axi_arlock;
  logic        [  3:0] axi_arcache;
  logic        [  2:0] axi_arprot;
  logic                axi_arvalid;
  logic                axi_arready;
  logic        [  3:0] axi_rid;
  logic        [127:0] axi_rdata;
  logic        [  1:0] axi_rresp;
  logic                axi_rlast;
  logic                axi_rvalid;
  logic                axi_rready;

  logic        [  1:0] irq;
  logic                ecc_ce;
  logic                ecc_ue;

  bit                  checking;
  int unsigned         errors;
  int unsigned         checked_cycles;

  kb_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_psel_i   (apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i (apb_pwrite),
      .apb_paddr_i  (apb_paddr),
      .apb_pwdata_i (apb_pwdata),
      .apb_pstrb_i  (apb_pstrb),
      .apb_pprot_i  (apb_pprot),
      .apb_prdata_o (apb_prdata),
      .apb_pready_o (apb_pready),
      .apb_pslverr_o(apb_pslverr),
      .axi_awid_o   (axi_awid),
      .axi_awaddr_o (axi_awaddr),
      .axi_awlen_o  (axi_awlen),
      .axi_awsize_o (axi_awsize),
      .axi_awburst_o(axi_awburst),
      .axi_awlock_o (axi_awlock),
      .axi_awcache_o(axi_awcache),
      .axi_awprot_o (axi_awprot),
      .axi_awvalid_o(axi_awvalid),
      .axi_awready_i(axi_awready),
      .axi_wdata_o  (axi_wdata),
      .axi_wstrb_o  (axi_wstrb),
      .axi_wlast_o  (axi_wlast),
      .axi_wvalid_o (axi_wvalid),
      .axi_wready_i (axi_wready),
      .axi_bid_i    (axi_bid),
      .axi_bresp_i  (axi_bresp),
      .axi_bvalid_i (axi_bvalid),
      .axi_bready_o (axi_bready),
      .axi_arid_o   (axi_arid),
      .axi_araddr_o (axi_araddr),
      .axi_arlen_o  (axi_arlen),
      .axi_arsize_o (axi_arsize),
      .axi_arburst_o(axi_arburst),
      .axi_arlock_o (axi_arlock),
      .axi_arcache_o(axi_arcache),
      .axi_arprot_o (axi_arprot),
      .axi_arvalid_o(axi_arvalid),
      .axi_arready_i(axi_arready),
      .axi_rid_i    (axi_rid),
      .axi_rdata_i  (axi_rdata),
      .axi_rresp_i  (axi_rresp),
      .axi_rlast_i  (axi_rlast),
      .axi_rvalid_i (axi_rvalid),
      .axi_rready_o (axi_rready),
      .irq_o        (irq),
      .ecc_ce_o     (ecc_ce),
      .ecc_ue_o     (ecc_ue)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("FAIL %0t: %s", $time, message);
    end
  endtask

  // control outputs, sampled between edges
  always @(negedge clk) begin
    if (checking) begin
      checked_cycles++;
      if ($isunknown({axi_awvalid, axi_wvalid, axi_bready, axi_arvalid, axi_rready})) begin
        fail($sformatf(
             "AXI valid or ready unknown: aw %b w %b b %b ar %b r %b",
             axi_awvalid,
             axi_wvalid,
             axi_bready,
             axi_arvalid,
             axi_rready
             ));
      end
      if ($isunknown({apb_pready, apb_pslverr})) begin
        fail($sformatf("pready %b pslverr %b", apb_pready, apb_pslverr));
      end
      if ($isunknown({irq, ecc_ce, ecc_ue})) begin
        fail($sformatf("irq %b ecc_ce %b ecc_ue %b", irq, ecc_ce, ecc_ue));
      end
      if (axi_awvalid === 1'b1 || axi_wvalid === 1'b1 || axi_arvalid === 1'b1) begin
        fail("AXI request while idle");
      end
      if (irq !== 2'b00) begin
        fail("irq raised while idle");
      end
      if (ecc_ce === 1'b1 || ecc_ue === 1'b1) begin
        fail("ECC fault raised while idle");
      end
    end
  end

  // The manager side holds its valids low and leaves every payload unknown, so a payload
  // that is used without its valid shows as x at the outputs.
  task automatic idle_inputs();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'bx;
    apb_paddr = 'x;
    apb_pwdata = 'x;
    apb_pstrb = 'x;
    apb_pprot = 'x;
    axi_awready = 1'b0;
    axi_wready = 1'b0;
    axi_arready = 1'b0;
    axi_bid = 'x;
    axi_bresp = 'x;
    axi_bvalid = 1'b0;
    axi_rid = 'x;
    axi_rdata = 'x;
    axi_rresp = 'x;
    axi_rlast = 1'bx;
    axi_rvalid = 1'b0;
  endtask

  task automatic apb_read(input logic [11:0] offset, output logic [31:0] data, output logic error);
    int unsigned waits;
    @(posedge clk);
    #1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = offset;
    apb_pprot = 3'b000;
    @(posedge clk);
    #1;
    apb_penable = 1'b1;
    waits = 0;
    forever begin
      @(negedge clk);
      if (apb_pready === 1'b1) begin
        break;
      end
      if (apb_pready !== 1'b0 || waits == 4) begin
        fail($sformatf("read of 0x%03h: pready %b after %0d wait states", offset, apb_pready, waits
             ));
        break;
      end
      waits++;
    end
    data  = apb_prdata;
    error = apb_pslverr;
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  initial begin
    logic [31:0] data;
    logic        error;

    checking = 1'b0;
    errors = 0;
    checked_cycles = 0;
    idle_inputs();

    // reset from an unknown state
    rst_n = 1'bx;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    checking = 1'b1;
    rst_n = 1'b1;

    repeat (IdleCycles) @(posedge clk);

    // reset values of every register
    foreach (ResetValues[index]) begin
      apb_read(ResetValues[index].offset, data, error);
      if (data !== ResetValues[index].value || error !== 1'b0) begin
        fail($sformatf(
             "read of 0x%03h gave %h with pslverr %b, expected %h",
             ResetValues[index].offset,
             data,
             error,
             ResetValues[index].value
             ));
      end
    end

    // an offset outside the map is refused and reads as zero
    apb_read(UnmappedOffset, data, error);
    if (data !== 32'h0 || error !== 1'b1) begin
      fail($sformatf(
           "read of 0x%03h gave %h with pslverr %b, expected 0 with 1", UnmappedOffset, data, error
           ));
    end

    repeat (IdleCycles) @(posedge clk);
    checking = 1'b0;

    $display("x start: %0d cycles checked after reset, %0d register reads", checked_cycles,
             RegisterCount + 1);
    if (errors == 0) begin
      $display("PASS netlist_xstart");
      $display("netlist_xstart: 1 passed, 0 failed");
    end else begin
      $display("FAIL netlist_xstart: %0d errors", errors);
      $display("netlist_xstart: 0 passed, 1 failed");
      $error("netlist left reset with unknown or wrong values");
    end
    $finish;
  end

endmodule
