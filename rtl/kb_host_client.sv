module kb_host_client
  import kb_pkg::*;
#(
    // client 0 carries the ECC_CE interrupt bit, the other client reads it as zero
    parameter bit EccInt = 1'b0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          host_client_select_i,
    input  logic                          host_client_setup_i,
    input  logic                          host_client_access_i,
    input  logic                          host_client_commit_i,
    input  logic                          apb_pwrite_i,
    input  logic           [ApbAddrW-1:0] apb_paddr_i,
    input  logic           [ApbDataW-1:0] apb_pwdata_i,
    input  logic           [         3:0] apb_pstrb_i,
    output logic                          client_host_hit_o,
    output logic                          client_host_refused_o,
    output logic           [ApbDataW-1:0] client_host_rdata_o,
    output logic                          client_host_ctrl_write_o,
    output logic                          client_host_busy_o,
    input  logic                          host_client_ecc_init_i,
    input  logic                          host_client_ecc_ce_i,
    output kb_host_cfg_t                  host_cmd_cfg_o,
    output kb_host_cmd_t                  host_cmd_pulse_o,
    input  kb_cmd_status_t                cmd_host_status_i,
    output logic                          irq_o
);

  localparam int unsigned BaseLoW = AxiAddrW - 8 - 7;
  localparam int unsigned BaseHiW = 8;
  localparam int unsigned SizeW = 4;
  localparam int unsigned EntriesW = RingIdxW + 1;
  localparam int unsigned OffsetW = ApbAddrW - 1;
  localparam int unsigned StatusPreempted = 4;
  localparam logic [IntW-1:0] IntMask = EccInt ? '1 : IntW'((1 << IntEccCe) - 1);

  typedef enum logic [3:0] {
    SelNone,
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
    SelErrRoi
  } client_sel_e;

  // access decode
  client_sel_e                sel;
  logic        [ApbDataW-1:0] byte_mask;
  logic        [ApbDataW-1:0] read_value;
  logic                       read_only;
  logic                       ring_write;
  logic                       tail_refused;
  logic                       size_refused;

  // tail range error, kept from the setup phase
  logic                       tail_range_q;
  logic        [RingIdxW-1:0] tail_refused_index_q;

  // register state
  logic                       enable_q;
  logic        [    IntW-1:0] int_status_q;
  logic        [    IntW-1:0] int_status_d;
  logic        [    IntW-1:0] int_enable_q;
  logic        [    IntW-1:0] int_enable_d;
  logic        [ BaseLoW-1:0] base_lo_q;
  logic        [ BaseHiW-1:0] base_hi_q;
  logic        [   SizeW-1:0] size_q;
  logic        [RingIdxW-1:0] tail_q;
  logic        [         7:0] err_code_q;
  logic        [RingIdxW-1:0] err_index_q;
  logic        [ RoiIdxW-1:0] err_roi_q;
  logic                       irq_q;

  // values after byte strobes
  logic        [ApbDataW-1:0] base_lo_word;
  logic        [ApbDataW-1:0] base_hi_word;
  logic        [ApbDataW-1:0] size_word;
  logic        [ApbDataW-1:0] tail_word;
  logic        [ BaseLoW-1:0] base_lo_merged;
  logic        [ApbDataW-1:0] size_merged;
  logic        [ApbDataW-1:0] tail_merged;
  logic        [EntriesW-1:0] entries;
  logic                       busy;

  // register commits
  logic                       ctrl_we;
  logic                       int_status_we;
  logic                       int_enable_we;
  logic                       base_lo_we;
  logic                       base_hi_we;
  logic                       size_we;
  logic                       tail_we;
  logic                       abort_request;
  logic                       error_clear;
  logic                       error_event;
  logic        [         7:0] error_code;
  logic        [RingIdxW-1:0] error_index;
  logic        [ RoiIdxW-1:0] error_roi;

  // word address decode within the half, the two low address bits are ignored
  always_comb begin
    sel = SelNone;
    if (host_client_select_i) begin
      unique case ({
        1'b0, apb_paddr_i[OffsetW-1:2], 2'b00
      })
        RegCtrl:       sel = SelCtrl;
        RegStatus:     sel = SelStatus;
        RegIntStatus:  sel = SelIntStatus;
        RegIntEnable:  sel = SelIntEnable;
        RegRingBaseLo: sel = SelRingBaseLo;
        RegRingBaseHi: sel = SelRingBaseHi;
        RegRingSize:   sel = SelRingSize;
        RegRingHead:   sel = SelRingHead;
        RegRingTail:   sel = SelRingTail;
        RegErrCode:    sel = SelErrCode;
        RegErrIndex:   sel = SelErrIndex;
        RegErrRoi:     sel = SelErrRoi;
        default:       sel = SelNone;
      endcase
    end
  end

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{apb_pstrb_i[b]}};
    end
  end

  // A saved context keeps the client busy, so its ring cannot be rewritten under it.
  assign busy = cmd_host_status_i.busy || cmd_host_status_i.preempted
      || (enable_q && !cmd_host_status_i.halted && (tail_q != cmd_host_status_i.head));

  // current register words
  assign base_lo_word = {base_lo_q, 7'b0};
  assign base_hi_word = {{(ApbDataW - BaseHiW) {1'b0}}, base_hi_q};
  assign size_word = {{(ApbDataW - SizeW) {1'b0}}, size_q};
  assign tail_word = {{(ApbDataW - RingIdxW) {1'b0}}, tail_q};
  assign base_lo_merged = (base_lo_q & ~byte_mask[ApbDataW-1:7])
      | (apb_pwdata_i[ApbDataW-1:7] & byte_mask[ApbDataW-1:7]);
  assign size_merged = (size_word & ~byte_mask) | (apb_pwdata_i & byte_mask);
  assign tail_merged = (tail_word & ~byte_mask) | (apb_pwdata_i & byte_mask);
  assign entries = EntriesW'(1) << size_q;

  always_comb begin
    read_value = '0;
    unique case (sel)
      SelCtrl:       read_value[0] = enable_q;
      SelStatus: begin
        read_value[0] = busy;
        read_value[1] = cmd_host_status_i.halted;
        read_value[2] = cmd_host_status_i.aborting;
        read_value[3] = host_client_ecc_init_i;
        read_value[StatusPreempted] = cmd_host_status_i.preempted;
      end
      SelIntStatus:  read_value[IntW-1:0] = int_status_q;
      SelIntEnable:  read_value[IntW-1:0] = int_enable_q;
      SelRingBaseLo: read_value = base_lo_word;
      SelRingBaseHi: read_value = base_hi_word;
      SelRingSize:   read_value = size_word;
      SelRingHead:   read_value[RingIdxW-1:0] = cmd_host_status_i.head;
      SelRingTail:   read_value = tail_word;
      SelErrCode:    read_value[7:0] = err_code_q;
      SelErrIndex:   read_value[RingIdxW-1:0] = err_index_q;
      SelErrRoi:     read_value[RoiIdxW-1:0] = err_roi_q;
      default:       read_value = '0;
    endcase
  end

  // access checks
  assign read_only = (sel == SelStatus) || (sel == SelRingHead) || (sel == SelErrCode)
      || (sel == SelErrIndex) || (sel == SelErrRoi);
  assign ring_write = (sel == SelRingBaseLo) || (sel == SelRingBaseHi) || (sel == SelRingSize);
  assign tail_refused = (sel == SelRingTail) && (tail_merged >= ApbDataW'(entries));
  assign size_refused = (sel == SelRingSize) && (size_merged > ApbDataW'(RingSizeLog2Max));

  assign client_host_hit_o = (sel != SelNone);
  assign client_host_refused_o = apb_pwrite_i
      && (read_only || tail_refused || size_refused || (ring_write && busy));
  assign client_host_rdata_o = read_value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_range_q         <= 1'b0;
      tail_refused_index_q <= '0;
    end else if (host_client_setup_i) begin
      tail_range_q         <= apb_pwrite_i && tail_refused;
      tail_refused_index_q <= tail_merged[RingIdxW-1:0];
    end
  end

  // write strobes
  assign ctrl_we = host_client_commit_i && (sel == SelCtrl) && apb_pstrb_i[0];
  assign int_status_we = host_client_commit_i && (sel == SelIntStatus) && apb_pstrb_i[0];
  assign int_enable_we = host_client_commit_i && (sel == SelIntEnable) && apb_pstrb_i[0];
  assign base_lo_we = host_client_commit_i && (sel == SelRingBaseLo);
  assign base_hi_we = host_client_commit_i && (sel == SelRingBaseHi);
  assign size_we = host_client_commit_i && (sel == SelRingSize);
  assign tail_we = host_client_commit_i && (sel == SelRingTail);
  assign abort_request = ctrl_we && apb_pwdata_i[1];
  assign error_clear = ctrl_we && apb_pwdata_i[2];

  assign client_host_ctrl_write_o = ctrl_we;
  assign client_host_busy_o = busy;

  // pulses to the command processor, taken in the access cycle itself
  assign host_cmd_pulse_o.ring_reset = host_client_commit_i && ring_write;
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
    end else if (host_client_access_i && tail_range_q) begin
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
    if (host_client_ecc_ce_i) begin
      int_status_d[IntEccCe] = 1'b1;
    end
    int_status_d = int_status_d & IntMask;
  end

  assign int_enable_d = int_enable_we ? (apb_pwdata_i[IntW-1:0] & IntMask) : int_enable_q;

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

  assign irq_o                         = irq_q;

  // configuration to the command processor
  assign host_cmd_cfg_o.ring_base      = {base_hi_q, base_lo_q};
  assign host_cmd_cfg_o.ring_size_log2 = size_q;
  assign host_cmd_cfg_o.ring_tail      = tail_q;
  assign host_cmd_cfg_o.enable         = enable_q;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{
    apb_paddr_i[ApbAddrW-1:OffsetW], apb_paddr_i[1:0], cmd_host_status_i.draining
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
