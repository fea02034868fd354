module kb_lib_ram_1r1w_test #(
    parameter string Name = "ram_1r1w",
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned Cycles = 3000,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  logic             rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [Width-1:0] rd_data;
  logic             wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [Width-1:0] wr_data;

  logic [Width-1:0] expected_mem  [Depth];
  bit               expected_known[Depth];

  kb_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  initial begin
    bit                      read_pending;
    bit                      read_known;
    logic        [Width-1:0] read_expected;
    int unsigned             reads_checked;
    int unsigned             collisions;

    done_o = 1'b0;
    errors_o = 0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    read_pending = 1'b0;
    read_known = 1'b0;
    read_expected = '0;
    reads_checked = 0;
    collisions = 0;
    for (int i = 0; i < Depth; i++) begin
      expected_known[i] = 1'b0;
    end

    wait (start_i);

    // fill half, then mixed traffic with same-address read and write
    for (int cycle = 0; cycle < Depth / 2 + Cycles; cycle++) begin
      @(negedge clk_i);
      if (cycle < Depth / 2) begin
        wr_en   = 1'b1;
        wr_addr = AddrW'(2 * cycle);
        rd_en   = (cycle > 0);
        rd_addr = AddrW'(2 * cycle - 2);
      end else begin
        wr_en   = ($urandom_range(1) == 0);
        wr_addr = AddrW'($urandom_range(Depth - 1));
        rd_en   = ($urandom_range(3) != 0);
        rd_addr = ($urandom_range(3) == 0) ? wr_addr : AddrW'($urandom_range(Depth - 1));
      end
      wr_data = random_word();

      if (rd_en && wr_en && rd_addr == wr_addr && expected_known[rd_addr]) begin
        collisions++;
      end
      @(posedge clk_i);
      if (read_pending && read_known) begin
        reads_checked++;
        if (rd_data !== read_expected) begin
          errors_o++;
          if (errors_o <= 4) begin
            $display("%s: read mismatch at cycle %0d, got %h expected %h", Name, cycle, rd_data,
                     read_expected);
          end
        end
      end

      read_pending = rd_en;
      read_known = expected_known[rd_addr];
      read_expected = expected_mem[rd_addr];
      if (wr_en) begin
        expected_mem[wr_addr]   = wr_data;
        expected_known[wr_addr] = 1'b1;
      end
    end

    @(negedge clk_i);
    @(posedge clk_i);
    if (read_pending && read_known && rd_data !== read_expected) begin
      errors_o++;
    end
    rd_en = 1'b0;
    wr_en = 1'b0;
    if (reads_checked < Cycles / 8 || collisions < Cycles / 32) begin
      $display("%s: only %0d reads and %0d collisions checked", Name, reads_checked, collisions);
      errors_o++;
    end
    done_o = 1'b1;
  end

endmodule
