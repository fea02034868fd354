module kb_lib_ram_sp_test #(
    parameter string Name = "ram_sp",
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

  logic             req;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  logic [Width-1:0] expected_mem  [Depth];
  bit               expected_known[Depth];

  kb_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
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

    done_o = 1'b0;
    errors_o = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    read_pending = 1'b0;
    read_known = 1'b0;
    read_expected = '0;
    reads_checked = 0;
    for (int i = 0; i < Depth; i++) begin
      expected_known[i] = 1'b0;
    end

    wait (start_i);

    // fill half, then mixed traffic
    for (int cycle = 0; cycle < Depth / 2 + Cycles; cycle++) begin
      @(negedge clk_i);
      if (cycle < Depth / 2) begin
        req  = 1'b1;
        we   = 1'b1;
        addr = AddrW'(2 * cycle);
      end else begin
        req  = ($urandom_range(3) != 0);
        we   = ($urandom_range(1) == 0);
        addr = AddrW'($urandom_range(Depth - 1));
      end
      wdata = random_word();

      @(posedge clk_i);
      if (read_pending && read_known) begin
        reads_checked++;
        if (rdata !== read_expected) begin
          errors_o++;
          if (errors_o <= 4) begin
            $display("%s: read mismatch, got %h expected %h", Name, rdata, read_expected);
          end
        end
      end

      read_pending = req && !we;
      read_known = expected_known[addr];
      read_expected = expected_mem[addr];
      if (req && we) begin
        expected_mem[addr]   = wdata;
        expected_known[addr] = 1'b1;
      end
    end

    @(negedge clk_i);
    @(posedge clk_i);
    if (read_pending && read_known && rdata !== read_expected) begin
      errors_o++;
    end
    req = 1'b0;
    if (reads_checked < Cycles / 8) begin
      $display("%s: only %0d reads checked", Name, reads_checked);
      errors_o++;
    end
    done_o = 1'b1;
  end

endmodule
