// ============================================================================
// tests_pgm_reset.svh : resets alone during a fuse program or a word
// ============================================================================

localparam int PR_SLOT     = 12;
localparam int PR_PGM_TIME = 80;

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------
// Empty array, two stuck cells on memory 12 at different bits, raw test and
// merge, so that PROGRAM has two spare-word records to write
task automatic pr_prepare(string what, output rr_pgm_t reqs[$]);
  bit [15:0] repairable;
  rr_alloc   alloc[S];
  int        order[S][$];
  int        low_addr;
  int        high_addr;

  fuse.clear();
  fuse.pgm_min = 6;
  fuse.pgm_max = 20;
  fuse.drop_ok = 1'b0;
  mem[PR_SLOT].clear_faults();
  rp_por_reload({what, ": empty array"});
  foreach (rp_maps[m]) rp_maps[m] = new(m);

  low_addr  = $urandom_range(31, 0);
  high_addr = $urandom_range(63, 32);
  rp_maps[PR_SLOT] = rp_cells(PR_SLOT, '{low_addr, high_addr}, '{2, 9});
  rp_march(16'h1 << PR_SLOT, 1'b1, 1'b1, {what, ": raw test"});
  rp_check_run(16'h1 << PR_SLOT, 1'b1, 1'b1, {what, ": raw test"}, alloc, order, repairable);
  tb_check(repairable == (16'h1 << PR_SLOT), $sformatf("%s: memory %0d not repairable", what,
                                                       PR_SLOT));
  rp_merge(repairable, alloc, order, what);

  // requests of the program to come; the model's entries are fused by this
  void'(fuse_program(rp_block, reqs));
  tb_check(reqs.size() == 4,
           $sformatf("%s: the model expects %0d program requests, the case needs 4", what,
                     reqs.size()));
  fuse.pgm_min = PR_PGM_TIME;
  fuse.pgm_max = PR_PGM_TIME;
  reg_write(SM_REG_INT_STATUS, 32'hFF);
endtask

// Wait until program request `index` of this PROGRAM has reached the array
task automatic pr_wait_request(int first, int index, string what);
  int count = 0;
  while (fuse.programs.size() - first <= index && count < 4000) begin
    wait_clk(1);
    count++;
  end
  tb_check(fuse.programs.size() - first > index,
           $sformatf("%s: program request %0d never came", what, index));
endtask

// Requests seen from `first` on against the model's list, up to `count`
task automatic pr_check_requests(rr_pgm_t reqs[$], int first, int count, string what);
  tb_check(fuse.programs.size() - first == count,
           $sformatf("%s: %0d program requests, expected %0d", what, fuse.programs.size() - first,
                     count));
  for (int i = 0; i < count && first + i < fuse.programs.size(); i++)
    if (fuse.programs[first + i].addr != reqs[i].addr ||
        fuse.programs[first + i].data != reqs[i].data)
      tb_error($sformatf("%s: program request %0d is record %0d data %08h, expected %0d %08h",
                         what, i, fuse.programs[first + i].addr, fuse.programs[first + i].data,
                         reqs[i].addr, reqs[i].data));
endtask

// Every record of the program whole in the array, COMMIT included
task automatic pr_check_records(rr_pgm_t reqs[$], string what);
  for (int i = 1; i < reqs.size(); i += 2)
    tb_check(fuse.cells[reqs[i].addr] == (reqs[i - 1].data | reqs[i].data),
             $sformatf("%s: record %0d reads %08h, expected %08h", what, reqs[i].addr,
                       fuse.cells[reqs[i].addr], reqs[i - 1].data | reqs[i].data));
endtask

// Final step of every case: the fused repair loads back and the memory passes
task automatic pr_reload_pass(string what);
  rp_por_reload({what, ": reload"});
  rp_march(16'h1 << PR_SLOT, 1'b0, 1'b0, {what, ": test after the reload"}, 600000, 1'b1);
  rp_expect_pass(16'h1 << PR_SLOT, {what, ": fused repair"});
endtask

// ----------------------------------------------------------------------------
// por_n alone during request `cut` of a two-record program
// ----------------------------------------------------------------------------
// Requests 0 and 2 program a record without COMMIT, 1 and 3 its COMMIT bit.
task automatic pr_por_case(int cut);
  string     what = $sformatf("por_n in program request %0d", cut);
  rr_pgm_t   reqs[$];
  int        first;
  int        cut_record;
  int        complete;
  int        addr;
  int        hold;
  bit [31:0] data;
  bit [31:0] expected_cells[SM_FUSE_RECORDS];
  bit        err;
  bit        req_seen;

  pr_prepare(what, reqs);
  first = fuse.programs.size();
  reg_write_expect(SM_REG_REPAIR_CTRL, RP_PROGRAM, 1'b0, {what, ": PROGRAM"});
  pr_wait_request(first, cut, what);
  wait_clk($urandom_range(PR_PGM_TIME - 20, 2));
  tb_check(fuse_pgm_req === 1'b1, $sformatf("%s: request low before por_n", what));
  pr_check_requests(reqs, first, cut + 1, {what, ", before por_n"});
  cut_record = reqs[cut].addr;
  complete   = cut / 2;
  expected_cells = fuse.cells;

  // por_n alone, rst_n and trst_n stay high
  @(posedge clk);
  #(real'($urandom_range(1400, 100)) / 100.0);
  por_n = 1'b0;
  fuse.reset_log();
  req_seen = 1'b0;
  hold     = $urandom_range(6, 2);
  repeat (hold) begin
    @(posedge clk);
    if (fuse_pgm_req !== 1'b0) req_seen = 1'b1;
  end
  tb_check(!req_seen, $sformatf("%s: fuse_pgm_req high at a clk edge while por_n is low", what));
  #(real'($urandom_range(1400, 100)) / 100.0);
  por_n = 1'b1;

  // the array as the cut left it
  if (cut % 2 == 0) begin
    tb_check(fuse.cells[cut_record] != '0 && !fuse.cells[cut_record][SM_FR_COMMIT] &&
             (fuse.cells[cut_record] & ~reqs[cut].data) == '0,
             $sformatf("%s: record %0d reads %08h, a cut record without COMMIT expected", what,
                       cut_record, fuse.cells[cut_record]));
  end else begin
    tb_check(fuse.cells[cut_record] == (reqs[cut - 1].data | reqs[cut].data),
             $sformatf("%s: record %0d reads %08h, the array burnt COMMIT", what, cut_record,
                       fuse.cells[cut_record]));
    complete++;
  end
  for (int r = 0; r < SM_FUSE_RECORDS; r++)
    if (r != cut_record && fuse.cells[r] != expected_cells[r])
      tb_error($sformatf("%s: record %0d changed from %08h to %08h", what, r, expected_cells[r],
                         fuse.cells[r]));

  // first access in the first cycle after the release: the load runs
  @(posedge clk);
  addr = $urandom_range(63, 0);
  while (addr == rp_maps[PR_SLOT].defects[0].addr || addr == rp_maps[PR_SLOT].defects[1].addr)
    addr = $urandom_range(63, 0);
  owner[PR_SLOT].push_write(addr, random_data(), 9'h1FF);
  owner[PR_SLOT].push_read(addr);
  apb.read(SM_REG_REPAIR_STATUS, data, err);
  tb_check(!err, $sformatf("%s: first APB access refused", what));
  tb_check(data[7:0] == 8'h01, $sformatf("%s: first access reads REPAIR_STATUS 0x%02h, 0x01 expected",
                                         what, data[7:0]));

  // the load treats the cut record; the program is not resumed
  rp_wait_loaded(what);
  rp_expect_status(8'h02, 8'hFF, {what, ": after the load"});
  rp_expect_irq({what, ": load"});
  tb_check(fuse.programs.size() == 0 && fuse_pgm_req === 1'b0,
           $sformatf("%s: %0d program requests after por_n", what, fuse.programs.size()));
  tb_check(fuse.partial == 1, $sformatf("%s: %0d records cut by por_n", what, fuse.partial));
  rp_block = fuse_load(fuse.cells);
  tb_check(rp_block.fuse_used == cut_record + 1 && rp_block.load_err == '0,
           $sformatf("%s: model load gives FUSE_USED %0d, LOAD_ERR %04h", what, rp_block.fuse_used,
                     rp_block.load_err));
  begin
    int loaded = 0;
    for (int k = 0; k < SM_SPARE_WORDS; k++)
      if (rp_block.slot[PR_SLOT].word_valid[k] && rp_block.slot[PR_SLOT].word_fused[k]) loaded++;
    tb_check(loaded == complete, $sformatf("%s: %0d spare words loaded, %0d records complete",
                                           what, loaded, complete));
  end
  rp_check_block({what, ": after the load"});
  owners_drain();
  check_shadow(PR_SLOT);
  tb_check(owner[PR_SLOT].directed.size() == 0, $sformatf("%s: first functional access not served",
                                                          what));

  // the same faults again: the records still missing are written after the cut one
  begin
    bit [15:0] repairable;
    rr_alloc   alloc[S];
    int        order[S][$];
    rp_march(16'h1 << PR_SLOT, 1'b1, 1'b1, {what, ": raw test after the load"});
    rp_check_run(16'h1 << PR_SLOT, 1'b1, 1'b1, {what, ": raw test after the load"}, alloc, order,
                 repairable);
    rp_merge(repairable, alloc, order, {what, ": after the load"});
  end
  fuse.pgm_min = 6;
  fuse.pgm_max = 20;
  rp_program({what, ": second program"});
  pr_reload_pass(what);
endtask

// ----------------------------------------------------------------------------
// trst_n alone during a program started over APB
// ----------------------------------------------------------------------------
task automatic pr_trst_case(int cut);
  string     what = $sformatf("trst_n in program request %0d", cut);
  rr_pgm_t   reqs[$];
  int        first;
  int        cycles;
  bit [31:0] data;
  bit [1:0]  status;
  bit        err;

  pr_prepare(what, reqs);
  tap_start();
  first = fuse.programs.size();
  reg_write_expect(SM_REG_REPAIR_CTRL, RP_PROGRAM, 1'b0, {what, ": PROGRAM"});
  pr_wait_request(first, cut, what);
  wait_clk($urandom_range(PR_PGM_TIME / 2, 2));

  // trst_n must rise while tms is high
  jtag_bus.tms <= 1'b1;
  pulse_trst($urandom_range(3, 1), real'($urandom_range(2000, 0)) / 100.0,
             real'($urandom_range(2000, 0)) / 100.0);
  jtag.forget();

  // first accesses after the release, APB at once and then the TAP
  apb.read(SM_REG_REPAIR_STATUS, data, err);
  tb_check(!err, $sformatf("%s: first APB access refused", what));
  tb_check(data[7:0] == 8'h06, $sformatf("%s: first APB access reads REPAIR_STATUS 0x%02h, 0x06 expected",
                                         what, data[7:0]));
  tap_read(SM_REG_FUSE_USED, data, status);
  tb_check(status == TAP_OK, $sformatf("%s: first TAP access ended %s", what,
                                       sm_tb_jtag_pkg::status_name(status)));
  tb_check(data[7:0] inside {8'd1, 8'd2},
           $sformatf("%s: FUSE_USED %0d from the TAP during the program", what, data[7:0]));

  // the program goes on undisturbed
  rp_wait_idle(what, 20000, cycles);
  tb_check(fuse.partial == 0, $sformatf("%s: %0d records cut", what, fuse.partial));
  pr_check_requests(reqs, first, reqs.size(), what);
  foreach (fuse.programs[i])
    if (i >= first && !fuse.programs[i].finished)
      tb_error($sformatf("%s: program request %0d ended without done", what, i - first));
  pr_check_records(reqs, what);
  rp_expect_status(8'h12, 8'h7C, {what, ": program end"});
  rp_expect_irq({what, ": PROGRAM"});
  rp_check_block({what, ": after PROGRAM"});
  fuse.pgm_min = 6;
  fuse.pgm_max = 20;
  pr_reload_pass(what);
endtask

// ----------------------------------------------------------------------------
// trst_n alone just after the TAP posted PROGRAM
// ----------------------------------------------------------------------------
// The posted access completes, so the program runs to its end.
task automatic pr_trst_tap_case(int offset);
  string     what = $sformatf("trst_n %0d cycles after a TAP PROGRAM", offset);
  rr_pgm_t   reqs[$];
  int        first;
  int        cycles;
  bit [31:0] data;
  bit        err;
  sm_tb_jtag_pkg::access_capture_t prior;
  sm_tb_jtag_pkg::access_capture_t result;

  pr_prepare(what, reqs);
  tap_start();
  first = fuse.programs.size();
  jtag.select(sm_tb_jtag_pkg::IR_ACCESS);
  fork
    jtag.post(1'b1, SM_REG_REPAIR_CTRL, RP_PROGRAM, prior);
    begin
      @(jtag.shift_end);
      @(posedge tck);
      @(posedge tck);
      repeat (offset) @(posedge clk);
      jtag_bus.tms <= 1'b1;
      pulse_trst($urandom_range(3, 1), real'($urandom_range(2000, 0)) / 100.0,
                 real'($urandom_range(2000, 0)) / 100.0);
    end
  join
  jtag.forget();

  // first accesses after the release
  apb.read(SM_REG_REPAIR_CTRL, data, err);
  tb_check(!err && data == '0, $sformatf("%s: first APB access err %b data %08h", what, err,
                                         data));
  jtag.wait_done(400, result);
  tb_check(result.status == TAP_OK, $sformatf("%s: posted PROGRAM ended %s", what,
                                              sm_tb_jtag_pkg::status_name(result.status)));

  rp_wait_idle(what, 20000, cycles);
  tb_check(fuse.partial == 0, $sformatf("%s: %0d records cut", what, fuse.partial));
  pr_check_requests(reqs, first, reqs.size(), what);
  pr_check_records(reqs, what);
  rp_expect_status(8'h12, 8'h7C, {what, ": program end"});
  rp_expect_irq({what, ": PROGRAM"});
  rp_check_block({what, ": after PROGRAM"});
  fuse.pgm_min = 6;
  fuse.pgm_max = 20;
  pr_reload_pass(what);
endtask

// ----------------------------------------------------------------------------
// rst_n alone with a word in flight, both ports asking from the first cycle
// ----------------------------------------------------------------------------
// The word's restore is pending after the reset, so the requests wait for it
// and every read must return the mission value, never the complement. A
// share of 1 in 8 spreads the word over about 24 cycles whatever the
// engine's own pace, so the reset points reach every step of it.
function automatic owner_req_t pr_request(bit port_b, bit we, int addr);
  owner_req_t r;
  r.port_b  = port_b;
  r.we      = we;
  r.addr    = addr;
  r.data    = random_data();
  r.be      = 9'($urandom_range(511, 1));
  r.anytime = 1'b0;
  return r;
endfunction

task automatic pr_te_reset_case(int slot, int port, int offset);
  string     what = $sformatf("mem%0d rst_n %0d cycles into word 3", slot, offset);
  bit [15:0] slots = 16'h1 << slot;
  bit [31:0] status;
  int        addr;
  int        count;

  te_owners_default('1);
  owner[slot].reset_counters();
  te_mon_clear();

  // the pin monitor also counts the collar's own restore after the reset
  te_win = new(2, 8);
  te_take_snapshot(slots);
  te_program(slots, port, 1, 8, 1'b0);
  te_mon_en = 1'b1;
  te_start(port, 1'b0, {what, ": in-field START"});
  count = 0;
  while ((te_words_seen[slot] < 3 || te_step[slot] == 0) && count < 20000) begin
    wait_clk(1);
    count++;
  end
  tb_check(count < 20000, {what, ": engine never reached word 3"});
  addr = te_word_addr[slot];
  wait_clk(offset);
  te_quiet_until = longint'(cycle) + 64;
  pulse_rst(3, real'($urandom_range(1400, 100)) / 100.0, real'($urandom_range(1400, 100)) / 100.0);

  // driven from the first edge after the release
  owner[slot].directed.push_back(pr_request(1'b0, 1'b0, addr));
  owner[slot].directed.push_back(pr_request(1'b1, 1'b0, addr));
  owner[slot].directed.push_back(pr_request(1'b0, 1'b1, addr));
  owner[slot].directed.push_back(pr_request(1'b1, 1'b0, addr));
  owner[slot].directed.push_back(pr_request(1'b0, 1'b0, addr));
  wait_clk(1);
  #(1.0);
  tb_check(func_req[slot] === 1'b1 && func_b_req[slot] === 1'b1,
           {what, ": requests not present in the first cycle after the reset"});
  owners_drain();
  wait_clk(20);
  te_mon_en = 1'b0;

  reg_read(SM_REG_TE_STATUS, status);
  tb_check(status == 0, $sformatf("%s: TE_STATUS %08h", what, status));
  tb_check(owner[slot].mismatches == 0 && owner[slot].reads_compared >= 3,
           $sformatf("%s: %0d read mismatches, %0d reads compared", what, owner[slot].mismatches,
                     owner[slot].reads_compared));
  te_check_contents(slots, what);
  tb_note($sformatf("%s: %0d operations of the word at the macro when reset, %0d restores by the collar",
                    what, te_step_at_reset[slot], te_post_restores[slot]));
endtask

task automatic test_te_reset_first_access();
  for (int offset = 0; offset < 28; offset++) begin
    pr_te_reset_case(9, SM_TE_PORT_A, offset);
    pr_te_reset_case(11, SM_TE_PORT_B, offset);
  end
  te_owners_default('1);
endtask

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
task automatic test_reset_por_in_program();
  for (int cut = 0; cut < 4; cut++) pr_por_case(cut);
endtask

task automatic test_reset_trst_in_program();
  for (int cut = 0; cut < 4; cut++) pr_trst_case(cut);
  pr_trst_tap_case($urandom_range(4, 0));
  pr_trst_tap_case($urandom_range(30, 10));
endtask

task automatic run_pgm_reset_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_por_in_program":  test_reset_por_in_program();
    "reset_trst_in_program": test_reset_trst_in_program();
    "te_reset_first_access": test_te_reset_first_access();
    default:                 found = 1'b0;
  endcase
endtask
