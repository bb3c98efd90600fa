// ============================================================================
// sm_access_chk.sv : access manager and register file handshakes
// ============================================================================
module sm_access_chk #(
    parameter int S = 16,
    parameter int C = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_valid,
    input logic        apb_write,
    input logic [11:0] apb_addr,
    input logic        apb_rsp_valid,
    input logic        tap_valid,
    input logic        tap_write,
    input logic [11:0] tap_addr,
    input logic        tap_rsp_valid,
    input logic        tap_pend_q,
    input logic        apb_take,
    input logic        tap_take,
    input logic        reg_valid,
    input logic        reg_ready,
    input logic        reg_rvalid,
    input logic        rsp_valid_q,
    input logic [ 1:0] bd_state,
    input logic        busy,
    input logic        sess_active,
    input logic        te_busy,
    input logic [C-1:0] slot_test,
    input logic [C-1:0] dir_req,
    input logic [C-1:0] dir_ready,
    input logic [ 2:0] dir_op,
    input logic        dir_port,
    input logic [13:0] dir_addr,
    input logic [71:0] dir_wdata,
    input logic [ 8:0] dir_be,
    input logic [15:0] ecc_slots,
    input logic [15:0] two_port_slots,
    input logic        bd_finish,
    input logic        bd_decode,
    input logic        bd_we,
    input logic        flags_corr,
    input logic        flags_uncorr,
    input logic        flags_decoded
);

  localparam logic [2:0] DOP_READ = 3'd0;
  localparam logic [2:0] DOP_WRITE = 3'd1;
  localparam logic [2:0] DOP_DREAD = 3'd6;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Arbitration
  // ==========================================================================
  a_tap_first : assert property (apb_take |-> !(tap_valid && !tap_pend_q));

  a_one_take : assert property (!(apb_take && tap_take));

  a_no_take_in_backdoor : assert property (bd_state != 2'd0 |-> !apb_take && !tap_take);

  a_rsp_to_requester_apb : assert property (apb_rsp_valid |-> apb_valid);

  a_rsp_to_requester_tap : assert property (tap_rsp_valid |-> tap_valid);

  a_one_rsp : assert property (!(apb_rsp_valid && tap_rsp_valid));

  // ==========================================================================
  // Register file handshake
  // ==========================================================================
  // The sampled reset keeps the edge that releases the reset out, because the
  // register file still sees its reset at that edge.
  a_reg_rsp_next : assert property (rst_n && reg_valid && reg_ready |=> reg_rvalid);

  a_reg_rsp_taken : assert property (reg_rvalid |-> $past(reg_valid && reg_ready));

  a_no_double_rsp : assert property (!(reg_rvalid && rsp_valid_q));

  // ==========================================================================
  // Direct-access port
  // ==========================================================================
  a_dir_onehot : assert property ($onehot0(dir_req));

  a_dir_held :
  assert property ((dir_req & ~dir_ready) != 0 && slot_test == $past(slot_test) |=>
    dir_req == $past(dir_req) || (($past(dir_req) & slot_test) == 0));

  a_dir_stable :
  assert property ((dir_req & ~dir_ready) != 0 |=>
    $stable(dir_op) && $stable(dir_port) && $stable(dir_addr) && $stable(dir_wdata) && $stable(dir_be));

  a_dir_allowed :
  assert property ((dir_req != 0) && $past(dir_req) == 0 |->
    !busy && !sess_active && !te_busy && (dir_req & slot_test) != 0);

  // The backdoor asks for a raw read, a write or a decoded read, a decoded
  // read only of an ECC memory, and port B only for its decoder.
  a_dir_ops : assert property (dir_req != 0 |-> dir_op inside {DOP_READ, DOP_WRITE, DOP_DREAD});

  a_dread_ecc :
  assert property (dir_req != 0 && dir_op == DOP_DREAD |-> (16'(dir_req) & ecc_slots) != 0);

  // a ROM candidate takes raw reads on port A alone
  a_rom_read : assert property ((dir_req >> S) != 0 |-> dir_op == DOP_READ && !dir_port);

  c_rom_read : cover property ((dir_req >> S) != 0 && (dir_req & dir_ready) != 0);

  a_port_b_dread :
  assert property (dir_req != 0 && dir_port |->
                   dir_op == DOP_DREAD && (16'(dir_req) & two_port_slots) != 0);

  // BD_FLAGS holds the flags of the last decoded read only
  a_flags_decoded : assert property (flags_corr || flags_uncorr |-> flags_decoded);

  a_flags_cleared : assert property (bd_finish && !bd_decode |=> !flags_decoded);

  a_flags_set : assert property (bd_finish && bd_decode |=> flags_decoded);

  a_decode_no_write : assert property (bd_finish |-> !(bd_decode && bd_we));

  c_dir_stall : cover property ((dir_req & ~dir_ready) != 0);
  c_dread_port_b : cover property ((dir_req & dir_ready) != 0 && dir_op == DOP_DREAD && dir_port);
  c_dread_uncorr : cover property (bd_finish && bd_decode ##1 flags_uncorr);
  c_both_masters : cover property (apb_valid && tap_valid && !tap_pend_q && bd_state == 2'd0);

  // TAP and APB writing one register in the same cycle
  c_tap_apb_same_write :
  cover property (apb_valid && apb_write && tap_valid && tap_write && !tap_pend_q &&
                  bd_state == 2'd0 && apb_addr == tap_addr);

endmodule

bind sm_access sm_access_chk #(
    .S(S),
    .C(C)
) u_sm_access_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .apb_valid    (apb_valid),
    .apb_write    (apb_write),
    .apb_addr     (apb_addr),
    .apb_rsp_valid(apb_rsp_valid),
    .tap_valid    (tap_valid),
    .tap_write    (tap_write),
    .tap_addr     (tap_addr),
    .tap_rsp_valid(tap_rsp_valid),
    .tap_pend_q   (acc_tap_pend_q),
    .apb_take     (acc_apb_take),
    .tap_take     (acc_tap_take),
    .reg_valid    (reg_valid),
    .reg_ready    (reg_ready),
    .reg_rvalid   (reg_rvalid),
    .rsp_valid_q  (acc_rsp_valid_q),
    .bd_state     (acc_bd_state_q),
    .busy         (busy),
    .sess_active  (sess_active),
    .te_busy      (te_busy),
    .slot_test    (slot_test),
    .dir_req      (dir_req),
    .dir_ready    (dir_ready),
    .dir_op       (dir_op),
    .dir_port     (dir_port),
    .dir_addr     (dir_addr),
    .dir_wdata    (dir_wdata),
    .dir_be       (dir_be),
    .ecc_slots    (acc_ecc_slots),
    .two_port_slots(acc_two_port_slots),
    .bd_finish    (acc_bd_finish),
    .bd_decode    (acc_bd_decode_q),
    .bd_we        (acc_bd_we_q),
    .flags_corr   (acc_bd_corr_q),
    .flags_uncorr (acc_bd_uncorr_q),
    .flags_decoded(acc_bd_decoded_q)
);
