// ============================================================================
// sm_tb_cfg.sv : random run, fault-map and traffic settings
// ============================================================================
`timescale 1ns/1ps
package sm_tb_cfg_pkg;

  import sm_fault_pkg::*;
  import sm_ref_pkg::*;
  import sm_tb_owner_pkg::*;

`include "sm_defs.vh"
`include "sm_config.vh"

  localparam int CFG_OPS        = 8;
  localparam int CFG_SLOT_FAULT = 8;
  localparam int CFG_ENC_WINDOW = 24;

  localparam bit [4:0] CFG_BG_WALK = 5'h1 << SM_BG_WALK;

  // START refusals of an encoder-path draw, as bits of break_rule
  localparam int CFG_BREAK_BIRA = 0;
  localparam int CFG_BREAK_WALK = 1;

  // Class of a fault as draw_fault numbers them
  function automatic int fault_class_of(fault_t f);
    case (f.kind)
      FK_SAF:  return FC_SAF;
      FK_TF:   return FC_TF;
      FK_AF:   return FC_AF;
      FK_CFIN: return (f.aggr_addr == f.addr) ? FC_CFIN_WORD : FC_CFIN;
      FK_CFID: return (f.aggr_addr == f.addr) ? FC_CFID_WORD : FC_CFID;
      default: return FC_DRF;
    endcase
  endfunction

  // ==========================================================================
  // Weighted preferences
  // ==========================================================================
  // The weighted choices are drawn before the solver runs and given to it as
  // soft constraints. A dist constraint would do the same, but Verilator
  // draws one value from a dist and then fails whenever another constraint
  // or an inline one rules that value out.
  function automatic bit pick_one(int ones, int zeros);
    return $urandom_range(ones + zeros - 1, 0) < ones;
  endfunction

  // ==========================================================================
  // Run set-up
  // ==========================================================================
  // The program, window and slot fields are drawn by the solver. The element
  // words and the reference configuration are built in post_randomize, since
  // array sizes under constraints are not reliable in every simulator.
  class sm_run_cfg;
    // settings from the test, not drawn
    bit [15:0]        allowed     = 16'hFFFF;
    bit [2:0]         sweep_mask  = 3'b111;
    int               window_max  = 200;
    bit               port_draw   = 1'b0;

    // program
    rand bit          use_rom;
    rand bit [1:0]    rom_algo;
    rand bit          long_program;
    rand int unsigned elem_count;
    rand bit          first_write;
    rand bit          pause_elem [SM_ELEMS];
    rand bit          many_ops   [SM_ELEMS];
    rand int unsigned op_count   [SM_ELEMS];
    rand bit [1:0]    op_kind    [SM_ELEMS * CFG_OPS];
    rand bit          op_pol     [SM_ELEMS * CFG_OPS];
    rand bit          down       [SM_ELEMS];
    rand bit [1:0]    sweep      [SM_ELEMS];

    // run
    rand bit          parallel;
    rand bit [1:0]    port_mode;
    rand bit          log_en;
    rand int unsigned stop_n;
    rand bit [4:0]    bgsel;
    rand bit          walk_allowed;
    rand int unsigned addr_lo;
    rand bit          wide_window;
    rand int unsigned window_span;
    rand int unsigned pause;
    rand int unsigned loops;
    rand int unsigned budget;

    // encoder path and repair mode
    rand bit          enc_path;
    rand bit          raw;
    rand bit [1:0]    break_rule;

    // slots
    rand bit          enable     [SM_SLOTS];
    rand bit          heavy      [SM_SLOTS];
    rand int unsigned weight     [SM_SLOTS];
    rand int unsigned group      [SM_SLOTS];

    // built in post_randomize
    bit [31:0]        program_words[$];
    sm_ref_cfg        ref_cfg;
    bit [4:0]         refused_bgsel;
    bit               refused_bira_en;

    // preferences a test may fix, -1 leaves them to the draw
    int               force_enc   = -1;
    int               force_raw   = -1;
    int               force_break = -1;

    // weighted preferences, drawn in pre_randomize
    bit               want_rom;
    bit               want_long;
    bit               want_first_write;
    bit               want_pause  [SM_ELEMS];
    bit               want_many   [SM_ELEMS];
    int unsigned      want_stop_n;
    bit               want_walk;
    bit               want_wide;
    bit               want_enable [SM_SLOTS];
    bit               want_heavy  [SM_SLOTS];
    bit               want_enc;
    bit               want_raw;
    bit [1:0]         want_break;

    // port bit of each element, drawn only with port_draw set
    bit               port_b      [SM_ELEMS];

    function void pre_randomize();
      want_rom         = pick_one(1, 3);
      want_long        = pick_one(1, 3);
      want_first_write = pick_one(1, 1);
      foreach (want_pause[n]) want_pause[n] = pick_one(1, 7);
      foreach (want_many[n]) want_many[n] = pick_one(1, 3);
      want_stop_n      = pick_one(1, 1) ? 0 : $urandom_range(64, 1);
      want_walk        = pick_one(1, 3);
      want_wide        = pick_one(1, 5);
      foreach (want_enable[s]) want_enable[s] = pick_one(1, 2);
      foreach (want_heavy[s]) want_heavy[s] = pick_one(1, 9);
      want_enc   = (force_enc >= 0) ? force_enc[0] : pick_one(3, 1);
      want_raw   = (force_raw >= 0) ? force_raw[0] : pick_one(1, 1);
      want_break = (force_break >= 0) ? force_break[1:0] :
                   pick_one(1, 2) ? 2'($urandom_range(3, 1)) : 2'd0;
      if (port_draw) foreach (port_b[n]) port_b[n] = pick_one(1, 1);
    endfunction

    // ------------------------------------------------------------------------
    // Program constraints
    // ------------------------------------------------------------------------
    constraint c_source {
      use_rom == 1'b0;
    }

    constraint c_rom {
      soft use_rom == want_rom;
      rom_algo inside {SM_ALGO_MATS, SM_ALGO_MARCHC};
    }

    constraint c_length {
      soft long_program == want_long;
      long_program -> elem_count inside {[1:SM_ELEMS]};
      !long_program -> elem_count inside {[1:6]};
      soft first_write == want_first_write;
    }

    constraint c_elements {
      pause_elem[0] == 1'b0;
      foreach (pause_elem[n]) soft pause_elem[n] == want_pause[n];
      foreach (many_ops[n]) soft many_ops[n] == want_many[n];
      foreach (op_count[n]) {
        many_ops[n] -> op_count[n] inside {[1:CFG_OPS]};
        !many_ops[n] -> op_count[n] inside {[1:3]};
      }
      foreach (op_kind[i]) op_kind[i] inside {SM_OPK_WRITE, SM_OPK_READ, SM_OPK_READNC};
      foreach (sweep[n]) {
        sweep[n] inside {SM_SWEEP_COL, SM_SWEEP_ROW, SM_SWEEP_CPL};
        sweep_mask[0] || sweep[n] != SM_SWEEP_COL;
        sweep_mask[1] || sweep[n] != SM_SWEEP_ROW;
        sweep_mask[2] || sweep[n] != SM_SWEEP_CPL;
      }
    }

    // ------------------------------------------------------------------------
    // Run constraints
    // ------------------------------------------------------------------------
    constraint c_order {
      port_mode == SM_PORTM_ELEM;
    }

    constraint c_log {
      log_en == 1'b1;
    }

    constraint c_stop {
      stop_n == 0;
    }

    // The stop handling drains records to count fails, so a stop needs LOG_EN
    constraint c_stop_range {
      stop_n <= 64;
      soft stop_n == want_stop_n;
      stop_n != 0 -> log_en == 1'b1;
    }

    constraint c_background {
      bgsel != 5'd0;
      soft walk_allowed == want_walk;
      !walk_allowed -> bgsel[SM_BG_WALK] == 1'b0;
    }

    constraint c_window {
      addr_lo <= 64;
      soft wide_window == want_wide;
      window_span <= window_max;
    }

    // Encoder-path runs are left to the tests that release c_enc
    constraint c_enc {
      enc_path == 1'b0;
      raw == 1'b0;
    }

    // A drawn break of the START rules is kept for the refused START, and
    // the run itself takes the walking background without the analyzers
    constraint c_enc_rules {
      soft enc_path == want_enc;
      soft raw == want_raw;
      soft break_rule == want_break;
      !enc_path -> break_rule == 2'd0;
      break_rule[CFG_BREAK_WALK] -> (bgsel & ~CFG_BG_WALK) != 5'd0;
    }

    // Encoder-path draws kept parallel and narrow
    constraint c_enc_short {
      enc_path -> parallel == 1'b1;
      enc_path -> (!wide_window && window_span < CFG_ENC_WINDOW);
    }

    constraint c_counts {
      pause <= 64;
      loops <= 2;
      budget inside {[1:12]};
    }

    constraint c_slots {
      foreach (enable[s]) {
        !allowed[s] -> enable[s] == 1'b0;
        soft enable[s] == want_enable[s];
      }
      foreach (heavy[s]) soft heavy[s] == want_heavy[s];
      foreach (weight[s]) {
        heavy[s] -> weight[s] <= 15;
        !heavy[s] -> weight[s] <= 3;
      }
      foreach (group[s]) group[s] <= 3;
    }

    // ------------------------------------------------------------------------
    // Element words and reference configuration
    // ------------------------------------------------------------------------
    function bit [31:0] element_word(int n);
      bit [31:0] e;
      int        nops;
      if (n > 0 && pause_elem[n]) return uc_elem("pause");
      e    = '0;
      nops = int'(op_count[n]);
      if (n == 0 && first_write) begin
        nops   = 1;
        e[2:0] = {SM_OPK_WRITE, op_pol[0]};
      end else begin
        for (int k = 0; k < nops; k++)
          e[3*k+:3] = {op_kind[n*CFG_OPS+k], op_pol[n*CFG_OPS+k]};
      end
      e[SM_UC_OPCNT_LSB+:3] = 3'(nops - 1);
      e[SM_UC_DOWN_BIT]     = down[n];
      e[SM_UC_SWEEP_LSB+:2] = sweep[n];
      e[SM_UC_PORT_BIT]     = port_draw && port_b[n];
      return e;
    endfunction

    function void post_randomize();
      program_words.delete();
      ref_cfg           = new();
      ref_cfg.parallel  = parallel;
      ref_cfg.log_en    = log_en;
      ref_cfg.port_mode = int'(port_mode);
      if (use_rom) begin
        ref_cfg.algo = int'(rom_algo);
        rom_program(int'(rom_algo), program_words);
      end else begin
        for (int n = 0; n < int'(elem_count); n++) program_words.push_back(element_word(n));
        ref_cfg.set_program(program_words);
      end
      ref_cfg.bgsel   = bgsel;
      ref_cfg.addr_lo = int'(addr_lo);
      ref_cfg.addr_hi = wide_window ? 32'h3FFF : int'(addr_lo + window_span);
      ref_cfg.pause   = int'(pause);
      ref_cfg.loops   = int'(loops);
      ref_cfg.stop_n  = int'(stop_n);
      ref_cfg.budget  = int'(budget);
      ref_cfg.raw      = raw;
      ref_cfg.enc_path = enc_path;
      ref_cfg.bira_en  = 1'b0;
      if (enc_path) ref_cfg.bgsel = bgsel | CFG_BG_WALK;
      refused_bira_en = break_rule[CFG_BREAK_BIRA];
      refused_bgsel   = break_rule[CFG_BREAK_WALK] ? (bgsel & ~CFG_BG_WALK) : ref_cfg.bgsel;
      foreach (enable[s]) begin
        ref_cfg.enable[s] = enable[s];
        ref_cfg.weight[s] = int'(weight[s]);
        ref_cfg.group[s]  = int'(group[s]);
      end

      // The solver can leave every allowed slot off, so one is switched on
      while (ref_cfg.enable_mask() == 0 && allowed != 0) begin
        int s;
        s = $urandom_range(SM_SLOTS - 1, 0);
        ref_cfg.enable[s] = allowed[s];
      end

      // an encoder-path run holds an ECC slot and a plain one
      if (enc_path) begin
        enable_one_of(1'b1);
        enable_one_of(1'b0);
      end
    endfunction

    function bit [15:0] ecc_mask();
      bit [15:0] mask;
      for (int s = 0; s < SM_SLOTS; s++) mask[s] = sm_cfg_ecc(s) != 0;
      return mask;
    endfunction

    // Switches on an allowed slot with or without ECC unless one is on
    function void enable_one_of(bit ecc);
      bit [15:0] kind;
      int        candidates[$];
      kind = ecc ? ecc_mask() : ~ecc_mask();
      if ((ref_cfg.enable_mask() & kind) != 0) return;
      for (int s = 0; s < SM_SLOTS; s++) if (allowed[s] && kind[s]) candidates.push_back(s);
      if (candidates.size() == 0) return;
      ref_cfg.enable[candidates[$urandom_range(candidates.size() - 1, 0)]] = 1'b1;
    endfunction

    // Set when the drawn set-up breaks a START rule of the mode
    function bit refused_draw();
      return enc_path && break_rule != 2'd0;
    endfunction
  endclass

  // Cell class of a check-bit fault class
  function automatic int check_cell_class(int cls);
    case (cls)
      FC_CHK_SAF:       return FC_SAF;
      FC_CHK_TF:        return FC_TF;
      FC_CHK_CFIN_WORD: return FC_CFIN_WORD;
      default:          return FC_CFID;
    endcase
  endfunction

  // ==========================================================================
  // Fault map
  // ==========================================================================
  // Classes and counts are drawn by the solver. Locations are drawn in
  // post_randomize by the reference model's draw_fault, which keeps the
  // faults of one slot on distinct words so that they never interact.
  // Retention faults are left out because fail-log holds make their timing
  // unknown.
  class sm_fault_map;
    bit [15:0]        slots        = 16'hFFFF;
    int               addr_lo      = 0;
    int               addr_hi      = 16383;
    int unsigned      max_per_slot = 2;
    bit               check_classes = 1'b0;

    rand int unsigned count       [SM_SLOTS];
    rand int unsigned fault_class [SM_SLOTS * CFG_SLOT_FAULT];

    fault_t           faults[$];

    constraint c_count {
      foreach (count[s]) {
        !slots[s] -> count[s] == 0;
        slots[s] -> count[s] <= max_per_slot;
        count[s] <= CFG_SLOT_FAULT;
      }
    }

    constraint c_class {
      foreach (fault_class[i]) {
        !check_classes -> fault_class[i] <= FC_CFID_WORD;
        check_classes -> fault_class[i] inside {[FC_SAF:FC_CFID_WORD], [FC_CHK_SAF:FC_CHK_CFID]};
      }
    }

    function void post_randomize();
      faults.delete();
      for (int s = 0; s < SM_SLOTS; s++) begin
        bit used[int];
        used.delete();
        for (int n = 0; n < int'(count[s]); n++) begin
          fault_t f;
          int     cls;
          bit     ok;
          cls = int'(fault_class[s*CFG_SLOT_FAULT+n]);
          // a check-bit class on a plain slot takes its cell class
          if (cls >= FC_CHK_SAF && sm_cfg_ecc(s) != 0)
            ok = draw_check_fault(cls, s, addr_lo, addr_hi, used, f);
          else if (cls >= FC_CHK_SAF)
            ok = draw_fault(check_cell_class(cls), s, addr_lo, addr_hi, 0, 0, used, f);
          else ok = draw_fault(cls, s, addr_lo, addr_hi, 0, 0, used, f);
          if (ok) faults.push_back(f);
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // Mission traffic
  // ==========================================================================
  // Byte enables and data are drawn by the owner model for each request,
  // and a two-port slot's owner drives both ports.
  class sm_traffic_cfg;
    int               slot;
    int               words;

    rand int unsigned rate_pct;
    rand int unsigned write_pct;
    rand int unsigned addr_lo;
    rand int unsigned addr_span;

    // weighted preference, drawn in pre_randomize
    int unsigned      want_write_pct;

    function new(int slot_in);
      slot  = slot_in;
      words = sm_cfg_words(slot_in);
    endfunction

    // No writes in one draw of ten, only writes in another, a mix otherwise
    function void pre_randomize();
      int unsigned draw = $urandom_range(9, 0);
      want_write_pct = (draw == 0) ? 0 : (draw == 9) ? 100 : $urandom_range(99, 1);
    endfunction

    constraint c_rate {
      rate_pct inside {[5:90]};
    }

    constraint c_mix {
      write_pct <= 100;
      soft write_pct == want_write_pct;
    }

    constraint c_window {
      addr_span <= 200;
      addr_lo + addr_span < words;
    }

    function void apply();
      owner[slot].rate_pct  = int'(rate_pct);
      owner[slot].write_pct = int'(write_pct);
      owner[slot].addr_lo   = int'(addr_lo);
      owner[slot].addr_hi   = int'(addr_lo + addr_span);
    endfunction
  endclass

  // ==========================================================================
  // Scheduling run
  // ==========================================================================
  class sm_sched_rand_cfg;
    rand bit [15:0]   enable;
    rand bit          parallel;
    rand int unsigned budget;
    rand int unsigned loops;
    rand bit          fast_row;
    rand bit          has_never_ack;
    rand int unsigned never_ack_slot;
    rand bit          grouped    [SM_SLOTS];
    rand int unsigned weight     [SM_SLOTS];
    rand int unsigned group      [SM_SLOTS];

    // weighted preferences, drawn in pre_randomize
    bit               want_parallel;
    bit               want_fast_row;
    bit               want_never_ack;
    bit               want_grouped [SM_SLOTS];

    function void pre_randomize();
      want_parallel  = pick_one(3, 1);
      want_fast_row  = pick_one(1, 3);
      want_never_ack = pick_one(1, 2);
      foreach (want_grouped[m]) want_grouped[m] = pick_one(1, 2);
    endfunction

    constraint c_sched {
      enable[0] == 1'b1;
      soft parallel == want_parallel;
      budget inside {[4:40]};
      loops inside {[1:3]};
      soft fast_row == want_fast_row;
      soft has_never_ack == want_never_ack;
      never_ack_slot < SM_SLOTS;
      foreach (weight[m]) weight[m] <= 15;
      foreach (grouped[m]) soft grouped[m] == want_grouped[m];
      foreach (group[m]) {
        grouped[m] -> group[m] <= 15;
        !grouped[m] -> group[m] == 0;
      }
    }

    function bit [15:0] never_ack_mask();
      return has_never_ack ? (16'h1 << never_ack_slot) : 16'h0;
    endfunction
  endclass

endpackage
