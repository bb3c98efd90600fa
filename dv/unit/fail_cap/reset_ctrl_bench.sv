// ============================================================================
// reset_ctrl_bench.sv : reset sequencer unit testbench
// ============================================================================
`timescale 1ns / 1ps

// The model updates its state with blocking assignments, and the scenarios
// wait for phase offsets taken from a table.
/* verilator lint_off BLKSEQ */
/* verilator lint_off ZERODLY */
module reset_ctrl_bench (
    output bit done,
    output int tests_passed,
    output int tests_failed
);

  localparam real PERIOD = 15.625;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic clk;
  logic por_n;
  logic rst_n;
  logic por_rst_n;
  logic core_rst_n;
  logic core_block;

  sm_tb_clock #(
      .PERIOD    (PERIOD),
      .MAX_CYCLES(1_500_000)
  ) u_clock (
      .clk  (clk),
      .cycle()
  );

  sm_reset_ctrl u_dut (
      .clk       (clk),
      .por_n     (por_n),
      .rst_n     (rst_n),
      .por_rst_n (por_rst_n),
      .core_rst_n(core_rst_n),
      .core_block(core_block)
  );

  // ==========================================================================
  // Error accounting
  // ==========================================================================
  int errors;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) $display("ERROR %0t: %s", $time, msg);
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // A low level seen after the two synchronizer flops owes one full sequence:
  // block, then core reset, then core release on the first high level, then
  // the block drops.
  logic por_meta_m;
  logic por_sync_m;
  logic rst_meta_m;
  logic rst_sync_m;
  logic block_m;
  logic core_m;
  logic entering_m;
  int   edges;
  bit   por_seen;

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      por_meta_m = 1'b0;
      por_sync_m = 1'b0;
      rst_meta_m = 1'b0;
      rst_sync_m = 1'b0;
      block_m    = 1'b1;
      core_m     = 1'b0;
      entering_m = 1'b0;
    end else begin
      edges++;
      if (!por_sync_m) begin
        rst_meta_m = 1'b0;
        rst_sync_m = 1'b0;
        block_m    = 1'b1;
        core_m     = 1'b0;
        entering_m = 1'b0;
      end else begin
        if (!block_m) begin
          if (!rst_sync_m) begin
            block_m    = 1'b1;
            entering_m = 1'b1;
          end
        end else if (entering_m) begin
          core_m     = 1'b0;
          entering_m = 1'b0;
        end else if (!core_m) begin
          if (rst_sync_m) core_m = 1'b1;
        end else begin
          if (rst_sync_m) block_m = 1'b0;
          else core_m = 1'b0;
        end
        rst_sync_m = rst_meta_m;
        rst_meta_m = rst_n;
      end
      por_sync_m = por_meta_m;
      por_meta_m = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (por_seen) begin
      if (por_rst_n !== por_sync_m) fail($sformatf("por_rst_n %b, model %b", por_rst_n, por_sync_m));
      if (core_rst_n !== core_m) fail($sformatf("core_rst_n %b, model %b", core_rst_n, core_m));
      if (core_block !== block_m) fail($sformatf("core_block %b, model %b", core_block, block_m));
    end
  end

  // ==========================================================================
  // Outputs move on clock edges, apart from the power-on assertion
  // ==========================================================================
  realtime last_edge;

  always @(posedge clk) last_edge = $realtime;

  always @(core_rst_n or core_block or por_rst_n) begin
    if (por_seen && por_n && $realtime != last_edge)
      fail("reset output changed between clock edges");
    if (por_n === 1'b0 && (core_rst_n !== 1'b0 || core_block !== 1'b1 || por_rst_n !== 1'b0)) begin
      #0.01;
      if (core_rst_n !== 1'b0 || core_block !== 1'b1 || por_rst_n !== 1'b0)
        fail("por_n did not reset at once");
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic finish_test(input string name, input int errors_before);
    if (errors == errors_before) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  // edges from now until the output reaches value, or -1
  localparam int WATCH_CORE  = 0;
  localparam int WATCH_BLOCK = 1;

  task automatic edges_until(input int which, input logic value, input int limit,
                             output int count);
    int start;
    start = edges;
    count = -1;
    repeat (limit) begin
      @(posedge clk);
      #0.01;
      if (((which == WATCH_CORE) ? core_rst_n : core_block) === value) begin
        count = edges - start;
        break;
      end
    end
  endtask

  task automatic settle();
    repeat (10) @(posedge clk);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  real phases[5] = '{0.5, 3.0, 7.8, 12.0, 15.0};

  initial begin
    int e0;
    int count;

    done         = 1'b0;
    errors       = 0;
    tests_passed = 0;
    tests_failed = 0;
    edges        = 0;
    por_seen     = 1'b0;
    last_edge    = 0;
    rst_n        = 1'b1;
    por_n        = 1'b1;

    // power-on reset alone, after a few edges from an unknown state
    e0 = errors;
    repeat (3) @(posedge clk);
    #(PERIOD * 0.4);
    por_n    = 1'b0;
    por_seen = 1'b1;
    #0.01;
    if (por_rst_n !== 1'b0 || core_rst_n !== 1'b0 || core_block !== 1'b1)
      fail("por_n assertion not asynchronous");
    repeat (3) @(posedge clk);
    #(PERIOD * 0.3);
    por_n = 1'b1;
    edges_until(WATCH_CORE, 1'b1, 20, count);
    if (count != 5) fail($sformatf("core released %0d edges after por_n, expected 5", count));
    edges_until(WATCH_BLOCK, 1'b0, 20, count);
    if (count != 1) fail($sformatf("block dropped %0d edges after core release", count));
    settle();
    finish_test("por_release", e0);

    // rst_n at several phases of the clock
    foreach (phases[k]) begin
      e0 = errors;
      @(posedge clk);
      #(phases[k]);
      rst_n = 1'b0;
      edges_until(WATCH_BLOCK, 1'b1, 20, count);
      if (count != 3) fail($sformatf("block rose %0d edges after rst_n fell, expected 3", count));
      edges_until(WATCH_CORE, 1'b0, 20, count);
      if (count != 1) fail($sformatf("core reset %0d edges after block, expected 1", count));
      repeat (4) @(posedge clk);
      #(phases[k]);
      rst_n = 1'b1;
      edges_until(WATCH_CORE, 1'b1, 20, count);
      if (count != 3) fail($sformatf("core released %0d edges after rst_n rose, expected 3", count));
      edges_until(WATCH_BLOCK, 1'b0, 20, count);
      if (count != 1) fail($sformatf("block dropped %0d edges after release", count));
      settle();
      finish_test($sformatf("rst_phase_%0d", k), e0);
    end

    // a low level caught by one edge runs the whole sequence
    e0 = errors;
    @(posedge clk);
    #(PERIOD * 0.5);
    rst_n = 1'b0;
    @(posedge clk);
    #(PERIOD * 0.5);
    rst_n = 1'b1;
    edges_until(WATCH_CORE, 1'b0, 20, count);
    if (count < 0) fail("one-cycle rst_n pulse gave no core reset");
    settle();
    finish_test("rst_short_pulse", e0);

    // a pulse between two edges is never seen
    e0 = errors;
    @(posedge clk);
    #(PERIOD * 0.2);
    rst_n = 1'b0;
    #(PERIOD * 0.5);
    rst_n = 1'b1;
    repeat (8) begin
      @(posedge clk);
      #0.01;
      if (core_block !== 1'b0) fail("glitch between edges reached the block");
    end
    finish_test("rst_glitch", e0);

    // rst_n low again during the release
    e0 = errors;
    @(posedge clk);
    #(PERIOD * 0.3);
    rst_n = 1'b0;
    repeat (6) @(posedge clk);
    #(PERIOD * 0.3);
    rst_n = 1'b1;
    @(posedge clk);
    #(PERIOD * 0.3);
    rst_n = 1'b0;
    repeat (6) @(posedge clk);
    #(PERIOD * 0.3);
    rst_n = 1'b1;
    settle();
    if (core_rst_n !== 1'b1 || core_block !== 1'b0) fail("not running after release");
    finish_test("rst_reassert", e0);

    // power-on reset in the middle of a core reset
    e0 = errors;
    @(posedge clk);
    #(PERIOD * 0.6);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #(PERIOD * 0.1);
    por_n = 1'b0;
    repeat (3) @(posedge clk);
    #(PERIOD * 0.7);
    por_n = 1'b1;
    repeat (6) @(posedge clk);
    if (core_rst_n !== 1'b0) fail("core released while rst_n low");
    #(PERIOD * 0.2);
    rst_n = 1'b1;
    settle();
    if (core_rst_n !== 1'b1 || core_block !== 1'b0) fail("not running after both resets");
    finish_test("por_during_rst", e0);

    done = 1'b1;
  end

endmodule
/* verilator lint_on ZERODLY */
/* verilator lint_on BLKSEQ */
