// ============================================================================
// sm_tb_clock.sv : unit bench clock, cycle count and watchdog
// ============================================================================
`timescale 1ns / 1ps

module sm_tb_clock #(
    parameter real    PERIOD     = 10.0,
    parameter longint MAX_CYCLES = 1_000_000
) (
    output logic   clk,
    output longint cycle
);

  // ==========================================================================
  // Clock and cycle count
  // ==========================================================================
  initial clk = 1'b0;
  always #(PERIOD / 2.0) clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Reset pulse
  // ==========================================================================
  // The line is driven between falling edges, away from the flops' edge.
  task automatic pulse_low(ref logic line, input int cycles);
    line = 1'b0;
    repeat (cycles) @(negedge clk);
    line = 1'b1;
  endtask

  // ==========================================================================
  // Cycle watchdog
  // ==========================================================================
  // +MAX_CYCLES=N overrides the limit
  longint limit;

  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = MAX_CYCLES;
    wait (cycle >= limit);
    $display("FAIL cycle watchdog: still running after %0d cycles", limit);
    $fatal(1, "cycle watchdog expired");
  end

endmodule
