// ============================================================================
// sm_rom_regs_chk.sv : ROM window lock, refusal and verdict checks
// ============================================================================
module sm_rom_regs_chk #(
    parameter int R = 3
) (
    input logic          clk,
    input logic          rst_n,
    input logic          reg_valid,
    input logic          reg_write,
    input logic [  11:0] reg_addr,
    input logic [   3:0] reg_strb,
    input logic          reg_rvalid,
    input logic          reg_err,
    input logic          wr_ok,
    input logic          busy,
    input logic          te_busy,
    input logic          start,
    input logic          te_start,
    input logic [R-1:0]  seq_sig_cmp,
    input logic [R-1:0]  te_sig_cmp,
    input logic [R-1:0]  sig_done,
    input logic [   3:0] done_all,
    input logic [   3:0] fail_all,
    input logic [   3:0] te_fail_all,
    input logic [   3:0] te_qtimed_all,
    input logic [   3:0] te_slots_all,
    input logic          rom_fail,
    input logic          te_alarm
);

  localparam logic [11:0] TE_SLOTS = 12'h510;
  localparam logic [11:0] CFG = 12'h530;
  localparam logic [11:0] EXP = 12'h540;

  logic [11:0] word;
  logic        lanes;
  logic        setting;
  logic        absent;
  logic        mapped;
  logic        writable;
  logic [3:0]  built;

  assign word    = {reg_addr[11:2], 2'b00};
  assign lanes   = reg_strb != 4'd0;
  assign setting = word[11:4] == CFG[11:4] || word[11:4] == EXP[11:4];
  assign absent  = int'(word[3:2]) >= R;
  assign mapped  = word >= 12'h500 && word < 12'h570 && word != 12'h51C;
  assign writable = word == TE_SLOTS || (setting && !absent);
  assign built   = 4'((5'd1 << R) - 5'd1);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Locks and refusals
  // ==========================================================================
  a_setting_lock : assert property (wr_ok && setting |-> !busy && !te_busy);

  a_te_slots_lock : assert property (wr_ok && word == TE_SLOTS |-> !te_busy);

  a_write_only_writable : assert property (wr_ok |-> writable);

  // read-only, absent or unmapped: every write with lanes is refused
  a_refuse_write :
  assert property (reg_valid && reg_write && lanes && !writable |=> reg_rvalid && reg_err);

  a_refuse_locked :
  assert property (reg_valid && reg_write && lanes && setting && (busy || te_busy) |=> reg_err);

  a_refuse_unmapped : assert property (reg_valid && !reg_write && !mapped |=> reg_err);

  a_read_mapped : assert property (reg_valid && !reg_write && mapped |=> reg_rvalid && !reg_err);

  a_te_slots_write_taken :
  assert property (reg_valid && reg_write && lanes && word == TE_SLOTS && !te_busy |=> !reg_err);

  // ==========================================================================
  // Verdicts
  // ==========================================================================
  a_engines_apart : assert property ((seq_sig_cmp & te_sig_cmp) == '0);

  a_done_after_cmp : assert property ((sig_done & ~$past(seq_sig_cmp | te_sig_cmp)) == '0);

  a_absent_clear :
  assert property (((done_all | fail_all | te_fail_all | te_qtimed_all | te_slots_all) & ~built) ==
                   4'd0);

  a_fail_with_done : assert property ((fail_all & ~done_all) == 4'd0);

  // a done bit rises only two cycles after a key-on sig_cmp of its ROM
  a_done_by_compare :
  assert property (((done_all & ~$past(done_all)) & ~4'($past(sig_done & $past(seq_sig_cmp)))) == 0);

  a_start_clears :
  assert property (start |=> ((done_all | fail_all) & ~4'($past(sig_done))) == 4'd0);

  a_te_start_clears : assert property (te_start |=> (te_fail_all & ~4'($past(sig_done))) == 4'd0);

  a_outputs : assert property (rom_fail == (fail_all != 0) && te_alarm == (te_fail_all != 0));

  c_key_fail : cover property ($rose(rom_fail));
  c_te_fail : cover property ($rose(te_alarm));
  c_locked_write : cover property (reg_valid && reg_write && lanes && setting && busy);

endmodule

bind sm_rom_regs sm_rom_regs_chk #(
    .R(R)
) u_sm_rom_regs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .reg_valid    (reg_valid),
    .reg_write    (reg_write),
    .reg_addr     (reg_addr),
    .reg_strb     (reg_strb),
    .reg_rvalid   (reg_rvalid),
    .reg_err      (reg_err),
    .wr_ok        (rr_wr_ok),
    .busy         (busy),
    .te_busy      (te_busy),
    .start        (start),
    .te_start     (te_start),
    .seq_sig_cmp  (seq_sig_cmp),
    .te_sig_cmp   (te_sig_cmp),
    .sig_done     (sig_done),
    .done_all     (rr_done_all),
    .fail_all     (rr_fail_all),
    .te_fail_all  (rr_te_fail_all),
    .te_qtimed_all(rr_te_qtimed_all),
    .te_slots_all (rr_te_slots_all),
    .rom_fail     (rom_fail),
    .te_alarm     (te_alarm)
);
