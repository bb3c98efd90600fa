// ============================================================================
// tests_repair.svh : analyzer, repair registers and fuse tests
// ============================================================================

localparam bit [31:0] RP_MERGE   = 32'h1 << SM_RCMD_MERGE;
localparam bit [31:0] RP_PROGRAM = 32'h1 << SM_RCMD_PROGRAM;
localparam bit [31:0] RP_CLEAR   = 32'h1 << SM_RCMD_CLEAR;

// Expected repair state of the block, kept beside the design
rr_block rp_block;
rr_map   rp_maps[S];

// ============================================================================
// Register helpers
// ============================================================================
function automatic bit [11:0] rp_reg(int m, int k);
  return SM_REG_REPAIR_SLOT + 12'(SM_REPAIR_SLOT_STRIDE * m + 4 * k);
endfunction

task automatic rp_status(output bit [31:0] status);
  reg_read(SM_REG_REPAIR_STATUS, status);
endtask

// Poll until the fuse load has ended
task automatic rp_wait_loaded(string what, int max_reads = 4000);
  bit [31:0] status;
  int        count = 0;
  do begin
    rp_status(status);
    count++;
  end while ((status[SM_RSTAT_LOADING] || !status[SM_RSTAT_LOADED]) && count < max_reads);
  if (status[SM_RSTAT_LOADING] || !status[SM_RSTAT_LOADED])
    tb_error($sformatf("%s: fuse load not finished, REPAIR_STATUS 0x%02h", what, status[7:0]));
endtask

// Poll until a merge or program has ended, counting cycles
task automatic rp_wait_idle(string what, int max_cycles, output int cycles);
  bit [31:0] status;
  longint    start = cycle;
  do rp_status(status);
  while (status[SM_RSTAT_BUSY] && cycle - start < max_cycles);
  cycles = int'(cycle - start);
  if (status[SM_RSTAT_BUSY])
    tb_error($sformatf("%s: REPAIR_STATUS.BUSY after %0d cycles", what, cycles));
endtask

