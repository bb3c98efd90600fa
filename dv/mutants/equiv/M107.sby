# ============================================================================
# M107.sby : TAP flag-seen register reset value
# ============================================================================
# tap_flag_seen_q holds its reset value only until the first tck edge after
# the TAP-side reset. Until then the flag synchronizer, on the same reset,
# holds the core-reset flag at 1, and the flag sets CORE_RESET whatever the
# STATUS clear does. The miter below starts both copies from a reset of
# every domain and compares every output in every later step, with both
# clocks and the three resets free.

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -sv -I gold/rtl/include gold/rtl/sm_tap_cdc.v
rename sm_tap_cdc sm_tap_cdc_gold
read_verilog -sv -I gate/rtl/include gate/rtl/sm_tap_cdc.v
rename sm_tap_cdc sm_tap_cdc_gate
read_verilog -sv -I gold/rtl/include gold/rtl/sm_sync.v
read_verilog -sv -formal -I gold/rtl/include miter.sv
prep -top cdc_miter
check -assert

[files]
gold
gate

[file miter.sv]
module cdc_miter (
    tck, tck_rst_n, post, post_write, post_addr, post_wdata, status_capture, clk, por_rst_n,
    core_rst_n, tap_rsp_valid, tap_rsp_rdata, tap_rsp_err
);
`include "sm_defs.vh"
  localparam W = 5 + 2 + 32 + 32 + SM_PADDR_W;

  input wire                  tck;
  input wire                  tck_rst_n;
  input wire                  post;
  input wire                  post_write;
  input wire [SM_PADDR_W-1:0] post_addr;
  input wire [31:0]           post_wdata;
  input wire                  status_capture;
  input wire                  clk;
  input wire                  por_rst_n;
  input wire                  core_rst_n;
  input wire                  tap_rsp_valid;
  input wire [31:0]           tap_rsp_rdata;
  input wire                  tap_rsp_err;

  wire [W-1:0] gold;
  wire [W-1:0] gate;

  sm_tap_cdc_gold u_gold (
      .tck(tck), .tck_rst_n(tck_rst_n), .post(post), .post_write(post_write),
      .post_addr(post_addr), .post_wdata(post_wdata), .status_capture(status_capture),
      .acc_done(gold[0]), .acc_status(gold[5+:2]), .acc_rdata(gold[7+:32]),
      .pending(gold[1]), .core_reset(gold[2]), .clk(clk), .por_rst_n(por_rst_n),
      .core_rst_n(core_rst_n), .tap_valid(gold[3]), .tap_write(gold[4]),
      .tap_addr(gold[71+:SM_PADDR_W]), .tap_wdata(gold[39+:32]),
      .tap_rsp_valid(tap_rsp_valid), .tap_rsp_rdata(tap_rsp_rdata),
      .tap_rsp_err(tap_rsp_err));

  sm_tap_cdc_gate u_gate (
      .tck(tck), .tck_rst_n(tck_rst_n), .post(post), .post_write(post_write),
      .post_addr(post_addr), .post_wdata(post_wdata), .status_capture(status_capture),
      .acc_done(gate[0]), .acc_status(gate[5+:2]), .acc_rdata(gate[7+:32]),
      .pending(gate[1]), .core_reset(gate[2]), .clk(clk), .por_rst_n(por_rst_n),
      .core_rst_n(core_rst_n), .tap_valid(gate[3]), .tap_write(gate[4]),
      .tap_addr(gate[71+:SM_PADDR_W]), .tap_wdata(gate[39+:32]),
      .tap_rsp_valid(tap_rsp_valid), .tap_rsp_rdata(tap_rsp_rdata),
      .tap_rsp_err(tap_rsp_err));

  // every reset in the first step, then any inputs
  reg started = 1'b0;
  always @($global_clock) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!tck_rst_n && !por_rst_n && !core_rst_n);
    if (started) assert (gold == gate);
  end
endmodule
