module kb_accum_chk
  import kb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      cmd_all_clear_i,
    input logic                      mac_acc_read_valid_i,
    input kb_acc_read_t              mac_acc_read_i,
    input logic                      mac_acc_csa_valid_i,
    input kb_acc_csa_t               mac_acc_csa_i,
    input logic                      vpu_acc_rd_valid_i,
    input logic                      vpu_acc_rd_buffer_i,
    input logic         [PixelW-1:0] vpu_acc_rd_pixel_i,
    input logic                      acc_cmd_c_ready_o,
    input logic                      acc_cmd_c_ready_buffer_o,
    input logic         [       3:0] bank_req,
    input logic         [       3:0] bank_we
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic       mac_read;
  logic [1:0] mac_read_bank;
  logic [1:0] mac_write_bank;
  logic [1:0] vpu_read_bank;

  assign mac_read = mac_acc_read_valid_i && !mac_acc_read_i.first_pass;
  assign mac_read_bank = {mac_acc_read_i.c_buffer, mac_acc_read_i.pixel[0]};
  assign mac_write_bank = {mac_acc_csa_i.c_buffer, mac_acc_csa_i.pixel[0]};
  assign vpu_read_bank = {vpu_acc_rd_buffer_i, vpu_acc_rd_pixel_i[0]};

  // requests per bank
  int bank_access_max;

  always_comb begin
    int count;
    bank_access_max = 0;
    for (int b = 0; b < 4; b++) begin
      count = int'(mac_read && (mac_read_bank == 2'(b)))
          + int'(mac_acc_csa_valid_i && (mac_write_bank == 2'(b)))
          + int'(vpu_acc_rd_valid_i && (vpu_read_bank == 2'(b)));
      if (count > bank_access_max) begin
        bank_access_max = count;
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // known controls
  a_controls_known :
  assert property (!$isunknown(
      {
        cmd_all_clear_i,
        mac_acc_read_valid_i,
        mac_acc_csa_valid_i,
        vpu_acc_rd_valid_i,
        acc_cmd_c_ready_o
      }
  ));

  a_read_known :
  assert property (mac_acc_read_valid_i |-> !$isunknown(mac_acc_read_i));

  a_csa_known :
  assert property (mac_acc_csa_valid_i |-> !$isunknown(
      {mac_acc_csa_i.pixel, mac_acc_csa_i.c_buffer, mac_acc_csa_i.first_pass, mac_acc_csa_i.c_done}
  ));

  a_vpu_read_known :
  assert property (vpu_acc_rd_valid_i |-> !$isunknown({vpu_acc_rd_buffer_i, vpu_acc_rd_pixel_i}));

  // the array and the post-processor stay on different buffers
  a_vpu_not_on_mac_read :
  assert property (vpu_acc_rd_valid_i && mac_acc_read_valid_i
      |-> vpu_acc_rd_buffer_i != mac_acc_read_i.c_buffer);

  a_vpu_not_on_mac_write :
  assert property (vpu_acc_rd_valid_i && mac_acc_csa_valid_i
      |-> vpu_acc_rd_buffer_i != mac_acc_csa_i.c_buffer);

  // no bank is read and written in one cycle
  a_read_write_banks_differ :
  assert property (mac_read && mac_acc_csa_valid_i |-> mac_read_bank != mac_write_bank);

  a_one_access_per_bank :
  assert property (bank_access_max <= 1);

  a_bank_requests :
  assert property ($countones(
      bank_req
  ) == int'(mac_read) + int'(mac_acc_csa_valid_i && !cmd_all_clear_i) + int'(vpu_acc_rd_valid_i));

  a_bank_writes :
  assert property (bank_we == ((mac_acc_csa_valid_i && !cmd_all_clear_i) ? 4'(1 << mac_write_bank)
      : 4'b0));

  // the old sum was read in the previous cycle
  a_write_after_read :
  assert property (mac_acc_csa_valid_i && !mac_acc_csa_i.first_pass |-> $past(
      mac_read
  ) && $past(
      mac_acc_read_i.pixel
  ) == mac_acc_csa_i.pixel && $past(
      mac_acc_read_i.c_buffer
  ) == mac_acc_csa_i.c_buffer);

  // buffer ready one cycle after the c_done write
  a_c_ready_after_write :
  assert property (acc_cmd_c_ready_o == $past(
      mac_acc_csa_valid_i && mac_acc_csa_i.c_done && !cmd_all_clear_i
  ));

  a_c_ready_buffer :
  assert property (acc_cmd_c_ready_o |-> acc_cmd_c_ready_buffer_o == $past(mac_acc_csa_i.c_buffer));

endmodule
