module kb_lib_fifo_test #(
    parameter string Name = "fifo",
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 16,
    parameter int unsigned Cycles = 4000,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned PhaseCycles = (3 * Depth > 200) ? 3 * Depth : 200
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  typedef struct packed {
    logic [Width-9:0] payload;
    logic [7:0]       tag;
  } item_t;

  logic                     clr;
  logic                     in_valid;
  logic                     in_ready;
  item_t                    in_data;
  logic                     out_valid;
  logic                     out_ready;
  item_t                    out_data;
  logic        [CountW-1:0] count;

  item_t                    expected_queue  [$];
  int unsigned              pops;
  int unsigned              full_cycles;
  int unsigned              pushes_in_clear;
  bit                       running;

  kb_fifo #(
      .T    (item_t),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  function automatic item_t random_item();
    logic [Width-1:0] word = '0;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return item_t'(word);
  endfunction

  // reference queue, sampled before the edge
  task automatic check_edge();
    if (running && rst_ni) begin
      if (count !== CountW'(expected_queue.size())) begin
        errors_o++;
        if (errors_o <= 4) begin
          $display("%s: count %0d, expected %0d", Name, count, expected_queue.size());
        end
      end
      if (in_ready !== (expected_queue.size() != Depth)) begin
        errors_o++;
      end
      if (count == CountW'(Depth)) begin
        full_cycles++;
      end
      if (out_valid && out_ready) begin
        pops++;
        if (expected_queue.size() == 0) begin
          errors_o++;
          $display("%s: pop from an empty queue", Name);
        end else if (out_data !== expected_queue.pop_front()) begin
          errors_o++;
          if (errors_o <= 4) begin
            $display("%s: data mismatch, got %h", Name, out_data);
          end
        end
      end
      if (clr) begin
        if (in_valid && in_ready) begin
          pushes_in_clear++;
        end
        expected_queue.delete();
      end else if (in_valid && in_ready) begin
        expected_queue.push_back(in_data);
      end
    end
  endtask

  initial begin
    forever begin
      @(posedge clk_i);
      check_edge();
    end
  end

  initial begin
    int push_percent;
    int pop_percent;

    done_o = 1'b0;
    errors_o = 0;
    pops = 0;
    full_cycles = 0;
    pushes_in_clear = 0;
    running = 1'b0;
    clr = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    push_percent = 50;
    pop_percent = 50;

    wait (start_i);
    @(negedge clk_i);
    running = 1'b1;

    // phases alternate between filling, draining and balanced rates
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % PhaseCycles == 0) begin
        case ((cycle / PhaseCycles) % 4)
          0: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 20;
            pop_percent  = 90;
          end
          2: begin
            push_percent = 100;
            pop_percent  = 100;
          end
          default: begin
            push_percent = 60;
            pop_percent  = 60;
          end
        endcase
      end
      // no clear while filling, so that even the deepest queue reaches full in every fill phase
      clr = ((cycle / PhaseCycles) % 4 != 0) && ($urandom_range(499) == 0);
      if (!in_valid || in_ready || clr) begin
        in_valid = ($urandom_range(99) < push_percent);
        in_data  = random_item();
      end
      out_ready = ($urandom_range(99) < pop_percent);
      @(negedge clk_i);
    end

    clr = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b1;
    repeat (Depth + 8) @(negedge clk_i);
    if (expected_queue.size() != 0 || out_valid) begin
      errors_o++;
      $display("%s: %0d items left after draining", Name, expected_queue.size());
    end
    if (pops < Cycles / 8 || full_cycles == 0) begin
      errors_o++;
      $display("%s: weak run, %0d pops and %0d full cycles", Name, pops, full_cycles);
    end
    running = 1'b0;
    done_o  = 1'b1;
  end

endmodule
