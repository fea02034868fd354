module tb_kb_host_if;
  import kb_pkg::*;

  localparam int WatchdogCycles = 200_000;
  localparam logic [31:0] LocValid = 32'h8000_0000;
  localparam logic [31:0] LocWgt = 32'h0010_0000;
  localparam int CountMax = 65535;
  localparam logic [ApbAddrW-1:0] EccRegisters[6] = '{
      RegEccStatus,
      RegEccCeLoc,
      RegEccUeLoc,
      RegEccCeCount,
      RegEccInject,
      RegEccInjectLoc
  };

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  kb_host_cfg_t cfg;
  kb_host_cmd_t pulse;
  kb_cmd_status_t status;
  logic act_init;
  logic wgt_init;
  kb_ecc_event_t act_event;
  kb_ecc_event_t wgt_event;
  kb_ecc_inject_t inject;
  kb_ecc_taken_t act_taken;
  kb_ecc_taken_t wgt_taken;
  logic irq;
  logic ecc_ce;
  logic ecc_ue;

  // reference state, kept from the register rules alone
  logic ce_previous;
  logic ue_previous;
  int count_act;
  int count_wgt;
  int cycle;
  int errors;
  int checks;
  int passed;
  int failed;
  int fault_checks;

  kb_host_if u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .apb_psel_i               (psel),
      .apb_penable_i            (penable),
      .apb_pwrite_i             (pwrite),
      .apb_paddr_i              (paddr),
      .apb_pwdata_i             (pwdata),
      .apb_pstrb_i              (pstrb),
      .apb_pprot_i              (3'b000),
      .apb_prdata_o             (prdata),
      .apb_pready_o             (pready),
      .apb_pslverr_o            (pslverr),
      .host_cmd_cfg_o           (cfg),
      .host_cmd_pulse_o         (pulse),
      .cmd_host_status_i        (status),
      .mac_host_fire_i          (1'b0),
      .gather_host_stall_i      ('0),
      .dma_host_reads_i         ('0),
      .spad_host_init_busy_i    (act_init),
      .wspad_host_init_busy_i   (wgt_init),
      .spad_host_ecc_event_i    (act_event),
      .wspad_host_ecc_event_i   (wgt_event),
      .host_spad_inject_o       (inject),
      .spad_host_inject_taken_i (act_taken),
      .wspad_host_inject_taken_i(wgt_taken),
      .irq_o                    (irq),
      .ecc_ce_o                 (ecc_ce),
      .ecc_ue_o                 (ecc_ue)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish in %0d cycles", WatchdogCycles);
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("host_if: ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // fault outputs, one cycle after every cycle with an event of either scratchpad
  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      ce_previous = rst_n && (act_event.ce || wgt_event.ce);
      ue_previous = rst_n && (act_event.ue || wgt_event.ue);
      @(negedge clk);
      if (rst_n) begin
        fault_checks++;
        if (ecc_ce !== ce_previous || ecc_ue !== ue_previous) begin
          errors++;
          $display("host_if: ERROR cycle %0d: ecc_ce_o %b ecc_ue_o %b, expected %b %b", cycle,
                   ecc_ce, ecc_ue, ce_previous, ue_previous);
        end
      end
    end
  end

  function automatic kb_ecc_event_t ce_event(int bank, int codeword, int word, int count);
    kb_ecc_event_t value;
    value = '0;
    value.ce = 1'b1;
    value.ce_count = EccEventCountW'(count);
    value.ce_loc = '{
        bank: ActBankW'(bank),
        codeword: EccCodewordW'(codeword),
        word: ActAddrW'(word)
    };
    return value;
  endfunction

  function automatic kb_ecc_event_t ue_event(int bank, int codeword, int word, bit drain);
    kb_ecc_event_t value;
    value = '0;
    value.ue = 1'b1;
    value.drain = drain;
    value.ue_loc = '{
        bank: ActBankW'(bank),
        codeword: EccCodewordW'(codeword),
        word: ActAddrW'(word)
    };
    return value;
  endfunction

  function automatic kb_ecc_taken_t taken(int bank, int codeword, int word);
    kb_ecc_taken_t value;
    value.valid = 1'b1;
    value.loc = '{
        bank: ActBankW'(bank),
        codeword: EccCodewordW'(codeword),
        word: ActAddrW'(word)
    };
    return value;
  endfunction

  function automatic logic [31:0] loc_value(bit wgt, int bank, int codeword, int word);
    return LocValid | (wgt ? LocWgt : 32'h0) | (32'(bank) << 16) | (32'(codeword) << 12)
        | 32'(word);
  endfunction

  function automatic void count_events(kb_ecc_event_t act, kb_ecc_event_t wgt);
    if (act.ce)
      count_act = (count_act + int'(act.ce_count) > CountMax) ? CountMax
        : count_act + int'(act.ce_count);
    if (wgt.ce)
      count_wgt = (count_wgt + int'(wgt.ce_count) > CountMax) ? CountMax
        : count_wgt + int'(wgt.ce_count);
  endfunction

  // One APB transfer. The events and taken pulses given are driven in its access phase, the
  // cycle at whose end a write takes effect.
  task automatic apb(input bit write, input logic [ApbAddrW-1:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, input kb_ecc_event_t act, input kb_ecc_event_t wgt,
                     input kb_ecc_taken_t act_take, input kb_ecc_taken_t wgt_take,
                     output logic [31:0] read_data, output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : 'x;
    pstrb = write ? strobe : 4'h0;
    @(negedge clk);
    penable   = 1'b1;
    act_event = act;
    wgt_event = wgt;
    act_taken = act_take;
    wgt_taken = wgt_take;
    count_events(act, wgt);
    check(pready === 1'b1, $sformatf("no pready in the access phase of 0x%03h", address));
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    act_event = '0;
    wgt_event = '0;
    act_taken = '0;
    wgt_taken = '0;
  endtask

  task automatic write_reg(input logic [ApbAddrW-1:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hf, input bit refused = 1'b0);
    logic [31:0] read_data;
    logic error;
    apb(1'b1, address, data, strobe, '0, '0, '0, '0, read_data, error);
    check(error === refused, $sformatf(
          "write of 0x%03h: pslverr %b, expected %b", address, error, refused));
  endtask

  task automatic expect_reg(input logic [ApbAddrW-1:0] address, input logic [31:0] value,
                            input string what);
    logic [31:0] read_data;
    logic error;
    apb(1'b0, address, '0, 4'h0, '0, '0, '0, '0, read_data, error);
    check(read_data === value && error === 1'b0, $sformatf(
          "%s: 0x%03h reads %h pslverr %b, expected %h", what, address, read_data, error, value));
  endtask

  // events and taken pulses driven for one cycle outside any transfer
  task automatic drive(input kb_ecc_event_t act, input kb_ecc_event_t wgt,
                       input kb_ecc_taken_t act_take = '0, input kb_ecc_taken_t wgt_take = '0);
    @(negedge clk);
    act_event = act;
    wgt_event = wgt;
    act_taken = act_take;
    wgt_taken = wgt_take;
    count_events(act, wgt);
    @(negedge clk);
    act_event = '0;
    wgt_event = '0;
    act_taken = '0;
    wgt_taken = '0;
  endtask

  task automatic expect_counts(input string what);
    expect_reg(RegEccCeCount, {16'(count_wgt), 16'(count_act)}, what);
  endtask

  task automatic ecc_clear();
    write_reg(RegCtrl, 32'h8);
    count_act = 0;
    count_wgt = 0;
  endtask

  task automatic finish_test(input string name, input int errors_before);
    if (errors == errors_before) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s", name);
      failed++;
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    act_init = 1'b1;
    wgt_init = 1'b1;
    count_act = 0;
    count_wgt = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  initial begin
    int errors_before;
    logic [31:0] read_data;
    logic error;

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    status = '0;
    act_event = '0;
    wgt_event = '0;
    act_taken = '0;
    wgt_taken = '0;
    cycle = 0;
    errors = 0;
    checks = 0;
    passed = 0;
    failed = 0;
    fault_checks = 0;
    do_reset();

    // reset values, the initialization bit and refused writes
    errors_before = errors;
    expect_reg(RegStatus, 32'h8, "both scratchpads initializing");
    wgt_init = 1'b0;
    expect_reg(RegStatus, 32'h8, "activation scratchpad initializing");
    act_init = 1'b0;
    wgt_init = 1'b1;
    expect_reg(RegStatus, 32'h8, "weight scratchpad initializing");
    wgt_init = 1'b0;
    expect_reg(RegStatus, 32'h0, "initialization done");
    foreach (EccRegisters[index]) begin
      expect_reg(EccRegisters[index], 32'h0, "reset value");
    end
    foreach (EccRegisters[index]) begin
      if (EccRegisters[index] != RegEccInject) begin
        write_reg(EccRegisters[index], 32'hffff_ffff, 4'hf, 1'b1);
      end
    end
    expect_reg(RegEccCeCount, 32'h0, "refused write");
    expect_reg(RegEccInjectLoc, 32'h0, "refused write");
    write_reg(RegIntEnable, 32'hffff_ffff);
    expect_reg(RegIntEnable, 32'hf, "four interrupt enables");
    write_reg(RegIntEnable, 32'h0);
    write_reg(RegCtrl, 32'hffff_fff0);
    expect_reg(RegCtrl, 32'h0, "ECC_CLR reads as zero");
    finish_test("host_ecc_reset_values", errors_before);

    // corrected errors: sticky bits, first location, count, interrupt and fault output
    errors_before = errors;
    drive(ce_event(5, 1, 700, 1), '0);
    expect_reg(RegEccStatus, 32'h1, "activation corrected");
    expect_reg(RegEccCeLoc, loc_value(0, 5, 1, 700), "first corrected location");
    expect_reg(RegIntStatus, 32'h8, "ECC_CE interrupt status");
    check(!irq, "irq_o with ECC_CE not enabled");
    write_reg(RegIntEnable, 32'h8);
    repeat (2) @(negedge clk);
    check(irq, "irq_o low with ECC_CE set and enabled");
    drive(ce_event(2, 0, 3, 3), ce_event(1, 3, 511, 2));
    expect_reg(RegEccStatus, 32'h3, "both corrected");
    expect_reg(RegEccCeLoc, loc_value(0, 5, 1, 700), "location kept");
    expect_counts("counts add every corrected codeword");
    write_reg(RegIntStatus, 32'h8);
    expect_reg(RegIntStatus, 32'h0, "ECC_CE cleared");
    repeat (2) @(negedge clk);
    check(!irq, "irq_o after the clear");
    ecc_clear();
    expect_reg(RegEccStatus, 32'h0, "after ECC_CLR");
    expect_reg(RegEccCeLoc, 32'h0, "after ECC_CLR");
    expect_counts("after ECC_CLR");
    drive(ce_event(4, 1, 9, 2), ce_event(0, 2, 17, 1));
    expect_reg(RegEccCeLoc, loc_value(0, 4, 1, 9), "activation first in one cycle");
    ecc_clear();
    drive('0, ce_event(1, 2, 300, 1));
    expect_reg(RegEccCeLoc, loc_value(1, 1, 2, 300), "weight location");
    expect_counts("weight count");
    write_reg(RegIntEnable, 32'h0);
    finish_test("host_ecc_corrected", errors_before);

    // uncorrectable errors, reported also for reads issued in a drain
    errors_before = errors;
    ecc_clear();
    write_reg(RegIntStatus, 32'hf);
    drive('0, ue_event(1, 3, 42, 1'b1));
    expect_reg(RegEccStatus, 32'h8, "weight uncorrectable in a drain");
    expect_reg(RegEccUeLoc, loc_value(1, 1, 3, 42), "uncorrectable location");
    expect_reg(RegEccCeLoc, 32'h0, "no corrected location");
    expect_reg(RegIntStatus, 32'h0, "no interrupt for an uncorrectable read");
    drive(ue_event(7, 0, 1023, 1'b0), ce_event(0, 0, 1, 4));
    expect_reg(RegEccStatus, 32'hE, "both kinds");
    expect_reg(RegEccUeLoc, loc_value(1, 1, 3, 42), "uncorrectable location kept");
    expect_reg(RegEccCeLoc, loc_value(1, 0, 0, 1), "weight corrected location");
    ecc_clear();
    drive(ue_event(6, 1, 5, 1'b0), ue_event(0, 0, 6, 1'b0));
    expect_reg(RegEccUeLoc, loc_value(0, 6, 1, 5), "activation uncorrectable first");
    expect_reg(RegEccStatus, 32'hC, "both uncorrectable");
    finish_test("host_ecc_uncorrectable", errors_before);

    // ECC_CLR in the cycle of an event: the event wins
    errors_before = errors;
    drive(ce_event(3, 0, 10, 2), '0);
    apb(1'b1, RegCtrl, 32'h8, 4'hf, ce_event(2, 1, 77, 3), ue_event(1, 2, 88, 1'b0), '0, '0,
        read_data, error);
    count_act = 3;
    count_wgt = 0;
    expect_reg(RegEccStatus, 32'h9, "event in the cycle of ECC_CLR");
    expect_reg(RegEccCeLoc, loc_value(0, 2, 1, 77), "location of that cycle");
    expect_reg(RegEccUeLoc, loc_value(1, 1, 2, 88), "location of that cycle");
    expect_counts("count of that cycle");
    finish_test("host_ecc_clear_event", errors_before);

    // saturating counts
    errors_before = errors;
    ecc_clear();
    @(negedge clk);
    act_event = ce_event(0, 0, 0, 8);
    wgt_event = ce_event(0, 0, 0, 4);
    repeat (16_400) begin
      count_events(act_event, wgt_event);
      @(negedge clk);
    end
    act_event = '0;
    wgt_event = '0;
    expect_counts("both halves saturated");
    check(count_act == CountMax && count_wgt == CountMax, "reference counts not saturated");
    drive(ce_event(0, 0, 0, 8), '0);
    expect_counts("saturated count stays");
    ecc_clear();
    expect_counts("cleared after saturation");
    finish_test("host_ecc_count_saturation", errors_before);

    // injection: arm, take, refuse to take unarmed, write in the cycle of a taken pulse
    errors_before = errors;
    write_reg(RegEccInject, 32'h0046_0517);
    expect_reg(RegEccInject, 32'h0046_0517, "armed");
    check(
        inject.arm && inject.mem == EccMemWgt && inject.codeword == 2'd1 && inject.double_bit
          && inject.bit_a == 7'h05 && inject.bit_b == 7'h46,
        "injection fields to the scratchpads");
    ecc_clear();
    write_reg(RegCtrl, 32'h2);
    write_reg(RegCtrl, 32'h4);
    expect_reg(RegEccInject, 32'h0046_0517, "arm kept through ECC_CLR, abort and ERR_CLR");
    drive('0, '0, '0, taken(1, 1, 300));
    expect_reg(RegEccInject, 32'h0046_0516, "arm cleared by the taken pulse");
    expect_reg(RegEccInjectLoc, loc_value(1, 1, 1, 300), "injected location");
    write_reg(RegEccInject, 32'h0000_4701);
    check(inject.arm && inject.mem == EccMemAct && !inject.double_bit && inject.bit_a == 7'h47,
          "second arm");
    write_reg(RegEccInject, 32'h0000_4700);
    expect_reg(RegEccInject, 32'h0000_4700, "arm cancelled");
    write_reg(RegEccInject, 32'h0000_0301);
    apb(1'b1, RegEccInject, 32'h0000_0901, 4'hf, '0, '0, taken(6, 0, 12), '0, read_data, error);
    expect_reg(RegEccInject, 32'h0000_0901, "write in the cycle of a taken pulse wins");
    expect_reg(RegEccInjectLoc, loc_value(0, 6, 0, 12),
               "location of the taken arm, codeword as written");
    apb(1'b1, RegEccInject, 32'h0012_0000, 4'h4, '0, '0, taken(3, 1, 4), '0, read_data, error);
    expect_reg(RegEccInject, 32'h0012_0900, "upper byte written, arm taken in the same cycle");
    expect_reg(RegEccInjectLoc, loc_value(0, 3, 0, 4),
               "location of the taken arm, codeword as written");
    ecc_clear();
    expect_reg(RegEccInjectLoc, loc_value(0, 3, 0, 4), "kept through ECC_CLR");
    do_reset();
    expect_reg(RegEccInjectLoc, 32'h0, "cleared by reset");
    expect_reg(RegEccInject, 32'h0, "cleared by reset");
    finish_test("host_ecc_inject", errors_before);

    repeat (4) @(negedge clk);
    if (errors != 0 && failed == 0) begin
      $display("FAIL host_ecc_outputs");
      failed++;
    end
    $display("host_if: %0d checks, %0d fault output cycles, %0d wrong", checks, fault_checks,
             errors);
    $display("host_if: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
