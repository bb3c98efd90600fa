// ============================================================================
// sm_tb_cov.sv : functional coverage of the top-level testbench
// ============================================================================
`timescale 1ns/1ps
package sm_tb_cov_pkg;

`include "sm_defs.vh"
`include "sm_config.vh"

  // Corner cases of the requirements
  localparam int COV_TOP_1000_DOWN    = 0;
  localparam int COV_WRITE_UNDER_TEST = 1;
  localparam int COV_RESET_IN_LOAD    = 2;
  localparam int COV_STOP_MID_ELEM    = 3;
  localparam int COV_TAP_APB_WRITE    = 4;

  // Hold causes
  localparam int COV_HOLD_FIFO_FULL   = 0;
  localparam int COV_HOLD_STOP        = 1;
  localparam int COV_HOLD_TOKENS      = 2;
  localparam int COV_HOLD_QUIESCE     = 3;

  // Repair loaded for an encoder-path run
  localparam int COV_REPAIR_NONE  = 0;
  localparam int COV_REPAIR_WORDS = 1;
  localparam int COV_REPAIR_COL   = 2;
  localparam int COV_REPAIR_BOTH  = 3;

  // START rules broken by a refused encoder-path set-up
  localparam int COV_REFUSE_WALK  = 1;
  localparam int COV_REFUSE_BIRA  = 2;
  localparam int COV_REFUSE_BOTH  = 3;

  // Check-bit cells of the ECC slots, numbered in slot order with check bit
  // 0 of each slot first
  function automatic int cov_check_base(int slot);
    int base;
    base = 0;
    for (int s = 0; s < slot; s++) base += sm_ref_pkg::slot_check_bits(s);
    return base;
  endfunction

  localparam int COV_CHECK_CELLS = cov_check_base(SM_SLOTS);
  localparam int COV_CHECK_LAST  = (COV_CHECK_CELLS > 0) ? COV_CHECK_CELLS - 1 : 0;

  class sm_coverage;
    int unsigned samples;

    // ------------------------------------------------------------------------
    // Run set-up
    // ------------------------------------------------------------------------
    covergroup cg_run with function sample(bit parallel, int algo, int port_mode, bit log_en,
                                           bit stopping, int loops);
      cp_parallel: coverpoint parallel;
      cp_algo: coverpoint algo {
        bins mats   = {SM_ALGO_MATS};
        bins marchc = {SM_ALGO_MARCHC};
        bins ucode  = {SM_ALGO_UCODE};
      }
      cp_port: coverpoint port_mode {
        bins elem = {SM_PORTM_ELEM};
        bins a    = {SM_PORTM_A};
        bins b    = {SM_PORTM_B};
        bins a_b  = {SM_PORTM_A_B};
      }
      cp_log: coverpoint log_en;
      cp_stop: coverpoint stopping;
      cp_loops: coverpoint loops {
        bins endless = {0};
        bins once    = {1};
        bins several = {[2:$]};
      }
      x_algo_parallel: cross cp_algo, cp_parallel;
    endgroup

    covergroup cg_background with function sample(int kind);
      cp_kind: coverpoint kind {
        bins solid   = {SM_BG_SOLID};
        bins checkerboard = {SM_BG_CHECKER};
        bins rowstr  = {SM_BG_ROWSTR};
        bins colstr  = {SM_BG_COLSTR};
        bins walk    = {SM_BG_WALK};
      }
    endgroup

    covergroup cg_element with function sample(int sweep, bit down, int ops);
      cp_sweep: coverpoint sweep {
        bins column     = {SM_SWEEP_COL};
        bins row        = {SM_SWEEP_ROW};
        bins complement = {SM_SWEEP_CPL};
      }
      cp_down: coverpoint down;
      cp_ops: coverpoint ops {
        bins one  = {1};
        bins few  = {[2:3]};
        bins many = {[4:8]};
      }
      x_sweep_down: cross cp_sweep, cp_down;
    endgroup

    // ------------------------------------------------------------------------
    // Faults and fail records
    // ------------------------------------------------------------------------
    covergroup cg_fault with function sample(int fault_class, bit two_port, bit check_victim);
      cp_class: coverpoint fault_class {
        bins stuck_at           = {0};
        bins transition         = {1};
        bins address_decoder    = {2};
        bins inversion_coupling = {3};
        bins inversion_in_word  = {4};
        bins idempotent_coupling = {5};
        bins idempotent_in_word = {6};
        bins retention          = {7};
      }
      cp_two_port: coverpoint two_port;
      cp_check: coverpoint check_victim {
        bins data_or_spare = {0};
        bins check_bit     = {1};
      }
    endgroup

    // Value of every check bit written by an encoder-path run
    covergroup cg_check_bit with function sample(int check_cell, bit value);
      cp_cell: coverpoint check_cell {
        bins cell_index[] = {[0:COV_CHECK_LAST]};
      }
      cp_value: coverpoint value;
      x_cell_value: cross cp_cell, cp_value;
    endgroup

    // Encoder-path runs by repair mode, loaded repair, session make-up and
    // the cells of the ECC slots' faults
    covergroup cg_enc_run with function sample(bit raw, int repair, bit mixed, bit data_fault,
                                               bit check_fault);
      cp_raw: coverpoint raw;
      cp_repair: coverpoint repair {
        bins none         = {COV_REPAIR_NONE};
        bins spare_words  = {COV_REPAIR_WORDS};
        bins spare_column = {COV_REPAIR_COL};
        bins both         = {COV_REPAIR_BOTH};
      }
      cp_mixed: coverpoint mixed {
        bins ecc_and_plain = {1};
      }
      cp_data_fault: coverpoint data_fault {
        bins data_cell = {1};
      }
      cp_check_fault: coverpoint check_fault {
        bins check_cell = {1};
      }
      x_raw_repair: cross cp_raw, cp_repair;
    endgroup

    covergroup cg_enc_refusal with function sample(int rule);
      cp_rule: coverpoint rule {
        bins no_walk = {COV_REFUSE_WALK};
        bins bira_en = {COV_REFUSE_BIRA};
        bins both    = {COV_REFUSE_BOTH};
      }
    endgroup

    covergroup cg_record with function sample(int bg_kind, bit port, bit multi, bit pair);
      cp_bg: coverpoint bg_kind {
        bins kind[] = {[0:SM_BG_KINDS-1]};
      }
      cp_port: coverpoint port;
      cp_multi: coverpoint multi;
      cp_pair: coverpoint pair;
      x_bg_port: cross cp_bg, cp_port;
    endgroup

    // ------------------------------------------------------------------------
    // Slot geometry and read latency
    // ------------------------------------------------------------------------
    covergroup cg_slot with function sample(int words, int width, bit two_port, int fold_log2,
                                            bit mirror);
      cp_words: coverpoint words {
        bins under_1k  = {[1:1023]};
        bins under_4k  = {[1024:4095]};
        bins from_4k   = {[4096:$]};
      }
      cp_width: coverpoint width {
        bins narrow = {[1:16]};
        bins mid    = {[17:39]};
        bins wide   = {[40:$]};
      }
      cp_two_port: coverpoint two_port;
      cp_fold: coverpoint fold_log2 {
        bins fold[] = {[0:4]};
      }
      cp_mirror: coverpoint mirror;
    endgroup

    covergroup cg_read_latency with function sample(bit two_port, bit port_b, int rd_lat);
      cp_two_port: coverpoint two_port;
      cp_port_b: coverpoint port_b;
      cp_lat: coverpoint rd_lat {
        bins one = {1};
        bins two = {2};
      }
      x_type_lat: cross cp_two_port, cp_lat;
    endgroup

    // ------------------------------------------------------------------------
    // Holds and corner cases
    // ------------------------------------------------------------------------
    covergroup cg_hold with function sample(int cause);
      cp_cause: coverpoint cause {
        bins fifo_full = {COV_HOLD_FIFO_FULL};
        bins stop      = {COV_HOLD_STOP};
        bins tokens    = {COV_HOLD_TOKENS};
        bins quiesce   = {COV_HOLD_QUIESCE};
      }
    endgroup

    covergroup cg_corner with function sample(int corner);
      cp_corner: coverpoint corner {
        bins top_of_1000_descending = {COV_TOP_1000_DOWN};
        bins write_to_word_in_test  = {COV_WRITE_UNDER_TEST};
        bins reset_in_repair_load   = {COV_RESET_IN_LOAD};
        bins stop_resume_mid_elem   = {COV_STOP_MID_ELEM};
        bins tap_and_apb_write      = {COV_TAP_APB_WRITE};
      }
    endgroup

    function new();
      cg_run          = new();
      cg_background   = new();
      cg_element      = new();
      cg_fault        = new();
      cg_check_bit    = new();
      cg_enc_run      = new();
      cg_enc_refusal  = new();
      cg_record       = new();
      cg_slot         = new();
      cg_read_latency = new();
      cg_hold         = new();
      cg_corner       = new();
    endfunction

    // ------------------------------------------------------------------------
    // Sampling
    // ------------------------------------------------------------------------
    function void sample_run(bit parallel, int algo, int port_mode, bit log_en, int stop_n,
                             int loops, bit [4:0] bgsel, bit [31:0] program_words[$]);
      cg_run.sample(parallel, algo, port_mode, log_en, stop_n != 0, loops);
      for (int k = 0; k < SM_BG_KINDS; k++) if (bgsel[k]) cg_background.sample(k);
      foreach (program_words[n]) begin
        bit [31:0] e;
        e = program_words[n];
        if (e[SM_UC_OPCNT_LSB+:3] == 0 && e[2:1] == SM_OPK_PAUSE) continue;
        cg_element.sample(int'(e[SM_UC_SWEEP_LSB+:2]), e[SM_UC_DOWN_BIT],
                          int'(e[SM_UC_OPCNT_LSB+:3]) + 1);
      end
      samples++;
    endfunction

    function void sample_slot(int slot);
      cg_slot.sample(sm_cfg_words(slot), sm_cfg_width(slot), sm_cfg_two_port(slot) != 0,
                     sm_cfg_fold_log2(slot), sm_cfg_mirror(slot) != 0);
      samples++;
    endfunction

    function void sample_reads(int slot, bit port_b);
      cg_read_latency.sample(sm_cfg_two_port(slot) != 0, port_b, sm_cfg_rd_lat(slot));
      samples++;
    endfunction

    function void sample_fault(int fault_class, int slot, bit check_victim = 1'b0);
      cg_fault.sample(fault_class, sm_cfg_two_port(slot) != 0, check_victim);
      samples++;
    endfunction

    function void sample_check_bit(int slot, int check_bit, bit value);
      cg_check_bit.sample(cov_check_base(slot) + check_bit, value);
      samples++;
    endfunction

    function void sample_enc_run(bit raw, int repair, bit mixed, bit data_fault,
                                 bit check_fault);
      cg_enc_run.sample(raw, repair, mixed, data_fault, check_fault);
      samples++;
    endfunction

    function void sample_enc_refusal(int rule);
      cg_enc_refusal.sample(rule);
      samples++;
    endfunction

    function void sample_record(int bg_kind, bit port, bit multi, bit pair);
      cg_record.sample(bg_kind, port, multi, pair);
      samples++;
    endfunction

    function void sample_hold(int cause);
      cg_hold.sample(cause);
      samples++;
    endfunction

    function void sample_corner(int corner);
      cg_corner.sample(corner);
      samples++;
    endfunction

    // ------------------------------------------------------------------------
    // Summary
    // ------------------------------------------------------------------------
    // get_coverage() gives 0 in some simulators, so the figures printed here
    // are only indicative and the coverage database is the record.
    function void report();
      $display("coverage: %0d samples", samples);
      $display("coverage: run %5.1f %%  background %5.1f %%  element %5.1f %%",
               cg_run.get_coverage(), cg_background.get_coverage(), cg_element.get_coverage());
      $display("coverage: fault %5.1f %%  record %5.1f %%  slot %5.1f %%  read latency %5.1f %%",
               cg_fault.get_coverage(), cg_record.get_coverage(), cg_slot.get_coverage(),
               cg_read_latency.get_coverage());
      $display("coverage: hold %5.1f %%  corner %5.1f %%  check bits %5.1f %%",
               cg_hold.get_coverage(), cg_corner.get_coverage(), cg_check_bit.get_coverage());
      $display("coverage: encoder-path runs %5.1f %%  refusals %5.1f %%",
               cg_enc_run.get_coverage(), cg_enc_refusal.get_coverage());
    endfunction
  endclass

endpackage
