// ============================================================================
// sm_tap_chk.sv : TAP crossing handshake and output enable checks
// ============================================================================
module sm_tap_chk (
    input logic        tck,
    input logic        tck_rst_n,
    input logic        clk,
    input logic        por_rst_n,
    input logic        core_rst_n,
    input logic        tap_req_q,
    input logic        tap_ack_sync,
    input logic        tap_flag_sync,
    input logic        tap_core_reset_q,
    input logic        tap_write_q,
    input logic [11:0] tap_addr_q,
    input logic [31:0] tap_wdata_q,
    input logic        tap_req_sync,
    input logic        tap_ack_q,
    input logic        tap_flag_q,
    input logic        tap_take,
    input logic        tap_valid,
    input logic        tap_write,
    input logic [11:0] tap_addr,
    input logic [31:0] tap_wdata,
    input logic        tap_rsp_valid
);

  // ==========================================================================
  // TAP side
  // ==========================================================================
  // The request falls only on the core's answer or on the core-reset flag.
  a_req_held :
  assert property (@(posedge tck) disable iff (!tck_rst_n)
    tap_req_q && !tap_ack_sync && !tap_flag_sync |=> tap_req_q);

  a_req_data_stable :
  assert property (@(posedge tck) disable iff (!tck_rst_n)
    tap_req_q |=> !tap_req_q || ($stable(tap_write_q) && $stable(tap_addr_q) &&
      $stable(tap_wdata_q)));

  // A flag seen at one edge keeps CORE_RESET set past the next, where the
  // clear of a STATUS capture at the first edge would act.
  a_flag_over_clear :
  assert property (@(posedge tck) disable iff (!tck_rst_n) tap_flag_sync |-> ##2 tap_core_reset_q);

  // a new request waits for the last acknowledgement to fall
  a_req_after_ack_low :
  assert property (@(posedge tck) disable iff (!tck_rst_n) $rose(tap_req_q) |-> $past(!tap_ack_sync));

  // ==========================================================================
  // Core side
  // ==========================================================================
  a_valid_held :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    tap_valid && !tap_rsp_valid |=> tap_valid);

  a_valid_data_stable :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    tap_valid |=> !tap_valid || ($stable(tap_write) && $stable(tap_addr) && $stable(tap_wdata)));

  a_take_with_request : assert property (@(posedge clk) disable iff (!core_rst_n) tap_take |-> tap_req_sync);

  a_no_take_with_flag : assert property (@(posedge clk) disable iff (!core_rst_n) tap_take |-> !tap_flag_q);

  a_ack_after_answer :
  assert property (@(posedge clk) disable iff (!core_rst_n) $rose(tap_ack_q) |-> $past(tap_valid && tap_rsp_valid));

  // One core access per request level. The mark is set by a take and
  // cleared when the core sees the request low, and it is kept across a core
  // reset because the request level is not.
  bit taken_mark;

  always @(posedge clk or negedge por_rst_n) begin
    if (!por_rst_n) taken_mark <= 1'b0;
    else if (tap_take) taken_mark <= 1'b1;
    else if (!tap_req_sync) taken_mark <= 1'b0;
  end

  a_one_take_per_request :
  assert property (@(posedge clk) disable iff (!core_rst_n) tap_take |-> !taken_mark);

  c_take : cover property (@(posedge clk) disable iff (!core_rst_n) tap_take);
  c_flag_with_request : cover property (@(posedge tck) disable iff (!tck_rst_n) tap_req_q && tap_flag_sync);

endmodule

bind sm_tap_cdc sm_tap_chk u_sm_tap_chk (
    .tck             (tck),
    .tck_rst_n       (tck_rst_n),
    .clk             (clk),
    .por_rst_n       (por_rst_n),
    .core_rst_n      (core_rst_n),
    .tap_req_q       (tap_req_q),
    .tap_ack_sync    (tap_ack_sync),
    .tap_flag_sync   (tap_flag_sync),
    .tap_core_reset_q(tap_core_reset_q),
    .tap_write_q     (tap_write_q),
    .tap_addr_q      (tap_addr_q),
    .tap_wdata_q     (tap_wdata_q),
    .tap_req_sync    (tap_req_sync),
    .tap_ack_q       (tap_ack_q),
    .tap_flag_q      (tap_flag_q),
    .tap_take        (tap_take),
    .tap_valid       (tap_valid),
    .tap_write       (tap_write),
    .tap_addr        (tap_addr),
    .tap_wdata       (tap_wdata),
    .tap_rsp_valid   (tap_rsp_valid)
);
