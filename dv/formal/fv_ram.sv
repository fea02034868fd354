module fv_ram #(
    parameter int unsigned Depth = 5,
    parameter int unsigned Width = 1,
    parameter int unsigned FlopBits = 4096,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic             clk_i,
    input logic             rd_en_i,
    input logic [AddrW-1:0] rd_addr_i,
    input logic             wr_en_i,
    input logic [AddrW-1:0] wr_addr_i,
    input logic [Width-1:0] wr_data_i,
    input logic             sp_req_i,
    input logic             sp_we_i,
    input logic [AddrW-1:0] sp_addr_i,
    input logic [AddrW-1:0] mark_i
);

  logic [Width-1:0] rd_data;
  logic [Width-1:0] sp_rdata;
  logic [AddrW-1:0] mark_q;
  logic             init_q = 1'b1;

  logic             written_q;
  logic [Width-1:0] written_data_q;
  logic             read_q;
  logic [Width-1:0] read_data_q;
  logic             sp_written_q;
  logic [Width-1:0] sp_written_data_q;
  logic             sp_read_q;
  logic [Width-1:0] sp_read_data_q;

  kb_ram_1r1w #(
      .Depth   (Depth),
      .Width   (Width),
      .FlopBits(FlopBits)
  ) u_two_port (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_addr_i),
      .wr_data_i(wr_data_i)
  );

  kb_ram_sp #(
      .Depth   (Depth),
      .Width   (Width),
      .FlopBits(FlopBits)
  ) u_single_port (
      .clk_i  (clk_i),
      .req_i  (sp_req_i),
      .we_i   (sp_we_i),
      .addr_i (sp_addr_i),
      .wdata_i(wr_data_i),
      .rdata_o(sp_rdata)
  );

  // one watched address, a free constant, and addresses inside the array
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    mark_q <= mark_i;
  end

  always_comb begin
    assume (int'(mark_i) < Depth);
    assume (!rd_en_i || (int'(rd_addr_i) < Depth));
    assume (!wr_en_i || (int'(wr_addr_i) < Depth));
    assume (!sp_req_i || (int'(sp_addr_i) < Depth));
    if (!init_q) begin
      assume (mark_i == mark_q);
    end
  end

  // last data written to the watched address, and what a read of it must return
  always_ff @(posedge clk_i) begin
    if (init_q) begin
      written_q <= 1'b0;
      sp_written_q <= 1'b0;
      read_q <= 1'b0;
      sp_read_q <= 1'b0;
    end else begin
      if (wr_en_i && (wr_addr_i == mark_i)) begin
        written_q <= 1'b1;
        written_data_q <= wr_data_i;
      end
      read_q <= rd_en_i && (rd_addr_i == mark_i) && written_q;
      read_data_q <= written_data_q;
      if (sp_req_i && sp_we_i && (sp_addr_i == mark_i)) begin
        sp_written_q <= 1'b1;
        sp_written_data_q <= wr_data_i;
      end
      sp_read_q <= sp_req_i && !sp_we_i && (sp_addr_i == mark_i) && sp_written_q;
      sp_read_data_q <= sp_written_data_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      a_two_port_read : assert (!read_q || (rd_data == read_data_q));
      a_single_port_read : assert (!sp_read_q || (sp_rdata == sp_read_data_q));
    end
  end

endmodule
