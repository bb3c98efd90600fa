// ============================================================================
// sm_reset_ctrl_chk.sv : reset sequencer assertions
// ============================================================================
module sm_reset_ctrl_chk (
    input logic clk,
    input logic por_rst_n,
    input logic core_rst_n,
    input logic core_block
);

  // The state before the first power-on reset is undefined, so the checks
  // start with it.
  bit por_seen;

  always @(posedge clk or negedge por_rst_n) begin
    if (por_rst_n === 1'b0) por_seen <= 1'b1;
  end

  // ==========================================================================
  // Block ahead of reset, both ways
  // ==========================================================================
  a_block_covers_reset :
  assert property (@(posedge clk) disable iff (!por_seen) !core_rst_n |-> core_block);

  a_block_before_reset :
  assert property (@(posedge clk) disable iff (!por_seen) ($fell(core_rst_n) && por_rst_n) |-> $past(core_block));

  a_block_after_release :
  assert property (@(posedge clk) disable iff (!por_seen) $fell(core_block) |-> $past(core_rst_n));

  // A falling edge of the power-on reset resets the sequencer at once. A
  // flop whose reset net starts low with no edge takes the reset at the
  // first clock edge, so only that case is checked one edge late. Verilator
  // starts every variable at zero unless the start is random, and a random
  // start gets its edges from sm_reset_start.
  bit por_fell;

  always @(negedge por_rst_n) por_fell <= 1'b1;

  a_por_resets_core :
  assert property (@(posedge clk) disable iff (!por_seen)
    por_fell && !por_rst_n |-> (!core_rst_n && core_block));

  a_por_resets_core_at_start :
  assert property (@(posedge clk) disable iff (!por_seen)
    !por_fell && !por_rst_n |=> (!core_rst_n && core_block));

endmodule

bind sm_reset_ctrl sm_reset_ctrl_chk u_sm_reset_ctrl_chk (
    .clk       (clk),
    .por_rst_n (por_rst_n),
    .core_rst_n(core_rst_n),
    .core_block(core_block)
);
