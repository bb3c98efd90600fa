// ============================================================================
// tests_hold_end_march.svh : hold releases at the end of March sessions
// ============================================================================

// ----------------------------------------------------------------------------
// Token and quiesce monitor
// ----------------------------------------------------------------------------
// A grant is handed back unused in the cycle after it only for a request
// that was outstanding at an ABORT or a core reset. A session ends with no
// request outstanding, and its tokens go back with the fall of its quiesce
// requests unless a hold has released them already. Where the last macro
// access is the session's last operation, no request rises after it.
bit     hem_on;
string  hem_what;
bit     hem_check_rise;
longint hem_edge;
bit     hem_grant_prev;
bit     hem_req_prev;
bit     hem_quiesce_prev;
bit     hem_held;
bit     hem_excused;
bit     hem_grant_excused;
longint hem_last_access;
longint hem_last_rise;
longint hem_last_grant;
int     hem_errors;
int     hem_ends;
int     hem_early_rel;
int     hem_early_total;
longint hem_end_access[$];
longint hem_end_grant[$];

task automatic hem_start(string what, bit check_rise);
  hem_what          = what;
  hem_check_rise    = check_rise;
  hem_edge          = 0;
  hem_grant_prev    = 1'b0;
  hem_req_prev      = 1'b0;
  hem_quiesce_prev  = 1'b0;
  hem_held          = 1'b0;
  hem_excused       = 1'b0;
  hem_grant_excused = 1'b0;
  hem_last_access   = -1;
  hem_last_rise     = -1;
  hem_last_grant    = -1;
  hem_errors        = 0;
  hem_ends          = 0;
  hem_early_rel     = 0;
  hem_end_access.delete();
  hem_end_grant.delete();
  hem_on = 1'b1;
endtask

function automatic void hem_fail(string msg);
  hem_errors++;
  tb_error($sformatf("%s: %s", hem_what, msg));
endfunction

