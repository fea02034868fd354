module kb_lib_tb_core (
    input logic clk_i
);
  import kb_ram_macro_pkg::*;

  localparam int NumUnits = 13;
  localparam int CycleLimit = 200000;

  logic                 rst_n;
  logic                 start;
  logic  [NumUnits-1:0] done;
  int                   errors         [NumUnits];
  string                names          [NumUnits];
  int                   passed;
  int                   failed;

  logic                 sync_rst_n;
  logic                 sync_rst_out_n;

  kb_lib_ram_sp_test #(
      .Name ("ram_sp_1024x128"),
      .Depth(1024),
      .Width(128)
  ) u_ram_sp_1024x128 (
      .clk_i   (clk_i),
      .start_i (start),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  kb_lib_ram_sp_test #(
      .Name ("ram_sp_512x256"),
      .Depth(512),
      .Width(256)
  ) u_ram_sp_512x256 (
      .clk_i   (clk_i),
      .start_i (start),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  kb_lib_ram_sp_test #(
      .Name ("ram_sp_64x1024"),
      .Depth(64),
      .Width(1024)
  ) u_ram_sp_64x1024 (
      .clk_i   (clk_i),
      .start_i (start),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  kb_lib_ram_sp_test #(
      .Name ("ram_sp_64x32"),
      .Depth(64),
      .Width(32)
  ) u_ram_sp_64x32 (
      .clk_i   (clk_i),
      .start_i (start),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  kb_lib_ram_sp_test #(
      .Name ("ram_sp_600x40"),
      .Depth(600),
      .Width(40)
  ) u_ram_sp_600x40 (
      .clk_i   (clk_i),
      .start_i (start),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  kb_lib_ram_1r1w_test #(
      .Name ("ram_1r1w_512x112"),
      .Depth(512),
      .Width(112)
  ) u_ram_1r1w_512x112 (
      .clk_i   (clk_i),
      .start_i (start),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  kb_lib_ram_1r1w_test #(
      .Name ("ram_1r1w_16x128"),
      .Depth(16),
      .Width(128)
  ) u_ram_1r1w_16x128 (
      .clk_i   (clk_i),
      .start_i (start),
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

  kb_lib_ram_1r1w_test #(
      .Name ("ram_1r1w_100x50"),
      .Depth(100),
      .Width(50)
  ) u_ram_1r1w_100x50 (
      .clk_i   (clk_i),
      .start_i (start),
      .done_o  (done[7]),
      .errors_o(errors[7])
  );

  kb_lib_fifo_test #(
      .Name ("fifo_flops_4x16"),
      .Depth(4),
      .Width(16)
  ) u_fifo_flops_4x16 (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .start_i (start),
      .done_o  (done[8]),
      .errors_o(errors[8])
  );

  kb_lib_fifo_test #(
      .Name ("fifo_flops_1x40"),
      .Depth(1),
      .Width(40)
  ) u_fifo_flops_1x40 (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .start_i (start),
      .done_o  (done[9]),
      .errors_o(errors[9])
  );

  kb_lib_fifo_test #(
      .Name  ("fifo_ram_512x112"),
      .Depth (512),
      .Width (112),
      .Cycles(12000)
  ) u_fifo_ram_512x112 (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .start_i (start),
      .done_o  (done[10]),
      .errors_o(errors[10])
  );

  kb_lib_fifo_test #(
      .Name ("fifo_ram_40x120"),
      .Depth(40),
      .Width(120)
  ) u_fifo_ram_40x120 (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .start_i (start),
      .done_o  (done[11]),
      .errors_o(errors[11])
  );

  kb_lib_ecc_test #(
      .Name("ecc")
  ) u_ecc (
      .clk_i   (clk_i),
      .start_i (start),
      .done_o  (done[12]),
      .errors_o(errors[12])
  );

  kb_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(sync_rst_n),
      .rst_no(sync_rst_out_n)
  );

  task automatic report(input string name, input int test_errors);
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, test_errors);
    end
  endtask

  // the sizes the design uses must map as documented
  function automatic int check_macro_table();
    int mismatches = 0;
    if (choose_single_port(1024, 128, FlopBitsMax) != MacroRam256x128) mismatches++;
    if (choose_single_port(512, 256, FlopBitsMax) != MacroRam7_256x256) mismatches++;
    if (choose_single_port(64, 1024, FlopBitsMax) != MacroRam7_64x256) mismatches++;
    if (choose_single_port(64, 32, FlopBitsMax) != MacroNone) mismatches++;
    if (choose_single_port(600, 40, FlopBitsMax) != MacroRam256x64) mismatches++;
    if (choose_single_port(1024, 16, FlopBitsMax) != MacroRam512x8) mismatches++;
    if (choose_single_port(512, 32, FlopBitsMax) != MacroRam7_256x32) mismatches++;
    if (choose_two_port(512, 112, FlopBitsMax) != MacroRegfile64x64) mismatches++;
    if (choose_two_port(512, 128, FlopBitsMax) != MacroRegfile64x64) mismatches++;
    if (choose_two_port(16, 128, FlopBitsMax) != MacroNone) mismatches++;
    if (choose_two_port(32, 128, FlopBitsMax) != MacroNone) mismatches++;
    if (choose_two_port(100, 50, FlopBitsMax) != MacroRegfile64x64) mismatches++;
    if (choose_two_port(32, 128, 2048) != MacroRegfile64x64) mismatches++;
    return mismatches;
  endfunction

  // released two edges after the input, asserted at once
  task automatic check_reset_sync(output int sync_errors);
    sync_errors = 0;
    @(negedge clk_i);
    sync_rst_n = 1'b0;
    @(negedge clk_i);
    if (sync_rst_out_n !== 1'b0) sync_errors++;
    sync_rst_n = 1'b1;
    @(negedge clk_i);
    if (sync_rst_out_n !== 1'b0) sync_errors++;
    @(negedge clk_i);
    if (sync_rst_out_n !== 1'b1) sync_errors++;
    @(posedge clk_i);
    sync_rst_n = 1'b0;
    @(negedge clk_i);
    if (sync_rst_out_n !== 1'b0) sync_errors++;
    sync_rst_n = 1'b1;
    repeat (2) @(negedge clk_i);
    if (sync_rst_out_n !== 1'b1) sync_errors++;
  endtask

  initial begin
    int sync_errors;
    int cycles;

    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    start = 1'b0;
    sync_rst_n = 1'b0;
    names = '{
        "ram_sp_1024x128",
        "ram_sp_512x256",
        "ram_sp_64x1024",
        "ram_sp_64x32",
        "ram_sp_600x40",
        "ram_1r1w_512x112",
        "ram_1r1w_16x128",
        "ram_1r1w_100x50",
        "fifo_flops_4x16",
        "fifo_flops_1x40",
        "fifo_ram_512x112",
        "fifo_ram_40x120",
        "ecc"
    };

    repeat (4) @(negedge clk_i);
    rst_n = 1'b1;
    @(negedge clk_i);
    start = 1'b1;

    report("macro_table", check_macro_table());
    check_reset_sync(sync_errors);
    report("reset_sync", sync_errors);

    cycles = 0;
    while (done != '1 && cycles < CycleLimit) begin
      @(negedge clk_i);
      cycles++;
    end
    repeat (2) @(negedge clk_i);

    for (int i = 0; i < NumUnits; i++) begin
      report(names[i], done[i] ? errors[i] : errors[i] + 1);
    end

    $display("lib: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