task automatic rp_command(bit [31:0] command, string what, int max_cycles = 200000);
  int cycles;
  reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_REPAIR);
  reg_write_expect(SM_REG_REPAIR_CTRL, command, 1'b0, what);
  rp_wait_idle(what, max_cycles, cycles);
endtask

task automatic rp_expect_status(bit [7:0] expected, bit [7:0] mask, string what);
  reg_check(SM_REG_REPAIR_STATUS, 32'(expected), what, 32'(mask));
endtask

// REPAIR words 0 to 4 of the given memories, LOAD_ERR and FUSE_USED
// against the model
task automatic rp_check_block(string what, bit [15:0] slots = '1);
  bit [31:0] data;
  for (int m = 0; m < S; m++)
    for (int k = 0; k <= SM_SPARE_WORDS && slots[m]; k++) begin
      reg_read(rp_reg(m, k), data);
      if (data !== rp_block.slot[m].reg_word(k))
        tb_error($sformatf("%s: REPAIR[%0d][%0d] reads 0x%08h, expected 0x%08h (%s)", what, m, k,
                           data, rp_block.slot[m].reg_word(k), rp_block.slot[m].describe()));
    end
  reg_check(SM_REG_LOAD_ERR, 32'(rp_block.load_err), {what, ": LOAD_ERR"});
  reg_check(SM_REG_FUSE_USED, {23'd0, rp_block.fuse_used == SM_FUSE_RECORDS, 8'(rp_block.fuse_used)},
            {what, ": FUSE_USED"});
  tb_check(infield_alarm === (rp_block.load_err != '0),
           $sformatf("%s: infield_alarm %b with LOAD_ERR 0x%04h", what, infield_alarm,
                     rp_block.load_err));
endtask

// Allocation registers of one memory as an allocation, words in register order
task automatic rp_read_alloc(int m, output rr_alloc a, output int order[$]);
  bit [31:0] col;
  bit [31:0] w01;
  bit [31:0] w23;
  bit [31:0] verdict;
  a = new();
  order.delete();
  reg_read(SM_REG_REPAIRABLE, verdict);
  reg_read(rp_reg(m, 5), col);
  reg_read(rp_reg(m, 6), w01);
  reg_read(rp_reg(m, 7), w23);
  a.feasible  = verdict[m];
  a.col_valid = col[16];
  a.col_bit   = int'(col[6:0]);
  if (w01[15]) order.push_back(int'(w01[13:0]));
  if (w01[31]) order.push_back(int'(w01[29:16]));
  if (w23[15]) order.push_back(int'(w23[13:0]));
  if (w23[31]) order.push_back(int'(w23[29:16]));
  a.words = order;
  if (((col & ~32'h0001_007F) | (w01 & 32'h4000_4000) | (w23 & 32'h4000_4000)) != '0)
    tb_error($sformatf("memory %0d: allocation registers with bits outside their fields: %08h %08h %08h",
                       m, col, w01, w23));
  if (!verdict[m] && (col != '0 || w01 != '0 || w23 != '0))
    tb_error($sformatf("memory %0d: allocation %08h %08h %08h shown without REPAIRABLE", m, col,
                       w01, w23));
  if ((!w01[15] && (w01[31] || w23[15] || w23[31])) || (!w01[31] && (w23[15] || w23[31])) ||
      (!w23[15] && w23[31]))
    tb_error($sformatf("memory %0d: new words not packed from 0: %08h %08h", m, w01, w23));
endtask

// ============================================================================
// Fault maps in the macro models
// ============================================================================
// The macro model has stuck-at cells only, so a cell that fails every read
// becomes stuck at a random value. Every stuck cell still fails some read of
// March C-, so the set of failing bits per word does not change.
function automatic void rp_make_stuck(rr_map m);
  rr_defect_t kept[$];
  bit         seen[longint];
  foreach (m.defects[i]) begin
    rr_defect_t d   = m.defects[i];
    longint     key = longint'(d.addr) * 128 + d.bit_idx;
    if (seen.exists(key)) continue;
    seen[key] = 1'b1;
    if (d.kind == RR_BAD) d.kind = $urandom_range(1, 0) ? RR_STUCK1 : RR_STUCK0;
    kept.push_back(d);
  end
  m.defects = kept;
endfunction

function automatic void rp_inject(rr_map m);
  foreach (m.defects[i]) begin
    fault_t f;
    f.kind      = FK_SAF;
    f.slot      = m.slot;
    f.addr      = m.defects[i].addr;
    f.bit_idx   = m.defects[i].bit_idx;
    f.aggr_addr = 0;
    f.aggr_bit  = 0;
    f.value     = (m.defects[i].kind == RR_STUCK1);
    f.value2    = 1'b0;
    f.delay     = 0;
    mem[m.slot].add_fault(f);
  end
endfunction

// A wafer-sort map: no prior repair, raw, stuck cells only, injected
function automatic rr_map rp_wafer_map(int slot);
  rr_map m;
  m = random_map(slot, 1'b0);
  m.prior = new();
  m.raw   = 1'b1;
  rp_make_stuck(m);
  rp_inject(m);
  return m;
endfunction

// A map of chosen stuck cells
function automatic rr_map rp_cells(int slot, int addrs[$], int bits[$]);
  rr_map m = new(slot);
  foreach (addrs[i]) m.add(addrs[i], bits[i], $urandom_range(1, 0) ? RR_STUCK1 : RR_STUCK0);
  rp_inject(m);
  return m;
endfunction

// ============================================================================
// Runs
// ============================================================================
// March C- on the given memories in one parallel session, solid background
task automatic rp_march(bit [15:0] slots, bit raw, bit bira_en, string what,
                        int max_cycles = 600000, bit log_en = 1'b0, int addr_hi = 16'h3FFF);
  bit ok;
  reg_write(SM_REG_REPAIR_MODE, {30'd0, bira_en, raw});
  reg_write(SM_REG_MODE, mode_word(1'b1, SM_ALGO_MARCHC, log_en));
  reg_write(SM_REG_BGSEL, 32'h1);
  reg_write(SM_REG_LOOPS, 32'h1);
  set_window(0, addr_hi);
  set_slots(slots);
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b0, {what, ": START"});
  wait_done(max_cycles, ok);
endtask

// A run that must pass on the given memories, with the first fail records
// printed when it does not. Only runs with LOG_EN have records.
task automatic rp_expect_pass(bit [15:0] slots, string what);
  bit [31:0] slot_fail;
  bit [31:0] w0;
  bit [31:0] w1;
  reg_read(SM_REG_SLOT_FAIL, slot_fail);
  if ((slot_fail & 32'(slots)) == '0) return;
  tb_error($sformatf("%s: SLOT_FAIL 0x%04h on memories that must pass (0x%04h)", what,
                     slot_fail[15:0], slots));
  for (int n = 0; n < 8; n++) begin
    reg_read(SM_REG_FIFO_DATA0, w0);
    if (!w0[31]) break;
    reg_read(SM_REG_FIFO_DATA1, w1);
    $display("  fail record %0d: %s", n, sm_ref_pkg::rec_fields(w0, w1));
  end
endtask

// The REPAIR interrupt of a load, merge or program end, then cleared
task automatic rp_expect_irq(string what);
  bit [31:0] data;
  reg_read(SM_REG_INT_STATUS, data);
  if (!data[SM_INT_REPAIR])
    tb_error($sformatf("%s: INT_STATUS 0x%02h without the REPAIR interrupt", what, data[7:0]));
  reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_REPAIR);
endtask

// Expected verdicts of a run from each memory's map and the current repair,
// checked against SLOT_FAIL, REPAIRABLE, UNREPAIRABLE and the allocation.
// Returns the allocations read, in register order, for a merge.
task automatic rp_check_run(bit [15:0] slots, bit raw, bit bira_en, string what,
                            output rr_alloc seen[S], output int order[S][$],
                            output bit [15:0] repairable);
  bit [31:0] slot_fail;
  bit [31:0] slot_done;
  bit [31:0] rep;
  bit [31:0] unrep;

  reg_read(SM_REG_SLOT_FAIL, slot_fail);
  reg_read(SM_REG_SLOT_DONE, slot_done);
  reg_read(SM_REG_REPAIRABLE, rep);
  reg_read(SM_REG_UNREPAIRABLE, unrep);
  repairable = '0;
  tb_check_eq(slot_done, slots, {what, ": SLOT_DONE"});

  for (int m = 0; m < S; m++) begin
    rr_fail_t fails[$];
    rr_alloc  expected;
    string    label;

    seen[m] = new();
    order[m].delete();
    if (!slots[m]) begin
      if (rep[m] || unrep[m]) tb_error($sformatf("%s: verdict of untested memory %0d", what, m));
      continue;
    end
    rp_maps[m].raw   = raw;
    rp_maps[m].prior = rp_block.slot[m].as_prior();
    march_cminus_fails(rp_maps[m], fails);
    expected = repair_search(rp_maps[m].width, rp_maps[m].prior, fails);
    label    = $sformatf("%s: memory %0d (%s, %0d fails)", what, m, rp_maps[m].describe(),
                         fails.size());

    if (slot_fail[m] !== (fails.size() != 0))
      tb_error($sformatf("%s: SLOT_FAIL %b", label, slot_fail[m]));
    // a run without the analyzers keeps the last verdicts, which the
    // callers check themselves
    if (!bira_en) continue;

    if (rep[m] !== expected.feasible || unrep[m] !== !expected.feasible)
      tb_error($sformatf("%s: REPAIRABLE %b UNREPAIRABLE %b, expected %s", label, rep[m], unrep[m],
                         expected.describe()));
    rp_read_alloc(m, seen[m], order[m]);
    if (!seen[m].same(expected))
      tb_error($sformatf("%s: allocation %s, expected %s", label, seen[m].describe(),
                         expected.describe()));
    if (seen[m].feasible) repairable[m] = 1'b1;
  end
endtask

task automatic rp_merge(bit [15:0] repairable, rr_alloc alloc[S], int order[S][$], string what,
                        bit [15:0] check_slots = '1);
  rp_command(RP_MERGE, {what, ": MERGE"}, 40);
  rp_expect_status(8'h0A, 8'h7C, {what, ": MERGED"});
  rp_expect_irq({what, ": MERGE"});
  for (int m = 0; m < S; m++) if (repairable[m]) rp_block.merge(m, alloc[m], order[m]);
  rp_check_block({what, " after MERGE"}, check_slots);
  reg_check(SM_REG_REPAIRABLE, 32'h0, {what, ": REPAIRABLE cleared by MERGE"});
  reg_check(SM_REG_UNREPAIRABLE, 32'h0, {what, ": UNREPAIRABLE cleared by MERGE"});
endtask

// PROGRAM against the model's request list
task automatic rp_program(string what, bit expect_full = 1'b0, bit [15:0] check_slots = '1);
  rr_pgm_t reqs[$];
  bit      full;
  int      first;
  first = fuse.programs.size();
  full  = fuse_program(rp_block, reqs);
  tb_check(full == expect_full, $sformatf("%s: model full %b, test expects %b", what, full,
                                          expect_full));
  rp_command(RP_PROGRAM, {what, ": PROGRAM"});
  if (fuse.programs.size() - first != reqs.size())
    tb_error($sformatf("%s: %0d program requests, expected %0d", what,
                       fuse.programs.size() - first, reqs.size()));
  for (int i = 0; i < reqs.size() && first + i < fuse.programs.size(); i++)
    if (fuse.programs[first + i].addr != reqs[i].addr ||
        fuse.programs[first + i].data != reqs[i].data)
      tb_error($sformatf("%s: program request %0d is record %0d data %08h, expected %0d %08h", what,
                         i, fuse.programs[first + i].addr, fuse.programs[first + i].data,
                         reqs[i].addr, reqs[i].data));
  rp_expect_status(full ? 8'h22 : 8'h12, 8'h7C, {what, ": program end"});
  rp_expect_irq({what, ": PROGRAM"});
  rp_check_block({what, " after PROGRAM"}, check_slots);
endtask

// Power-on reset with the fuse log restarted while por_n is low
task automatic rp_por(int cycles);
  @(posedge clk);
  #(2.0);
  por_n = 1'b0;
  fuse.reset_log();
  repeat (cycles) @(posedge clk);
  #(4.0);
  por_n = 1'b1;
endtask

// Power-on reset, then the load against the model of the array
task automatic rp_por_reload(string what);
  rp_por(4);
  rp_wait_loaded(what);
  rp_expect_irq({what, ": load"});
  rp_block = fuse_load(fuse.cells);
  rp_check_block({what, " after the load"});
  tb_check(fuse.reads == SM_FUSE_RECORDS,
           $sformatf("%s: %0d fuse reads after por_n, expected %0d", what, fuse.reads,
                     SM_FUSE_RECORDS));
  foreach (fuse.read_addrs[i])
    if (fuse.read_addrs[i] != i) begin
      tb_error($sformatf("%s: fuse read %0d is record %0d", what, i, fuse.read_addrs[i]));
      break;
    end
endtask

// Start of every repair test: load of the array as preloaded
task automatic rp_setup(string what);
  rp_wait_loaded(what);
  rp_expect_irq({what, ": load"});
  rp_block = fuse_load(fuse.cells);
  foreach (rp_maps[m]) rp_maps[m] = new(m);
  rp_check_block({what, " after power-on"});
endtask

// ============================================================================
// Use case 1: wafer sort
// ============================================================================
task automatic test_repair_wafer_sort();
  bit [15:0] slots;
  bit [15:0] repairable;
  bit [15:0] retest_pass;
  rr_alloc   alloc[S];
  int        order[S][$];
  int        count_rep;
  string     fused[S];

  if (!$value$plusargs("REPAIR_SLOTS=%h", slots)) slots = 16'hFFFF;
  rp_setup("wafer sort");
  for (int m = 0; m < S; m++) begin
    if (!slots[m]) continue;
    rp_maps[m] = rp_wafer_map(m);
    tb_note($sformatf("memory %0d: %s", m, rp_maps[m].describe()));
  end

  // raw test with the analyzers on
  rp_march(slots, 1'b1, 1'b1, "raw test");
  rp_check_run(slots, 1'b1, 1'b1, "raw test", alloc, order, repairable);
  count_rep = $countones(repairable);
  $display("wafer sort: %0d of %0d memories repairable", count_rep, $countones(slots));

  // soft repair and re-test with repair on
  rp_merge(repairable, alloc, order, "wafer sort");
  rp_march(slots, 1'b0, 1'b1, "re-test");
  rp_check_run(slots, 1'b0, 1'b1, "re-test", alloc, order, retest_pass);
  reg_check(SM_REG_SLOT_FAIL, 32'h0, "re-test: every repairable memory passes",
            32'(repairable));

  // fuse it, power-cycle, reload the same repair and test again
  rp_program("wafer sort");
  foreach (fused[m]) fused[m] = rp_block.slot[m].describe();
  rp_por_reload("wafer sort");
  foreach (fused[m])
    tb_check(rp_block.slot[m].describe() == fused[m],
             $sformatf("memory %0d reloads %s, programmed %s", m, rp_block.slot[m].describe(),
                       fused[m]));
  rp_march(slots, 1'b0, 1'b1, "test after reload");
  rp_check_run(slots, 1'b0, 1'b1, "test after reload", alloc, order, retest_pass);
  reg_check(SM_REG_SLOT_FAIL, 32'h0, "after reload: every repairable memory passes",
            32'(repairable));
endtask

// ============================================================================
// Reset during the fuse load
// ============================================================================
// Records spread over the array, so the load has state to lose at every point
task automatic rp_preload_some();
  fuse.clear();
  fuse.preload(0, fuse_record(1, 1'b0, 17));
  fuse.preload(1, fuse_record(5, 1'b1, 3));
  fuse.preload(2, fuse_record(12, 1'b0, 63));
  fuse.preload(40, fuse_record(1, 1'b0, 999));
  fuse.preload(90, fuse_record(9, 1'b1, 23));
  fuse.preload(126, fuse_record(0, 1'b0, 16383));
endtask

// Both functional ports not ready while the load runs, reported once a load
bit rp_watch_ready;
bit rp_ready_seen;

always @(posedge clk) begin
  if (rp_watch_ready && !rp_ready_seen && por_n === 1'b1 && fuse.reads < SM_FUSE_RECORDS &&
      (func_ready !== '0 || func_b_ready !== '0)) begin
    rp_ready_seen = 1'b1;
    tb_error($sformatf("functional port ready during the fuse load, record %0d: A %04h B %04h",
                       fuse.reads, func_ready, func_b_ready));
  end
end

// Wait until the model has answered n reads since its log was reset
task automatic rp_wait_reads(int n);
  int count = 0;
  while (fuse.reads < n && count < 20000) begin
    wait_clk(1);
    count++;
  end
  if (fuse.reads < n) tb_error($sformatf("fuse load stalled at %0d reads", fuse.reads));
endtask

// An APB read of REPAIR_STATUS set up in the first cycle after a reset ends
task automatic rp_first_access(string what, int expect_loading);
  bit [31:0] data;
  bit        err;
  apb.read(SM_REG_REPAIR_STATUS, data, err);
  if (err) tb_error($sformatf("%s: first access refused", what));
  else if (expect_loading >= 0 && data[SM_RSTAT_LOADING] !== 1'(expect_loading))
    tb_error($sformatf("%s: first access reads REPAIR_STATUS 0x%02h, LOADING expected %b", what,
                       data[7:0], expect_loading));
endtask

task automatic test_repair_load_reset();
  int points[4] = '{0, 3, 41, 127};

  rp_preload_some();
  fuse.rd_lat_min = 2;
  fuse.rd_lat_max = 5;
  for (int s = 0; s < S; s++) owner[s].check_ready = 1'b0;
  rp_por_reload("load reset setup");

  // por_n alone: the load starts again from record 0
  foreach (points[i]) begin
    string what = $sformatf("por_n at record %0d", points[i]);
    rp_por(3);
    rp_watch_ready = 1'b1;
    rp_ready_seen  = 1'b0;
    rp_wait_reads(points[i]);
    rp_por(3);
    @(posedge clk);
    rp_first_access(what, 1);
    rp_wait_reads(SM_FUSE_RECORDS);
    rp_wait_loaded(what);
    rp_watch_ready = 1'b0;
    rp_block = fuse_load(fuse.cells);
    rp_check_block(what);
    tb_check(fuse.read_addrs.size() > 0 && fuse.read_addrs[0] == 0,
             $sformatf("%s: load did not restart at record 0", what));
    tb_check(fuse.reads == SM_FUSE_RECORDS,
             $sformatf("%s: %0d reads after the reset", what, fuse.reads));
  end

  // rst_n alone: the load goes on and is not repeated
  foreach (points[i]) begin
    string what = $sformatf("rst_n at record %0d", points[i]);
    int    last;
    rp_por(3);
    rp_wait_reads(points[i]);
    pulse_rst(4, 3.0, 6.0);
    @(posedge clk);
    rp_first_access(what, points[i] < 100 ? 1 : -1);
    rp_wait_loaded(what);
    wait_clk(50);
    rp_check_block(what);
    tb_check(fuse.reads == SM_FUSE_RECORDS,
             $sformatf("%s: %0d reads, the load was disturbed or repeated", what, fuse.reads));
    last = -1;
    foreach (fuse.read_addrs[n]) begin
      if (fuse.read_addrs[n] != last + 1) begin
        tb_error($sformatf("%s: read %0d of record %0d after record %0d", what, n,
                           fuse.read_addrs[n], last));
        break;
      end
      last = fuse.read_addrs[n];
    end
  end

  // rst_n after the load: no second load
  fuse.reset_log();
  pulse_rst(4);
  wait_clk(600);
  tb_check(fuse.reads == 0, $sformatf("core reset after the load read %0d records", fuse.reads));
  rp_expect_status(8'h02, 8'h03, "core reset after the load");
  for (int s = 0; s < S; s++) owner[s].check_ready = 1'b1;
endtask

// ============================================================================
// R4: a core reset keeps the soft repair
// ============================================================================
// Both runs stop at word 9215, above the highest faulty cell and below
// the end of slot 0. The other slots lie wholly inside the window, and the
// rest of slot 0 would only add fault-free words to both runs.
task automatic test_repair_core_reset_keeps();
  bit [15:0] slots  = 16'h1421;   // slots 0, 5, 10, 12
  int        last   = 9215;
  bit [15:0] repairable;
  rr_alloc   alloc[S];
  int        order[S][$];

  rp_setup("core reset");
  rp_maps[0]  = rp_cells(0, '{100, 2000, 9000}, '{3, 71, 72});
  rp_maps[5]  = rp_cells(5, '{1, 2, 3, 4, 5}, '{6, 6, 6, 6, 6});
  rp_maps[10] = rp_cells(10, '{776, 0}, '{0, 47});
  rp_maps[12] = rp_cells(12, '{9, 9, 10}, '{1, 2, 12});

  rp_march(slots, 1'b1, 1'b1, "raw test", 600000, 1'b0, last);
  rp_check_run(slots, 1'b1, 1'b1, "raw test", alloc, order, repairable);
  tb_check(repairable == slots, $sformatf("every memory repairable: %04h", repairable));
  rp_merge(repairable, alloc, order, "core reset");

  pulse_rst(4);
  wait_clk(20);
  rp_check_block("after the core reset");
  reg_check(SM_REG_REPAIR_MODE, 32'h0, "REPAIR_MODE reset by the core reset");
  rp_expect_status(8'h02, 8'h7F, "REPAIR_STATUS after the core reset");
  reg_check(SM_REG_REPAIRABLE, 32'h0, "REPAIRABLE cleared by the core reset");

  rp_march(slots, 1'b0, 1'b0, "re-test after the core reset", 600000, 1'b1, last);
  rp_expect_pass(slots, "re-test after the core reset");
endtask

// ============================================================================
// R6: read of a spare word, then a write of it in the next cycle
// ============================================================================
// Spare words on latency-2 slots whose macro words are stuck, so only the
// spare register can give the right data. Slots 3 and 11 have two ports.
task automatic test_repair_spare_read_write();
  int        slots[5] = '{0, 5, 13, 3, 11};
  int        addr[5]  = '{4097, 200, 4999, 1500, 1023};
  bit [15:0] mask     = 16'h2829;

  fuse.clear();
  foreach (slots[i]) fuse.preload(i, fuse_record(slots[i], 1'b0, addr[i]));
  rp_por_reload("spare read-write setup");
  foreach (rp_maps[m]) rp_maps[m] = new(m);
  foreach (slots[i]) begin
    int bits[$];
    int addrs[$];
    tb_check(slot_rd_lat(slots[i]) == 2, $sformatf("slot %0d has read latency 2", slots[i]));
    for (int b = 0; b <= slot_width(slots[i]); b++) begin
      addrs.push_back(addr[i]);
      bits.push_back(b);
    end
    rp_maps[slots[i]] = rp_cells(slots[i], addrs, bits);
  end

  // test path: March C- reads then writes every word in consecutive cycles,
  // on both ports of the two-port slots. The run stops at word 4999, the
  // last of slot 13, which holds the other slots whole and slot 0 up to
  // past its spare word.
  rp_march(mask, 1'b0, 1'b0, "repaired March C-", 600000, 1'b1, 4999);
  rp_expect_pass(mask, "repaired March C- over stuck spare-word addresses");

  // functional path: write X, then a read and a write of Y in consecutive
  // cycles on one port. On a two-port slot port B reads while port A writes,
  // and the owner model expects the data as of the cycle its read is taken.
  // An ECC slot's reads there decode the spare register.
  foreach (slots[i]) if (slot_ecc(slots[i])) mission_spare_load(slots[i], addr[i]);
  foreach (slots[i]) begin
    int                 m = slots[i];
    bit [SM_DATA_W-1:0] x = {$urandom, $urandom, $urandom};
    bit [SM_DATA_W-1:0] y = ~x;
    owner[m].forget();
    owner[m].reset_counters();
    owner[m].push_write(addr[i], x, 9'h1FF);
    owner_drain_one(m);
    if (slot_two_port(m) == 0) begin
      owner[m].push_read(addr[i]);
      owner[m].push_write(addr[i], y, 9'h1FF);
      owner[m].push_read(addr[i]);
    end else begin
      owner[m].push_read(addr[i]);
      owner[m].push_write(addr[i], y, 9'h1FF);
      owner_drain_one(m);
      owner[m].push_read(addr[i]);
      owner[m].push_write((addr[i] + 1) % slot_words(m), x, 9'h1FF);
      owner[m].push_write(addr[i], x, 9'h1FF);
      owner_drain_one(m);
      owner[m].push_read(addr[i]);
    end
  end
  owners_drain();
  foreach (slots[i])
    tb_check(owner[slots[i]].mismatches == 0 && owner[slots[i]].reads_compared >= 2,
             $sformatf("slot %0d: %0d of %0d spare-word reads wrong, %0d compared", slots[i],
                       owner[slots[i]].mismatches, owner[slots[i]].reads_checked,
                       owner[slots[i]].reads_compared));
  mission_spare_clear();
endtask

task automatic owner_drain_one(int m, int max_cycles = 2000);
  int count = 0;
  while (!owner[m].idle() && count < max_cycles) begin
    wait_clk(1);
    count++;
  end
  if (!owner[m].idle()) tb_error($sformatf("owner%0d did not drain", m));
  wait_clk(4);
endtask

// ============================================================================
// R11 and S2: corrupt, duplicate, surplus and cut-short records
// ============================================================================
task automatic test_repair_load_errors();
  bit [15:0] repairable;
  rr_alloc   alloc[S];
  int        order[S][$];
  int        used_before;

  fuse.clear();
  fuse.preload(0, fuse_record(2, 1'b0, 10));
  fuse.preload(1, fuse_record(2, 1'b0, 10));                         // duplicate
  fuse.preload(2, fuse_record(3, 1'b0, 5) ^ 32'h0400_0000);          // check wrong
  fuse.preload(3, fuse_record(4, 1'b0, 6) | 32'h0010_0000);          // reserved bit
  fuse.preload(4, fuse_record(12, 1'b0, 64));                        // beyond 64 words
  fuse.preload(5, fuse_record(5, 1'b1, 8));                          // bit beyond width 8
  fuse.preload(6, fuse_record(6, 1'b1, 39));
  fuse.preload(7, fuse_record(6, 1'b1, 2));                          // second column
  for (int k = 0; k < 5; k++) fuse.preload(8 + k, fuse_record(9, 1'b0, 20 + k));  // fifth word
  fuse.preload(13, fuse_record(14, 1'b0, 100) & 32'h7FFF_FFFF);      // cut short
  for (int k = 0; k < 4; k++) fuse.preload(14 + k, fuse_record(10, 1'b0, 700 + k));
  fuse.preload(18, fuse_record(10, 1'b0, 701));                      // duplicate, entries full
  fuse.preload(19, fuse_record(10, 1'b1, 47));
  fuse.preload(20, fuse_record(10, 1'b1, 47));                       // duplicate column
  fuse.preload(22, fuse_record(15, 1'b1, 0) & 32'h03FF_FFFF);        // cut short, highest
  rp_por_reload("load errors");
  rp_expect_status(8'h82, 8'h83, "load errors: LOAD_ERR in REPAIR_STATUS");
  tb_check(rp_block.fuse_used == 23, "model counts the cut-short record as used");

  // duplicates are ignored without an error; slots 3, 4, 5, 6, 9 and 12 hold
  // the corrupt and surplus records
  tb_check(rp_block.load_err == 16'h1278,
           $sformatf("model LOAD_ERR 0x%04h, the records give 0x1278", rp_block.load_err));

  // a new repair is programmed after the cut-short record, never into it
  foreach (rp_maps[m]) rp_maps[m] = new(m);
  rp_maps[14] = rp_cells(14, '{100, 101}, '{0, 5});
  rp_march(16'h4000, 1'b1, 1'b1, "raw test");
  rp_check_run(16'h4000, 1'b1, 1'b1, "raw test", alloc, order, repairable);
  rp_merge(repairable, alloc, order, "load errors");
  used_before = rp_block.fuse_used;
  rp_program("load errors");
  foreach (fuse.programs[i])
    tb_check(fuse.programs[i].addr >= used_before,
             $sformatf("program into record %0d below FUSE_USED %0d", fuse.programs[i].addr,
                       used_before));
  rp_por_reload("load errors after program");
endtask

// ============================================================================
// Full array, unacknowledged request
// ============================================================================
task automatic test_repair_pgm_full();
  bit [15:0] repairable;
  rr_alloc   alloc[S];
  int        order[S][$];
  int        cycles;

  // 127 records used, the last one cut short
  fuse.clear();
  for (int r = 0; r < 127; r++) fuse.preload(r, fuse_record(r % 4, 1'b0, r) & 32'h7FFF_FFFF);
  rp_por_reload("full array");

  foreach (rp_maps[m]) rp_maps[m] = new(m);
  rp_maps[7] = rp_cells(7, '{3, 200}, '{0, 5});
  rp_march(16'h0080, 1'b1, 1'b1, "raw test");
  rp_check_run(16'h0080, 1'b1, 1'b1, "raw test", alloc, order, repairable);
  rp_merge(repairable, alloc, order, "full array");
  rp_program("full array", 1'b1);
  reg_check(SM_REG_FUSE_USED, 32'h180, "FUSE_USED full");

  // a second program finds the array full at once
  rp_program("full array again", 1'b1);
  tb_check(fuse.programs.size() == 2, $sformatf("%0d program requests in all", fuse.programs.size()));
  rp_command(RP_CLEAR, "CLEAR after PGM_FULL", 40);
endtask

task automatic test_repair_pgm_timeout();
  bit [15:0] repairable;
  rr_alloc   alloc[S];
  int        order[S][$];
  int        cycles;
  bit [31:0] data;

  rp_setup("program timeout");
  rp_maps[9] = rp_cells(9, '{42}, '{1});
  rp_march(16'h0200, 1'b1, 1'b1, "raw test");
  rp_check_run(16'h0200, 1'b1, 1'b1, "raw test", alloc, order, repairable);
  rp_merge(repairable, alloc, order, "program timeout");

  fuse.never_ack = 1'b1;
  reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_REPAIR);
  reg_write_expect(SM_REG_REPAIR_CTRL, RP_PROGRAM, 1'b0, "PROGRAM unacknowledged");
  rp_wait_idle("PROGRAM unacknowledged", 6000, cycles);
  tb_check(cycles >= SM_FUSE_PGM_TIMEOUT,
           $sformatf("program ended after %0d cycles, before the timeout", cycles));
  tb_check(fuse_pgm_req === 1'b0, "program request falls after the timeout");
  tb_check(fuse.last_drop_high == SM_FUSE_PGM_TIMEOUT,
           $sformatf("unacknowledged request high for %0d cycles", fuse.last_drop_high));
  rp_expect_status(8'h42, 8'h7E, "PGM_TIMEOUT");
  rp_expect_irq("program timeout");

  // the record counts as used, the entry stays unfused
  rp_block.fuse_used = 1;
  rp_check_block("after the timeout");

  // the block still takes commands
  fuse.never_ack = 1'b0;
  rp_command(RP_CLEAR, "CLEAR after the timeout", 40);
  rp_march(16'h0200, 1'b0, 1'b0, "re-test after the timeout", 600000, 1'b1);
  rp_expect_pass(16'h0200, "soft repair still applied after the timeout");
endtask

// ============================================================================
// por_n during a program
// ============================================================================
task automatic test_repair_por_mid_program();
  bit [15:0] repairable;
  rr_alloc   alloc[S];
  int        order[S][$];
  int        count;

  rp_setup("por_n mid-program");
  rp_maps[11] = rp_cells(11, '{7, 8}, '{0, 9});
  rp_march(16'h0800, 1'b1, 1'b1, "raw test");
  rp_check_run(16'h0800, 1'b1, 1'b1, "raw test", alloc, order, repairable);
  rp_merge(repairable, alloc, order, "por_n mid-program");

  // cut the first request of the first record short
  fuse.pgm_min = 200;
  fuse.pgm_max = 200;
  reg_write_expect(SM_REG_REPAIR_CTRL, RP_PROGRAM, 1'b0, "PROGRAM to be cut");
  count = 0;
  while (fuse_pgm_req !== 1'b1 && count < 2000) begin
    wait_clk(1);
    count++;
  end
  tb_check(fuse_pgm_req === 1'b1, "program request seen");
  wait_clk(50);
  rp_por(4);
  rp_wait_loaded("reload after the cut");
  fuse.pgm_min = 6;
  fuse.pgm_max = 20;
  rp_block = fuse_load(fuse.cells);
  rp_check_block("reload after the cut");
  tb_check(fuse.partial == 1, "one record cut short by por_n");

  // the same repair again: the cut-short record is skipped
  rp_march(16'h0800, 1'b1, 1'b1, "raw test after the cut");
  rp_check_run(16'h0800, 1'b1, 1'b1, "raw test after the cut", alloc, order, repairable);
  rp_merge(repairable, alloc, order, "after the cut");
  rp_program("after the cut");
  rp_por_reload("after the cut");
  rp_march(16'h0800, 1'b0, 1'b0, "test after the reload", 600000, 1'b1);
  rp_expect_pass(16'h0800, "fused repair passes after the cut");
endtask

// ============================================================================
// rst_n during a program
// ============================================================================
task automatic test_repair_core_reset_mid_program();
  bit [15:0] repairable;
  rr_alloc   alloc[S];
  int        order[S][$];
  int        count;
  bit [31:0] data;

  rp_setup("rst_n mid-program");
  rp_maps[12] = rp_cells(12, '{20, 21}, '{3, 7});
  rp_march(16'h1000, 1'b1, 1'b1, "raw test");
  rp_check_run(16'h1000, 1'b1, 1'b1, "raw test", alloc, order, repairable);
  rp_merge(repairable, alloc, order, "rst_n mid-program");

  // the core reset ends the program with no status and no interrupt
  fuse.pgm_min = 200;
  fuse.pgm_max = 200;
  fuse.drop_ok = 1'b1;
  reg_write(SM_REG_INT_STATUS, 32'hFF);
  reg_write_expect(SM_REG_REPAIR_CTRL, RP_PROGRAM, 1'b0, "PROGRAM to be reset");
  count = 0;
  while (fuse_pgm_req !== 1'b1 && count < 2000) begin
    wait_clk(1);
    count++;
  end
  tb_check(fuse_pgm_req === 1'b1, "program request seen");
  wait_clk(50);
  pulse_rst(4);
  wait_clk(20);
  tb_check(fuse_pgm_req === 1'b0, "program request falls on the core reset");
  tb_check(fuse.partial == 1, $sformatf("%0d records cut short by the core reset", fuse.partial));
  rp_expect_status(8'h02, 8'h7F, "REPAIR_STATUS after the core reset");
  reg_read(SM_REG_INT_STATUS, data);
  tb_check(!data[SM_INT_REPAIR], "no REPAIR interrupt for a program ended by the core reset");
  rp_block.fuse_used = 1;
  rp_check_block("after the core reset");

  // the next program writes the entries again in new records
  fuse.drop_ok = 1'b0;
  fuse.pgm_min = 6;
  fuse.pgm_max = 20;
  rp_program("after the core reset");
  rp_por_reload("after the core reset");
  rp_march(16'h1000, 1'b0, 1'b0, "test after the reload", 600000, 1'b1);
  rp_expect_pass(16'h1000, "fused repair passes after the core reset");
endtask

// ============================================================================
// Refused REPAIR_CTRL and START
// ============================================================================
task automatic test_repair_ctrl_pslverr();
  bit [15:0] repairable;
  rr_alloc   alloc[S];
  int        order[S][$];
  bit [31:0] pairs[4] = '{32'h3, 32'h5, 32'h6, 32'h7};

  // during the load that follows por_n
  fuse.rd_lat_min = 4;
  fuse.rd_lat_max = 4;
  rp_por(3);
  reg_write_expect(SM_REG_REPAIR_CTRL, RP_CLEAR, 1'b1, "REPAIR_CTRL while LOADING");
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b1, "START while LOADING");
  rp_setup("refusals");

  // a START taken by mistake is ended, so the later checks stand alone
  begin
    bit [31:0] status;
    read_status(status);
    if (status[SM_ST_BUSY]) abort_run();
  end

  // more than one command bit
  foreach (pairs[i])
    reg_write_expect(SM_REG_REPAIR_CTRL, pairs[i], 1'b1, $sformatf("REPAIR_CTRL 0x%0h", pairs[i]));
  rp_expect_status(8'h02, 8'h7F, "no command acted");
  reg_write_expect(SM_REG_REPAIR_CTRL, 32'h0, 1'b0, "REPAIR_CTRL without a command");
  reg_write_expect(SM_REG_REPAIR_CTRL, RP_CLEAR, 1'b1, "REPAIR_CTRL unprivileged", 4'hF, 3'b000);

  // while a run is busy
  reg_write(SM_REG_REPAIR_MODE, 32'h2);
  long_run_start();
  wait_clk(20);
  reg_write_expect(SM_REG_REPAIR_CTRL, RP_MERGE, 1'b1, "REPAIR_CTRL while STATUS.BUSY");
  reg_write_expect(SM_REG_REPAIR_MODE, 32'h1, 1'b1, "REPAIR_MODE while STATUS.BUSY");
  abort_run();

  // while an in-field run is busy (its session is transparent)
  set_slot(12, 1'b1, 1, 0);
  owner[12].expect_mode = 1'b1;
  reg_write(SM_REG_TE_SLOTS, 32'h1 << 12);
  reg_write_expect(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_START, 1'b0, "in-field START");
  reg_check(SM_REG_TE_STATUS, 32'h1, "in-field run busy", 32'h1);
  reg_write_expect(SM_REG_REPAIR_CTRL, RP_CLEAR, 1'b1, "REPAIR_CTRL while TE_STATUS.BUSY");
  reg_write(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_ABORT);
  begin
    bit [31:0] te_status;
    int        count;
    count = 0;
    do begin
      reg_read(SM_REG_TE_STATUS, te_status);
      count++;
    end while (te_status[0] && count < 5000);
    tb_check(!te_status[0], "in-field run ended on ABORT");
  end
  wait (quiesce_req[12] === 1'b0);
  owner[12].expect_mode = 1'b0;

  // while a program is busy
  rp_maps[12] = rp_cells(12, '{30}, '{4});
  rp_march(16'h1000, 1'b1, 1'b1, "raw test");
  rp_check_run(16'h1000, 1'b1, 1'b1, "raw test", alloc, order, repairable);
  rp_merge(repairable, alloc, order, "refusals");
  fuse.pgm_min = 100;
  fuse.pgm_max = 100;
  reg_write_expect(SM_REG_REPAIR_CTRL, RP_PROGRAM, 1'b0, "PROGRAM");
  wait_clk(10);
  reg_write_expect(SM_REG_REPAIR_CTRL, RP_CLEAR, 1'b1, "REPAIR_CTRL while REPAIR_STATUS.BUSY");
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b1, "START while REPAIR_STATUS.BUSY");
  rp_program_finish("refusals");
  begin
    bit [31:0] status;
    read_status(status);
    if (status[SM_ST_BUSY]) abort_run();
  end
endtask

// End of a program started by hand, checked against the model
task automatic rp_program_finish(string what);
  rr_pgm_t reqs[$];
  bit      full;
  int      cycles;
  full = fuse_program(rp_block, reqs);
  rp_wait_idle(what, 20000, cycles);
  tb_check(fuse.programs.size() == reqs.size(),
           $sformatf("%s: %0d program requests, expected %0d", what, fuse.programs.size(),
                     reqs.size()));
  rp_expect_status(8'h12, 8'h7C, {what, ": program end"});
  rp_expect_irq({what, ": PROGRAM"});
  rp_check_block({what, " after PROGRAM"});
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_repair_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "repair_wafer_sort":          test_repair_wafer_sort();
    "repair_load_reset":          test_repair_load_reset();
    "repair_core_reset_keeps":    test_repair_core_reset_keeps();
    "repair_spare_read_write":    test_repair_spare_read_write();
    "repair_load_errors":         test_repair_load_errors();
    "repair_pgm_full":            test_repair_pgm_full();
    "repair_pgm_timeout":         test_repair_pgm_timeout();
    "repair_por_mid_program":     test_repair_por_mid_program();
    "repair_ctrl_pslverr":        test_repair_ctrl_pslverr();
    "repair_core_reset_mid_program": test_repair_core_reset_mid_program();
    default:                      found = 1'b0;
  endcase
endtask
