module kb_ram_1r1w_macro
  import kb_ram_macro_pkg::*;
#(
    parameter macro_e Macro = MacroRegfile64x64,
    localparam int unsigned Depth = macro_depth(Macro),
    localparam int unsigned Width = macro_width(Macro),
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i
);

  // unused columns are written as zero, so the whole word is enabled
  localparam logic [Width-1:0] WriteMask = '1;

  case (Macro)
    MacroRegfile64x64: begin : g_regfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in (WriteMask)
      );
    end
    MacroRegfile32x46: begin : g_regfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in (WriteMask)
      );
    end
    default:
    begin : g_unknown
      $error("kb_ram_1r1w_macro: no two-port macro for this selection");
    end
  endcase

endmodule
