// ============================================================================
// sm_tap_cdc.v : TAP access crossing into the core clock
// ============================================================================
module sm_tap_cdc (
    tck,
    tck_rst_n,
    post,
    post_write,
    post_addr,
    post_wdata,
    status_capture,
    acc_done,
    acc_status,
    acc_rdata,
    pending,
    core_reset,
    clk,
    por_rst_n,
    core_rst_n,
    tap_valid,
    tap_write,
    tap_addr,
    tap_wdata,
    tap_rsp_valid,
    tap_rsp_rdata,
    tap_rsp_err
);

  `include "sm_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  // TAP side
  input wire tck;
  input wire tck_rst_n;
  input wire post;
  input wire post_write;
  input wire [SM_PADDR_W-1:0] post_addr;
  input wire [31:0] post_wdata;
  input wire status_capture;
  output wire acc_done;
  output wire [1:0] acc_status;
  output wire [31:0] acc_rdata;
  output wire pending;
  output wire core_reset;

  // core side
  input wire clk;
  input wire por_rst_n;
  input wire core_rst_n;
  output wire tap_valid;
  output wire tap_write;
  output wire [SM_PADDR_W-1:0] tap_addr;
  output wire [31:0] tap_wdata;
  input wire tap_rsp_valid;
  input wire [31:0] tap_rsp_rdata;
  input wire tap_rsp_err;

  // ==========================================================================
  // Synchronizers
  // ==========================================================================
  // The request and the reset flag's acknowledgement cross into clk, and the
  // access acknowledgement and the reset flag cross into tck. Every one is a
  // level that moves only after the other side has answered the last change.
  reg  tap_req_q;
  reg  tap_ack_q;
  reg  tap_flag_q;
  wire tap_req_sync;
  wire tap_ack_sync;
  wire tap_flag_sync;
  wire tap_flag_ack_sync;

  sm_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(por_rst_n),
      .d    (tap_req_q),
      .q    (tap_req_sync)
  );

  sm_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_flag_ack_sync (
      .clk  (clk),
      .rst_n(por_rst_n),
      .d    (tap_flag_sync),
      .q    (tap_flag_ack_sync)
  );

  sm_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk  (tck),
      .rst_n(tck_rst_n),
      .d    (tap_ack_q),
      .q    (tap_ack_sync)
  );

  sm_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_flag_sync (
      .clk  (tck),
      .rst_n(tck_rst_n),
      .d    (tap_flag_q),
      .q    (tap_flag_sync)
  );

  // ==========================================================================
  // TAP side: post, result and core-reset flag
  // ==========================================================================
  // This state is cleared by por_n only, so trst_n leaves an access in flight
  // and its held address and data alone.
  reg         tap_write_q;
  reg  [SM_PADDR_W-1:0] tap_addr_q;
  reg  [31:0] tap_wdata_q;
  reg  [1:0]  tap_status_q;
  reg  [31:0] tap_rdata_q;
  reg         tap_core_reset_q;
  reg         tap_flag_seen_q;

  wire        tap_busy = tap_req_q | tap_ack_sync;
  wire        tap_refuse_reset = post & (tap_core_reset_q | tap_flag_sync);
  wire        tap_refuse_busy = post & ~tap_refuse_reset & tap_busy;
  wire        tap_accept = post & ~tap_refuse_reset & ~tap_busy;
  wire        tap_answer = tap_req_q & tap_ack_sync;
  wire        tap_abandon = tap_req_q & ~tap_ack_sync & tap_flag_sync;

  // The clear comes one edge after the STATUS capture, so a flag seen at
  // the capture edge must still win over it.
  wire        tap_status_clear = status_capture & ~tap_flag_seen_q;

  wire [31:0] tap_core_rdata;
  wire        tap_core_err;

  always @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      tap_req_q        <= 1'b0;
      tap_write_q      <= 1'b0;
      tap_addr_q       <= {SM_PADDR_W{1'b0}};
      tap_wdata_q      <= 32'd0;
      tap_status_q     <= SM_TAP_OK;
      tap_rdata_q      <= 32'd0;
      tap_core_reset_q <= 1'b1;
      tap_flag_seen_q  <= 1'b1;
    end else begin
      tap_flag_seen_q  <= tap_flag_sync;
      tap_core_reset_q <= tap_flag_sync | (tap_core_reset_q & ~tap_status_clear);

      if (tap_accept) begin
        tap_req_q   <= 1'b1;
        tap_write_q <= post_write;
        tap_addr_q  <= post_addr;
        tap_wdata_q <= post_wdata;
      end else if (tap_answer | tap_abandon) begin
        tap_req_q <= 1'b0;
      end

      // A refused post names itself in the status even when the earlier
      // access answers in the same cycle, so software learns of the refusal.
      if (tap_answer) begin
        tap_rdata_q <= tap_write_q ? 32'd0 : tap_core_rdata;
      end else if (tap_abandon) begin
        tap_rdata_q <= 32'd0;
      end

      if (tap_refuse_reset | tap_abandon) begin
        tap_status_q <= SM_TAP_RESET;
      end else if (tap_refuse_busy) begin
        tap_status_q <= SM_TAP_BUSY;
      end else if (tap_answer) begin
        tap_status_q <= tap_core_err ? SM_TAP_ERROR : SM_TAP_OK;
      end
    end
  end

  assign acc_done   = ~tap_busy;
  assign acc_status = tap_status_q;
  assign acc_rdata  = tap_rdata_q;
  assign pending    = tap_busy;
  assign core_reset = tap_core_reset_q;

  // ==========================================================================
  // Core side: core-reset flag
  // ==========================================================================
  // The flag is on por_n, rises with the core reset and falls once the TAP
  // has seen it and the core has left reset. A reset that starts while the
  // last acknowledgement is still high is kept and raised after it falls.
  // Requests wait while the flag or a kept reset is up.
  reg  tap_event_q;
  wire tap_in_reset = ~core_rst_n;
  wire tap_flag_fall = tap_flag_q & tap_flag_ack_sync & ~tap_in_reset;
  wire tap_flag_rise = ~tap_flag_q & (tap_in_reset | tap_event_q) & ~tap_flag_ack_sync;

  always @(posedge clk or negedge por_rst_n) begin
    if (!por_rst_n) begin
      tap_flag_q  <= 1'b1;
      tap_event_q <= 1'b0;
    end else begin
      if (tap_flag_rise) tap_flag_q <= 1'b1;
      else if (tap_flag_fall) tap_flag_q <= 1'b0;

      tap_event_q <= ~tap_flag_q & ~tap_flag_rise & (tap_in_reset | tap_event_q);
    end
  end

  // ==========================================================================
  // Core side: request, access and acknowledgement
  // ==========================================================================
  // A request is taken only after its level has been seen low since the core
  // reset and since the flag last fell, so no access runs twice and none
  // runs after a reset that the TAP reports.
  reg         tap_armed_q;
  reg         tap_issue_q;
  reg  [31:0] tap_rsp_rdata_q;
  reg         tap_rsp_err_q;

  wire        tap_blocked = tap_flag_q | tap_event_q;
  wire        tap_take = tap_armed_q & tap_req_sync & ~tap_ack_q & ~tap_issue_q & ~tap_blocked;
  wire        tap_done = tap_issue_q & tap_rsp_valid;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tap_armed_q <= 1'b0;
      tap_issue_q <= 1'b0;
      tap_ack_q   <= 1'b0;
    end else begin
      if (tap_flag_fall) tap_armed_q <= 1'b0;
      else if (!tap_req_sync) tap_armed_q <= 1'b1;

      if (tap_take) tap_issue_q <= 1'b1;
      else if (tap_done) tap_issue_q <= 1'b0;

      if (tap_done) tap_ack_q <= 1'b1;
      else if (!tap_req_sync) tap_ack_q <= 1'b0;
    end
  end

  // The answer has no reset, so a reset in either domain never changes it
  // while the TAP side may be sampling it. It is read only while the
  // acknowledgement is high, by which time it has been loaded.
  always @(posedge clk) begin
    if (tap_done) begin
      tap_rsp_rdata_q <= tap_rsp_rdata;
      tap_rsp_err_q   <= tap_rsp_err;
    end
  end

  assign tap_core_rdata = tap_rsp_rdata_q;
  assign tap_core_err   = tap_rsp_err_q;

  // held stable by the TAP side from before the request rises until it falls
  assign tap_valid = tap_issue_q;
  assign tap_write = tap_write_q;
  assign tap_addr  = tap_addr_q;
  assign tap_wdata = tap_wdata_q;

endmodule
