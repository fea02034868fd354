module kb_host_if
  import kb_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          apb_psel_i,
    input  logic                          apb_penable_i,
    input  logic                          apb_pwrite_i,
    input  logic           [ApbAddrW-1:0] apb_paddr_i,
    input  logic           [ApbDataW-1:0] apb_pwdata_i,
    input  logic           [         3:0] apb_pstrb_i,
    input  logic           [         2:0] apb_pprot_i,
    output logic           [ApbDataW-1:0] apb_prdata_o,
    output logic                          apb_pready_o,
    output logic                          apb_pslverr_o,
    output kb_host_cfg_t                  host_cmd_cfg_o,
    output kb_host_cmd_t                  host_cmd_pulse_o,
    input  kb_cmd_status_t                cmd_host_status_i,
    input  logic                          mac_host_fire_i,
    input  kb_stall_t                     gather_host_stall_i,
    input  logic           [         4:0] dma_host_reads_i,
    input  logic                          spad_host_init_busy_i,
    input  logic                          wspad_host_init_busy_i,
    input  kb_ecc_event_t                 spad_host_ecc_event_i,
    input  kb_ecc_event_t                 wspad_host_ecc_event_i,
    output kb_ecc_inject_t                host_spad_inject_o,
    input  kb_ecc_taken_t                 spad_host_inject_taken_i,
    input  kb_ecc_taken_t                 wspad_host_inject_taken_i,
    output logic                          irq_o,
    output logic                          ecc_ce_o,
    output logic                          ecc_ue_o
);

  localparam int unsigned BaseLoW = AxiAddrW - 8 - 7;
  localparam int unsigned BaseHiW = 8;
  localparam int unsigned SizeW = 4;
  localparam int unsigned EntriesW = RingIdxW + 1;
  localparam int unsigned StallCauses = $bits(kb_stall_t);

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

  // location register as software reads it
  typedef struct packed {
    logic        valid;
    kb_ecc_mem_e mem;
    kb_ecc_loc_t loc;
  } ecc_loc_reg_t;

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelCtrl,
    SelStatus,
    SelIntStatus,
    SelIntEnable,
    SelRingBaseLo,
    SelRingBaseHi,
    SelRingSize,
    SelRingHead,
    SelRingTail,
    SelErrCode,
    SelErrIndex,
    SelErrRoi,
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
    SelEccInjectLoc
  } reg_sel_e;

  // access phases
  logic                            setup;
  logic                            access;
  logic                            write_commit;
  logic                            tail_refused;
  reg_sel_e                        sel;
  logic           [  ApbDataW-1:0] byte_mask;
  logic           [  ApbDataW-1:0] read_value;
  logic                            read_only;
  logic                            ring_write;
  logic                            access_error;

  // response registers
  logic                            ready_q;
  logic                            slverr_q;
  logic           [  ApbDataW-1:0] rdata_q;
  logic                            tail_range_q;
  logic           [  RingIdxW-1:0] tail_refused_index_q;

  // register state
  logic                            enable_q;
  logic           [      IntW-1:0] int_status_q;
  logic           [      IntW-1:0] int_status_d;
  logic           [      IntW-1:0] int_enable_q;
  logic           [      IntW-1:0] int_enable_d;
  logic           [   BaseLoW-1:0] base_lo_q;
  logic           [   BaseHiW-1:0] base_hi_q;
  logic           [     SizeW-1:0] size_q;
  logic           [  RingIdxW-1:0] tail_q;
  logic           [           7:0] err_code_q;
  logic           [  RingIdxW-1:0] err_index_q;
  logic           [   RoiIdxW-1:0] err_roi_q;
  logic           [  ApbDataW-1:0] perf_cycles_q;
  logic           [  ApbDataW-1:0] perf_mac_q;
  kb_stall_t                       stall_cause;
  logic           [  ApbDataW-1:0] perf_stall_q         [StallCauses];
  logic           [           4:0] perf_reads_peak_q;
  logic           [  ApbDataW-1:0] perf_reads_sum_q;
  logic                            irq_q;

  // scratchpad ECC
  logic           [EccStatusW-1:0] ecc_status_q;
  logic           [EccStatusW-1:0] ecc_status_d;
  ecc_loc_reg_t                    ecc_ce_loc_q;
  ecc_loc_reg_t                    ecc_ue_loc_q;
  ecc_loc_reg_t                    ecc_ce_loc_event;
  ecc_loc_reg_t                    ecc_ue_loc_event;
  logic           [ EccCountW-1:0] ecc_count_act_q;
  logic           [ EccCountW-1:0] ecc_count_wgt_q;
  kb_ecc_inject_t                  inject_q;
  ecc_loc_reg_t                    inject_loc_q;
  logic                            inject_taken;
  kb_ecc_taken_t                   inject_taken_by;
  logic           [  ApbDataW-1:0] inject_word;
  logic           [  ApbDataW-1:0] inject_merged;
  logic                            ecc_ce_any;
  logic                            ecc_ue_any;
  logic                            ecc_ce_q;
  logic                            ecc_ue_q;

  // values after byte strobes
  logic           [  ApbDataW-1:0] base_lo_word;
  logic           [  ApbDataW-1:0] base_hi_word;
  logic           [  ApbDataW-1:0] size_word;
  logic           [  ApbDataW-1:0] tail_word;
  logic           [   BaseLoW-1:0] base_lo_merged;
  logic           [  ApbDataW-1:0] size_merged;
  logic           [  ApbDataW-1:0] tail_merged;
  logic           [  EntriesW-1:0] entries;
  logic                            busy;
  logic                            counting;
  logic           [   StepLag-1:0] counting_q;

  // register commits
  logic                            ctrl_we;
  logic                            int_status_we;
  logic                            int_enable_we;
  logic                            base_lo_we;
  logic                            base_hi_we;
  logic                            size_we;
  logic                            tail_we;
  logic                            perf_clear;
  logic                            ecc_clear;
  logic                            inject_we;
  logic                            abort_request;
  logic                            error_clear;
  logic                            error_event;
  logic           [           7:0] error_code;
  logic           [  RingIdxW-1:0] error_index;
  logic           [   RoiIdxW-1:0] error_roi;

  // word address decode, the two low address bits are ignored
  always_comb begin
    unique case ({
      apb_paddr_i[ApbAddrW-1:2], 2'b00
    })
      RegId:              sel = SelId;
      RegCtrl:            sel = SelCtrl;
      RegStatus:          sel = SelStatus;
      RegIntStatus:       sel = SelIntStatus;
      RegIntEnable:       sel = SelIntEnable;
      RegRingBaseLo:      sel = SelRingBaseLo;
      RegRingBaseHi:      sel = SelRingBaseHi;
      RegRingSize:        sel = SelRingSize;
      RegRingHead:        sel = SelRingHead;
      RegRingTail:        sel = SelRingTail;
      RegErrCode:         sel = SelErrCode;
      RegErrIndex:        sel = SelErrIndex;
      RegErrRoi:          sel = SelErrRoi;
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
      default:            sel = SelNone;
    endcase
  end

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{apb_pstrb_i[b]}};
    end
  end

  // current register words
  assign busy = cmd_host_status_i.busy
      || (enable_q && !cmd_host_status_i.halted && (tail_q != cmd_host_status_i.head));
  assign base_lo_word = {base_lo_q, 7'b0};
  assign base_hi_word = {{(ApbDataW - BaseHiW) {1'b0}}, base_hi_q};
  assign size_word = {{(ApbDataW - SizeW) {1'b0}}, size_q};
  assign tail_word = {{(ApbDataW - RingIdxW) {1'b0}}, tail_q};
  assign base_lo_merged = (base_lo_q & ~byte_mask[ApbDataW-1:7])
      | (apb_pwdata_i[ApbDataW-1:7] & byte_mask[ApbDataW-1:7]);
  assign size_merged = (size_word & ~byte_mask) | (apb_pwdata_i & byte_mask);
  assign tail_merged = (tail_word & ~byte_mask) | (apb_pwdata_i & byte_mask);
  assign entries = EntriesW'(1) << size_q;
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
    read_value = '0;
    unique case (sel)
      SelId:              read_value = IdValue;
      SelCtrl:            read_value[0] = enable_q;
      SelStatus: begin
        read_value[0] = busy;
        read_value[1] = cmd_host_status_i.halted;
        read_value[2] = cmd_host_status_i.aborting;
        read_value[3] = spad_host_init_busy_i || wspad_host_init_busy_i;
      end
      SelIntStatus:       read_value[IntW-1:0] = int_status_q;
      SelIntEnable:       read_value[IntW-1:0] = int_enable_q;
      SelRingBaseLo:      read_value = base_lo_word;
      SelRingBaseHi:      read_value = base_hi_word;
      SelRingSize:        read_value = size_word;
      SelRingHead:        read_value[RingIdxW-1:0] = cmd_host_status_i.head;
      SelRingTail:        read_value = tail_word;
      SelErrCode:         read_value[7:0] = err_code_q;
      SelErrIndex:        read_value[RingIdxW-1:0] = err_index_q;
      SelErrRoi:          read_value[RoiIdxW-1:0] = err_roi_q;
      SelPerfCycles:      read_value = perf_cycles_q;
      SelPerfMac:         read_value = perf_mac_q;
      SelPerfStallEmpty:  read_value = perf_stall_q[StallEmpty];
      SelPerfStallMiss:   read_value = perf_stall_q[StallMiss];
      SelPerfStallWeight: read_value = perf_stall_q[StallWeight];
      SelPerfStallHazard: read_value = perf_stall_q[StallHazard];
      SelPerfReadsPeak:   read_value[4:0] = perf_reads_peak_q;
      SelPerfReadsSum:    read_value = perf_reads_sum_q;
      SelEccStatus:       read_value[EccStatusW-1:0] = ecc_status_q;
      SelEccCeLoc:        read_value = loc_word(ecc_ce_loc_q);
      SelEccUeLoc:        read_value = loc_word(ecc_ue_loc_q);
      SelEccCeCount:      read_value = {ecc_count_wgt_q, ecc_count_act_q};
      SelEccInject:       read_value = inject_word;
      SelEccInjectLoc:    read_value = loc_word(inject_loc_q);
      default:            read_value = '0;
    endcase
  end

  // access checks
  assign read_only = (sel == SelId) || (sel == SelStatus) || (sel == SelRingHead)
      || (sel == SelErrCode) || (sel == SelErrIndex) || (sel == SelErrRoi)
      || (sel == SelPerfCycles)
      || (sel == SelPerfMac) || (sel == SelPerfStallEmpty) || (sel == SelPerfStallMiss)
      || (sel == SelPerfStallWeight) || (sel == SelPerfStallHazard) || (sel == SelPerfReadsPeak)
      || (sel == SelPerfReadsSum) || (sel == SelEccStatus) || (sel == SelEccCeLoc)
      || (sel == SelEccUeLoc) || (sel == SelEccCeCount) || (sel == SelEccInjectLoc);
  assign ring_write = (sel == SelRingBaseLo) || (sel == SelRingBaseHi) || (sel == SelRingSize);
  assign tail_refused = (sel == SelRingTail) && (tail_merged >= ApbDataW'(entries));

  always_comb begin
    access_error = (sel == SelNone);
    if (apb_pwrite_i) begin
      if (read_only || tail_refused) begin
        access_error = 1'b1;
      end
      if (ring_write && busy) begin
        access_error = 1'b1;
      end
      if ((sel == SelRingSize) && (size_merged > ApbDataW'(RingSizeLog2Max))) begin
        access_error = 1'b1;
      end
    end
  end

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
      slverr_q             <= 1'b0;
      rdata_q              <= '0;
      tail_range_q         <= 1'b0;
      tail_refused_index_q <= '0;
    end else if (setup) begin
      slverr_q             <= access_error;
      rdata_q              <= apb_pwrite_i ? '0 : read_value;
      tail_range_q         <= apb_pwrite_i && tail_refused;
      tail_refused_index_q <= tail_merged[RingIdxW-1:0];
    end
  end

  assign apb_pready_o = ready_q;
  assign apb_pslverr_o = ready_q && slverr_q;
  assign apb_prdata_o = rdata_q;

  // write strobes
  assign ctrl_we = write_commit && (sel == SelCtrl) && apb_pstrb_i[0];
  assign int_status_we = write_commit && (sel == SelIntStatus) && apb_pstrb_i[0];
  assign int_enable_we = write_commit && (sel == SelIntEnable) && apb_pstrb_i[0];
  assign base_lo_we = write_commit && (sel == SelRingBaseLo);
  assign base_hi_we = write_commit && (sel == SelRingBaseHi);
  assign size_we = write_commit && (sel == SelRingSize);
  assign tail_we = write_commit && (sel == SelRingTail);
  assign perf_clear = write_commit && (sel == SelPerfCtrl) && apb_pstrb_i[0] && apb_pwdata_i[0];
  assign ecc_clear = ctrl_we && apb_pwdata_i[3];
  assign inject_we = write_commit && (sel == SelEccInject);
  assign abort_request = ctrl_we && apb_pwdata_i[1];
  assign error_clear = ctrl_we && apb_pwdata_i[2];

  // pulses to the command processor, taken in the access cycle itself
  assign host_cmd_pulse_o.ring_reset = write_commit && ring_write;
  assign host_cmd_pulse_o.abort_request = abort_request;
  assign host_cmd_pulse_o.error_clear = error_clear;

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else if (ctrl_we) begin
      enable_q <= apb_pwdata_i[0];
    end
  end

  // ring configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_lo_q <= '0;
    end else if (base_lo_we) begin
      base_lo_q <= base_lo_merged;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_hi_q <= '0;
    end else if (base_hi_we && apb_pstrb_i[0]) begin
      base_hi_q <= apb_pwdata_i[BaseHiW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q <= '0;
    end else if (size_we) begin
      size_q <= size_merged[SizeW-1:0];
    end
  end

  // An abort ends with the tail pulled back to the head. It takes priority over a tail
  // write in the same cycle, because the ring must come out of an abort empty.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else if (cmd_host_status_i.abort_event) begin
      tail_q <= cmd_host_status_i.head;
    end else if (host_cmd_pulse_o.ring_reset) begin
      tail_q <= '0;
    end else if (tail_we) begin
      tail_q <= tail_merged[RingIdxW-1:0];
    end
  end

  // first error since the last clear
  always_comb begin
    error_event = 1'b0;
    error_code  = cmd_host_status_i.error_code;
    error_index = cmd_host_status_i.error_index;
    error_roi   = (cmd_host_status_i.error_code == ErrRoiRecord) ? cmd_host_status_i.error_roi : '0;
    if (cmd_host_status_i.error_event) begin
      error_event = 1'b1;
    end else if (access && tail_range_q) begin
      error_event = 1'b1;
      error_code  = ErrTailRange;
      error_index = tail_refused_index_q;
      error_roi   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_code_q  <= '0;
      err_index_q <= '0;
      err_roi_q   <= '0;
    end else if (error_event && (error_clear || (err_code_q == ErrNone))) begin
      err_code_q  <= error_code;
      err_index_q <= error_index;
      err_roi_q   <= error_roi;
    end else if (error_clear) begin
      err_code_q  <= '0;
      err_index_q <= '0;
      err_roi_q   <= '0;
    end
  end

  // interrupts, a new event wins over a clear in the same cycle
  always_comb begin
    int_status_d = int_status_q;
    if (int_status_we) begin
      int_status_d = int_status_d & ~apb_pwdata_i[IntW-1:0];
    end
    if (cmd_host_status_i.done_event) begin
      int_status_d[IntDone] = 1'b1;
    end
    if (error_event) begin
      int_status_d[IntError] = 1'b1;
    end
    if (cmd_host_status_i.abort_event) begin
      int_status_d[IntAborted] = 1'b1;
    end
    if (ecc_ce_any) begin
      int_status_d[IntEccCe] = 1'b1;
    end
  end

  assign int_enable_d = int_enable_we ? apb_pwdata_i[IntW-1:0] : int_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= int_status_d;
      int_enable_q <= int_enable_d;
      irq_q        <= |(int_status_d & int_enable_d);
    end
  end

  assign irq_o = irq_q;

  // ECC events of both scratchpads, reads issued in a drain included
  assign ecc_ce_any = spad_host_ecc_event_i.ce || wspad_host_ecc_event_i.ce;
  assign ecc_ue_any = spad_host_ecc_event_i.ue || wspad_host_ecc_event_i.ue;

  // activation first when both scratchpads report in one cycle
  always_comb begin
    ecc_ce_loc_event = '{valid: 1'b1, mem: EccMemAct, loc: spad_host_ecc_event_i.ce_loc};
    if (!spad_host_ecc_event_i.ce) begin
      ecc_ce_loc_event = '{valid: 1'b1, mem: EccMemWgt, loc: wspad_host_ecc_event_i.ce_loc};
    end
    ecc_ue_loc_event = '{valid: 1'b1, mem: EccMemAct, loc: spad_host_ecc_event_i.ue_loc};
    if (!spad_host_ecc_event_i.ue) begin
      ecc_ue_loc_event = '{valid: 1'b1, mem: EccMemWgt, loc: wspad_host_ecc_event_i.ue_loc};
    end
  end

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

  // first locations since the last clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_ce_loc_q <= '0;
    end else if (ecc_ce_any && (ecc_clear || !ecc_ce_loc_q.valid)) begin
      ecc_ce_loc_q <= ecc_ce_loc_event;
    end else if (ecc_clear) begin
      ecc_ce_loc_q <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_ue_loc_q <= '0;
    end else if (ecc_ue_any && (ecc_clear || !ecc_ue_loc_q.valid)) begin
      ecc_ue_loc_q <= ecc_ue_loc_event;
    end else if (ecc_clear) begin
      ecc_ue_loc_q <= '0;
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

  // Performance counters count only while busy outside a drain. A step of the array is
  // counted when the cycle in which its sample left the queue was counted, so a drain's
  // steps and stalls stay out of the counters alike.
  assign counting = busy && !cmd_host_status_i.draining;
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

  // configuration to the command processor
  assign host_cmd_cfg_o.ring_base      = {base_hi_q, base_lo_q};
  assign host_cmd_cfg_o.ring_size_log2 = size_q;
  assign host_cmd_cfg_o.ring_tail      = tail_q;
  assign host_cmd_cfg_o.enable         = enable_q;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{
    apb_pprot_i,
    apb_paddr_i[1:0],
    spad_host_ecc_event_i.drain,
    wspad_host_ecc_event_i.drain,
    inject_merged[31:23],
    inject_merged[15],
    inject_merged[7:5]
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
