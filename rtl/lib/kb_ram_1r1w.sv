module kb_ram_1r1w
  import kb_ram_macro_pkg::*;
#(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned FlopBits = FlopBitsMax,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i
);

  // A read and a write of one address in the same cycle return the old data. Callers
  // rely on nothing else, so the flops and the macros behave alike.
  localparam macro_e Macro = choose_two_port(Depth, Width, FlopBits);

  if (Macro == MacroNone) begin : g_flops
    logic [Width-1:0] mem_q     [Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macros
    localparam int unsigned MacroDepth = macro_depth(Macro);
    localparam int unsigned MacroWidth = macro_width(Macro);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = ceil_div(Depth, MacroDepth);
    localparam int unsigned Columns = ceil_div(Width, MacroWidth);
    localparam int unsigned PaddedWidth = Columns * MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned RowSlots = 2 ** RowW;

    logic [ MacroAddrW-1:0] rd_macro_addr;
    logic [ MacroAddrW-1:0] wr_macro_addr;
    logic [       RowW-1:0] rd_row;
    logic [       RowW-1:0] wr_row;
    logic [       RowW-1:0] rd_row_q;
    logic [PaddedWidth-1:0] wr_data_padded;
    logic [PaddedWidth-1:0] rd_data_row    [RowSlots];

    // address split
    if (Rows > 1) begin : g_rows
      assign rd_row = rd_addr_i[AddrW-1:MacroAddrW];
      assign wr_row = wr_addr_i[AddrW-1:MacroAddrW];
      assign rd_macro_addr = rd_addr_i[MacroAddrW-1:0];
      assign wr_macro_addr = wr_addr_i[MacroAddrW-1:0];
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
      assign rd_macro_addr = MacroAddrW'(rd_addr_i);
      assign wr_macro_addr = MacroAddrW'(wr_addr_i);
    end

    assign wr_data_padded = PaddedWidth'(wr_data_i);

    // row of the last read
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        kb_ram_1r1w_macro #(
            .Macro(Macro)
        ) u_macro (
            .clk_i    (clk_i),
            .rd_en_i  (rd_en_i && (rd_row == RowW'(r))),
            .rd_addr_i(rd_macro_addr),
            .rd_data_o(rd_data_row[r][c*MacroWidth+:MacroWidth]),
            .wr_en_i  (wr_en_i && (wr_row == RowW'(r))),
            .wr_addr_i(wr_macro_addr),
            .wr_data_i(wr_data_padded[c*MacroWidth+:MacroWidth])
        );
      end
    end

    // row slots past the last macro row read as zero, so every row code selects a defined word
    for (genvar r = Rows; r < RowSlots; r++) begin : g_unused_row
      assign rd_data_row[r] = '0;
    end

    assign rd_data_o = rd_data_row[rd_row_q][Width-1:0];
  end

endmodule
