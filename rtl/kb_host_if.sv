module kb_host_if
  import kb_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           apb_psel_i,
    input  logic                           apb_penable_i,
    input  logic                           apb_pwrite_i,
    input  logic            [ApbAddrW-1:0] apb_paddr_i,
    input  logic            [ApbDataW-1:0] apb_pwdata_i,
    input  logic            [         3:0] apb_pstrb_i,
    input  logic            [         2:0] apb_pprot_i,
    output logic            [ApbDataW-1:0] apb_prdata_o,
    output logic                           apb_pready_o,
    output logic                           apb_pslverr_o,
    output kb_host_cfg_t    [ Clients-1:0] host_cmd_cfg_o,
    output kb_host_cmd_t    [ Clients-1:0] host_cmd_pulse_o,
    output kb_client_ctrl_t                host_cmd_client_o,
    input  kb_cmd_status_t  [ Clients-1:0] cmd_host_status_i,
    input  logic                           mac_host_fire_i,
    input  kb_stall_t                      gather_host_stall_i,
    input  logic            [         4:0] dma_host_reads_i,
    input  logic                           spad_host_init_busy_i,
    input  logic                           wspad_host_init_busy_i,
    input  kb_ecc_event_t                  spad_host_ecc_event_i,
    input  kb_ecc_event_t                  wspad_host_ecc_event_i,
    output kb_ecc_inject_t                 host_spad_inject_o,
    input  kb_ecc_taken_t                  spad_host_inject_taken_i,
    input  kb_ecc_taken_t                  wspad_host_inject_taken_i,
    output logic            [ Clients-1:0] irq_o,
    output logic                           ecc_ce_o,
    output logic                           ecc_ue_o
);

  localparam int unsigned StallCauses = $bits(kb_stall_t);
  localparam int unsigned ClientCtrlPreempt = 4;

  // cycles from a sample leaving the queue to its step in the MAC array
  localparam int unsigned StepLag = 5;

  // stall counters, indexed by the bit of their cause in kb_stall_t
  localparam int unsigned StallHazard = 0;
  localparam int unsigned StallWeight = 1;
  localparam int unsigned StallMiss = 2;
  localparam int unsigned StallEmpty = 3;

  // ECC_STATUS bits
  localparam int unsigned EccActCe = 0;
  localparam int unsigned EccWgtCe = 1;
  localparam int unsigned EccActUe = 2;
  localparam int unsigned EccWgtUe = 3;
  localparam int unsigned EccStatusW = 4;

  // the two kinds of ECC location register
  localparam int unsigned EccKinds = 2;
  localparam int unsigned EccKindCe = 0;
  localparam int unsigned EccKindUe = 1;

  // location register as software reads it
  typedef struct packed {
    logic        valid;
    kb_ecc_mem_e mem;
    kb_ecc_loc_t loc;
  } ecc_loc_reg_t;

  // global registers, all in client 0's half
  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelPerfCycles,
    SelPerfMac,
    SelPerfCtrl,
    SelPerfStallEmpty,
    SelPerfStallMiss,
    SelPerfStallWeight,
    SelPerfStallHazard,
    SelPerfReadsPeak,
    SelPerfReadsSum,
    SelEccStatus,
    SelEccCeLoc,
    SelEccUeLoc,
    SelEccCeCount,
    SelEccInject,
    SelEccInjectLoc,
    SelClientCtrl
  } reg_sel_e;

  // access phases
  logic                                           setup;
  logic                                           access;
  logic                                           write_commit;
  logic                                           global_select;
  reg_sel_e                                       sel;
  logic            [  ApbDataW-1:0]               byte_mask;
  logic            [  ApbDataW-1:0]               global_value;
  logic            [  ApbDataW-1:0]               read_value;
  logic                                           read_only;
  logic                                           access_hit;
  logic                                           access_error;

  // response registers
  logic                                           ready_q;
  logic                                           slverr_q;
  logic            [  ApbDataW-1:0]               rdata_q;

  // clients
  logic            [   Clients-1:0]               client_select;
  logic            [   Clients-1:0]               client_hit;
  logic            [   Clients-1:0]               client_refused;
  logic            [   Clients-1:0][ApbDataW-1:0] client_rdata;
  logic            [   Clients-1:0]               client_ctrl_write;
  logic            [   Clients-1:0]               client_busy;
  logic            [   Clients-1:0]               client_draining;
  logic            [   Clients-1:0]               client_ecc_ce;
  kb_client_ctrl_t                                client_ctrl_q;
  logic                                           client_ctrl_we;

  // performance counters
  logic            [  ApbDataW-1:0]               perf_cycles_q;
  logic            [  ApbDataW-1:0]               perf_mac_q;
  kb_stall_t                                      stall_cause;
  logic            [  ApbDataW-1:0]               perf_stall_q      [StallCauses];
  logic            [           4:0]               perf_reads_peak_q;
  logic            [  ApbDataW-1:0]               perf_reads_sum_q;
  logic                                           counting;
  logic            [   StepLag-1:0]               counting_q;
  logic                                           perf_clear;

  // scratchpad ECC
  logic            [EccStatusW-1:0]               ecc_status_q;
  logic            [EccStatusW-1:0]               ecc_status_d;
  logic            [  EccKinds-1:0]               ecc_act_hit;
  logic            [  EccKinds-1:0]               ecc_wgt_hit;
  logic            [  EccKinds-1:0]               ecc_any;
  kb_ecc_loc_t     [  EccKinds-1:0]               ecc_act_loc;
  kb_ecc_loc_t     [  EccKinds-1:0]               ecc_wgt_loc;
  ecc_loc_reg_t    [  EccKinds-1:0]               ecc_loc_q;
  logic            [ EccCountW-1:0]               ecc_count_act_q;
  logic            [ EccCountW-1:0]               ecc_count_wgt_q;
  kb_ecc_inject_t                                 inject_q;
  ecc_loc_reg_t                                   inject_loc_q;
  logic                                           inject_taken;
  kb_ecc_taken_t                                  inject_taken_by;
  logic            [  ApbDataW-1:0]               inject_word;
  logic            [  ApbDataW-1:0]               inject_merged;
  logic                                           inject_we;
  logic                                           ecc_clear;
  logic                                           ecc_ce_any;
  logic                                           ecc_ue_any;
  logic                                           ecc_ce_q;
  logic                                           ecc_ue_q;

  // Each half of the window holds one client's registers, selected by the top address bit.
  // The global registers answer only in client 0's half.
  assign global_select = (apb_paddr_i[ApbAddrW-1] == 1'b0);

  always_comb begin
    for (int c = 0; c < Clients; c++) begin
      client_select[c] = (apb_paddr_i[ApbAddrW-1] == ClientW'(c));
    end
  end

  // word address decode, the two low address bits are ignored
  always_comb begin
    sel = SelNone;
    if (global_select) begin
      unique case ({
        apb_paddr_i[ApbAddrW-1:2], 2'b00
      })
        RegId:              sel = SelId;
        RegPerfCycles:      sel = SelPerfCycles;
        RegPerfMac:         sel = SelPerfMac;
        RegPerfCtrl:        sel = SelPerfCtrl;
        RegPerfStallEmpty:  sel = SelPerfStallEmpty;
        RegPerfStallMiss:   sel = SelPerfStallMiss;
        RegPerfStallWeight: sel = SelPerfStallWeight;
        RegPerfStallHazard: sel = SelPerfStallHazard;
        RegPerfReadsPeak:   sel = SelPerfReadsPeak;
        RegPerfReadsSum:    sel = SelPerfReadsSum;
        RegEccStatus:       sel = SelEccStatus;
        RegEccCeLoc:        sel = SelEccCeLoc;
        RegEccUeLoc:        sel = SelEccUeLoc;
        RegEccCeCount:      sel = SelEccCeCount;
        RegEccInject:       sel = SelEccInject;
        RegEccInjectLoc:    sel = SelEccInjectLoc;
        RegClientCtrl:      sel = SelClientCtrl;
        default:            sel = SelNone;
      endcase
    end
  end

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{apb_pstrb_i[b]}};
    end
  end

  // client registers
  for (genvar c = 0; c < Clients; c++) begin : g_client
    kb_host_client #(
        .EccInt(c == 0)
    ) u_client (
        .clk_i                   (clk_i),
        .rst_ni                  (rst_ni),
        .host_client_select_i    (client_select[c]),
        .host_client_setup_i     (setup),
        .host_client_access_i    (access),
        .host_client_commit_i    (write_commit),
        .apb_pwrite_i            (apb_pwrite_i),
        .apb_paddr_i             (apb_paddr_i),
        .apb_pwdata_i            (apb_pwdata_i),
        .apb_pstrb_i             (apb_pstrb_i),
        .client_host_hit_o       (client_hit[c]),
        .client_host_refused_o   (client_refused[c]),
        .client_host_rdata_o     (client_rdata[c]),
        .client_host_ctrl_write_o(client_ctrl_write[c]),
        .client_host_busy_o      (client_busy[c]),
        .host_client_ecc_init_i  (spad_host_init_busy_i || wspad_host_init_busy_i),
        .host_client_ecc_ce_i    (client_ecc_ce[c]),
        .host_cmd_cfg_o          (host_cmd_cfg_o[c]),
        .host_cmd_pulse_o        (host_cmd_pulse_o[c]),
        .cmd_host_status_i       (cmd_host_status_i[c]),
        .irq_o                   (irq_o[c])
    );

    assign client_draining[c] = cmd_host_status_i[c].draining;
  end

  // corrected ECC errors interrupt client 0 only
  always_comb begin
    client_ecc_ce = '0;
    client_ecc_ce[0] = ecc_ce_any;
  end

  // current register words
  assign inject_word = {
    9'b0,
    inject_q.bit_b,
    1'b0,
    inject_q.bit_a,
    3'b0,
    inject_q.double_bit,
    inject_q.codeword,
    inject_q.mem,
    inject_q.arm
  };
  // bytes without strobe keep their value, an arm taken in this cycle already cleared
  assign inject_merged = (inject_word & ~ApbDataW'(inject_taken) & ~byte_mask)
      | (apb_pwdata_i & byte_mask);

  function automatic logic [ApbDataW-1:0] loc_word(input ecc_loc_reg_t value);
    logic [ApbDataW-1:0] word;
    word = '0;
    word[31] = value.valid;
    word[20] = value.mem;
    word[18:16] = value.loc.bank;
    word[13:12] = value.loc.codeword;
    word[ActAddrW-1:0] = value.loc.word;
    return word;
  endfunction

  always_comb begin
    global_value = '0;
    unique case (sel)
      SelId:              global_value = IdValue;
      SelPerfCycles:      global_value = perf_cycles_q;
      SelPerfMac:         global_value = perf_mac_q;
      SelPerfStallEmpty:  global_value = perf_stall_q[StallEmpty];
      SelPerfStallMiss:   global_value = perf_stall_q[StallMiss];
      SelPerfStallWeight: global_value = perf_stall_q[StallWeight];
      SelPerfStallHazard: global_value = perf_stall_q[StallHazard];
      SelPerfReadsPeak:   global_value[4:0] = perf_reads_peak_q;
      SelPerfReadsSum:    global_value = perf_reads_sum_q;
      SelEccStatus:       global_value[EccStatusW-1:0] = ecc_status_q;
      SelEccCeLoc:        global_value = loc_word(ecc_loc_q[EccKindCe]);
      SelEccUeLoc:        global_value = loc_word(ecc_loc_q[EccKindUe]);
      SelEccCeCount:      global_value = {ecc_count_wgt_q, ecc_count_act_q};
      SelEccInject:       global_value = inject_word;
      SelEccInjectLoc:    global_value = loc_word(inject_loc_q);
      SelClientCtrl: begin
        global_value[Clients-1:0] = client_ctrl_q.high;
        global_value[ClientCtrlPreempt] = client_ctrl_q.preempt;
      end
      default:            global_value = '0;
    endcase
  end

  // A register that does not answer reads zero, so the words of the two halves are ORed.
  always_comb begin
    read_value = global_value;
    for (int c = 0; c < Clients; c++) begin
      read_value = read_value | client_rdata[c];
    end
  end

  // access checks
  assign read_only = (sel == SelId) || (sel == SelPerfCycles) || (sel == SelPerfMac)
      || (sel == SelPerfStallEmpty) || (sel == SelPerfStallMiss) || (sel == SelPerfStallWeight)
      || (sel == SelPerfStallHazard) || (sel == SelPerfReadsPeak) || (sel == SelPerfReadsSum)
      || (sel == SelEccStatus) || (sel == SelEccCeLoc) || (sel == SelEccUeLoc)
      || (sel == SelEccCeCount) || (sel == SelEccInjectLoc);
  assign access_hit = (sel != SelNone) || (|client_hit);
  assign access_error = !access_hit || (|client_refused) || (apb_pwrite_i && read_only);

  // The response is prepared in the setup phase, so the access phase has no wait state and
  // prdata and pslverr leave from flops.
  assign setup = apb_psel_i && !(apb_penable_i && ready_q);
  assign access = apb_psel_i && apb_penable_i && ready_q;
  assign write_commit = access && apb_pwrite_i && !slverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= setup;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slverr_q <= 1'b0;
      rdata_q  <= '0;
    end else if (setup) begin
      slverr_q <= access_error;
      rdata_q  <= apb_pwrite_i ? '0 : read_value;
    end
  end

  assign apb_pready_o = ready_q;
  assign apb_pslverr_o = ready_q && slverr_q;
  assign apb_prdata_o = rdata_q;

  // write strobes
  assign perf_clear = write_commit && (sel == SelPerfCtrl) && apb_pstrb_i[0] && apb_pwdata_i[0];
  assign ecc_clear = client_ctrl_write[0] && apb_pwdata_i[3];
  assign inject_we = write_commit && (sel == SelEccInject);
  assign client_ctrl_we = write_commit && (sel == SelClientCtrl) && apb_pstrb_i[0];

  // priorities and preemption enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      client_ctrl_q <= '{high: '0, preempt: 1'b1};
    end else if (client_ctrl_we) begin
      client_ctrl_q <= '{
          high: apb_pwdata_i[Clients-1:0],
          preempt: apb_pwdata_i[ClientCtrlPreempt]
      };
    end
  end

  assign host_cmd_client_o = client_ctrl_q;

  // ECC events of both scratchpads, reads issued in a drain included
  assign ecc_act_hit = {spad_host_ecc_event_i.ue, spad_host_ecc_event_i.ce};
  assign ecc_wgt_hit = {wspad_host_ecc_event_i.ue, wspad_host_ecc_event_i.ce};
  assign ecc_act_loc = {spad_host_ecc_event_i.ue_loc, spad_host_ecc_event_i.ce_loc};
  assign ecc_wgt_loc = {wspad_host_ecc_event_i.ue_loc, wspad_host_ecc_event_i.ce_loc};
  assign ecc_any = ecc_act_hit | ecc_wgt_hit;
  assign ecc_ce_any = ecc_any[EccKindCe];
  assign ecc_ue_any = ecc_any[EccKindUe];

  // sticky bits, an event wins over ECC_CLR in the same cycle
  always_comb begin
    ecc_status_d = ecc_clear ? '0 : ecc_status_q;
    ecc_status_d[EccActCe] = ecc_status_d[EccActCe] || spad_host_ecc_event_i.ce;
    ecc_status_d[EccWgtCe] = ecc_status_d[EccWgtCe] || wspad_host_ecc_event_i.ce;
    ecc_status_d[EccActUe] = ecc_status_d[EccActUe] || spad_host_ecc_event_i.ue;
    ecc_status_d[EccWgtUe] = ecc_status_d[EccWgtUe] || wspad_host_ecc_event_i.ue;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_status_q <= '0;
    end else begin
      ecc_status_q <= ecc_status_d;
    end
  end

  // first location of each kind since the last clear, activation first in one cycle
  for (genvar k = 0; k < EccKinds; k++) begin : g_ecc_loc
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ecc_loc_q[k] <= '0;
      end else if (ecc_any[k] && (ecc_clear || !ecc_loc_q[k].valid)) begin
        ecc_loc_q[k] <= '{
            valid: 1'b1,
            mem: ecc_act_hit[k] ? EccMemAct : EccMemWgt,
            loc: ecc_act_hit[k] ? ecc_act_loc[k] : ecc_wgt_loc[k]
        };
      end else if (ecc_clear) begin
        ecc_loc_q[k] <= '0;
      end
    end
  end

  // corrected codeword reads, each half saturating
  function automatic logic [EccCountW-1:0] count_add(
      input logic [EccCountW-1:0] count, input logic ce, input logic [EccEventCountW-1:0] ce_count);
    logic [EccCountW:0] sum;
    sum = {1'b0, count} + (EccCountW + 1)'(ce ? ce_count : '0);
    return sum[EccCountW] ? '1 : sum[EccCountW-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_count_act_q <= '0;
      ecc_count_wgt_q <= '0;
    end else if (ecc_clear || ecc_ce_any) begin
      ecc_count_act_q <= count_add(
          ecc_clear ? '0 : ecc_count_act_q, spad_host_ecc_event_i.ce, spad_host_ecc_event_i.ce_count
      );
      ecc_count_wgt_q <= count_add(
          ecc_clear ? '0 : ecc_count_wgt_q,
          wspad_host_ecc_event_i.ce,
          wspad_host_ecc_event_i.ce_count
      );
    end
  end

  // fault outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_ce_q <= 1'b0;
      ecc_ue_q <= 1'b0;
    end else begin
      ecc_ce_q <= ecc_ce_any;
      ecc_ue_q <= ecc_ue_any;
    end
  end

  assign ecc_ce_o = ecc_ce_q;
  assign ecc_ue_o = ecc_ue_q;

  // Injection. The scratchpad named by MEM takes a pending arm with a DMA write and reports it
  // in the same cycle. A write of ECC_INJECT committing at that edge replaces the register, so
  // its new arm stays pending.
  assign inject_taken_by = (inject_q.mem == EccMemWgt) ? wspad_host_inject_taken_i
      : spad_host_inject_taken_i;
  assign inject_taken = inject_q.arm && inject_taken_by.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_q <= '0;
    end else if (inject_we) begin
      inject_q.arm        <= inject_merged[0];
      inject_q.mem        <= kb_ecc_mem_e'(inject_merged[1]);
      inject_q.codeword   <= inject_merged[3:2];
      inject_q.double_bit <= inject_merged[4];
      inject_q.bit_a      <= inject_merged[14:8];
      inject_q.bit_b      <= inject_merged[22:16];
    end else if (inject_taken) begin
      inject_q.arm <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_loc_q <= '0;
    end else if (inject_taken) begin
      inject_loc_q <= '{
          valid: 1'b1,
          mem: inject_q.mem,
          loc: '{
              bank: inject_taken_by.loc.bank,
              codeword: inject_q.codeword,
              word: inject_taken_by.loc.word
          }
      };
    end
  end

  assign host_spad_inject_o = inject_q;

  // Performance counters count while either client is busy and no drain runs. A step of the
  // array is counted when the cycle in which its sample left the queue was counted, so a
  // drain's steps and stalls stay out of the counters alike.
  assign counting = (|client_busy) && !(|client_draining);
  assign stall_cause = gather_host_stall_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counting_q <= '0;
    end else begin
      counting_q <= {counting_q[StepLag-2:0], counting};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_cycles_q <= '0;
    end else if (perf_clear) begin
      perf_cycles_q <= '0;
    end else if (counting) begin
      perf_cycles_q <= perf_cycles_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_mac_q <= '0;
    end else if (perf_clear) begin
      perf_mac_q <= '0;
    end else if (mac_host_fire_i && counting_q[StepLag-1]) begin
      perf_mac_q <= perf_mac_q + 1'b1;
    end
  end

  for (genvar c = 0; c < StallCauses; c++) begin : g_stall
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        perf_stall_q[c] <= '0;
      end else if (perf_clear) begin
        perf_stall_q[c] <= '0;
      end else if (counting && stall_cause[c]) begin
        perf_stall_q[c] <= perf_stall_q[c] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_reads_peak_q <= '0;
    end else if (perf_clear) begin
      perf_reads_peak_q <= '0;
    end else if (counting && (dma_host_reads_i > perf_reads_peak_q)) begin
      perf_reads_peak_q <= dma_host_reads_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_reads_sum_q <= '0;
    end else if (perf_clear) begin
      perf_reads_sum_q <= '0;
    end else if (counting && (dma_host_reads_i != '0)) begin
      perf_reads_sum_q <= perf_reads_sum_q + ApbDataW'(dma_host_reads_i);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{
    apb_pprot_i,
    client_ctrl_write[Clients-1:1],
    spad_host_ecc_event_i.drain,
    wspad_host_ecc_event_i.drain,
    inject_merged[31:23],
    inject_merged[15],
    inject_merged[7:5]
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
