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
    input logic       run_pass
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
  a_start_enc_path : assert property (cmd_start |-> $past(!enc_path || (!bira_en && bgsel[4])));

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
    .run_pass     (run_pass)
);
