// ============================================================================
// sm_regfile_chk.sv : register file command and interrupt checks
// ============================================================================
module sm_regfile_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       reg_valid,
    input logic       reg_write,
    input logic       reg_rvalid,
    input logic       reg_err,
    input logic       cmd_start,
    input logic       cmd_abort,
    input logic       cmd_resume,
    input logic       busy,
    input logic       fc_stopped,
    input logic       fifo_pop,
    input logic [6:0] fc_fifo_level,
    input logic [8:0] int_st_q,
    input logic [8:0] int_en_q,
    input logic       unit_busy,
    input logic       rep_event,
    input logic       te_done_event,
    input logic       te_fail_event,
    input logic       ecc_event,
    input logic       enc_path,
    input logic       bira_en,
    input logic [4:0] bgsel,
    input logic       irq,
    input logic       run_done,
    input logic       run_pass,
    input logic       ram_any,
    input logic       rom_any,
    input logic       rom_fail,
    input logic       unsched_any,
    input logic       qtimed_any,
    input logic [31:0] tm_value,
    input logic [ 4:0] tm_cand,
    input logic [ 4:0] slots,
    input logic [ 4:0] roms
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Commands
  // ==========================================================================
  a_start_when_idle : assert property (cmd_start |-> $past(!busy));

  a_start_once : assert property (cmd_start |=> !cmd_start);

  a_start_sets_busy : assert property (cmd_start |-> busy);

  a_start_units_idle : assert property (cmd_start |-> $past(!unit_busy));

  a_abort_when_busy : assert property (cmd_abort |-> $past(busy));

  a_resume_when_stopped : assert property (cmd_resume |-> $past(fc_stopped));

  a_cmd_after_write : assert property (cmd_start || cmd_abort || cmd_resume |-> $past(reg_valid && reg_write));

  a_cmd_not_refused : assert property (cmd_start || cmd_abort || cmd_resume |-> !reg_err);

  // an encoder-path run never feeds the analyzers and always walks
  a_start_enc_path :
  assert property (cmd_start |-> $past(!ram_any || !enc_path || (!bira_en && bgsel[4])));

  // a run tests some memory, and the pattern rules hold when it has RAM slots
  a_start_some_memory : assert property (cmd_start |-> $past(ram_any || rom_any));

  a_start_background : assert property (cmd_start |-> $past(!ram_any || bgsel != 0));

  a_enc_path_locked : assert property (busy && $past(busy) |-> $stable(enc_path));

  // ==========================================================================
  // FIFO window and outputs
  // ==========================================================================
  a_pop_on_read : assert property (fifo_pop |-> reg_valid && !reg_write && fc_fifo_level != 0);

  a_irq : assert property (irq == ((int_st_q & int_en_q) != 0));

  a_unit_events : assert property ({ecc_event, te_fail_event, te_done_event, rep_event} != 0 |=>
                                   ({int_st_q[8:5]} & $past({ecc_event, te_fail_event, te_done_event, rep_event})) ==
                                   $past({ecc_event, te_fail_event, te_done_event, rep_event}));

  c_start_enc_path : cover property (cmd_start && enc_path);

  a_pass_with_done : assert property (run_pass |-> run_done);

  a_pass_rom : assert property (run_pass |-> !rom_fail && !unsched_any && !qtimed_any);

  // ==========================================================================
  // TESTMODE candidate index
  // ==========================================================================
  // A built ROM follows the RAM slots, and what is not built matches no
  // candidate.
  a_tm_rom :
  assert property (tm_value[4] |->
                   tm_cand == ((5'(tm_value[1:0]) < roms) ? slots + 5'(tm_value[1:0]) : 5'd31));

  a_tm_ram :
  assert property (!tm_value[4] |-> tm_cand == ((5'(tm_value[3:0]) < slots) ? 5'(tm_value[3:0]) : 5'd31));

  a_tm_no_absent_rom : assert property (tm_value[8] && tm_value[4] |-> 5'(tm_value[1:0]) < roms);

  c_start_rom_only : cover property (cmd_start && $past(!ram_any));

  a_err_with_rsp : assert property (reg_err |-> reg_rvalid);

endmodule

bind sm_regfile sm_regfile_chk u_sm_regfile_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .reg_valid    (reg_valid),
    .reg_write    (reg_write),
    .reg_rvalid   (reg_rvalid),
    .reg_err      (reg_err),
    .cmd_start    (cmd_start),
    .cmd_abort    (cmd_abort),
    .cmd_resume   (cmd_resume),
    .busy         (rf_busy),
    .fc_stopped   (fc_stopped),
    .fifo_pop     (fifo_pop),
    .fc_fifo_level(fc_fifo_level),
    .int_st_q     (rf_int_st_q),
    .int_en_q     (rf_int_en_q),
    .unit_busy    (rf_unit_busy),
    .rep_event    (rep_event),
    .te_done_event(te_done_event),
    .te_fail_event(te_fail_event),
    .ecc_event    (ecc_event),
    .enc_path     (rf_enc_path),
    .bira_en      (rep_bira_en),
    .bgsel        (rf_bgsel_q),
    .irq          (irq),
    .run_done     (run_done),
    .run_pass     (run_pass),
    .ram_any      (|rf_enable_q),
    .rom_any      (|rr_rom_enable),
    .rom_fail     (rr_rom_fail),
    .unsched_any  (|sch_unsched),
    .qtimed_any   (|sch_qtimed),
    .tm_value     (rf_tm_rd_val),
    .tm_cand      (testmode_slot),
    .slots        (5'(S)),
    .roms         (5'(R))
);
