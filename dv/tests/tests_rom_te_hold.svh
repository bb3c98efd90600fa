// ============================================================================
// tests_rom_te_hold.svh : in-field ROM passes held near their last read
// ============================================================================

// ============================================================================
// Monitor of the token pins and the passes
// ============================================================================
// Times are edges of this monitor. A read is at the macro in the cycle its
// enable is high without a functional take.
bit          trh_on;
longint      trh_now;
bit          trh_req_q;
bit          trh_qreq_q[SM_ROM_MAX];
longint      trh_req_rise[$];
longint      trh_grant[$];
longint      trh_rel[$];
longint      trh_reads[SM_ROM_MAX][$];
longint      trh_qrise[SM_ROM_MAX];
longint      trh_qfall[SM_ROM_MAX];
longint      trh_ack_first[SM_ROM_MAX];
longint      trh_abort;

task automatic trh_begin();
  trh_req_q = pwr_req === 1'b1;
  trh_req_rise.delete();
  trh_grant.delete();
  trh_rel.delete();
  for (int r = 0; r < SM_ROM_MAX; r++) begin
    trh_qreq_q[r]    = 1'b0;
    trh_reads[r].delete();
    trh_qrise[r]     = -1;
    trh_qfall[r]     = -1;
    trh_ack_first[r] = -1;
  end
  trh_abort = -1;
  pwr.reset_stats();
  trh_on = 1'b1;
endtask

