module kb_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clr_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  T                  in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output T                  out_data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned Width = $bits(T);
  localparam bit UseRam = (Depth * Width) > kb_ram_macro_pkg::FlopBitsMax;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  logic              push;
  logic              pop;
  logic [CountW-1:0] count_q;

  assign in_ready_o = (count_q != CountW'(Depth));
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign count_o = count_q;

  // occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clr_i) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  if (!UseRam) begin : g_flops
    T                mem_q    [Depth];
    logic [PtrW-1:0] wr_ptr_q;
    logic [PtrW-1:0] rd_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
      end else if (clr_i) begin
        wr_ptr_q <= '0;
      end else if (push) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_ptr_q <= '0;
      end else if (clr_i) begin
        rd_ptr_q <= '0;
      end else if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= in_data_i;
      end
    end

    assign out_valid_o = (count_q != '0);

    if (Depth == 2 ** PtrW) begin : g_read_index
      assign out_data_o = mem_q[rd_ptr_q];
    end else begin : g_read_select
      // The read pointer wraps before the end, but an indexed read of a depth that is no
      // power of two could pass it in a netlist, so the entry is selected by compare.
      always_comb begin
        out_data_o = mem_q[0];
        for (int unsigned i = 1; i < Depth; i++) begin
          if (rd_ptr_q == PtrW'(i)) begin
            out_data_o = mem_q[i];
          end
        end
      end
    end

  end else begin : g_ram
    // The RAM's read takes a cycle, so a two-entry output buffer in front of the read port
    // keeps first-word fall-through and a full rate. A push goes straight to the buffer
    // when the RAM holds nothing and no read is on its way.
    localparam int unsigned BufferDepth = 2;

    logic              ram_rd_en;
    logic [ Width-1:0] ram_rd_data;
    logic              ram_wr_en;
    logic [  PtrW-1:0] ram_wr_ptr_q;
    logic [  PtrW-1:0] ram_rd_ptr_q;
    logic [CountW-1:0] ram_count_q;
    logic              ram_pending_q;

    T                  buffer_q         [BufferDepth];
    logic [       1:0] buffer_count_q;
    logic              buffer_head_q;
    logic              buffer_tail;
    logic              buffer_push;
    T                  buffer_data;
    logic              bypass;
    logic [       1:0] buffer_after_pop;

    assign buffer_after_pop = buffer_count_q - {1'b0, pop};
    assign bypass = push && (ram_count_q == '0) && !ram_pending_q
        && (buffer_after_pop < 2'(BufferDepth));
    assign ram_wr_en = push && !bypass;
    assign ram_rd_en = !clr_i && (ram_count_q != '0)
        && ((buffer_after_pop + {1'b0, ram_pending_q}) < 2'(BufferDepth));

    // pointers and counts of the RAM part
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_wr_ptr_q <= '0;
      end else if (clr_i) begin
        ram_wr_ptr_q <= '0;
      end else if (ram_wr_en) begin
        ram_wr_ptr_q <= (ram_wr_ptr_q == LastPtr) ? '0 : ram_wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_rd_ptr_q <= '0;
      end else if (clr_i) begin
        ram_rd_ptr_q <= '0;
      end else if (ram_rd_en) begin
        ram_rd_ptr_q <= (ram_rd_ptr_q == LastPtr) ? '0 : ram_rd_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_count_q <= '0;
      end else if (clr_i) begin
        ram_count_q <= '0;
      end else if (ram_wr_en != ram_rd_en) begin
        ram_count_q <= ram_wr_en ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_pending_q <= 1'b0;
      end else if (clr_i) begin
        ram_pending_q <= 1'b0;
      end else begin
        ram_pending_q <= ram_rd_en;
      end
    end

    kb_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (ram_rd_en),
        .rd_addr_i(ram_rd_ptr_q),
        .rd_data_o(ram_rd_data),
        .wr_en_i  (ram_wr_en && !clr_i),
        .wr_addr_i(ram_wr_ptr_q),
        .wr_data_i(in_data_i)
    );

    // output buffer
    assign buffer_push = !clr_i && (ram_pending_q || bypass);
    assign buffer_data = ram_pending_q ? T'(ram_rd_data) : in_data_i;
    assign buffer_tail = buffer_head_q ^ (buffer_count_q == 2'd1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buffer_count_q <= '0;
      end else if (clr_i) begin
        buffer_count_q <= '0;
      end else if (buffer_push != pop) begin
        buffer_count_q <= buffer_push ? buffer_count_q + 1'b1 : buffer_count_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buffer_head_q <= 1'b0;
      end else if (clr_i) begin
        buffer_head_q <= 1'b0;
      end else if (pop) begin
        buffer_head_q <= !buffer_head_q;
      end
    end

    // the tail slot is free whenever a push is allowed, even in a cycle with a pop
    always_ff @(posedge clk_i) begin
      if (buffer_push) begin
        buffer_q[buffer_tail] <= buffer_data;
      end
    end

    assign out_valid_o = (buffer_count_q != '0);
    assign out_data_o  = buffer_q[buffer_head_q];
  end

endmodule
