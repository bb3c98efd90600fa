// ============================================================================
// sm_tap_ctrl_chk.sv : TAP controller output and instruction checks
// ============================================================================
module sm_tap_ctrl_chk (
    input logic       tck,
    input logic       tap_rst_n,
    input logic [3:0] tap_state_q,
    input logic [3:0] tap_ir_q,
    input logic       tdo,
    input logic       tdo_en,
    input logic       post
);

  localparam logic [3:0] ST_SHIFT_DR = 4'h2;
  localparam logic [3:0] ST_SHIFT_IR = 4'hA;
  localparam logic [3:0] ST_UPDATE_DR = 4'h5;
  localparam logic [3:0] ST_RESET = 4'hF;
  localparam logic [3:0] IR_IDCODE = 4'h1;

  // ==========================================================================
  // Output enable and falling-edge output
  // ==========================================================================
  // The state changes on the rising edge and the enable follows it on the
  // next falling edge, so just before a rising edge both agree.
  a_tdo_en_in_shift :
  assert property (@(posedge tck) disable iff (!tap_rst_n)
    tdo_en == (tap_state_q == ST_SHIFT_DR || tap_state_q == ST_SHIFT_IR));

  a_tdo_low_when_off : assert property (@(posedge tck) disable iff (!tap_rst_n) !tdo_en |-> !tdo);

  always @(tdo or tdo_en) begin
    if (tap_rst_n === 1'b1)
      a_out_on_falling_edge : assert (tck === 1'b0)
      else $error("tdo or tdo_en changed while tck is high");
  end

  // ==========================================================================
  // Instruction and post
  // ==========================================================================
  a_idcode_in_reset :
  assert property (@(posedge tck) disable iff (!tap_rst_n) tap_state_q == ST_RESET |=> tap_ir_q == IR_IDCODE);

  a_post_in_update : assert property (@(posedge tck) disable iff (!tap_rst_n) post |-> tap_state_q == ST_UPDATE_DR);

  c_shift_dr : cover property (@(posedge tck) disable iff (!tap_rst_n) tdo_en && tap_state_q == ST_SHIFT_DR);

endmodule

bind sm_tap sm_tap_ctrl_chk u_sm_tap_ctrl_chk (
    .tck        (tck),
    .tap_rst_n  (tap_rst_n),
    .tap_state_q(tap_state_q),
    .tap_ir_q   (tap_ir_q),
    .tdo        (tdo),
    .tdo_en     (tdo_en),
    .post       (post)
);
