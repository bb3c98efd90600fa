// ============================================================================
// sm_te_share.v : in-field port share window
// ============================================================================
module sm_te_share (
    clk,
    rst_n,
    clear,
    share_n,
    share_w,
    take,
    allow
);

  `include "sm_defs.vh"

  localparam SLOTS = SM_TE_SHARE_MAX;
  localparam PTR_W = 4;

  // ==========================================================================
  // Ports
  // ==========================================================================
  // verilog_format: off (port table)
  input  wire                   clk;
  input  wire                   rst_n;
  input  wire                   clear;
  input  wire [SM_TE_N_W-1:0]   share_n;
  input  wire [SM_TE_WIN_W-1:0] share_w;
  input  wire                   take;
  output wire                   allow;
  // verilog_format: on

  genvar index;

  // ==========================================================================
  // Issue times of the last N takes
  // ==========================================================================
  // Each take loads a timer with W-1, which then counts down once a cycle, so
  // the timer is non-zero exactly while the take lies in the last W cycles.
  // The timers form a ring of N entries and te_ptr_q points at the oldest of
  // the last N takes. A new take keeps the share when that one has left the
  // window, because the takes are in time order.
  reg  [SM_TE_WIN_W-1:0] te_timer_q [0:SLOTS-1];
  reg  [PTR_W-1:0]       te_ptr_q;
  reg                    te_last_take_q;

  wire [SM_TE_WIN_W-1:0] te_load     = share_w - 1'b1;
  wire [SM_TE_N_W-1:0]   te_ptr_next = {1'b0, te_ptr_q} + 1'b1;

  generate
    for (index = 0; index < SLOTS; index = index + 1) begin : g_timer
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          te_timer_q[index] <= {SM_TE_WIN_W{1'b0}};
        end else if (clear) begin
          te_timer_q[index] <= {SM_TE_WIN_W{1'b0}};
        end else if (take && (te_ptr_q == index)) begin
          te_timer_q[index] <= te_load;
        end else if (te_timer_q[index] != {SM_TE_WIN_W{1'b0}}) begin
          te_timer_q[index] <= te_timer_q[index] - 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_ptr_q       <= {PTR_W{1'b0}};
      te_last_take_q <= 1'b0;
    end else if (clear) begin
      te_ptr_q       <= {PTR_W{1'b0}};
      te_last_take_q <= 1'b0;
    end else begin
      te_last_take_q <= take;
      if (take) begin
        te_ptr_q <= (te_ptr_next >= share_n) ? {PTR_W{1'b0}} : te_ptr_next[PTR_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Gap to the previous run
  // ==========================================================================
  // The timers restart with every run, because N and W may have changed. The
  // first take of a run therefore waits until the last take of the previous
  // run is W cycles old, so no window ever holds takes of both runs.
  reg  [SM_TE_WIN_W-1:0] te_quiet_q;
  reg                    te_fresh_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_quiet_q <= {SM_TE_WIN_W{1'b1}};
      te_fresh_q <= 1'b0;
    end else begin
      if (take) begin
        te_quiet_q <= {{(SM_TE_WIN_W - 1) {1'b0}}, 1'b1};
      end else if (te_quiet_q != {SM_TE_WIN_W{1'b1}}) begin
        te_quiet_q <= te_quiet_q + 1'b1;
      end
      if (clear) begin
        te_fresh_q <= 1'b1;
      end else if (take) begin
        te_fresh_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Share check
  // ==========================================================================
  // A take in the cycle after a take is never allowed, so a functional access
  // waits at most one extra cycle for the port.
  assign allow = (te_timer_q[te_ptr_q] == {SM_TE_WIN_W{1'b0}}) & ~te_last_take_q
               & (~te_fresh_q | (te_quiet_q >= share_w));

endmodule
