# ============================================================================
# M087.sby : test-mode slot register reset value
# ============================================================================
# sch_tm_slot_q reaches a port or a next state only while a test-mode request
# is raised, acknowledged or blocked, and the request is raised only in the
# cycle that loads the register. From any state the partitions of eqy cannot
# see that, because a slot register that names no candidate hides the
# test-mode registers from every port. The miter below starts both copies
# from a reset and compares every output in every later cycle.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -I gold/rtl/include gold/rtl/sm_sched_slot.v
rename sm_sched_slot sm_sched_slot_gold
read_verilog -sv -I gate/rtl/include gate/rtl/sm_sched_slot.v
rename sm_sched_slot sm_sched_slot_gate
read_verilog -sv -formal -I gold/rtl/include miter.sv
prep -top slot_miter

[files]
gold
gate

[file miter.sv]
module slot_miter (
    clk, rst_n, hold_limit, qtimeout, slot_weight, testmode_en, testmode_slot, march_idle,
    quiesce_ack, te_busy, te_sess_req, te_sess_slot, te_sess_done, te_word_idle, tok_granted
);
`include "sm_defs.vh"
  localparam C = SM_CANDS;
  localparam W = 5 + SM_TOK_W + 5 * C;

  input wire                     clk;
  input wire                     rst_n;
  input wire [23:0]              hold_limit;
  input wire [15:0]              qtimeout;
  input wire [C*SM_WEIGHT_W-1:0] slot_weight;
  input wire                     testmode_en;
  input wire [SM_CAND_W-1:0]     testmode_slot;
  input wire                     march_idle;
  input wire [C-1:0]             quiesce_ack;
  input wire                     te_busy;
  input wire                     te_sess_req;
  input wire [SM_CAND_W-1:0]     te_sess_slot;
  input wire                     te_sess_done;
  input wire                     te_word_idle;
  input wire                     tok_granted;

  wire [W-1:0] gold;
  wire [W-1:0] gate;

  sm_sched_slot_gold u_gold (
      .clk(clk), .rst_n(rst_n), .hold_limit(hold_limit), .qtimeout(qtimeout),
      .slot_weight(slot_weight), .testmode_en(testmode_en), .testmode_slot(testmode_slot),
      .march_idle(march_idle), .quiesce_ack(quiesce_ack), .te_busy(te_busy),
      .te_sess_req(te_sess_req), .te_sess_slot(te_sess_slot), .te_sess_done(te_sess_done),
      .te_word_idle(te_word_idle), .tok_granted(tok_granted),
      .te_tok_active(gold[0]), .te_tok_want(gold[1]), .te_grant(gold[2]), .te_qtimed(gold[3]),
      .te_hold(gold[4]), .te_tok_count(gold[5+:SM_TOK_W]),
      .quiesce_req(gold[5+SM_TOK_W+:C]), .quiesce_mode(gold[5+SM_TOK_W+C+:C]),
      .slot_test(gold[5+SM_TOK_W+2*C+:C]), .slot_transparent(gold[5+SM_TOK_W+3*C+:C]),
      .tm_qtimed(gold[5+SM_TOK_W+4*C+:C]));

  sm_sched_slot_gate u_gate (
      .clk(clk), .rst_n(rst_n), .hold_limit(hold_limit), .qtimeout(qtimeout),
      .slot_weight(slot_weight), .testmode_en(testmode_en), .testmode_slot(testmode_slot),
      .march_idle(march_idle), .quiesce_ack(quiesce_ack), .te_busy(te_busy),
      .te_sess_req(te_sess_req), .te_sess_slot(te_sess_slot), .te_sess_done(te_sess_done),
      .te_word_idle(te_word_idle), .tok_granted(tok_granted),
      .te_tok_active(gate[0]), .te_tok_want(gate[1]), .te_grant(gate[2]), .te_qtimed(gate[3]),
      .te_hold(gate[4]), .te_tok_count(gate[5+:SM_TOK_W]),
      .quiesce_req(gate[5+SM_TOK_W+:C]), .quiesce_mode(gate[5+SM_TOK_W+C+:C]),
      .slot_test(gate[5+SM_TOK_W+2*C+:C]), .slot_transparent(gate[5+SM_TOK_W+3*C+:C]),
      .tm_qtimed(gate[5+SM_TOK_W+4*C+:C]));

  // reset in the first cycle, then any inputs
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    if (started) assert (gold == gate);
  end
endmodule
