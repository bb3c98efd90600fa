// ============================================================================
// sm_reset_ctrl.v : power-on and core reset sequencer
// ============================================================================
module sm_reset_ctrl (
    clk,
    por_n,
    rst_n,
    por_rst_n,
    core_rst_n,
    core_block
);

  // verilog_format: off (ports and state encoding)
  input  wire clk;
  input  wire por_n;
  input  wire rst_n;
  output wire por_rst_n;
  output wire core_rst_n;
  output wire core_block;

  // --------------------------------------------------------------------------
  // Sequencer states {release, block, core_rst_n}
  // --------------------------------------------------------------------------
  // Both outputs are state bits, so the core reset never glitches. Entry and
  // release need separate states because both show block=1, core_rst_n=1.
  localparam [2:0] ST_RUN   = 3'b001;
  localparam [2:0] ST_ENTER = 3'b011;
  localparam [2:0] ST_RESET = 3'b010;
  localparam [2:0] ST_LEAVE = 3'b111;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Synchronizers
  // --------------------------------------------------------------------------
  wire rst_sync_n;

  sm_reset_sync u_por_sync (
      .clk      (clk),
      .arst_n   (por_n),
      .rst_n_out(por_rst_n)
  );

  sm_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_rst_sync (
      .clk  (clk),
      .rst_n(por_rst_n),
      .d    (rst_n),
      .q    (rst_sync_n)
  );

  // --------------------------------------------------------------------------
  // Block and core reset ordering
  // --------------------------------------------------------------------------
  // Every low level seen after the synchronizer runs the full sequence, so a
  // short pulse never leaves the macros blocked without a core reset.
  // The core reset drives asynchronous resets and the block is data to the
  // collars, so each bit has a flop of its own.
  reg        rst_leave_q;
  reg        rst_block_q;
  reg        rst_core_q;
  wire [2:0] rst_state_q = {rst_leave_q, rst_block_q, rst_core_q};
  reg  [2:0] rst_state_d;

  always @(*) begin
    case (rst_state_q)
      ST_RUN:   rst_state_d = rst_sync_n ? ST_RUN : ST_ENTER;
      ST_ENTER: rst_state_d = ST_RESET;
      ST_RESET: rst_state_d = rst_sync_n ? ST_LEAVE : ST_RESET;
      ST_LEAVE: rst_state_d = rst_sync_n ? ST_RUN : ST_RESET;
      default:  rst_state_d = ST_RESET;
    endcase
  end

  always @(posedge clk or negedge por_rst_n) begin
    if (!por_rst_n) begin
      {rst_leave_q, rst_block_q, rst_core_q} <= ST_RESET;
    end else begin
      {rst_leave_q, rst_block_q, rst_core_q} <= rst_state_d;
    end
  end

  assign core_block = rst_block_q;
  assign core_rst_n = rst_core_q;

endmodule
