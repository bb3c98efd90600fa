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

// ============================================================================
// Sticky ECC bits and the ECC interrupt
// ============================================================================
// Bound into every node of the top-level bench, so the model runs in every
// test. ECC_ENC_FAIL has no event at the ports and is compared after each
// March run instead.
module sm_tb_ecc_sticky
  import sm_tb_pkg::*;
(
    input logic                        clk,
    input logic                        tck,
    input logic                        por_n,
    input logic                        rst_n,
    input logic                        trst_n,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic [11:0]                 paddr,
    input logic [31:0]                 pwdata,
    input logic [3:0]                  pstrb,
    input logic [31:0]                 prdata,
    input logic                        pready,
    input logic                        pslverr,
    input logic                        tms,
    input logic                        tdi,
    input logic                        tdo,
    input logic [SM_SLOTS-1:0]         func_req,
    input logic [SM_SLOTS-1:0]         func_we,
    input logic [SM_SLOTS*SM_BE_W-1:0] func_be,
    input logic [SM_SLOTS-1:0]         func_ready,
    input logic [SM_SLOTS-1:0]         func_rvalid,
    input logic [SM_SLOTS-1:0]         func_corr,
    input logic [SM_SLOTS-1:0]         func_uncorr,
    input logic [SM_SLOTS-1:0]         func_b_req,
    input logic [SM_SLOTS-1:0]         func_b_we,
    input logic [SM_SLOTS*SM_BE_W-1:0] func_b_be,
    input logic [SM_SLOTS-1:0]         func_b_ready,
    input logic [SM_SLOTS-1:0]         func_b_rvalid,
    input logic [SM_SLOTS-1:0]         func_b_corr,
    input logic [SM_SLOTS-1:0]         func_b_uncorr,
    input logic                        irq
);
  localparam int     S       = SM_SLOTS;
  localparam int     CORR    = 0;
  localparam int     UNCORR  = 1;
  localparam int     PARTIAL = 2;
  localparam int     INT     = 3;
  localparam int     REGS    = 4;
  localparam longint SEEN    = 3;      // edges after which a read sees an event

  // ==========================================================================
  // Model state
  // ==========================================================================
  // A bit is either known (value) or unsure, as a W1C just after an event of
  // that bit leaves it, until a read shows it. set_at is the edge at which a
  // known 1 was last set from 0.
  longint    edge_count;
  bit [15:0] value[REGS];
  bit [15:0] unsure[REGS];
  longint    set_at[REGS][16];
  bit [15:0] events_now[REGS];
  bit [15:0] events_back[REGS][SEEN];    // events one, two and three edges back
  int        reset_quiet;
  bit [8:0]  int_en;
  bit        int_en_known;
  bit        int_en_lost;
  longint    int_en_at;
  longint    int_clear_at;

  // APB read in progress
  longint    apb_start;

  // TAP access posted and not yet resolved
  typedef struct {
    bit        valid;
    bit        write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit        ambiguous;      // posted while an earlier access was unfinished
    longint    posted_at;
    longint    done_at;        // capture that first showed DONE, -1 before
    bit [15:0] touched[REGS];  // events from two edges before the post to DONE
    bit [15:0] after[REGS];    // events after DONE
    bit [15:0] snap_value[REGS];
    bit [15:0] snap_unsure[REGS];
    bit [15:0] changed[REGS];  // bits a read may have caught before or after a change
  } tap_access_t;

  tap_access_t tap_acc;
  tap_access_t tap_read_done;  // finished read whose data a later capture shows
  bit          tap_read_waiting;

  // posts and captures handed from the tck side
  bit          tap_post_flag;
  bit          tap_post_write;
  bit [11:0]   tap_post_addr;
  bit [31:0]   tap_post_wdata;
  bit          tap_capture_flag;
  int          tap_capture_len;
  bit [45:0]   tap_capture_bits;

  // counts
  int unsigned apb_reads_checked;
  int unsigned apb_bits_open;
  int unsigned apb_clears;
  int unsigned tap_clears;
  int unsigned tap_reads_checked;
  int unsigned tap_unknown_scans;
  int unsigned irq_checked;
  int unsigned probes;
  int unsigned model_errors;

  function automatic void model_error(string msg);
    model_errors++;
    if (model_errors <= 20) tb_error($sformatf("%m: %s", msg));
  endfunction

  function automatic int reg_index(bit [11:0] addr);
    case (addr)
      SM_REG_ECC_CORR:    return CORR;
      SM_REG_ECC_UNCORR:  return UNCORR;
      SM_REG_ECC_PARTIAL: return PARTIAL;
      SM_REG_INT_STATUS:  return INT;
      default:            return -1;
    endcase
  endfunction

  function automatic bit [15:0] reg_bits(int index, bit [31:0] data);
    return (index == INT) ? 16'(data[SM_INT_ECC]) : data[15:0];
  endfunction

  function automatic bit [15:0] reg_mask(int index);
    return (index == INT) ? 16'h0001 : 16'hFFFF;
  endfunction

  function automatic bit [31:0] lanes(bit [31:0] data, bit [3:0] strobe);
    for (int b = 0; b < 4; b++) if (!strobe[b]) data[8*b +: 8] = 8'h00;
    return data;
  endfunction

  function automatic void clear_model();
    foreach (value[r]) begin
      value[r]  = '0;
      unsure[r] = '0;
    end
    int_en           = '0;
    int_en_known     = !int_en_lost;
    int_en_at        = edge_count;
    int_clear_at     = edge_count;
    tap_acc.valid    = 1'b0;
    tap_read_waiting = 1'b0;
  endfunction

  // ==========================================================================
  // W1C
  // ==========================================================================
  // An event in the cycle of the write keeps its bit, and one in the two
  // cycles before may or may not be cleared. An APB write lands at the end
  // of its setup cycle or of its access cycle, which the specification
  // leaves open and the ports do not show, so the cycles before either
  // count: events one to three edges before the access edge are open.
  function automatic void apb_clear(int index, bit [15:0] ones);
    bit [15:0] recent;
    bit [15:0] open;
    recent        = events_back[index][0] | events_back[index][1] | events_back[index][2];
    open          = ones & recent & ~events_now[index];
    value[index]  = value[index] & ~(ones & ~events_now[index]);
    unsure[index] = (unsure[index] & ~ones) | open;
    if (index == INT && ones[0] && !events_now[INT][0]) int_clear_at = edge_count;
    if (tap_acc.valid && tap_acc.done_at < 0) tap_acc.changed[index] |= ones;
    apb_clears++;
  endfunction

  // The TAP write landed at an unknown edge between its post and the
  // capture that showed DONE. A bit with an event from two edges before the
  // post up to DONE may therefore be either.
  function automatic void tap_clear(int index, bit [15:0] ones, bit [15:0] touched,
                                    bit [15:0] after, bit ambiguous);
    bit [15:0] open;
    bit [15:0] cleared;
    open    = ambiguous ? (ones & ~after) : (ones & touched & ~after);
    cleared = ones & ~open & ~after;
    value[index]  = value[index] & ~(cleared | open);
    unsure[index] = (unsure[index] & ~(cleared | after)) | open;
    if (index == INT && cleared[0]) int_clear_at = edge_count;
    tap_clears++;
  endfunction

  // ==========================================================================
  // Register reads
  // ==========================================================================
  // A read that starts at edge start sees every event SEEN or more edges
  // before. A bit set from 0 later than that may read either way, and an
  // unsure bit takes the value read.
  function automatic void check_read(int index, bit [15:0] seen, longint start, string how);
    bit [15:0] open;
    bit [15:0] pending;
    pending = '0;
    if (tap_acc.valid && tap_acc.write && reg_index(tap_acc.addr) == index)
      pending = reg_bits(index, lanes(tap_acc.wdata, 4'hF));
    open = unsure[index] | pending;
    for (int b = 0; b < 16; b++)
      if (value[index][b] && !unsure[index][b] && set_at[index][b] > start - SEEN) open[b] = 1'b1;
    open &= reg_mask(index);
    if (((seen ^ value[index]) & reg_mask(index) & ~open) != '0)
      model_error($sformatf("%s read of %s: 0x%04h, model 0x%04h (bits open 0x%04h)", how,
                            reg_name(index), seen, value[index] & reg_mask(index), open));
    apb_bits_open += $countones(open);
    value[index]  = (value[index] & ~(unsure[index] & ~pending)) |
                    (seen & unsure[index] & ~pending);
    unsure[index] = unsure[index] & pending;
  endfunction

  function automatic string reg_name(int index);
    case (index)
      CORR:    return "ECC_CORR";
      UNCORR:  return "ECC_UNCORR";
      PARTIAL: return "ECC_PARTIAL";
      default: return "INT_STATUS.ECC";
    endcase
  endfunction

  // ==========================================================================
  // Clock side
  // ==========================================================================
  // Inputs are taken at the falling edge, where the values of the cycle are
  // stable, and used at the rising edge that ends it, so no input is read in
  // the time step in which the design or the drivers change it.
  logic                      c_psel;
  logic                      c_penable;
  logic                      c_pwrite;
  logic [11:0]               c_paddr;
  logic [31:0]               c_pwdata;
  logic [3:0]                c_pstrb;
  logic [31:0]               c_prdata;
  logic                      c_pready;
  logic                      c_pslverr;
  logic [S-1:0]              c_func_req;
  logic [S-1:0]              c_func_we;
  logic [S*SM_BE_W-1:0]      c_func_be;
  logic [S-1:0]              c_func_ready;
  logic [S-1:0]              c_func_rvalid;
  logic [S-1:0]              c_func_corr;
  logic [S-1:0]              c_func_uncorr;
  logic [S-1:0]              c_func_b_req;
  logic [S-1:0]              c_func_b_we;
  logic [S*SM_BE_W-1:0]      c_func_b_be;
  logic [S-1:0]              c_func_b_ready;
  logic [S-1:0]              c_func_b_rvalid;
  logic [S-1:0]              c_func_b_corr;
  logic [S-1:0]              c_func_b_uncorr;
  logic                      c_irq;
  logic                      c_por_n;
  logic                      c_rst_n;

  always @(negedge clk) begin
    c_psel             = psel;
    c_penable          = penable;
    c_pwrite           = pwrite;
    c_paddr            = paddr;
    c_pwdata           = pwdata;
    c_pstrb            = pstrb;
    c_prdata           = prdata;
    c_pready           = pready;
    c_pslverr          = pslverr;
    c_func_req         = func_req;
    c_func_we          = func_we;
    c_func_be          = func_be;
    c_func_ready       = func_ready;
    c_func_rvalid      = func_rvalid;
    c_func_corr        = func_corr;
    c_func_uncorr      = func_uncorr;
    c_func_b_req       = func_b_req;
    c_func_b_we        = func_b_we;
    c_func_b_be        = func_b_be;
    c_func_b_ready     = func_b_ready;
    c_func_b_rvalid    = func_b_rvalid;
    c_func_b_corr      = func_b_corr;
    c_func_b_uncorr    = func_b_uncorr;
    c_irq              = irq;
    c_por_n            = por_n;
    c_rst_n            = rst_n;
  end

  always @(posedge clk) begin
    bit [15:0] ones;
    edge_count++;

    // events of this edge
    foreach (events_now[r]) events_now[r] = '0;
    for (int s = 0; s < S; s++) begin
      if (!slot_ecc(s)) continue;
      events_now[CORR][s] = (c_func_rvalid[s] === 1'b1 && c_func_corr[s] === 1'b1) ||
                            (c_func_b_rvalid[s] === 1'b1 && c_func_b_corr[s] === 1'b1);
      events_now[UNCORR][s] = (c_func_rvalid[s] === 1'b1 && c_func_uncorr[s] === 1'b1) ||
                              (c_func_b_rvalid[s] === 1'b1 && c_func_b_uncorr[s] === 1'b1);
      events_now[PARTIAL][s] =
          (c_func_req[s] === 1'b1 && c_func_ready[s] === 1'b1 && c_func_we[s] === 1'b1 &&
           ecc_write_kind(s, c_func_be[s*SM_BE_W +: SM_BE_W]) == ECC_WRITE_PARTIAL) ||
          (slot_two_port(s) != 0 && c_func_b_req[s] === 1'b1 && c_func_b_ready[s] === 1'b1 &&
           c_func_b_we[s] === 1'b1 &&
           ecc_write_kind(s, c_func_b_be[s*SM_BE_W +: SM_BE_W]) == ECC_WRITE_PARTIAL);
    end
    events_now[INT][0] = (events_now[CORR] | events_now[UNCORR] | events_now[PARTIAL]) != '0;

    // irq against the state before this edge, except in the access cycle
    // of a write that changes its sources or enables, which may land at
    // either end of the cycle
    if (armed && reset_quiet == 0 &&
        !(c_psel === 1'b1 && c_penable === 1'b1 && c_pwrite === 1'b1 &&
          ({c_paddr[11:2], 2'b00} == SM_REG_INT_EN ||
           {c_paddr[11:2], 2'b00} == SM_REG_INT_STATUS)))
      check_irq();

    // APB: a read compared where it completes, a write applied there. A
    // write of INT_EN while the model is held is taken by the register file
    // all the same, so the enables stay unknown until the next one is seen.
    if (c_psel === 1'b1 && c_penable !== 1'b1) apb_start = edge_count;
    if (!(armed && reset_quiet == 0) && c_psel === 1'b1 && c_penable === 1'b1 &&
        c_pready === 1'b1 && c_pslverr === 1'b0 && c_pwrite === 1'b1 &&
        {c_paddr[11:2], 2'b00} == SM_REG_INT_EN) begin
      int_en_lost  = 1'b1;
      int_en_known = 1'b0;
    end
    if (armed && reset_quiet == 0 && c_psel === 1'b1 && c_penable === 1'b1 && c_pready === 1'b1 &&
        c_pslverr === 1'b0) begin
      int index;
      index = reg_index({c_paddr[11:2], 2'b00});
      if (c_pwrite === 1'b1) begin
        ones = reg_bits(index, lanes(c_pwdata, c_pstrb));
        if (index >= 0) apb_clear(index, ones);
        if ({c_paddr[11:2], 2'b00} == SM_REG_INT_EN) begin
          bit [31:0] data;
          data          = lanes(c_pwdata, c_pstrb);
          if (c_pstrb[0]) int_en[7:0] = data[7:0];
          if (c_pstrb[1]) int_en[8] = data[8];
          int_en_at     = edge_count;
          if (c_pstrb[1:0] == 2'b11) begin
            int_en_lost  = 1'b0;
            int_en_known = 1'b1;
          end
        end
      end else if (index >= 0) begin
        check_read(index, reg_bits(index, c_prdata), apb_start, "APB");
        apb_reads_checked++;
      end
    end

    // TAP posts and captures, then the events
    tap_edge();
    for (int r = 0; r < REGS; r++) begin
      for (int b = 0; b < 16; b++)
        if (events_now[r][b] && (!value[r][b] || unsure[r][b])) set_at[r][b] = edge_count;
      value[r]  |= events_now[r];
      unsure[r] &= ~events_now[r];
      if (tap_acc.valid) begin
        if (tap_acc.done_at < 0) tap_acc.touched[r] |= events_now[r];
        else tap_acc.after[r] |= events_now[r];
        if (tap_acc.done_at < 0) tap_acc.changed[r] |= events_now[r];
      end
      events_back[r][2] = events_back[r][1];
      events_back[r][1] = events_back[r][0];
      events_back[r][0] = events_now[r];
    end

    // A core reset clears the bits by its fourth edge, and no event comes
    // until some edges after its release
    if (c_por_n !== 1'b1 || c_rst_n !== 1'b1) reset_quiet = 5;
    else if (reset_quiet > 0) reset_quiet--;
    if (reset_quiet > 0 || !armed) clear_model();
  end

  // irq is the OR of the enabled sources. With the ECC source enabled and
  // set for SEEN edges it must be high, and with every other source masked
  // and the ECC source clear or masked for SEEN edges it must be low.
  function automatic void check_irq();
    bit settled;
    bit ecc_on;
    bit ecc_off;
    if (!int_en_known || edge_count - int_en_at <= SEEN) return;
    if (tap_acc.valid && tap_acc.write && reg_index(tap_acc.addr) == INT) return;
    settled = !unsure[INT][0] && events_back[INT][0] == '0 && events_back[INT][1] == '0 &&
              events_back[INT][2] == '0;
    ecc_on  = int_en[SM_INT_ECC] && value[INT][0] && !unsure[INT][0] &&
              edge_count - set_at[INT][0] > SEEN;
    ecc_off = !int_en[SM_INT_ECC] ||
              (settled && !value[INT][0] && edge_count - int_clear_at > SEEN);
    if (ecc_on) begin
      irq_checked++;
      if (c_irq !== 1'b1) model_error("irq low with INT_STATUS.ECC set and enabled");
    end else if (ecc_off && int_en[7:0] == '0) begin
      irq_checked++;
      if (c_irq !== 1'b0)
        model_error($sformatf("irq %b with INT_EN 0x%03h and INT_STATUS.ECC clear", c_irq,
                              int_en));
    end
  endfunction

  // ==========================================================================
  // TAP side
  // ==========================================================================
  // The monitor follows the TAP state from tms and decodes every ACCESS
  // scan. A capture shows DONE in bit 0, the status in bits 3:2 and the read
  // data in bits 45:14 of the last finished access.
  sm_tb_jtag_pkg::sm_tap_watch tap_watch = new();

  // trst_n and por_n both reset the TAP
  always @(posedge tck or negedge trst_n or negedge por_n) begin
    sm_tb_jtag_pkg::access_scan_t scan;
    if (trst_n !== 1'b1 || por_n !== 1'b1) tap_watch.reset();
    else if (tap_watch.step(tms === 1'b1, tdi === 1'b1, tdo === 1'b1, scan)) tap_update(scan);
  end

  // An ACCESS scan that reached Update-DR: its capture, then its post
  function automatic void tap_update(sm_tb_jtag_pkg::access_scan_t scan);
    tap_capture_flag = 1'b1;
    tap_capture_len  = scan.length;
    tap_capture_bits = scan.captured;
    if (scan.post) begin
      tap_post_flag  = 1'b1;
      tap_post_write = scan.write;
      tap_post_addr  = scan.addr;
      tap_post_wdata = scan.wdata;
    end
    if (scan.lost) begin
      tap_unknown_scans++;
      tb_note($sformatf("%m: ACCESS scan of %0d bits, whose GO is not seen; sticky bits open",
                        scan.length));
      for (int r = 0; r < REGS; r++) unsure[r] = reg_mask(r);
      int_en_known = 1'b0;
    end
  endfunction

  // Clock side of the TAP: the capture first, because it shows the state
  // before this scan's post
  function automatic void tap_edge();
    if (tap_capture_flag) begin
      tap_capture_flag = 1'b0;
      tap_capture(tap_capture_len, tap_capture_bits);
    end
    if (tap_post_flag) begin
      tap_post_flag = 1'b0;
      tap_post();
    end
  endfunction

  function automatic void tap_post();
    tap_access_t acc;
    int          index;
    index = reg_index(tap_post_addr);
    acc.valid     = 1'b1;
    acc.write     = tap_post_write;
    acc.addr      = tap_post_addr;
    acc.wdata     = tap_post_wdata;
    acc.ambiguous = tap_acc.valid;
    acc.posted_at = edge_count;
    acc.done_at   = -1;
    for (int r = 0; r < REGS; r++) begin
      acc.touched[r]     = events_back[r][0] | events_back[r][1];
      acc.after[r]       = '0;
      acc.snap_value[r]  = value[r];
      acc.snap_unsure[r] = unsure[r];
      acc.changed[r]     = events_back[r][0] | events_back[r][1] | events_back[r][2];
    end
    // an earlier post still open may or may not have run
    if (tap_acc.valid) tap_resolve(1'b1, 1'b1);
    tap_acc          = acc;
    tap_read_waiting = 1'b0;
    if (acc.write && tap_post_addr == SM_REG_INT_EN) int_en_known = 1'b0;
  endfunction

  function automatic void tap_capture(int len, bit [45:0] bits);
    if (len < 1) return;
    if (bits[0] && tap_acc.valid && tap_acc.done_at < 0) tap_acc.done_at = edge_count;
    if (len >= 4 && bits[0] && tap_acc.valid && tap_acc.done_at >= 0)
      tap_resolve(bits[3:2] == 2'd0, 1'b0);
    if (len >= sm_tb_jtag_pkg::ACCESS_W && bits[0] && tap_read_waiting) begin
      tap_read_waiting = 1'b0;
      if (bits[3:2] == 2'd0) tap_read_check(reg_bits(reg_index(tap_read_done.addr), bits[45:14]));
    end
  endfunction

  // ran: the status was OK. open: the outcome is not known.
  function automatic void tap_resolve(bit ran, bit open);
    int index;
    index = reg_index(tap_acc.addr);
    if (tap_acc.write) begin
      if (index >= 0 && (ran || open))
        tap_clear(index, reg_bits(index, tap_acc.wdata), tap_acc.touched[index],
                  tap_acc.after[index], open || tap_acc.ambiguous);
      if (tap_acc.addr == SM_REG_INT_EN) begin
        if (open || tap_acc.ambiguous) int_en_known = 1'b0;
        else begin
          if (ran) int_en = tap_acc.wdata[8:0];
          int_en_known = 1'b1;
          int_en_lost  = 1'b0;
          int_en_at    = edge_count;
        end
      end
    end else if (index >= 0 && ran && !open && !tap_acc.ambiguous) begin
      tap_read_done    = tap_acc;
      tap_read_waiting = 1'b1;
    end
    tap_acc.valid = 1'b0;
  endfunction

  // A TAP read samples the register at an unknown edge between its post and
  // DONE, so only bits that held one known value all that time are compared.
  function automatic void tap_read_check(bit [15:0] seen);
    int        index;
    bit [15:0] stable;
    index  = reg_index(tap_read_done.addr);
    stable = reg_mask(index) & ~tap_read_done.snap_unsure[index] & ~tap_read_done.changed[index];
    for (int b = 0; b < 16; b++)
      if (tap_read_done.snap_value[index][b] &&
          set_at[index][b] > tap_read_done.posted_at - SEEN)
        stable[b] = 1'b0;
    if (((seen ^ tap_read_done.snap_value[index]) & stable) != '0)
      model_error($sformatf("TAP read of %s: 0x%04h, model 0x%04h on bits 0x%04h",
                            reg_name(index), seen, tap_read_done.snap_value[index], stable));
    tap_reads_checked++;
  endfunction

  // ==========================================================================
  // Reads through the TAP at random times
  // ==========================================================================
  // +ECC_PROBE=<n> reads one of the four registers through the TAP about
  // every n cycles, for tests that leave the TAP to the monitor. A por_n
  // puts the TAP in Test-Logic-Reset, so a scan it cuts is dropped and the
  // driver starts again from there.
  int          probe_gap;
  int unsigned por_falls;
  int unsigned probe_falls;
  bit          probe_done;

  always @(negedge por_n) por_falls++;

  // Rising tck edges since por_n rose, counted to 2
  int unsigned por_tck_edges;

  always @(posedge tck or negedge por_n) begin
    if (por_n !== 1'b1) por_tck_edges = 0;
    else if (por_tck_edges < 2) por_tck_edges++;
  end

  // The two-instance bench ties its TAPs idle and has no driver, so it
  // defines SM_TB_NO_TAP_DRIVER and the probe is left out
`ifndef SM_TB_NO_TAP_DRIVER
  // Static flags, because a fork branch may work on its own copy of an
  // automatic variable
  task automatic probe_access(bit [11:0] addr, output bit cut);
    bit [1:0]  status;
    bit [31:0] rdata;
    probe_falls = por_falls;
    probe_done  = 1'b0;
    fork
      begin
        tb.jtag.clear_core_reset();
        tb.jtag.access(1'b0, addr, 32'h0, status, rdata);
        probe_done = 1'b1;
      end
      wait (por_falls != probe_falls);
    join_any
    disable fork;
    cut = !probe_done;
    if (cut) tb.jtag.forget();
  endtask
`endif

  initial begin
    foreach (value[r]) begin
      value[r]  = '0;
      unsure[r] = '0;
      foreach (set_at[r, b]) set_at[r][b] = 0;
      foreach (events_back[r, k]) events_back[r][k] = '0;
    end
    edge_count    = 0;
    apb_start     = 0;
    reset_quiet   = 5;
    int_en        = '0;
    int_en_known  = 1'b1;
    int_en_lost   = 1'b0;
    tap_acc.valid = 1'b0;
    if ($value$plusargs("ECC_PROBE=%d", probe_gap)) begin
`ifdef SM_TB_NO_TAP_DRIVER
      tb_error($sformatf("%m: +ECC_PROBE given, but the bench has no TAP driver"));
`else
      bit [11:0]   targets[4];
      int unsigned falls;
      targets = '{SM_REG_ECC_CORR, SM_REG_ECC_UNCORR, SM_REG_ECC_PARTIAL, SM_REG_INT_STATUS};
      falls   = 0;
      forever begin
        bit cut;
        repeat ($urandom_range(2 * probe_gap, 1)) @(posedge clk);
        if (!armed || por_n !== 1'b1 || rst_n !== 1'b1) continue;

        // The TAP leaves the reset of por_n only at the second tck edge after
        // its release. A scan started before then finds the TAP still held in
        // Test-Logic-Reset, out of step with the driver.
        if (por_tck_edges < 2) continue;
        if (falls != por_falls) begin
          tb.jtag.forget();
          falls = por_falls;
        end
        probe_access(targets[$urandom_range(3, 0)], cut);
        if (!cut) probes++;
        if (probes % 16 == 15 && tap_reads_checked == 0)
          tb_error($sformatf("%m: %0d probes, but no TAP read was compared", probes));
      end
`endif
    end
  end

  final begin
    tb_note($sformatf("%m: %0d APB reads (%0d bits open), %0d TAP reads, %0d APB and %0d TAP clears, irq checked in %0d cycles, %0d probes, %0d scans not decoded",
                      apb_reads_checked, apb_bits_open, tap_reads_checked, apb_clears,
                      tap_clears, irq_checked, probes, tap_unknown_scans));
  end

endmodule

bind sm_sys_node sm_tb_ecc_sticky u_ecc_sticky (
    .clk          (clk),
    .tck          (tck),
    .por_n        (por_n),
    .rst_n        (rst_n),
    .trst_n       (trst_n),
    .psel         (apb.psel),
    .penable      (apb.penable),
    .pwrite       (apb.pwrite),
    .paddr        (apb.paddr),
    .pwdata       (apb.pwdata),
    .pstrb        (apb.pstrb),
    .prdata       (apb.prdata),
    .pready       (apb.pready),
    .pslverr      (apb.pslverr),
    .tms          (tms),
    .tdi          (tdi),
    .tdo          (tdo),
    .func_req     (func_req),
    .func_we      (func_we),
    .func_be      (func_be),
    .func_ready   (func_ready),
    .func_rvalid  (func_rvalid),
    .func_corr    (func_corr),
    .func_uncorr  (func_uncorr),
    .func_b_req   (func_b_req),
    .func_b_we    (func_b_we),
    .func_b_be    (func_b_be),
    .func_b_ready (func_b_ready),
    .func_b_rvalid(func_b_rvalid),
    .func_b_corr  (func_b_corr),
    .func_b_uncorr(func_b_uncorr),
    .irq          (irq)
);