always @(posedge clk) begin
  if (hem_on) begin
    bit quiesce_now;
    bit access_now;
    bit abort_now;
    hem_edge++;
    quiesce_now = ((|quiesce_req) === 1'b1) || ((|rom_quiesce_req) === 1'b1);
    access_now  = ((|mem_en) === 1'b1) || ((|mem_b_en) === 1'b1) || ((|rom_mem_en) === 1'b1);
    abort_now   = apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready === 1'b1 &&
                  apb_bus.pwrite === 1'b1 && {apb_bus.paddr[11:2], 2'b00} == SM_REG_CTRL &&
                  apb_bus.pstrb[0] === 1'b1 && apb_bus.pwdata[SM_CMD_ABORT] === 1'b1;

    // session start
    if (quiesce_now && !hem_quiesce_prev) hem_last_access = -1;
    if (quiesce_now && access_now) hem_last_access = hem_edge;

    // release, then request and grant of this edge
    if (pwr_rel === 1'b1) begin
      if (hem_grant_prev && !hem_grant_excused)
        hem_fail($sformatf("grant of edge %0d handed back unused at edge %0d without an ABORT or core reset",
                           hem_edge - 1, hem_edge));
      hem_held = 1'b0;
    end
    if (pwr_req === 1'b1 && (abort_now || rst_n !== 1'b1)) hem_excused = 1'b1;
    if (pwr_req === 1'b1 && !hem_req_prev) hem_last_rise = hem_edge;
    if (pwr_grant === 1'b1) begin
      hem_held          = 1'b1;
      hem_last_grant    = hem_edge;
      hem_grant_excused = hem_excused;
      hem_excused       = 1'b0;
    end

    // session end: first edge with every quiesce request low
    if (hem_quiesce_prev && !quiesce_now) begin
      hem_ends++;
      hem_end_access.push_back(hem_last_access);
      hem_end_grant.push_back(hem_last_grant);
      if (pwr_req === 1'b1 && !hem_excused)
        hem_fail($sformatf("token request of edge %0d outstanding when the session ended at edge %0d",
                           hem_last_rise, hem_edge));
      if (pwr_rel !== 1'b1) begin
        if (hem_held)
          hem_fail($sformatf("tokens still held when the quiesce requests fell at edge %0d",
                             hem_edge));
        else hem_early_rel++;
      end
      if (hem_check_rise && hem_last_access >= 0 && hem_last_rise > hem_last_access)
        hem_fail($sformatf("token request rose at edge %0d, after the last operation at edge %0d (session end %0d)",
                           hem_last_rise, hem_last_access, hem_edge));
    end

    hem_quiesce_prev = quiesce_now;
    hem_req_prev     = (pwr_req === 1'b1);
    hem_grant_prev   = (pwr_grant === 1'b1);
  end
end

// The monitor runs on past run_done, so that the grant of a request left
// at the end comes back while it watches.
task automatic hem_stop(int sessions);
  wait_clk(24);
  hem_on = 1'b0;
  tb_check_eq(hem_ends, sessions, {hem_what, ": session ends seen"});
  tb_check(pwr_req !== 1'b1 && pwr.held[0] == 0,
           {hem_what, ": request or tokens left after the run"});
  tb_check_eq(pwr.protocol_errors, 0, {hem_what, ": power manager protocol errors"});
  hem_early_total += hem_early_rel;
endtask

// ----------------------------------------------------------------------------
// Sweeps
// ----------------------------------------------------------------------------
// Offsets of the hold limit from the last operation, in cycles from the
// last macro access to the cycle HOLD_LIMIT cycles after the last grant
int hem_offsets[int];

function automatic void hem_note_offset(int limit);
  longint offset;
  if (hem_end_access.size() == 0 || hem_end_grant[0] < 0 || hem_end_access[0] < 0) return;
  offset = hem_end_grant[0] + limit - hem_end_access[0];
  hem_offsets[int'(offset)] = 1;
endfunction

// Every offset in lo .. hi must have been met by some run of the sweep
function automatic void hem_check_offsets(string what, int lo, int hi);
  string seen = "";
  for (int k = lo; k <= hi; k++)
    if (!hem_offsets.exists(k)) tb_error($sformatf("%s: no run with the limit %0d cycles after the last operation", what, k));
  foreach (hem_offsets[k]) seen = {seen, $sformatf(" %0d", k)};
  tb_note($sformatf("%s: offsets met:%s", what, seen));
endfunction

// ROM r alone over LOOPS 2, its first grant window ending at every cycle
// from six before its last read to twelve after it
task automatic hem_rom_sweep(int r);
  cand_cfg_t   cfg;
  cand_plan_t  plan;
  rom_expect_t e;
  longint      span;
  rom_owners_set(1'b0);
  cfg       = rom_only(4'(1 << r), 1'b0);
  cfg.loops = 2;
  pwr.latency_min = 3;
  pwr.latency_max = 3;

  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
  rom_arm();
  hem_start($sformatf("ROM %0d without a hold limit", r), 1'b1);
  rom_run(cfg, hem_what, plan, e);
  hem_stop(2);
  span = hem_end_access[0] - hem_end_grant[0];
  tb_note($sformatf("ROM %0d: %0d words, last read %0d cycles after the grant", r, rom_words(r),
                    span));

  hem_offsets.delete();
  hem_early_total = 0;
  for (longint limit = span - 6; limit <= span + 12; limit++) begin
    reg_write(SM_REG_HOLD_LIMIT, 32'(limit));
    rom_arm();
    hem_start($sformatf("ROM %0d, HOLD_LIMIT %0d", r, limit), 1'b1);
    rom_run(cfg, hem_what, plan, e);
    hem_stop(2);
    hem_note_offset(int'(limit));
  end
  hem_check_offsets($sformatf("ROM %0d", r), -2, 12);
  tb_note($sformatf("ROM %0d: %0d sessions ended after a hold had released their tokens",
                    r, hem_early_total));
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
  pwr.latency_min = 1;
  pwr.latency_max = 1;
endtask

// RAM slot 1 alone over LOOPS 2 with the given program
task automatic hem_ram_program(bit [31:0] prog[$], int pause, int weight);
  march_cfg_t c;
  c = new();
  foreach (c.enable[n]) begin
    c.enable[n] = (n == 1);
    c.weight[n] = weight;
  end
  if (prog.size() > 0) c.set_program(prog);
  c.addr_lo = 0;
  c.addr_hi = 7;
  c.pause   = pause;
  c.loops   = 2;
  march_program(c);
  for (int r = 0; r < R; r++) rom_set(r, 1'b0);
endtask

task automatic hem_ram_run(string what, bit check_rise);
  bit ok;
  hem_start(what, check_rise);
  start_run();
  wait_done(20000, ok);
  tb_check(run_pass === 1'b1, {what, ": run did not pass"});
  hem_stop(2);
endtask

// Every HOLD_LIMIT from 2 to twelve cycles past the last operation of the
// first grant window. tail is the length of a trailing pause, which the
// pins do not show.
task automatic hem_ram_sweep(string name, bit [31:0] prog[$], int pause, int tail);
  longint span;
  owners_traffic('1, 1'b0);
  hem_ram_program(prog, pause, 3);
  pwr.latency_min = 3;
  pwr.latency_max = 3;
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
  hem_ram_run($sformatf("%s without a hold limit", name), tail == 0);
  span = hem_end_access[0] - hem_end_grant[0];
  tb_note($sformatf("%s: last access %0d cycles after the grant, then %0d cycles of pause", name,
                    span, tail));
  hem_offsets.delete();
  hem_early_total = 0;
  for (longint limit = 2; limit <= span + tail + 12; limit++) begin
    reg_write(SM_REG_HOLD_LIMIT, 32'(limit));
    hem_ram_run($sformatf("%s, HOLD_LIMIT %0d", name, limit), tail == 0);
    hem_note_offset(int'(limit));
  end
  hem_check_offsets(name, tail - 2, tail + 12);
  tb_note($sformatf("%s: %0d sessions ended after a hold had released their tokens", name,
                    hem_early_total));

  // grants 2 to 6 cycles after the request
  pwr.latency_min = 2;
  pwr.latency_max = 6;
  for (longint limit = 2; limit <= span + tail + 12; limit++) begin
    reg_write(SM_REG_HOLD_LIMIT, 32'(limit));
    hem_ram_run($sformatf("%s, HOLD_LIMIT %0d, grant latency 2 to 6", name, limit), tail == 0);
  end
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
  pwr.latency_min = 1;
  pwr.latency_max = 1;
endtask

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
// Every ROM slot of the table, its signature pass met by the hold limit
task automatic test_hold_end_march_rom();
  for (int r = 0; r < R; r++) hem_rom_sweep(r);
endtask

// MATS over eight words, and programs that end in a pause of 20 cycles and
// in fourteen pauses of length 0
task automatic test_hold_end_march_ram();
  bit [31:0] prog[$];
  hem_ram_sweep("MATS", prog, 0, 0);

  prog.push_back(uc("up col w0"));
  prog.push_back(uc("up col r0"));
  prog.push_back(uc("pause"));
  hem_ram_sweep("trailing pause", prog, 20, 20);

  prog.delete();
  prog.push_back(uc("up col w0"));
  prog.push_back(uc("up col r0"));
  for (int n = 2; n < SM_ELEMS; n++) prog.push_back(uc("pause"));
  hem_ram_sweep("trailing pauses of length 0", prog, 0, 0);
endtask

// A session of weight 0 pauses on the limit without a request
task automatic test_hold_end_march_zero();
  bit [31:0] prog[$];
  owners_traffic('1, 1'b0);
  hem_ram_program(prog, 0, 0);
  pwr.reset_stats();
  for (int limit = 2; limit <= 60; limit++) begin
    reg_write(SM_REG_HOLD_LIMIT, 32'(limit));
    hem_ram_run($sformatf("weight 0, HOLD_LIMIT %0d", limit), 1'b1);
  end
  tb_check_eq(pwr.requests[0], 0, "weight 0: token requests");
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
endtask

task automatic run_hold_end_march_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "sched_hold_end_rom":  test_hold_end_march_rom();
    "sched_hold_end_ram":  test_hold_end_march_ram();
    "sched_hold_end_zero": test_hold_end_march_zero();
    default:               found = 1'b0;
  endcase
endtask
