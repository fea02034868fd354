module tb_kb_host_if;
  import kb_pkg::*;

  localparam int WatchdogCycles = 200_000;
  localparam logic [31:0] LocValid = 32'h8000_0000;
  localparam logic [31:0] LocWgt = 32'h0010_0000;
  localparam int CountMax = 65535;
  localparam logic [ApbAddrW-1:0] Client1 = 12'h800;
  localparam logic [31:0] ClientCtrlReset = 32'h10;
  localparam logic [ApbAddrW-1:0] GlobalRegisters[18] = '{
      RegId,
      RegPerfCycles,
      RegPerfMac,
      RegPerfCtrl,
      RegPerfStallEmpty,
      RegPerfStallMiss,
      RegPerfStallWeight,
      RegPerfStallHazard,
      RegPerfReadsPeak,
      RegPerfReadsSum,
      RegEccStatus,
      RegEccCeLoc,
      RegEccUeLoc,
      RegEccCeCount,
      RegEccInject,
      RegEccInjectLoc,
      RegClientCtrl,
      12'h074
  };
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
  kb_host_cfg_t [Clients-1:0] cfg;
  kb_host_cmd_t [Clients-1:0] pulse;
  kb_client_ctrl_t client_ctrl;
  kb_cmd_status_t [Clients-1:0] status;
  kb_host_cmd_t [Clients-1:0] pulse_seen;
  logic stall_empty;
  logic act_init;
  logic wgt_init;
  kb_ecc_event_t act_event;
  kb_ecc_event_t wgt_event;
  kb_ecc_inject_t inject;
  kb_ecc_taken_t act_taken;
  kb_ecc_taken_t wgt_taken;
  logic [Clients-1:0] irq_lines;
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
      .host_cmd_client_o        (client_ctrl),
      .cmd_host_status_i        (status),
      .mac_host_fire_i          (1'b0),
      .gather_host_stall_i      ({stall_empty, 3'b000}),
      .dma_host_reads_i         ('0),
      .spad_host_init_busy_i    (act_init),
      .wspad_host_init_busy_i   (wgt_init),
      .spad_host_ecc_event_i    (act_event),
      .wspad_host_ecc_event_i   (wgt_event),
      .host_spad_inject_o       (inject),
      .spad_host_inject_taken_i (act_taken),
      .wspad_host_inject_taken_i(wgt_taken),
      .irq_o                    (irq_lines),
      .ecc_ce_o                 (ecc_ce),
      .ecc_ue_o                 (ecc_ue)
  );

  // client 0's line carries the ECC interrupt
  assign irq = irq_lines[0];

  // command pulses seen since the last clear
  always @(posedge clk) begin
    for (int c = 0; c < Clients; c++) begin
      pulse_seen[c] <= pulse_seen[c] | pulse[c];
    end
  end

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

  // a refused access: error response, read data zero
  task automatic expect_refused(input bit write, input logic [ApbAddrW-1:0] address,
                                input string what);
    logic [31:0] read_data;
    logic error;
    apb(write, address, 32'hffff_ffff, 4'hf, '0, '0, '0, '0, read_data, error);
    check(error === 1'b1 && read_data === 32'h0, $sformatf(
          "%s: %s of 0x%03h gives pslverr %b data %h, expected a refusal",
          what,
          write ? "write" : "read",
          address,
          error,
          read_data
          ));
  endtask

  // one-cycle status event of one client, outside any transfer
  task automatic client_event(input int client, input bit done, input bit error_flag,
                              input logic [7:0] code, input bit abort);
    @(negedge clk);
    status[client].done_event  = done;
    status[client].error_event = error_flag;
    status[client].error_code  = code;
    status[client].abort_event = abort;
    @(negedge clk);
    status[client].done_event  = 1'b0;
    status[client].error_event = 1'b0;
    status[client].error_code  = '0;
    status[client].abort_event = 1'b0;
  endtask

  function automatic logic [ApbAddrW-1:0] client_reg(input int client,
                                                     input logic [ApbAddrW-1:0] offset);
    return (client == 0) ? offset : (offset | Client1);
  endfunction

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
    pulse_seen = '0;
    stall_empty = 1'b0;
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

    // both halves after reset, CLIENT_CTRL and the refused offsets of client 1's half
    errors_before = errors;
    do_reset();
    act_init = 1'b0;
    wgt_init = 1'b0;
    expect_reg(RegClientCtrl, ClientCtrlReset, "CLIENT_CTRL reset value");
    check(client_ctrl.high == '0 && client_ctrl.preempt, "CLIENT_CTRL port after reset");
    for (int c = 0; c < Clients; c++) begin
      expect_reg(client_reg(c, RegCtrl), 32'h0, "CTRL reset value");
      expect_reg(client_reg(c, RegStatus), 32'h0, "STATUS reset value");
      expect_reg(client_reg(c, RegIntStatus), 32'h0, "INT_STATUS reset value");
      expect_reg(client_reg(c, RegIntEnable), 32'h0, "INT_ENABLE reset value");
      expect_reg(client_reg(c, RegRingTail), 32'h0, "RING_TAIL reset value");
      expect_reg(client_reg(c, RegErrRoi), 32'h0, "ERR_ROI reset value");
    end
    check(irq_lines == '0, "no interrupt after reset");
    write_reg(RegPerfCtrl, 32'h1);
    write_reg(RegEccInject, 32'h0000_0500);
    pulse_seen = '0;
    foreach (GlobalRegisters[index]) begin
      expect_refused(1'b0, GlobalRegisters[index] | Client1, "global offset in client 1's half");
      expect_refused(1'b1, GlobalRegisters[index] | Client1, "global offset in client 1's half");
    end
    expect_refused(1'b0, 12'h074, "unmapped offset in client 0's half");
    expect_refused(1'b1, 12'h7fc, "unmapped offset in client 0's half");
    expect_refused(1'b0, 12'hffc, "unmapped offset in client 1's half");
    expect_refused(1'b1, 12'h858, "unmapped offset in client 1's half");
    expect_reg(RegClientCtrl, ClientCtrlReset, "CLIENT_CTRL after writes in client 1's half");
    expect_reg(RegEccInject, 32'h0000_0500, "ECC_INJECT after writes in client 1's half");
    expect_reg(RegPerfCycles, 32'h0, "PERF_CYCLES after writes in client 1's half");
    check(pulse_seen == '0, "a refused write pulsed the command processor");
    write_reg(RegEccInject, 32'h0);
    finish_test("host_client1_refused", errors_before);

    // CLIENT_CTRL: two priority bits and the preemption enable
    errors_before = errors;
    write_reg(RegClientCtrl, 32'hffff_ffff);
    expect_reg(RegClientCtrl, 32'h13, "CLIENT_CTRL all bits written");
    check(client_ctrl.high == 2'b11 && client_ctrl.preempt, "CLIENT_CTRL port");
    write_reg(RegClientCtrl, 32'h0000_0002, 4'he);
    expect_reg(RegClientCtrl, 32'h13, "CLIENT_CTRL needs byte 0");
    write_reg(RegClientCtrl, 32'h0000_0002);
    expect_reg(RegClientCtrl, 32'h02, "client 1 high, preemption disabled");
    check(client_ctrl.high == 2'b10 && !client_ctrl.preempt, "CLIENT_CTRL port");
    write_reg(RegClientCtrl, ClientCtrlReset);
    finish_test("host_client_ctrl", errors_before);

    // each client's ring and control registers, and their own refusal rules
    errors_before = errors;
    for (int c = 0; c < Clients; c++) begin
      write_reg(client_reg(c, RegRingBaseLo), 32'h1234_5680 + 32'(c) * 32'h100);
      write_reg(client_reg(c, RegRingBaseHi), 32'h0000_00a0 + 32'(c));
      write_reg(client_reg(c, RegRingSize), 32'(4 + c));
      write_reg(client_reg(c, RegRingTail), 32'(3 + c));
      write_reg(client_reg(c, RegIntEnable), 32'hf);
    end
    for (int c = 0; c < Clients; c++) begin
      expect_reg(client_reg(c, RegRingBaseLo), 32'h1234_5680 + 32'(c) * 32'h100, "RING_BASE_LO");
      expect_reg(client_reg(c, RegRingBaseHi), 32'h0000_00a0 + 32'(c), "RING_BASE_HI");
      expect_reg(client_reg(c, RegRingSize), 32'(4 + c), "RING_SIZE");
      expect_reg(client_reg(c, RegRingTail), 32'(3 + c), "RING_TAIL");
      check(
          cfg[c].ring_size_log2 == 4'(4 + c) && cfg[c].ring_tail == RingIdxW'(3 + c)
            && cfg[c].ring_base[AxiAddrW-1:32] == 8'(8'ha0 + c) && !cfg[c].enable,
          $sformatf("configuration of client %0d", c));
    end
    expect_reg(RegIntEnable, 32'hf, "client 0 has four interrupt enables");
    expect_reg(Client1 | RegIntEnable, 32'h7, "client 1 has three interrupt enables");
    drive(ce_event(2, 1, 40, 1), '0);
    pulse_seen = '0;
    write_reg(Client1 | RegCtrl, 32'hffff_ffff);
    expect_reg(RegEccStatus, 32'h1, "bit 3 of client 1's CTRL is no ECC_CLR");
    ecc_clear();
    write_reg(RegIntStatus, 32'h8);
    expect_reg(Client1 | RegCtrl, 32'h1, "client 1 CTRL reads ENABLE alone");
    expect_reg(RegCtrl, 32'h0, "client 0 CTRL untouched");
    check(cfg[1].enable && !cfg[0].enable, "ENABLE of client 1 alone");
    check(pulse_seen[0] == '0 && pulse_seen[1].abort_request == 1'b1,
          "CTRL of client 1 pulses client 1 only");
    pulse_seen = '0;
    expect_reg(Client1 | RegStatus, 32'h1, "client 1 busy with ENABLE and a tail");
    expect_reg(RegStatus, 32'h0, "client 0 idle");
    write_reg(Client1 | RegRingBaseLo, 32'h0, 4'hf, 1'b1);
    write_reg(Client1 | RegRingSize, 32'h3, 4'hf, 1'b1);
    write_reg(RegRingSize, 32'h3);
    expect_reg(RegRingTail, 32'h0, "client 0 ring write clears its tail");
    expect_reg(Client1 | RegRingTail, 32'h4, "client 1 tail kept");
    check(pulse_seen[0].ring_reset && !pulse_seen[1].ring_reset, "ring reset of client 0 only");
    pulse_seen = '0;
    write_reg(Client1 | RegRingTail, 32'h20, 4'hf, 1'b1);
    expect_reg(Client1 | RegErrCode, 32'(ErrTailRange), "tail range error of client 1");
    expect_reg(Client1 | RegErrIndex, 32'h20, "refused tail index");
    expect_reg(Client1 | RegIntStatus, 32'h2, "client 1 ERROR");
    expect_reg(RegErrCode, 32'h0, "client 0 has no error");
    expect_reg(RegIntStatus, 32'h0, "client 0 has no interrupt");
    write_reg(RegRingSize, 32'hd, 4'hf, 1'b1);
    write_reg(Client1 | RegStatus, 32'h0, 4'hf, 1'b1);
    write_reg(Client1 | RegRingHead, 32'h0, 4'hf, 1'b1);
    write_reg(Client1 | RegErrCode, 32'h0, 4'hf, 1'b1);
    write_reg(Client1 | RegErrIndex, 32'h0, 4'hf, 1'b1);
    write_reg(Client1 | RegErrRoi, 32'h0, 4'hf, 1'b1);
    write_reg(Client1 | RegCtrl, 32'h4);
    expect_reg(Client1 | RegErrCode, 32'h0, "ERR_CLR of client 1");
    check(pulse_seen[1].error_clear && pulse_seen[0] == '0, "ERR_CLR pulse of client 1 only");
    pulse_seen = '0;
    write_reg(Client1 | RegIntStatus, 32'hf);
    write_reg(Client1 | RegCtrl, 32'h0);
    finish_test("host_client_registers", errors_before);

    // STATUS of each client from its own command status, PREEMPTED included
    errors_before = errors;
    client_event(0, 1'b0, 1'b1, 8'(ErrOpcode), 1'b0);
    client_event(1, 1'b0, 1'b1, 8'(ErrKernel), 1'b0);
    @(negedge clk);
    status[1].head = RingIdxW'(4);
    status[1].preempted = 1'b1;
    status[0].halted = 1'b1;
    status[0].aborting = 1'b1;
    expect_reg(Client1 | RegStatus, 32'h11, "client 1 preempted and busy");
    write_reg(Client1 | RegRingSize, 32'h2, 4'hf, 1'b1);
    @(negedge clk);
    status[0].halted = 1'b0;
    status[1].halted = 1'b1;
    expect_reg(RegStatus, 32'h4, "client 0 aborting");
    expect_reg(Client1 | RegStatus, 32'h13, "client 1 halted with a context");
    act_init = 1'b1;
    expect_reg(Client1 | RegStatus, 32'h1b, "ECC_INIT in client 1's half");
    act_init = 1'b0;
    @(negedge clk);
    status = '0;
    status[1].head = RingIdxW'(4);
    write_reg(Client1 | RegRingSize, 32'h2);
    write_reg(Client1 | RegRingSize, 32'h5);
    for (int c = 0; c < Clients; c++) begin
      write_reg(client_reg(c, RegCtrl), 32'h4);
      write_reg(client_reg(c, RegIntStatus), 32'hf);
    end
    finish_test("host_client_status", errors_before);

    // each client's interrupt line, ECC_CE only on client 0's
    errors_before = errors;
    write_reg(RegIntEnable, 32'h7);
    write_reg(Client1 | RegIntEnable, 32'h7);
    client_event(1, 1'b1, 1'b0, '0, 1'b0);
    expect_reg(Client1 | RegIntStatus, 32'h1, "DONE of client 1");
    expect_reg(RegIntStatus, 32'h0, "no DONE of client 0");
    check(irq_lines == 2'b10, $sformatf("irq_o %b after DONE of client 1", irq_lines));
    drive(ce_event(1, 0, 2, 1), '0);
    expect_reg(RegIntStatus, 32'h8, "ECC_CE on client 0");
    expect_reg(Client1 | RegIntStatus, 32'h1, "no ECC_CE on client 1");
    check(irq_lines == 2'b10, "ECC_CE not enabled on client 0");
    write_reg(RegIntEnable, 32'hf);
    repeat (2) @(negedge clk);
    check(irq_lines == 2'b11, $sformatf("irq_o %b with both lines raised", irq_lines));
    write_reg(Client1 | RegIntStatus, 32'h1);
    repeat (2) @(negedge clk);
    check(irq_lines == 2'b01, $sformatf("irq_o %b after the clear of client 1", irq_lines));
    client_event(0, 1'b0, 1'b1, 8'(ErrOpcode), 1'b0);
    @(negedge clk);
    status[1].head = RingIdxW'(9);
    client_event(1, 1'b0, 1'b0, '0, 1'b1);
    expect_reg(RegErrCode, 32'(ErrOpcode), "error of client 0");
    expect_reg(Client1 | RegErrCode, 32'h0, "no error of client 1");
    expect_reg(RegIntStatus, 32'ha, "ERROR and ECC_CE of client 0");
    expect_reg(Client1 | RegIntStatus, 32'h4, "ABORTED of client 1");
    expect_reg(Client1 | RegRingTail, 32'h9, "abort of client 1 pulls its tail to its head");
    expect_reg(RegRingTail, 32'h0, "client 0 tail kept");
    check(irq_lines == 2'b11, $sformatf("irq_o %b with both lines raised", irq_lines));
    write_reg(RegIntEnable, 32'h0);
    repeat (2) @(negedge clk);
    check(irq_lines == 2'b10, $sformatf("irq_o %b with client 0 masked", irq_lines));
    write_reg(Client1 | RegIntEnable, 32'h0);
    repeat (2) @(negedge clk);
    check(irq_lines == 2'b00, $sformatf("irq_o %b with both masked", irq_lines));
    write_reg(RegCtrl, 32'hc);
    write_reg(RegIntStatus, 32'hf);
    write_reg(Client1 | RegIntStatus, 32'hf);
    status = '0;
    finish_test("host_client_interrupts", errors_before);

    // the counters run while either client is busy and no drain runs
    errors_before = errors;
    write_reg(RegPerfCtrl, 32'h1);
    @(negedge clk);
    status[1].busy = 1'b1;
    stall_empty = 1'b1;
    repeat (10) @(negedge clk);
    status[0].draining = 1'b1;
    repeat (5) @(negedge clk);
    status = '0;
    stall_empty = 1'b0;
    expect_reg(RegPerfCycles, 32'd10, "cycles with client 1 busy");
    expect_reg(RegPerfStallEmpty, 32'd10, "stalls with client 1 busy");
    finish_test("host_client_perf", errors_before);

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
