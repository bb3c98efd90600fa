// ============================================================================
// sm_reset_start.sv : reset net edges for a random start
// ============================================================================
`timescale 1ns / 1ps

module sm_reset_start;

  // A flop whose asynchronous reset net is low from time 0 sees no falling
  // edge in simulation and keeps its start value up to the first clk edge,
  // while silicon clears it as soon as por_n is applied. In a run from a
  // random start, each reset net driven by a flop is therefore held high
  // until 0.5 ns and then released to its driver, before the testbench
  // applies the resets at 1 ns, so every flop behind it sees the edge.
  initial begin
    if ($test$plusargs("random_init=")) begin
      force u_reset.u_por_sync.rst_n_out = 1'b1;
      force u_reset.core_rst_n           = 1'b1;
      force u_tap_por_sync.rst_n_out     = 1'b1;
      #0.5;
      release u_reset.u_por_sync.rst_n_out;
      release u_reset.core_rst_n;
      release u_tap_por_sync.rst_n_out;
    end
  end

endmodule

bind sm_top sm_reset_start u_sm_reset_start ();
