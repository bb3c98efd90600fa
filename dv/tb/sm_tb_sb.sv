// ============================================================================
// sm_tb_sb.sv : output monitors and scoreboard of a March run
// ============================================================================
`timescale 1ns/1ps
package sm_tb_sb_pkg;

  import sm_tb_pkg::*;
  import sm_ref_pkg::*;
  import sm_tb_mem_pkg::*;
  import sm_tb_apb_pkg::*;
  import sm_tb_cov_pkg::*;

`include "sm_defs.vh"
`include "sm_config.vh"

  typedef struct {
    bit [15:0] slot_fail;
    bit [15:0] slot_done;
    int        fail_cnt[SM_SLOTS];
  } slot_status_t;

  // ==========================================================================
  // Register monitor
  // ==========================================================================
  // Reads the fail FIFO window and the per-slot status over APB, as software
  // does. A refused read is an error.
  class sm_status_monitor;
    sm_apb_master apb;

    function new(sm_apb_master apb_in);
      apb = apb_in;
    endfunction

    task automatic read_reg(bit [11:0] addr, output bit [31:0] data);
      bit err;
      apb.read(addr, data, err);
      if (err) tb_error($sformatf("APB read of 0x%03h refused", addr));
    endtask

    // One record popped, or valid = 0 when the window is empty
    task automatic pop_record(output bit valid, output bit [31:0] word0,
                              output bit [31:0] word1);
      read_reg(SM_REG_FIFO_DATA0, word0);
      valid = word0[31];
      word1 = '0;
      if (valid) read_reg(SM_REG_FIFO_DATA1, word1);
    endtask

    task automatic read_status(output slot_status_t status);
      bit [31:0] data;
      read_reg(SM_REG_SLOT_FAIL, data);
      status.slot_fail = data[15:0];
      read_reg(SM_REG_SLOT_DONE, data);
      status.slot_done = data[15:0];
      for (int s = 0; s < SM_SLOTS; s++) begin
        read_reg(SM_REG_FAIL_CNT + 12'(4 * s), data);
        status.fail_cnt[s] = int'(data);
      end
    endtask
  endclass

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  class sm_scoreboard;
    sm_ref_model model;
    sm_coverage  cov;

    int          recs_seen;
    int          rec_errors;
    int          status_errors;
    int          image_words;
    int          image_errors;

    // cells the drained records name, by slot * 128 + bit
    bit          seen_cells[int];

    function new(sm_coverage cov_in = null);
      cov = cov_in;
    endfunction

    function void start(sm_ref_model model_in);
      model     = model_in;
      recs_seen = 0;
      rec_errors = 0;
      seen_cells.delete();
    endfunction

    // ------------------------------------------------------------------------
    // Fail records, in the order they are popped
    // ------------------------------------------------------------------------
    // Only the first eight differences of a run are printed, but each one
    // counts as an error.
    function bit check_record(bit [31:0] word0, bit [31:0] word1);
      bit ok;
      int location;
      ok       = 1'b1;
      location = int'(word0[25:22]) * 128 + int'(word0[20:14]);
      seen_cells[location] = 1'b1;
      if (recs_seen >= model.recs.size()) begin
        ok = 1'b0;
        rec_errors++;
        if (rec_errors <= 8)
          tb_error($sformatf("fail record %0d not expected: %s", recs_seen,
                             rec_fields(word0, word1)));
      end else begin
        bit [31:0] expected0;
        bit [31:0] expected1;
        fail_rec_t rec;
        rec       = model.recs[recs_seen];
        expected0 = rec_word0(rec);
        expected1 = rec_word1(rec);
        if (word0 != expected0 || word1[13:0] != expected1[13:0]) begin
          ok = 1'b0;
          rec_errors++;
          if (rec_errors <= 8)
            tb_error($sformatf("fail record %0d: seen %s (%08h %08h), expected %s (%08h %08h)",
                               recs_seen, rec_fields(word0, word1), word0, word1, rec_str(rec),
                               expected0, expected1));
        end
        if (cov != null) cov.sample_record(rec.bg_kind, rec.port, rec.multi, rec.pair);
      end
      recs_seen++;
      return ok;
    endfunction

    // ------------------------------------------------------------------------
    // Per-slot status
    // ------------------------------------------------------------------------
    function slot_status_t predicted_status();
      slot_status_t status;
      status.slot_fail = model.slot_fail;
      status.slot_done = model.slot_done;
      foreach (status.fail_cnt[s]) status.fail_cnt[s] = model.fail_cnt[s];
      return status;
    endfunction

    // After an abort: the slots and counts of the records drained, and the
    // members of the sessions that completed
    function slot_status_t drained_status(int drained, int sessions_done);
      slot_status_t status;
      status.slot_fail = '0;
      status.slot_done = '0;
      foreach (status.fail_cnt[s]) status.fail_cnt[s] = 0;
      for (int n = 0; n < drained && n < model.recs.size(); n++) begin
        status.fail_cnt[model.recs[n].mem]++;
        status.slot_fail[model.recs[n].mem] = 1'b1;
      end
      for (int n = 0; n < sessions_done && n < model.sessions.size(); n++)
        status.slot_done |= model.sessions[n].members;
      return status;
    endfunction

    function void compare_status(slot_status_t seen, slot_status_t expected, string when);
      if (seen.slot_fail != expected.slot_fail) begin
        status_errors++;
        tb_error($sformatf("SLOT_FAIL%s: seen 0x%0h, expected 0x%0h", when, seen.slot_fail,
                           expected.slot_fail));
      end
      if (seen.slot_done != expected.slot_done) begin
        status_errors++;
        tb_error($sformatf("SLOT_DONE%s: seen 0x%0h, expected 0x%0h", when, seen.slot_done,
                           expected.slot_done));
      end
      foreach (seen.fail_cnt[s])
        if (seen.fail_cnt[s] != expected.fail_cnt[s]) begin
          status_errors++;
          tb_error($sformatf("FAIL_CNT[%0d]%s: seen %0d, expected %0d", s, when,
                             seen.fail_cnt[s], expected.fail_cnt[s]));
        end
    endfunction

    // ------------------------------------------------------------------------
    // Memory images
    // ------------------------------------------------------------------------
    // Every physical bit of words lo .. hi of the macro model against the
    // reference memory. Prints the first four differences of a slot.
    function void compare_image(int slot, int lo, int hi);
      word_t mask;
      int    bad;
      mask = slot_phys_mask(slot);
      if (hi > slot_words(slot) - 1) hi = slot_words(slot) - 1;
      bad = 0;
      for (int a = lo; a <= hi; a++) begin
        word_t seen;
        word_t expected;
        seen     = mem[slot].peek(a) & mask;
        expected = model.mem[slot].peek(a) & mask;
        image_words++;
        if (seen != expected) begin
          bad++;
          image_errors++;
          if (bad <= 4)
            tb_error($sformatf("mem%0d word %0d holds %h, model %h", slot, a, seen, expected));
        end
      end
      if (bad > 4) tb_error($sformatf("mem%0d: %0d words differ from the model", slot, bad));
    endfunction

    function void report();
      tb_note($sformatf("scoreboard: %0d records, %0d record errors, %0d status errors, %0d of %0d image words differ",
                        recs_seen, rec_errors, status_errors, image_errors, image_words));
    endfunction
  endclass

endpackage
