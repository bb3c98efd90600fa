# ============================================================================
# M106.sby : TAP live flag first stage reset value
# ============================================================================
# tap_live_meta_q can differ from the design only from a power-on reset to
# the first rising tck edge after it. The flag it feeds gates only a post
# and a STATUS clear, and the controller needs several more edges from
# Test-Logic-Reset to reach Update-DR or Capture-DR, so the fault never
# reaches a port. A reset value is compared only from a reset, so the miter
# below starts both copies from a power-on reset and compares every output
# in every later step, with tck, trst_n and por_n free.

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -sv -I gold/rtl/include gold/rtl/sm_tap.v
rename sm_tap sm_tap_gold
read_verilog -sv -I gate/rtl/include gate/rtl/sm_tap.v
rename sm_tap sm_tap_gate
read_verilog -sv -formal -I gold/rtl/include miter.sv
prep -top tap_miter
check -assert

[files]
gold
gate

[file miter.sv]
module tap_miter (
    tck, trst_n, por_n, tms, tdi, acc_done, acc_status, acc_rdata, pending, core_reset
);
`include "sm_defs.vh"
  localparam W = 4 + SM_PADDR_W + 32 + 1;

  input wire        tck;
  input wire        trst_n;
  input wire        por_n;
  input wire        tms;
  input wire        tdi;
  input wire        acc_done;
  input wire [1:0]  acc_status;
  input wire [31:0] acc_rdata;
  input wire        pending;
  input wire        core_reset;

  wire [W-1:0] gold;
  wire [W-1:0] gate;

  sm_tap_gold u_gold (
      .tck(tck), .trst_n(trst_n), .por_n(por_n), .tms(tms), .tdi(tdi),
      .tdo(gold[0]), .tdo_en(gold[1]), .post(gold[2]), .post_write(gold[3]),
      .post_addr(gold[4+:SM_PADDR_W]), .post_wdata(gold[4+SM_PADDR_W+:32]),
      .status_capture(gold[W-1]), .acc_done(acc_done), .acc_status(acc_status),
      .acc_rdata(acc_rdata), .pending(pending), .core_reset(core_reset));

  sm_tap_gate u_gate (
      .tck(tck), .trst_n(trst_n), .por_n(por_n), .tms(tms), .tdi(tdi),
      .tdo(gate[0]), .tdo_en(gate[1]), .post(gate[2]), .post_write(gate[3]),
      .post_addr(gate[4+:SM_PADDR_W]), .post_wdata(gate[4+SM_PADDR_W+:32]),
      .status_capture(gate[W-1]), .acc_done(acc_done), .acc_status(acc_status),
      .acc_rdata(acc_rdata), .pending(pending), .core_reset(core_reset));

  // power-on reset in the first step, then any inputs
  reg started = 1'b0;
  always @($global_clock) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!por_n);
    if (started) assert (gold == gate);
  end
endmodule
