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
    input logic         [       3:0] bank_we,
    input logic                      read_map_low,
    input logic                      write_map_low,
    input logic         [       1:0] map_low_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic              mac_read;
  logic              mac_write;
  logic [       1:0] mac_read_bank;
  logic [       1:0] mac_write_bank;
  logic [       1:0] vpu_read_bank;
  int                bank_access_max;

  // steps of the last two cycles at the read port
  logic              step_valid_q1;
  logic              step_valid_q2;
  logic              step_buffer_q1;
  logic              step_buffer_q2;
  logic [PixelW-1:0] step_pixel_q1;
  logic [PixelW-1:0] step_pixel_q2;
  logic              step_first_q1;
  logic              step_first_q2;

  function automatic logic [1:0] bank_of(logic buffer, logic [1:0] pixel_low, logic map_low);
    return {buffer, map_low ? pixel_low[0] : pixel_low[1]};
  endfunction

  assign mac_read = mac_acc_read_valid_i && !mac_acc_read_i.first_pass;
  assign mac_write = mac_acc_csa_valid_i && !cmd_all_clear_i;
  assign mac_read_bank = bank_of(mac_acc_read_i.c_buffer, mac_acc_read_i.pixel[1:0], read_map_low);
  assign mac_write_bank = bank_of(mac_acc_csa_i.c_buffer, mac_acc_csa_i.pixel[1:0], write_map_low);
  assign vpu_read_bank = bank_of(
      vpu_acc_rd_buffer_i, vpu_acc_rd_pixel_i[1:0], map_low_q[vpu_acc_rd_buffer_i]
  );

  // requests per bank
  always_comb begin
    int count;
    bank_access_max = 0;
    for (int b = 0; b < 4; b++) begin
      count = int'(mac_read && (mac_read_bank == 2'(b)))
          + int'(mac_write && (mac_write_bank == 2'(b)))
          + int'(vpu_acc_rd_valid_i && (vpu_read_bank == 2'(b)));
      if (count > bank_access_max) begin
        bank_access_max = count;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q1 <= 1'b0;
      step_valid_q2 <= 1'b0;
    end else if (cmd_all_clear_i) begin
      step_valid_q1 <= 1'b0;
      step_valid_q2 <= 1'b0;
    end else begin
      step_valid_q1 <= mac_acc_read_valid_i;
      step_valid_q2 <= step_valid_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    step_buffer_q1 <= mac_acc_read_i.c_buffer;
    step_pixel_q1  <= mac_acc_read_i.pixel;
    step_first_q1  <= mac_acc_read_i.first_pass;
    step_buffer_q2 <= step_buffer_q1;
    step_pixel_q2  <= step_pixel_q1;
    step_first_q2  <= step_first_q1;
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
        acc_cmd_c_ready_o,
        map_low_q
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

  // no bank gets two requests in a cycle
  a_one_access_per_bank :
  assert property (bank_access_max <= 1);

  a_bank_requests :
  assert property ($countones(
      bank_req
  ) == int'(mac_read) + int'(mac_write) + int'(vpu_acc_rd_valid_i));

  a_bank_writes :
  assert property (bank_we == (mac_write ? 4'(1 << mac_write_bank) : 4'b0));

  // the write follows the read of its step by two cycles
  a_write_two_after_read :
  assert property (mac_acc_csa_valid_i |-> step_valid_q2 && (step_pixel_q2 == mac_acc_csa_i.pixel)
      && (step_buffer_q2 == mac_acc_csa_i.c_buffer) && (step_first_q2 == mac_acc_csa_i.first_pass));

  // no read returns a pixel whose write is still pending
  a_read_not_pending :
  assert property (mac_read |-> !(step_valid_q1 && (step_buffer_q1 == mac_acc_read_i.c_buffer)
      && (step_pixel_q1 == mac_acc_read_i.pixel)) && !(step_valid_q2
      && (step_buffer_q2 == mac_acc_read_i.c_buffer) && (step_pixel_q2 == mac_acc_read_i.pixel)));

  // the post-processor stays off a buffer with steps in flight
  a_vpu_buffer_idle :
  assert property (vpu_acc_rd_valid_i |-> !(mac_acc_read_valid_i
      && (mac_acc_read_i.c_buffer == vpu_acc_rd_buffer_i)) && !(step_valid_q1
      && (step_buffer_q1 == vpu_acc_rd_buffer_i)) && !(step_valid_q2
      && (step_buffer_q2 == vpu_acc_rd_buffer_i)));

  // a buffer keeps the map of its first pass
  a_map_kept :
  assert property (mac_write && !mac_acc_csa_i.first_pass
      |-> write_map_low == map_low_q[mac_acc_csa_i.c_buffer]);

  // buffer ready one cycle after the c_done write
  a_c_ready_after_write :
  assert property (acc_cmd_c_ready_o == $past(
      mac_acc_csa_valid_i && mac_acc_csa_i.c_done && !cmd_all_clear_i
  ));

  a_c_ready_buffer :
  assert property (acc_cmd_c_ready_o |-> acc_cmd_c_ready_buffer_o == $past(mac_acc_csa_i.c_buffer));

  c_read_beside_write :
  cover property (mac_read && mac_write);

  c_vpu_beside_steps :
  cover property (vpu_acc_rd_valid_i && mac_read && mac_write);

endmodule
