module kb_ram_sp
  import kb_ram_macro_pkg::*;
#(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned FlopBits = FlopBitsMax,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam macro_e Macro = choose_single_port(Depth, Width, FlopBits);

  if (Macro == MacroNone) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    localparam int unsigned MacroDepth = macro_depth(Macro);
    localparam int unsigned MacroWidth = macro_width(Macro);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = ceil_div(Depth, MacroDepth);
    localparam int unsigned Columns = ceil_div(Width, MacroWidth);
    localparam int unsigned PaddedWidth = Columns * MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned RowSlots = 2 ** RowW;

    logic [ MacroAddrW-1:0] macro_addr;
    logic [       RowW-1:0] row;
    logic [       RowW-1:0] row_q;
    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] rdata_row    [RowSlots];

    // address split
    if (Rows > 1) begin : g_rows
      assign row = addr_i[AddrW-1:MacroAddrW];
      assign macro_addr = addr_i[MacroAddrW-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign macro_addr = MacroAddrW'(addr_i);
    end

    assign wdata_padded = PaddedWidth'(wdata_i);

    // row of the last read
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        kb_ram_sp_macro #(
            .Macro(Macro)
        ) u_macro (
            .clk_i  (clk_i),
            .req_i  (req_i && (row == RowW'(r))),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_padded[c*MacroWidth+:MacroWidth]),
            .rdata_o(rdata_row[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // row slots past the last macro row read as zero, so every row code selects a defined word
    for (genvar r = Rows; r < RowSlots; r++) begin : g_unused_row
      assign rdata_row[r] = '0;
    end

    assign rdata_o = rdata_row[row_q][Width-1:0];
  end

endmodule