always @(posedge clk) begin
  trh_now++;
  if (trh_on && por_n === 1'b1 && rst_n === 1'b1) begin
    if (pwr_req === 1'b1 && !trh_req_q) trh_req_rise.push_back(trh_now);
    trh_req_q = pwr_req === 1'b1;
    if (pwr_grant === 1'b1) trh_grant.push_back(trh_now);
    if (pwr_rel === 1'b1) trh_rel.push_back(trh_now);
    if (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready === 1'b1 &&
        apb_bus.pwrite === 1'b1 && apb_bus.pslverr === 1'b0 && apb_bus.pstrb[0] === 1'b1 &&
        apb_bus.paddr[11:2] == SM_REG_TE_CTRL[11:2] && apb_bus.pwdata[SM_TE_CTRL_ABORT] &&
        trh_abort < 0)
      trh_abort = trh_now;
    for (int r = 0; r < TRM_ROMS; r++) begin
      automatic bit req = rom_quiesce_req[r] === 1'b1;
      if (req && !trh_qreq_q[r]) trh_qrise[r] = trh_now;
      if (!req && trh_qreq_q[r]) trh_qfall[r] = trh_now;
      trh_qreq_q[r] = req;
      if (rom_quiesce_ack[r] === 1'b1 && trh_ack_first[r] < 0) trh_ack_first[r] = trh_now;
      if (rom_mem_en[r] === 1'b1 && !(rom_req[r] === 1'b1 && rom_ready[r] === 1'b1))
        trh_reads[r].push_back(trh_now);
    end
  end
end

// ============================================================================
// Checks of one pass
// ============================================================================
function automatic int trh_count(const ref longint list[$], input longint first,
                                  input longint last);
  int n = 0;
  foreach (list[i]) if (list[i] >= first && list[i] <= last) n++;
  return n;
endfunction

function automatic longint trh_next(const ref longint list[$], input longint after);
  foreach (list[i]) if (list[i] > after) return list[i];
  return -1;
endfunction

// Token windows of the pass of ROM r, each from its grant to its release.
// Every window but the last ends with the hold's release in cycle
// max(g + HOLD_LIMIT + 4, r + 5) and a new request in the next cycle. The
// last one holds the pass's last read and releases with the quiesce fall in
// the eighth cycle after that read's macro cycle, with no new request.
// Returns the position of the last window's hold limit against the last
// take (the cycle g + HOLD_LIMIT less the take cycle).
function automatic longint trh_check_pass(int r, int limit, string what);
  longint rise   = trh_qrise[r];
  longint fall   = trh_qfall[r];
  longint last_read;
  longint ack    = trh_ack_first[r];
  int     windows;
  int     requests;
  int     releases;
  longint position = 0;

  if (rise < 0 || fall < 0 || trh_reads[r].size() == 0) begin
    tb_error($sformatf("%s: rom%0d pass not seen (request %0d to %0d, %0d reads)", what, r, rise,
                       fall, trh_reads[r].size()));
    return 0;
  end
  last_read = trh_reads[r][$];
  windows   = trh_count(trh_grant, rise, fall);
  requests  = trh_count(trh_req_rise, rise, fall);
  releases  = trh_count(trh_rel, rise, fall);
  tb_check(requests == windows && releases == windows,
           $sformatf("%s: rom%0d pass has %0d requests, %0d grants and %0d releases", what, r,
                     requests, windows, releases));
  tb_check(ack >= rise && trh_next(trh_req_rise, rise - 1) == ack + 2,
           $sformatf("%s: rom%0d quiesce_ack first high in %0d, first request in %0d", what, r,
                     ack, trh_next(trh_req_rise, rise - 1)));
  tb_check(fall == last_read + 8,
           $sformatf("%s: rom%0d quiesce request fell in %0d, last read at the macro in %0d", what,
                     r, fall, last_read));
  tb_check(trh_count(trh_rel, fall, fall) == 1,
           $sformatf("%s: rom%0d quiesce request fell in %0d without a pwr_rel pulse", what, r,
                     fall));

  foreach (trh_grant[i]) begin
    longint g = trh_grant[i];
    longint rel;
    longint first_in = -1;
    longint last_in = -1;
    int     reads = 0;
    if (g < rise || g > fall) continue;
    rel = trh_next(trh_rel, g);
    foreach (trh_reads[r][k])
      if (trh_reads[r][k] > g && (rel < 0 || trh_reads[r][k] < rel)) begin
        reads++;
        if (first_in < 0) first_in = trh_reads[r][k];
        last_in = trh_reads[r][k];
      end
    if (i < 3 || last_in == last_read)
      tb_note($sformatf("%s: rom%0d grant %0d, reads at the macro %0d to %0d (%0d), release %0d",
                        what, r, g, first_in, last_in, reads, rel));
    // the first read of a pass reaches the macro in the fourth cycle after
    // its grant at the earliest, the first after a hold in the third
    if (reads > 0)
      tb_check(first_in >= g + ((g == trh_next(trh_grant, rise - 1)) ? 4 : 3),
               $sformatf("%s: rom%0d first read of the grant in %0d at the macro in %0d", what, r,
                         g, first_in));
    if (reads == 0) begin
      tb_error($sformatf("%s: rom%0d grant in %0d released in %0d with no read", what, r, g,
                         rel));
      continue;
    end
    if (last_in == last_read) begin
      position = g + limit - (last_read - 1);
      tb_check(rel == last_read + 8,
               $sformatf("%s: rom%0d last window (grant %0d, last read %0d) released in %0d, expected %0d",
                         what, r, g, last_read, rel, last_read + 8));
      tb_check(trh_next(trh_req_rise, g) < 0 || trh_next(trh_req_rise, g) > fall,
               $sformatf("%s: rom%0d requested in %0d after the grant %0d of its last read", what,
                         r, trh_next(trh_req_rise, g), g));
    end else begin
      longint expected = (g + limit + 4 > last_in + 5) ? g + limit + 4 : last_in + 5;
      tb_check(rel == expected,
               $sformatf("%s: rom%0d hold of the grant in %0d (last read %0d) released in %0d, expected %0d",
                         what, r, g, last_in, rel, expected));
      tb_check(trh_next(trh_req_rise, rel - 1) == rel + 1,
               $sformatf("%s: rom%0d request after the hold release %0d rose in %0d", what, r,
                         rel, trh_next(trh_req_rise, rel - 1)));
    end
  end
  foreach (trh_reads[r][k])
    if (trh_reads[r][k] < rise || trh_reads[r][k] > fall)
      tb_error($sformatf("%s: rom%0d read at the macro in %0d outside its quiesce request", what,
                         r, trh_reads[r][k]));
  return position;
endfunction

// Token events of the run lie inside the passes, one grant per request and
// one release per grant, and no grant is handed back
task automatic trh_check_tokens(bit [3:0] roms, string what);
  int inside_req = 0;
  int inside_grant = 0;
  int inside_rel = 0;
  for (int r = 0; r < TRM_ROMS; r++)
    if (roms[r] && trh_qrise[r] >= 0 && trh_qfall[r] >= 0) begin
      inside_req   += trh_count(trh_req_rise, trh_qrise[r], trh_qfall[r]);
      inside_grant += trh_count(trh_grant, trh_qrise[r], trh_qfall[r]);
      inside_rel   += trh_count(trh_rel, trh_qrise[r], trh_qfall[r]);
    end
  tb_check(inside_req == trh_req_rise.size() && inside_grant == trh_grant.size() &&
           inside_rel == trh_rel.size(),
           $sformatf("%s: %0d/%0d/%0d requests, grants and releases, %0d/%0d/%0d inside the passes",
                     what, trh_req_rise.size(), trh_grant.size(), trh_rel.size(), inside_req,
                     inside_grant, inside_rel));
  tb_check(pwr.handbacks[0] == 0 && pwr.handback_errors == 0,
           $sformatf("%s: power manager saw %0d grants handed back", what, pwr.handbacks[0]));
  tb_check(pwr.requests[0] == pwr.grants[0] && pwr.grants[0] == pwr.releases[0] &&
           pwr.held[0] == 0,
           $sformatf("%s: power manager saw %0d requests, %0d grants, %0d releases, %0d held",
                     what, pwr.requests[0], pwr.grants[0], pwr.releases[0], pwr.held[0]));
endtask

// ============================================================================
// Set-up
// ============================================================================
localparam int TRH_ROM = 1;

// Reads per grant window at a share of 1 in 1: a take every second cycle
// from the third cycle after the grant, or the second after a hold, and none
// after g + HOLD_LIMIT + 1. Used only to pick limits, the checks take the
// windows from the pins.
function automatic int trh_final_position(int limit);
  int reads = 2 * sm_ref_rom_pkg::rom_words(TRH_ROM);
  int first = limit / 2;
  int per   = (limit + 1) / 2;
  int last;
  if (reads <= first) return limit - (2 * reads + 1);
  last = ((reads - first - 1) % per) + 1;
  return limit - 2 * last;
endfunction

function automatic trm_cfg_t trh_cfg();
  trm_cfg_t c = trm_new_cfg(16'h0, 4'h6, 1, 1);
  return c;
endfunction

task automatic trh_setup(trm_cfg_t c);
  for (int r = 0; r < TRM_ROMS; r++) trm_clear_faults(r);
  trm_program_roms(c);
  pwr.set_pool(255);
  pwr.latency_min = 1;
  pwr.latency_max = 5;
endtask

task automatic trh_restore();
  pwr.latency_min = 1;
  pwr.latency_max = 1;
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
  for (int r = 0; r < TRM_ROMS; r++) node.rom_owners[r].ack_delay = 3;
endtask

// One run of ROMs 1 and 2 at the hold limit, every check from the pins.
// Returns the position of the hold limit against the last take of ROM 1.
task automatic trh_run(trm_cfg_t c, int limit, string what, output longint position);
  trm_model_t m = new();
  bit [31:0]  status;
  bit [31:0]  data;
  bit [3:0]   slot_seen;

  for (int r = 0; r < TRM_ROMS; r++) node.rom_owners[r].ack_delay = $urandom_range(4, 1);
  reg_write(SM_REG_HOLD_LIMIT, 32'(limit));
  trh_begin();
  trm_launch(c, what, 1'b0);
  trm_follow(c, what, status, slot_seen);
  wait_clk(8);
  trh_on = 1'b0;

  trm_model_run(c, m, '0);
  trm_check_end(m, status, what);
  trm_check_order(m, what);
  tb_check(status[SM_TST_DONE] && !status[SM_TST_ABORTED] && !status[SM_TST_FAIL],
           $sformatf("%s: TE_STATUS %08h", what, status));
  reg_read(SM_REG_ROM_TE_FAIL, data);
  tb_check_eq(data, 32'h0, {what, ": ROM_TE_FAIL"});
  for (int r = 1; r <= 2; r++) begin
    reg_read(slot_reg(SM_REG_ROM_TE_SIG, r), data);
    tb_check_eq(data, m.rom_sig[r], $sformatf("%s: ROM_TE_SIG%0d against the model", what, r));
    tb_check(trm_takes[r].size() == 2 * sm_ref_rom_pkg::rom_words(r),
             $sformatf("%s: rom%0d pass made %0d reads", what, r, trm_takes[r].size()));
  end

  position = trh_check_pass(1, limit, what);
  void'(trh_check_pass(2, limit, what));
  tb_check(trh_qrise[2] > trh_qfall[1],
           $sformatf("%s: rom2 requested in %0d, rom1 request fell in %0d", what, trh_qrise[2],
                     trh_qfall[1]));
  trh_check_tokens(4'h6, what);
  tb_note($sformatf("%s: %0d grants, rom1 last read at the macro in %0d, hold limit %0d cycles after its take, rom2 requested %0d cycles after its acknowledgement",
                    what, trh_grant.size(), trh_reads[1].size() > 0 ? trh_reads[1][$] : -1,
                    position, trh_next(trh_req_rise, trh_qrise[2] - 1) - trh_ack_first[2]));
endtask

// ============================================================================
// Tests
// ============================================================================

// HOLD_LIMIT swept so that the last window of ROM 1 ends from just before its
// last take to well after the pass's compare
task automatic test_rom_te_hold_sweep();
  trm_cfg_t c = trh_cfg();
  int       limits[$];
  longint   positions[$];
  int       seen[longint];

  // for each target, a limit picked at random among those that reach it
  for (int target = -1; target <= 16; target++) begin
    int fits[$];
    for (int limit = 8; limit <= 160; limit++)
      if (trh_final_position(limit) == target) fits.push_back(limit);
    if (fits.size() > 0) limits.push_back(fits[$urandom_range(fits.size() - 1)]);
  end
  limits.push_back(25);

  trh_setup(c);
  foreach (limits[k]) begin
    longint position;
    trh_run(c, limits[k], $sformatf("HOLD_LIMIT %0d", limits[k]), position);
    positions.push_back(position);
    seen[position] = 1;
  end
  tb_note($sformatf("hold limit against the last take of rom1: %p", positions));
  tb_check(seen.num() >= 10, $sformatf("only %0d positions of the hold limit reached", seen.num()));
  begin
    longint lowest  = positions[0];
    longint highest = positions[0];
    foreach (positions[k]) begin
      if (positions[k] < lowest) lowest = positions[k];
      if (positions[k] > highest) highest = positions[k];
    end
    tb_check(lowest <= 0 && highest >= 10,
             $sformatf("hold limit positions from %0d to %0d", lowest, highest));
  end
  trh_restore();
endtask

// The limit of the report's long run
task automatic test_rom_te_hold_66();
  trm_cfg_t c = trh_cfg();
  longint   position;
  trh_setup(c);
  trh_run(c, 66, "HOLD_LIMIT 66", position);
  trh_restore();
endtask

// TE ABORT completing from the cycle after ROM 1's last read to just before
// the pass would end, at limits whose last window is full. A pass whose last
// read was taken is compared, ROM 2 never starts, and only the grant of a
// request outstanding at the ABORT may be handed back.
task automatic test_rom_te_hold_abort();
  trm_cfg_t c = trh_cfg();
  int       limits[$];
  int       n = 2 * sm_ref_rom_pkg::rom_words(TRH_ROM);

  for (int limit = 8; limit <= 90; limit++)
    if (trh_final_position(limit) <= 0) limits.push_back(limit);
  trh_setup(c);
  for (int delay = 0; delay < 7; delay++) begin
    int         limit = limits[$urandom_range(limits.size() - 1)];
    trm_model_t m = new();
    bit [31:0]  status;
    bit [31:0]  data;
    longint     last;
    bit         complete;
    int         outstanding = 0;
    string      what = $sformatf("HOLD_LIMIT %0d, TE ABORT %0d cycles after rom1's read %0d",
                                 limit, delay, n - 1);

    reg_write(SM_REG_HOLD_LIMIT, 32'(limit));
    trh_begin();
    trm_launch(c, what, 1'b0);
    wait (trh_reads[1].size() >= n - 1);
    wait_clk(delay);
    reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, 0));
    trm_wait_done(20000, status);
    wait_clk(8);
    trh_on = 1'b0;
    trm_on = 1'b0;

    // the model names rom2 as the last request, which the ABORT prevents
    complete = trh_reads[1].size() == n;
    trm_model_run(c, m, '0);
    m.aborted = 1'b1;
    trm_check_end(m, status, what, '0, 32'h10FF);
    tb_check(status[SM_TST_DONE] && status[SM_TST_ABORTED] && status[11:8] == 4'd1,
             $sformatf("%s: TE_STATUS %08h", what, status));
    reg_read(slot_reg(SM_REG_ROM_TE_SIG, 1), data);
    tb_check_eq(data, complete ? trm_expected_sig(1) : 32'h0, {what, ": ROM_TE_SIG1"});
    tb_check(trh_abort >= 0 && trh_qfall[1] >= 0, {what, ": ABORT write or request fall not seen"});
    last = trh_reads[1][$];
    if (trh_abort >= last)
      tb_check(complete, $sformatf("%s: ABORT completed in %0d after the read at the macro in %0d, %0d reads",
                                   what, trh_abort, last, trh_reads[1].size()));
    if (trh_abort < trh_qfall[1])
      tb_check(trh_qrise[2] < 0, $sformatf("%s: rom2 requested in %0d after the ABORT in %0d", what,
                                           trh_qrise[2], trh_abort));

    foreach (trh_req_rise[i])
      if (trh_req_rise[i] <= trh_abort && trh_next(trh_grant, trh_req_rise[i]) >= trh_abort - 1)
        outstanding++;
    tb_check(pwr.handback_errors == 0 && int'(pwr.handbacks[0]) <= outstanding,
             $sformatf("%s: %0d grants handed back, %0d requests outstanding at the ABORT in %0d",
                       what, pwr.handbacks[0], outstanding, trh_abort));
    tb_check(pwr.requests[0] == pwr.grants[0] && pwr.grants[0] == pwr.releases[0] &&
             pwr.held[0] == 0,
             $sformatf("%s: power manager saw %0d requests, %0d grants, %0d releases, %0d held",
                       what, pwr.requests[0], pwr.grants[0], pwr.releases[0], pwr.held[0]));
    tb_check(trh_qfall[1] > last,
             $sformatf("%s: rom1 request fell in %0d, last read at the macro in %0d", what,
                       trh_qfall[1], last));
    if (outstanding == 0)
      tb_check(trh_count(trh_rel, trh_qfall[1], trh_qfall[1]) == 1,
               $sformatf("%s: rom1 request fell in %0d without a pwr_rel pulse", what,
                         trh_qfall[1]));
    tb_note($sformatf("%s: last read at the macro in %0d, ABORT completed in %0d, request fell in %0d, %0d requests outstanding at the ABORT, %0d grants handed back",
                      what, last, trh_abort, trh_qfall[1], outstanding, pwr.handbacks[0]));
  end
  trh_restore();
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_rom_te_hold_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rom_te_hold_sweep":  test_rom_te_hold_sweep();
    "rom_te_hold_66":     test_rom_te_hold_66();
    "rom_te_hold_abort":  test_rom_te_hold_abort();
    default:              found = 1'b0;
  endcase
endtask
