module kb_cmd_drain
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  client_sched_abort_i,
    input  logic                  client_sched_clear_i,
    input  logic                  walk_sched_error_i,
    input  kb_err_e               walk_sched_error_code_i,
    input  logic                  walk_sched_roi_error_i,
    input  logic    [RoiIdxW-1:0] walk_sched_roi_index_i,
    input  logic                  dma_cmd_error_i,
    input  logic                  dma_cmd_error_write_i,
    input  logic                  dma_cmd_idle_i,
    input  logic                  spad_sched_ue_i,
    input  logic                  wspad_sched_ue_i,
    input  logic                  sched_drain_handshake_i,
    input  logic                  sched_drain_issued_complete_i,
    output logic                  drain_sched_stop_o,
    output logic                  drain_sched_clear_o,
    output logic                  drain_sched_run_o,
    output logic                  drain_sched_abort_o,
    output logic                  drain_client_active_o,
    output logic                  drain_client_aborting_o,
    output logic                  drain_client_error_event_o,
    output kb_err_e               drain_client_error_code_o,
    output logic    [RoiIdxW-1:0] drain_client_error_roi_o,
    output logic                  drain_client_abort_event_o
);

  // A drain waits for this many quiet cycles of its own. Besides letting an instruction taken
  // just before it reach the DMA, this lets every sample that left the queue before the drain
  // reach the MAC array ahead of the clear, where the step counter expects it.
  localparam int unsigned DrainQuiet = 4;
  localparam int unsigned QuietCountW = $clog2(DrainQuiet);

  typedef enum logic [1:0] {
    CtlRun,
    CtlDrain,
    CtlClear,
    CtlFinish
  } ctl_e;

  ctl_e                      ctl_q;
  logic                      abort_pending_q;
  logic                      error_pending_q;
  kb_err_e                   error_code_q;
  logic                      quiet;
  logic    [QuietCountW-1:0] quiet_count_q;
  logic                      error_seen;
  kb_err_e                   error_seen_code;
  logic                      roi_wait_q;
  logic    [    RoiIdxW-1:0] roi_index_q;
  logic    [    RoiIdxW-1:0] error_roi_q;
  logic                      ecc_error;

  // A record error waits until everything issued before it has completed, the stores with
  // their write responses, so that every earlier ROI is in memory when it is reported.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      roi_wait_q <= 1'b0;
    end else if (drain_sched_clear_o) begin
      roi_wait_q <= 1'b0;
    end else if (walk_sched_roi_error_i) begin
      roi_wait_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_sched_roi_error_i) begin
      roi_index_q <= walk_sched_roi_index_i;
    end
  end

  // uncorrectable scratchpad reads stop the ring as an AXI error does
  assign ecc_error = spad_sched_ue_i || wspad_sched_ue_i;

  always_comb begin
    error_seen = 1'b0;
    error_seen_code = ErrNone;
    if (dma_cmd_error_i) begin
      error_seen = 1'b1;
      error_seen_code = dma_cmd_error_write_i ? ErrAxiWrite : ErrAxiRead;
    end else if (spad_sched_ue_i) begin
      error_seen = 1'b1;
      error_seen_code = ErrEccAct;
    end else if (wspad_sched_ue_i) begin
      error_seen = 1'b1;
      error_seen_code = ErrEccWgt;
    end else if (walk_sched_error_i) begin
      error_seen = 1'b1;
      error_seen_code = walk_sched_error_code_i;
    end else if (roi_wait_q && sched_drain_issued_complete_i) begin
      error_seen = 1'b1;
      error_seen_code = ErrRoiRecord;
    end
  end

  assign quiet = dma_cmd_idle_i && !sched_drain_handshake_i;

  // stop, let the DMA drain, clear everything, then report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q           <= CtlRun;
      abort_pending_q <= 1'b0;
      error_pending_q <= 1'b0;
      error_code_q    <= ErrNone;
      error_roi_q     <= '0;
      quiet_count_q   <= '0;
    end else begin
      if ((ctl_q != CtlDrain) || !quiet) begin
        quiet_count_q <= '0;
      end else if (quiet_count_q != QuietCountW'(DrainQuiet - 1)) begin
        quiet_count_q <= quiet_count_q + 1'b1;
      end
      if (error_seen && !error_pending_q && (ctl_q inside {CtlRun, CtlDrain})) begin
        error_pending_q <= 1'b1;
        error_code_q    <= error_seen_code;
        error_roi_q     <= (error_seen_code == ErrRoiRecord) ? roi_index_q : '0;
      end
      if (client_sched_abort_i) begin
        abort_pending_q <= 1'b1;
      end

      unique case (ctl_q)
        CtlRun: begin
          if (error_seen || client_sched_abort_i) begin
            ctl_q <= CtlDrain;
          end
        end
        CtlDrain: begin
          if (quiet && (quiet_count_q == QuietCountW'(DrainQuiet - 1))) begin
            ctl_q <= CtlClear;
          end
        end
        CtlClear: ctl_q <= CtlFinish;
        default: begin
          // an abort requested in this very cycle runs a drain of its own
          ctl_q           <= client_sched_abort_i ? CtlDrain : CtlRun;
          abort_pending_q <= client_sched_abort_i;
          error_pending_q <= 1'b0;
        end
      endcase
    end
  end

  // A switch clear comes only from the run state, so it never meets a drain of its own.
  assign drain_sched_stop_o = (ctl_q != CtlRun);
  assign drain_sched_clear_o = (ctl_q == CtlClear) || client_sched_clear_i;
  assign drain_sched_abort_o = (ctl_q == CtlDrain) || (ctl_q == CtlClear);
  assign drain_sched_run_o = (ctl_q == CtlRun) && !dma_cmd_error_i && !ecc_error
      && !client_sched_abort_i;

  // outcome for the owner
  assign drain_client_active_o = (ctl_q != CtlRun);
  assign drain_client_aborting_o = abort_pending_q;
  assign drain_client_error_event_o = (ctl_q == CtlFinish) && error_pending_q;
  assign drain_client_error_code_o = error_code_q;
  assign drain_client_error_roi_o = error_roi_q;
  assign drain_client_abort_event_o = (ctl_q == CtlFinish) && abort_pending_q;

endmodule
