// ============================================================================
// sm_tap_ctrl_chk.sv : TAP controller output and instruction checks
// ============================================================================
module sm_tap_ctrl_chk (
    input logic        tck,
    input logic        por_n,
    input logic        tap_rst_n,
    input logic [3:0]  tap_state_q,
    input logic [3:0]  tap_ir_q,
    input logic [45:0] tap_dr_q,
    input logic        tdo,
    input logic        tdo_en,
    input logic        post,
    input logic        post_write,
    input logic [11:0] post_addr,
    input logic [31:0] post_wdata,
    input logic        status_capture
);

  localparam logic [3:0] ST_SHIFT_DR = 4'h2;
  localparam logic [3:0] ST_SHIFT_IR = 4'hA;
  localparam logic [3:0] ST_UPDATE_DR = 4'h5;
  localparam logic [3:0] ST_CAPTURE_DR = 4'h6;
  localparam logic [3:0] ST_RESET = 4'hF;
  localparam logic [3:0] IR_IDCODE = 4'h1;
  localparam logic [3:0] IR_ACCESS = 4'h8;
  localparam logic [3:0] IR_STATUS = 4'h9;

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

  // The post leaves one rising edge after Update-DR with the fields shifted
  // in, even when trst_n has cleared the controller since. The STATUS clear
  // follows Capture-DR of STATUS in the same way.
  a_post_whole :
  assert property (@(posedge tck) disable iff (!por_n)
    post |-> $past(tap_state_q) == ST_UPDATE_DR && $past(tap_ir_q) == IR_ACCESS && $past(tap_dr_q[0])
      && post_write == $past(tap_dr_q[1]) && post_addr == $past(tap_dr_q[13:2])
      && post_wdata == $past(tap_dr_q[45:14]));

  a_status_capture_after :
  assert property (@(posedge tck) disable iff (!por_n)
    status_capture |-> $past(tap_state_q) == ST_CAPTURE_DR && $past(tap_ir_q) == IR_STATUS);

  // Update-DR of ACCESS with GO set, as seen at its falling edge, and trst_n
  // high since the last rising edge
  bit update_go_q;
  bit trst_n_high_q;

  always @(negedge tck or negedge por_n) begin
    if (!por_n) update_go_q <= 1'b0;
    else update_go_q <= tap_state_q == ST_UPDATE_DR && tap_ir_q == IR_ACCESS && tap_dr_q[0];
  end

  always @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) trst_n_high_q <= 1'b0;
    else trst_n_high_q <= 1'b1;
  end

  // trst_n in Update-DR drops the post, and without trst_n up to the next
  // rising edge the post is never lost
  a_post_dropped :
  assert property (@(posedge tck) disable iff (!por_n) update_go_q && !trst_n_high_q |=> !post);

  a_post_kept :
  assert property (@(posedge tck) disable iff (!por_n)
    update_go_q && trst_n_high_q ##1 trst_n_high_q |-> post);

  c_post_dropped : cover property (@(posedge tck) disable iff (!por_n) update_go_q && !trst_n_high_q);

  c_post_after_trst :
  cover property (@(posedge tck) disable iff (!por_n)
    update_go_q && trst_n_high_q ##1 !trst_n_high_q && post);

  c_shift_dr : cover property (@(posedge tck) disable iff (!tap_rst_n) tdo_en && tap_state_q == ST_SHIFT_DR);

endmodule

bind sm_tap sm_tap_ctrl_chk u_sm_tap_ctrl_chk (
    .tck           (tck),
    .por_n         (por_n),
    .tap_rst_n     (tap_rst_n),
    .tap_state_q   (tap_state_q),
    .tap_ir_q      (tap_ir_q),
    .tap_dr_q      (tap_dr_q),
    .tdo           (tdo),
    .tdo_en        (tdo_en),
    .post          (post),
    .post_write    (post_write),
    .post_addr     (post_addr),
    .post_wdata    (post_wdata),
    .status_capture(status_capture)
);
