// ============================================================================
// tests_pgm_core_reset.svh : core reset in every cycle of a fuse program
// ============================================================================

localparam int CP_DONE = 6;    // cycle of the done of an answered request
localparam int CP_LOW  = 6;    // clk edges the core reset stays low
localparam int CP_LAST = 7;    // last word of the March window

typedef enum int {
  CP_BURN_DONE,
  CP_BURN_QUIET,
  CP_UNTOUCHED
} cp_variant_e;

typedef struct {
  int          slot;
  int          word;
  int          bit_idx;
  int          target;     // 0 the first request of the record, 1 its COMMIT
  int          offset;     // cycle of that request in which rst_n falls
  cp_variant_e variant;
} cp_case_t;

function automatic string cp_name(cp_case_t c);
  string variant;
  case (c.variant)
    CP_BURN_DONE:  variant = "programmed with done";
    CP_BURN_QUIET: variant = "programmed without done";
    default:       variant = "not programmed";
  endcase
  return $sformatf("mem%0d word %0d, rst_n in cycle %0d of the %s request, %s", c.slot, c.word,
                   c.offset, c.target ? "COMMIT" : "first", variant);
endfunction

// ----------------------------------------------------------------------------
// Raw test and merge of one stuck cell
// ----------------------------------------------------------------------------
task automatic cp_allocate(cp_case_t c, string what, output int entry);
  bit [15:0] slots = 16'h1 << c.slot;
  bit [15:0] repairable;
  rr_alloc   alloc[S];
  int        order[S][$];

  rp_maps[c.slot] = rp_cells(c.slot, '{c.word}, '{c.bit_idx});
  rp_march(slots, 1'b1, 1'b1, {what, ": raw test"}, 600000, 1'b0, CP_LAST);
  rp_check_run(slots, 1'b1, 1'b1, {what, ": raw test"}, alloc, order, repairable);
  tb_check(repairable == slots, $sformatf("%s: REPAIRABLE 0x%04h", what, repairable));
  rp_merge(repairable, alloc, order, what, slots);

  entry = -1;
  for (int k = SM_SPARE_WORDS - 1; k >= 0; k--)
    if (rp_block.slot[c.slot].word_valid[k] && !rp_block.slot[c.slot].word_fused[k] &&
        rp_block.slot[c.slot].word_addr[k] == c.word)
      entry = k;
  tb_check(entry >= 0, $sformatf("%s: the model merged no entry for the word", what));
endtask

// ----------------------------------------------------------------------------
// Program with the core reset at a set cycle
// ----------------------------------------------------------------------------
// Waits for the rise of the target request, then samples fuse_pgm_req 1 ns
// into each cycle. rst_n falls in cycle `offset` of the request and rises
// CP_LOW cycles later, each at a random point of its cycle.
task automatic cp_reset_in(rr_pgm_t target, int offset, string what, output bit trace[$],
                           output bit rose);
  real  fall_ns  = real'($urandom_range(1300, 50)) / 100.0;
  real  rise_ns  = real'($urandom_range(1300, 50)) / 100.0;
  logic previous = 1'b1;
  int   count    = 0;

  trace.delete();
  rose = 1'b0;
  while (!rose && count < 4000) begin
    @(posedge clk);
    #(1.0);
    rose = fuse_pgm_req === 1'b1 && previous !== 1'b1 && int'(fuse_pgm_addr) == target.addr &&
           fuse_pgm_data === target.data;
    previous = fuse_pgm_req;
    count++;
  end
  if (!rose) begin
    tb_error($sformatf("%s: request %0d %08h never rose", what, target.addr, target.data));
    return;
  end

  for (int c = 0; c <= offset + CP_LOW + 8; c++) begin
    if (c > 0) begin
      @(posedge clk);
      #(1.0);
    end
    trace.push_back(fuse_pgm_req === 1'b1);
    if (c == offset) begin
      #(fall_ns);
      rst_n = 1'b0;
    end
    if (c == offset + CP_LOW) begin
      #(rise_ns);
      rst_n = 1'b1;
    end
  end
endtask

// One case: merge, PROGRAM with the reset, the state after it, PROGRAM
// again. Returns the target's record as the reset left it.
task automatic cp_reset_case(cp_case_t c, output bit [31:0] record);
  string     what = cp_name(c);
  rr_pgm_t   reqs[$];
  rr_pgm_t   target;
  int        entry;
  int        used_before;
  int        first;
  int        index;
  int        at;
  int        last_high;
  bit        done_seen;
  bit        trace[$];
  bit        rose;
  bit        bad;
  string     pins;
  bit [31:0] data;

  record = '0;
  cp_allocate(c, what, entry);
  if (entry < 0) return;

  // requests of the model, whose fused mark is taken back after the reset
  used_before = rp_block.fuse_used;
  void'(fuse_program(rp_block, reqs));
  tb_check(reqs.size() == 2, $sformatf("%s: the model expects %0d requests, the case needs 2",
                                       what, reqs.size()));
  if (reqs.size() != 2) return;
  target = reqs[c.target];

  // The macro programs the target's bits at the normal done or in the last
  // cycle the request is high, whichever comes first. A request that the
  // reset withdraws is left whole or untouched with the target.
  at = (c.offset + 3 < CP_DONE) ? c.offset + 3 : CP_DONE;
  fuse.pgm_min   = CP_DONE - 1;
  fuse.pgm_max   = CP_DONE - 1;
  fuse.drop_ok   = 1'b1;
  fuse.drop_burn = (c.variant == CP_UNTOUCHED) ? FUSE_DROP_NONE : FUSE_DROP_ALL;
  if (c.variant == CP_UNTOUCHED) fuse.plan(target.addr, target.data, 1, 1'b0, 1'b0);
  else fuse.plan(target.addr, target.data, at, 1'b1, c.variant == CP_BURN_DONE);

  // the block takes a done only at an edge before the fourth after rst_n falls
  done_seen = c.variant == CP_BURN_DONE && CP_DONE <= c.offset + 2;

  reg_write(SM_REG_INT_STATUS, 32'hFF);
  first = fuse.programs.size();
  fork
    reg_write_expect(SM_REG_REPAIR_CTRL, RP_PROGRAM, 1'b0, {what, ": PROGRAM"});
    cp_reset_in(target, c.offset, what, trace, rose);
  join
  if (!rose) return;
  wait_clk(16);

  // request held to the reset edge or the done, low after the reset edge
  last_high = done_seen ? CP_DONE : c.offset + 3;
  bad       = 1'b0;
  pins      = "";
  foreach (trace[i]) begin
    pins = {pins, trace[i] ? "1" : "0"};
    if (i <= last_high && !trace[i]) bad = 1'b1;
    if (done_seen && i == CP_DONE + 1 && trace[i]) bad = 1'b1;
    if (i >= c.offset + 4 && trace[i]) bad = 1'b1;
  end
  if (bad)
    tb_error($sformatf("%s: fuse_pgm_req from its rise, a cycle a character, %s, expected high to cycle %0d and low from cycle %0d",
                       what, pins, last_high, c.offset + 4));
  tb_check(fuse_pgm_req === 1'b0, {what, ": fuse_pgm_req high after the core reset"});

  // the macro log: the requests of the model, the target as planned
  tb_check(fuse.plans.size() == 0, {what, ": the planned request did not reach the macro"});
  fuse.plans.delete();
  index = -1;
  tb_check(fuse.programs.size() - first <= 2,
           $sformatf("%s: %0d program requests before the reset ended", what,
                     fuse.programs.size() - first));
  for (int i = first; i < fuse.programs.size() && i - first < 2; i++) begin
    if (fuse.programs[i].addr != reqs[i - first].addr || fuse.programs[i].data != reqs[i - first].data)
      tb_error($sformatf("%s: program request %0d is record %0d data %08h, expected %0d %08h", what,
                         i - first, fuse.programs[i].addr, fuse.programs[i].data,
                         reqs[i - first].addr, reqs[i - first].data));
    if (i - first == c.target) index = i;
  end
  if (index >= 0) begin
    tb_check(fuse.programs[index].burnt == ((c.variant == CP_UNTOUCHED) ? '0 : target.data),
             $sformatf("%s: the macro programmed %08h of %08h", what, fuse.programs[index].burnt,
                       target.data));
    tb_check(fuse.programs[index].finished == (c.variant == CP_BURN_DONE),
             $sformatf("%s: the macro's done given %b", what, fuse.programs[index].finished));
  end
  record = fuse.cells[target.addr];
  fuse.drop_ok   = 1'b0;
  fuse.drop_burn = FUSE_DROP_PART;
  fuse.pgm_min   = 6;
  fuse.pgm_max   = 20;

  // The record counts as used and the entry stays not fused. After a done
  // of COMMIT taken before the reset edge the interface gives no cycle for
  // the FUSED mark, so either state is allowed and the model follows the
  // register.
  rp_block.fuse_used = used_before + 1;
  rp_block.slot[c.slot].word_fused[entry] = 1'b0;
  if (c.target == 1 && done_seen) begin
    reg_read(rp_reg(c.slot, entry), data);
    if (data[SM_REP_FUSED]) rp_block.slot[c.slot].word_fused[entry] = 1'b1;
  end
  tb_note($sformatf("%s: fuse_pgm_req %s, record %0d reads %08h, entry %0d %s", what, pins,
                    target.addr, record, entry,
                    rp_block.slot[c.slot].word_fused[entry] ? "fused" : "not fused"));
  rp_expect_status({rp_block.load_err != '0, 7'h02}, 8'hFF, {what, ": after the core reset"});
  reg_read(SM_REG_INT_STATUS, data);
  tb_check(!data[SM_INT_REPAIR], {what, ": REPAIR interrupt for a program ended by the core reset"});
  rp_check_block({what, ": after the core reset"}, 16'h1 << c.slot);

  rp_program({what, ": PROGRAM again"}, 1'b0, 16'h1 << c.slot);
endtask

// ----------------------------------------------------------------------------
// Loaded repair after a power-on reset
// ----------------------------------------------------------------------------
// The load is checked against the model of the array, and the array must
// hold the repair of every case once, clean.
task automatic cp_check_load(cp_case_t cases[$], string what);
  bit [15:0] slots = '0;
  bit [15:0] passed;
  rr_alloc   alloc[S];
  int        order[S][$];

  rp_por_reload(what);
  tb_check(rp_block.load_err == '0,
           $sformatf("%s: the array gives LOAD_ERR 0x%04h", what, rp_block.load_err));
  rp_expect_status({rp_block.load_err != '0, 7'h02}, 8'hFF, {what, ": REPAIR_STATUS"});
  foreach (cases[i]) begin
    rr_entry_set e = rp_block.slot[cases[i].slot];
    int          loaded = 0;
    slots[cases[i].slot] = 1'b1;
    for (int k = 0; k < SM_SPARE_WORDS; k++)
      if (e.word_valid[k] && e.word_fused[k] && e.word_addr[k] == cases[i].word) loaded++;
    tb_check(loaded == 1 && e.describe() == $sformatf("words { %0df }", cases[i].word),
             $sformatf("%s, %s: loads %s", what, cp_name(cases[i]), e.describe()));
  end

  // the faulty words are served by their spare words
  rp_march(slots, 1'b0, 1'b0, {what, ": repaired test"}, 600000, 1'b1, CP_LAST);
  rp_check_run(slots, 1'b0, 1'b0, {what, ": repaired test"}, alloc, order, passed);
  rp_expect_pass(slots, {what, ": repaired test"});
endtask

// ----------------------------------------------------------------------------
// Cases
// ----------------------------------------------------------------------------
// Memory 7, word 3: the macro programs COMMIT and answers in the cycle
// that ends with the fourth clk edge after rst_n falls.
task automatic cp_memory7_case();
  cp_case_t  c;
  cp_case_t  cases[$];
  bit [31:0] record;
  string     what = "mem7 COMMIT done at the reset edge";

  c.slot    = 7;
  c.word    = 3;
  c.bit_idx = $urandom_range(slot_width(7) - 1, 0);
  c.target  = 1;
  c.offset  = 3;
  c.variant = CP_BURN_DONE;
  cases.push_back(c);

  rp_setup(what);
  mem[7].clear_faults();
  cp_reset_case(c, record);
  tb_check(record == 32'hD5C0_0003 && fuse.cells[0] == 32'hD5C0_0003,
           $sformatf("%s: record 0 reads %08h after the reset, %08h at the end", what, record,
                     fuse.cells[0]));
  tb_check(fuse.cells[1] == 32'hD5C0_0003,
           $sformatf("%s: record 1 reads %08h after the second PROGRAM", what, fuse.cells[1]));

  // this power-up and the next one
  for (int n = 1; n <= 2; n++) begin
    string step = $sformatf("%s: power-up %0d", what, n);
    cp_check_load(cases, step);
    reg_check(SM_REG_LOAD_ERR, 32'h0, {step, ": LOAD_ERR"});
    reg_check(rp_reg(7, 0), 32'h0003_0003, {step, ": REPAIR[7][0]"});
    reg_check(SM_REG_FUSE_USED, 32'h2, {step, ": FUSE_USED"});
    tb_check(infield_alarm === 1'b0, {step, ": infield_alarm high"});
  end
endtask

// Both requests, every cycle from the rise to the done, one variant of the
// macro on 14 memories between two power-on loads
task automatic cp_sweep(cp_variant_e variant);
  cp_case_t cases[$];
  int       slots[$];
  bit [31:0] record;
  string    what = $sformatf("sweep %0d", int'(variant));

  for (int m = 0; m < S; m++) slots.push_back(m);
  slots.shuffle();
  for (int target = 0; target < 2; target++)
    for (int offset = 0; offset <= CP_DONE; offset++) begin
      cp_case_t c;
      c.slot    = slots[cases.size()];
      c.word    = $urandom_range(CP_LAST, 0);
      c.bit_idx = $urandom_range(slot_width(c.slot) - 1, 0);
      c.target  = target;
      c.offset  = offset;
      c.variant = variant;
      cases.push_back(c);
    end
  cases.shuffle();

  fuse.clear();
  for (int m = 0; m < S; m++) begin
    mem[m].clear_faults();
    rp_maps[m] = new(m);
  end
  rp_por_reload({what, ": empty array"});
  foreach (cases[i]) cp_reset_case(cases[i], record);
  cp_check_load(cases, {what, ": load"});
endtask

task automatic test_repair_core_reset_program();
  cp_memory7_case();
  cp_sweep(CP_BURN_DONE);
  cp_sweep(CP_BURN_QUIET);
  cp_sweep(CP_UNTOUCHED);
endtask

task automatic run_pgm_core_reset_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "repair_core_reset_program": test_repair_core_reset_program();
    default:                     found = 1'b0;
  endcase
endtask
