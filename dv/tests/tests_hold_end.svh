// ============================================================================
// tests_hold_end.svh : holds that meet the end of a session
// ============================================================================

// ============================================================================
// Token and session monitor
// ============================================================================
// Memories are keyed 0 to 15 for RAM slots and 16 + r for ROM r. A session
// runs from the rise of its quiesce requests to their fall, and every
// macro enable of a member inside it is a test operation, because the
// owners keep their traffic off in these tests.
localparam int HE_KEYS = 16 + SM_ROM_MAX;

typedef struct {
  bit [HE_KEYS-1:0] members;
  bit               transparent;
  longint           rise;
  longint           ack;          // every member acknowledged, -1 before
  longint           req;          // first token request, -1 none
  longint           first_grant;
  longint           last_grant;
  longint           last_rel;
  longint           first_op;
  longint           last_ops[4];  // the last four operations, oldest first
  longint           fall;
  longint           abort;        // first ABORT accepted in the session, -1 none
  int               ops;
  int               grants;
  int               rels;
} he_sess_t;

bit               he_on;
longint           he_now;
bit [HE_KEYS-1:0] he_zero;            // memories of weight 0
int               he_full[HE_KEYS];   // operations of a whole session, 0 unknown
int               he_march_lat = -1;  // March acknowledgement to request, -1 unchecked
he_sess_t         he_sess[$];
he_sess_t         he_cur;
bit               he_open;
bit [HE_KEYS-1:0] he_q_prev;
bit               he_req_prev;
bit               he_held;
longint           he_req_rise;
longint           he_grant;
int               he_grant_ops;
bit               he_grant_excused;
longint           he_abort_last;
longint           he_resume_last;
longint           he_reset_last;
int unsigned      he_errors;
int unsigned      he_excused;         // grants handed back after an ABORT
int unsigned      he_resumed_reqs;    // requests timed by a RESUME, not by the ack
longint           he_trace_from = -1; // pin trace of monitor cycles, +HE_TRACE_FROM and _TO
longint           he_trace_to   = -1;
bit               he_started;

// Every violation is printed, also past the bench's limit on printed errors
function automatic void he_error(string msg);
  he_errors++;
  if (errors >= 40) $display("[%0t] ERROR %s", $realtime, msg);
  tb_error(msg);
endfunction

function automatic he_sess_t he_new_sess();
  he_sess_t s;
  s.members     = '0;
  s.transparent = 1'b0;
  s.rise        = -1;
  s.ack         = -1;
  s.req         = -1;
  s.first_grant = -1;
  s.last_grant  = -1;
  s.last_rel    = -1;
  s.first_op    = -1;
  s.last_ops    = '{-1, -1, -1, -1};
  s.fall        = -1;
  s.abort       = -1;
  s.ops         = 0;
  s.grants      = 0;
  s.rels        = 0;
  return s;
endfunction

function automatic void he_clear();
  he_sess.delete();
  he_cur           = he_new_sess();
  he_open          = 1'b0;
  he_q_prev        = '0;
  he_req_prev      = pwr_req === 1'b1;
  he_held          = 1'b0;
  he_req_rise      = -1;
  he_grant         = -1;
  he_grant_ops     = 0;
  he_grant_excused = 1'b0;
  he_abort_last    = -100;
  he_resume_last   = -100;
  he_reset_last    = -100;
  he_excused       = 0;
  he_resumed_reqs  = 0;
endfunction

// Operations of a whole session, 0 when a member's count is unknown
function automatic int he_sess_full(bit [HE_KEYS-1:0] members);
  int sum = 0;
  for (int k = 0; k < HE_KEYS; k++)
    if (members[k]) begin
      if (he_full[k] == 0) return 0;
      sum += he_full[k];
    end
  return sum;
endfunction

function automatic string he_members_text(bit [HE_KEYS-1:0] members);
  string text = "";
  for (int k = 0; k < HE_KEYS; k++)
    if (members[k]) text = {text, (text == "") ? "" : "+",
                            (k < 16) ? $sformatf("mem%0d", k) : $sformatf("rom%0d", k - 16)};
  return text;
endfunction

// The monitor runs as a thread of the test that starts it, so that every
// other test keeps the random streams of its own threads.
task automatic he_monitor();
  forever begin
    @(posedge clk);
    he_now++;
    if (he_on && por_n === 1'b1 && rst_n !== 1'b1) he_reset_last = he_now;
    if (he_on && por_n === 1'b1 && rst_n === 1'b1) begin
      automatic bit [HE_KEYS-1:0] q     = '0;
      automatic bit [HE_KEYS-1:0] ack   = '0;
      automatic bit [HE_KEYS-1:0] mode  = '0;
      automatic bit [HE_KEYS-1:0] en    = '0;
      automatic bit               req   = pwr_req === 1'b1;
      automatic bit               grant = pwr_grant === 1'b1;
      automatic bit               rel   = pwr_rel === 1'b1;
      automatic bit               zero;
      automatic int               full;

      for (int m = 0; m < S; m++) begin
        q[m]    = quiesce_req[m] === 1'b1;
        ack[m]  = quiesce_ack[m] === 1'b1;
        mode[m] = quiesce_mode[m] === 1'b1;
        en[m]   = mem_en[m] === 1'b1 || mem_b_en[m] === 1'b1;
      end
      for (int r = 0; r < SM_ROMS; r++) begin
        q[16+r]    = rom_quiesce_req[r] === 1'b1;
        ack[16+r]  = rom_quiesce_ack[r] === 1'b1;
        mode[16+r] = rom_quiesce_mode[r] === 1'b1;
        en[16+r]   = rom_mem_en[r] === 1'b1;
      end

      // ABORT and RESUME accepted at the APB pins
      if (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready === 1'b1 &&
          apb_bus.pwrite === 1'b1 && apb_bus.pslverr !== 1'b1 && apb_bus.pstrb[0] === 1'b1) begin
        if ((apb_bus.paddr[11:2] == SM_REG_TE_CTRL[11:2] && apb_bus.pwdata[SM_TE_CTRL_ABORT]) ||
            (apb_bus.paddr[11:2] == SM_REG_CTRL[11:2] && apb_bus.pwdata[SM_CMD_ABORT])) begin
          he_abort_last = he_now;
          if (he_open && he_cur.abort < 0) he_cur.abort = he_now;
        end
        if (apb_bus.paddr[11:2] == SM_REG_CTRL[11:2] && apb_bus.pwdata[SM_CMD_RESUME])
          he_resume_last = he_now;
      end

      // new session
      if (!he_open && q != '0) begin
        he_cur             = he_new_sess();
        he_cur.members     = q;
        he_cur.transparent = (mode & q) != '0;
        he_cur.rise        = he_now;
        he_open            = 1'b1;
        if (req && he_req_rise >= 0)
          he_error($sformatf("%s session rose in cycle %0d with the token request of cycle %0d still high",
                             he_members_text(q), he_now, he_req_rise));
      end
      zero = he_open && (he_cur.members & ~he_zero) == '0;
      full = he_open ? he_sess_full(he_cur.members) : 0;

      // release: a grant handed back unused is allowed only for a request
      // that was outstanding at an ABORT or a core reset
      if (rel) begin
        automatic bit excused_now = he_grant_excused || he_abort_last >= he_grant;
        if (!he_held) he_error($sformatf("pwr_rel in cycle %0d without tokens held", he_now));
        else if (he_now == he_grant + 1 && !he_grant_excused)
          he_error($sformatf("grant of cycle %0d handed back in the next cycle, no ABORT or reset while requested (request rose in %0d)",
                             he_grant, he_req_rise));
        else if (he_grant_ops == 0 && !excused_now)
          he_error($sformatf("grant of cycle %0d released in cycle %0d with no operation of the session (%s, %0d of %0d operations made)",
                             he_grant, he_now, he_members_text(he_cur.members), he_cur.ops,
                             he_sess_full(he_cur.members)));
        else if (he_now == he_grant + 1 || he_grant_ops == 0) he_excused++;
        he_held = 1'b0;
        if (he_open) begin
          he_cur.last_rel = he_now;
          he_cur.rels++;
        end
      end

      // grant
      if (grant) begin
        if (he_held) he_error($sformatf("pwr_grant in cycle %0d while tokens are held", he_now));
        he_held          = 1'b1;
        he_grant         = he_now;
        he_grant_ops     = 0;
        he_grant_excused = he_abort_last >= he_req_rise - 1 || he_reset_last >= he_req_rise - 1;
        if (he_open) begin
          if (he_cur.first_grant < 0) he_cur.first_grant = he_now;
          he_cur.last_grant = he_now;
          he_cur.grants++;
        end else if (!he_grant_excused)
          he_error($sformatf("pwr_grant in cycle %0d outside every session", he_now));
      end

      // test operations of the members
      if (he_open && (en & q & he_cur.members) != '0) begin
        if (he_cur.first_op < 0) he_cur.first_op = he_now;
        he_cur.last_ops = '{he_cur.last_ops[1], he_cur.last_ops[2], he_cur.last_ops[3], he_now};
        he_cur.ops++;
        if (he_held) he_grant_ops++;
        else if (!zero)
          he_error($sformatf("%s operation at the macro in cycle %0d without tokens",
                             he_members_text(he_cur.members), he_now));
        if (full > 0 && he_cur.ops > full)
          he_error($sformatf("%s operation %0d of a session of %0d", he_members_text(he_cur.members),
                             he_cur.ops, full));
      end

      // acknowledgement of every member
      if (he_open && he_cur.ack < 0 && (ack & he_cur.members) == he_cur.members) begin
        he_cur.ack = he_now;
        if (req)
          he_error($sformatf("%s acknowledged in cycle %0d with a token request already high (rose in %0d)",
                             he_members_text(he_cur.members), he_now, he_req_rise));
      end

      // token request
      if (req && !he_req_prev) begin
        he_req_rise = he_now;
        if (!he_open)
          he_error($sformatf("pwr_req rose in cycle %0d outside every session", he_now));
        else if (zero)
          he_error($sformatf("pwr_req rose in cycle %0d in a session of weight 0 (%s)", he_now,
                             he_members_text(he_cur.members)));
        else if (he_cur.ack < 0)
          he_error($sformatf("pwr_req rose in cycle %0d before %s acknowledged", he_now,
                             he_members_text(he_cur.members)));
        else if (he_cur.req < 0) begin
          he_cur.req = he_now;
          if (he_cur.transparent && he_now != he_cur.ack + 2)
            he_error($sformatf("%s transparent session: pwr_req rose in cycle %0d, %0d cycles after quiesce_ack (2 expected)",
                               he_members_text(he_cur.members), he_now, he_now - he_cur.ack));
          else if (!he_cur.transparent && he_march_lat >= 0 && he_now != he_cur.ack + he_march_lat) begin
            if (he_resume_last >= he_cur.rise && he_now <= he_resume_last + 16 &&
                he_now > he_cur.ack + he_march_lat)
              he_resumed_reqs++;
            else
              he_error($sformatf("%s March session: pwr_req rose in cycle %0d, %0d cycles after quiesce_ack (%0d in the reference session)",
                                 he_members_text(he_cur.members), he_now, he_now - he_cur.ack,
                                 he_march_lat));
          end
        end else if (full > 0 && he_cur.ops >= full)
          he_error($sformatf("%s pwr_req rose again in cycle %0d, %0d cycles after the session's last operation at the macro (cycle %0d)",
                             he_members_text(he_cur.members), he_now,
                             he_now - he_cur.last_ops[3], he_cur.last_ops[3]));
        else if (he_cur.abort >= 0 && he_now > he_cur.abort + 1)
          he_error($sformatf("%s pwr_req rose in cycle %0d after the ABORT of cycle %0d",
                             he_members_text(he_cur.members), he_now, he_cur.abort));
      end

      // session end: the tokens go back no later than the quiesce requests
      if (he_open && (q & he_cur.members) == '0) begin
        automatic string name = he_members_text(he_cur.members);
        he_cur.fall = he_now;
        if (he_held && !he_grant_excused)
          he_error($sformatf("%s quiesce fell in cycle %0d while the grant of cycle %0d is still held",
                             name, he_now, he_grant));
        if (req && !(he_abort_last >= he_req_rise - 1 || he_reset_last >= he_req_rise - 1))
          he_error($sformatf("%s quiesce fell in cycle %0d with the token request of cycle %0d outstanding",
                             name, he_now, he_req_rise));
        if (full > 0 && he_cur.ops == full && he_cur.transparent) begin
          automatic longint last = he_cur.last_ops[3];
          if (he_cur.members < (1 << 16)) begin
            if (he_now != last + 3 && he_cur.abort < 0)
              he_error($sformatf("%s in-field session fell in cycle %0d, %0d cycles after its last RESTORE at the macro (3 expected)",
                                 name, he_now, he_now - last));
          end else begin
            if (he_now != last + 8 && he_cur.abort < 0)
              he_error($sformatf("%s in-field pass fell in cycle %0d, %0d cycles after its last read at the macro (8 expected)",
                                 name, he_now, he_now - last));
            if (!zero && he_cur.last_rel != he_now)
              he_error($sformatf("%s in-field pass: tokens released in cycle %0d, %0d cycles after its last read at the macro, quiesce fell in %0d",
                                 name, he_cur.last_rel, he_cur.last_rel - last, he_now));
          end
        end
        he_sess.push_back(he_cur);
        he_open = 1'b0;
      end

      if (he_now >= he_trace_from && he_now <= he_trace_to &&
          (q != he_q_prev || req || grant || rel || (en & q) != '0 ||
           (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready === 1'b1)))
        $display("HOLD-END trace %0d: quiesce %05h ack %05h req %b grant %b rel %b ops %05h apb %s %03h",
                 he_now, q, ack & q, req, grant, rel, en & q,
                 (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready === 1'b1) ?
                 (apb_bus.pwrite === 1'b1 ? "write" : "read") : "-", apb_bus.paddr);

      he_q_prev   = q;
      he_req_prev = req;
    end
  end
endtask

// ============================================================================
// Run steps
// ============================================================================
task automatic he_begin();
  if (!he_started) begin
    void'($value$plusargs("HE_TRACE_FROM=%d", he_trace_from));
    void'($value$plusargs("HE_TRACE_TO=%d", he_trace_to));
    he_started = 1'b1;
    fork
      he_monitor();
    join_none
    @(posedge clk);
  end
  he_clear();
  he_on = 1'b1;
endtask

task automatic he_stop();
  wait_clk(4);
  he_on = 1'b0;
  if (he_open) he_error($sformatf("%s session still open", he_members_text(he_cur.members)));
  if (he_held) he_error("tokens still held after the run");
  if (pwr_req === 1'b1) he_error("token request still high after the run");
endtask

function automatic void he_reset_setup();
  foreach (he_full[k]) he_full[k] = 0;
  he_zero = '0;
endfunction

// Owners quiet, each expecting the mode of the run
task automatic he_owners(bit transparent);
  for (int m = 0; m < S; m++) begin
    owner[m].traffic_en  = 1'b0;
    owner[m].never_ack   = 1'b0;
    owner[m].expect_mode = transparent;
  end
  for (int r = 0; r < SM_ROMS; r++) begin
    node.rom_owners[r].traffic_en  = 1'b0;
    node.rom_owners[r].never_ack   = 1'b0;
    node.rom_owners[r].expect_mode = transparent;
  end
endtask

task automatic he_enable(bit [15:0] ram, bit [3:0] roms, bit [15:0] ram_zero = '0,
                         bit [3:0] rom_zero = '0);
  for (int m = 0; m < S; m++) set_slot(m, ram[m], ram_zero[m] ? 0 : 1, 0);
  for (int r = 0; r < SM_ROMS; r++) begin
    reg_write(slot_reg(SM_REG_ROM_CFG, r), {23'd0, roms[r], 4'd0, rom_zero[r] ? 4'd0 : 4'd1});
    reg_write(slot_reg(SM_REG_ROM_EXP, r), node.rom_stores[r].good_signature());
  end
  he_zero = '0;
  for (int m = 0; m < S; m++) he_zero[m] = ram_zero[m];
  for (int r = 0; r < SM_ROMS; r++) he_zero[16+r] = rom_zero[r];
endtask

task automatic he_wait_te(string what, output bit [31:0] status, input longint limit = 40000);
  longint t0 = longint'(cycle);
  bit     ok = 1'b0;
  do begin
    wait_clk(8);
    reg_read(SM_REG_TE_STATUS, status);
    ok = status[SM_TST_DONE] && !status[SM_TST_BUSY];
  end while (!ok && longint'(cycle) - t0 < limit);
  if (!ok) he_error($sformatf("%s: in-field run not done after %0d cycles, TE_STATUS %08h", what,
                              limit, status));
endtask

// Wait for a number of sessions to open or close, or a limit
task automatic he_wait_sessions(int closed, int ops_open, longint limit);
  longint t0 = he_now;
  while (he_now - t0 < limit &&
         !(he_sess.size() >= closed && (ops_open == 0 || (he_open && he_cur.ops >= ops_open))))
    @(posedge clk);
endtask

// An APB write accepted in a given monitor cycle, as near as the bus allows.
// The lead from the call to the access phase is learnt from each write.
int he_lead = 2;

task automatic he_write_at(bit [11:0] addr, bit [31:0] data, longint target,
                           output longint accepted);
  longint called;
  if (target - he_lead > he_now) wait (he_now >= target - he_lead);
  called = he_now;
  reg_write(addr, data);
  // the monitor records the access in the edge at which the write returns
  #1;
  accepted = (he_abort_last >= called) ? he_abort_last : -1;
  if (accepted >= 0) he_lead = int'(accepted - called);
endtask

function automatic string he_sess_text(he_sess_t s, longint base);
  return $sformatf("%s grants %0d rels %0d ops %0d, first grant +%0d, last op +%0d, last rel +%0d, fall +%0d, ack to req %0d",
                   he_members_text(s.members), s.grants, s.rels, s.ops, s.first_grant - base,
                   s.last_ops[3] - base, s.last_rel - base, s.fall - base,
                   (s.req >= 0 && s.ack >= 0) ? s.req - s.ack : -1);
endfunction

// ============================================================================
// In-field RAM sessions
// ============================================================================
// One run: the swept memory, then the next memory, whose session is
// aborted once it has made a few operations.
task automatic he_te_ram_run(int slot, int next, int port, int n, int w, int hold,
                             bit zero, string what, output he_sess_t first, output bit ok);
  bit [31:0] status;
  bit [15:0] slots = (16'h1 << slot) | (16'h1 << next);
  longint    abort_t;
  ok = 1'b0;
  he_owners(1'b1);
  he_enable(slots, 4'h0, zero ? (16'h1 << slot) : 16'h0);
  he_full[slot] = 4 * slot_words(slot);
  he_full[next] = 4 * slot_words(next);
  reg_write(SM_REG_HOLD_LIMIT, 32'(hold));
  reg_write(SM_REG_TE_SHARE, sm_ref_te_pkg::te_share_word(n, w));
  reg_write(SM_REG_TE_SLOTS, 32'(slots));
  reg_write(SM_REG_ROM_TE_SLOTS, 32'd0);
  reg_write(SM_REG_INT_STATUS, 32'h1FF);
  he_begin();
  reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b1, 1'b0, port));
  he_wait_sessions(1, 0, 40 * longint'(slot_words(slot)) * (w / n + 12) + 4000);
  he_wait_sessions(1, 2, 4000);
  he_write_at(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, port), he_now,
              abort_t);
  he_wait_te(what, status);
  he_stop();
  if (he_sess.size() != 2) begin
    he_error($sformatf("%s: %0d sessions seen, 2 expected", what, he_sess.size()));
    if (he_sess.size() > 0) first = he_sess[0];
    return;
  end
  first = he_sess[0];
  tb_check(first.ops == 4 * slot_words(slot),
           $sformatf("%s: mem%0d session made %0d operations, %0d expected", what, slot,
                     first.ops, 4 * slot_words(slot)));
  tb_check(status[SM_TST_DONE] && status[SM_TST_ABORTED] && !status[SM_TST_FAIL],
           $sformatf("%s: TE_STATUS %08h after the ABORT of the next session", what, status));
  ok = 1'b1;
endtask

task automatic he_te_ram_case(int slot, int next, int port, int n, int w, bit zero = 1'b0);
  he_sess_t first;
  bit       ok;
  longint   base;
  longint   arm;
  longint   restore;
  longint   fall;
  longint   holds[$];
  string    name;
  name = $sformatf("in-field mem%0d port %0d share %0d/%0d%s", slot, port, n, w,
                   zero ? " weight 0" : "");
  mem[slot].clear_faults();
  mem[next].clear_faults();

  // reference without a hold limit
  he_te_ram_run(slot, next, port, n, w, 0, zero, {name, " reference"}, first, ok);
  if (!ok) return;
  base    = zero ? first.ack : first.first_grant;
  arm     = first.last_ops[0] - base;
  restore = first.last_ops[3] - base;
  fall    = first.fall - base;
  $display("HOLD-END %s reference: %s", name, he_sess_text(first, base));

  // every limit from four before the last ARM's to six after the last
  // RESTORE, and every fourth limit between when the word is slow
  for (longint h = arm - 2 - 4; h <= fall + 2; h++) begin
    if (h < 1) continue;
    if (h > arm + 2 && h < restore - 6 && (h - arm) % 4 != 0) continue;
    holds.push_back(h);
  end
  foreach (holds[i]) begin
    string what = $sformatf("%s HOLD_LIMIT %0d", name, holds[i]);
    he_te_ram_run(slot, next, port, n, w, int'(holds[i]), zero, what, first, ok);
    base = zero ? first.ack : first.first_grant;
    $display("HOLD-END %s (last ARM +%0d, last RESTORE +%0d): %s", what, arm, restore,
             he_sess_text(first, base));
  end
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
endtask

task automatic he_test_te_ram();
  int part;
  if (!$value$plusargs("HE_PART=%d", part)) part = 0;
  he_reset_setup();
  if (part == 0 || part == 1) begin
    he_te_ram_case(12, 14, SM_TE_PORT_A, 1, 1);
    he_te_ram_case(12, 14, SM_TE_PORT_A, 8, 64);
  end
  if (part == 0 || part == 2) begin
    he_te_ram_case(9, 12, SM_TE_PORT_A, 1, 1);
    he_te_ram_case(9, 12, SM_TE_PORT_A, 8, 64);
  end
  if (part == 0 || part == 3) begin
    he_te_ram_case(9, 12, SM_TE_PORT_B, 1, 1);
    he_te_ram_case(9, 12, SM_TE_PORT_B, 8, 64);
  end
endtask

// ============================================================================
// In-field ROM passes with an ABORT around the last read
// ============================================================================
// One run of ROM r alone, with an ABORT accepted in a given cycle counted
// from the rise of its quiesce request (none for a negative offset), then
// a second run of the same ROM as the next session.
task automatic he_te_rom_run(int r, int n, int w, int hold, longint abort_at, string what,
                             output he_sess_t first, output longint abort_t, output bit ok);
  bit [31:0] status;
  bit [31:0] sig;
  ok      = 1'b0;
  abort_t = -1;
  he_owners(1'b1);
  he_enable(16'h0, 4'(1 << r));
  he_full[16+r] = 2 * rom_words(r);
  reg_write(SM_REG_HOLD_LIMIT, 32'(hold));
  reg_write(SM_REG_TE_SHARE, sm_ref_te_pkg::te_share_word(n, w));
  reg_write(SM_REG_TE_SLOTS, 32'd0);
  reg_write(SM_REG_ROM_TE_SLOTS, 32'(1 << r));
  reg_write(SM_REG_INT_STATUS, 32'h1FF);
  he_begin();
  reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b1, 1'b0, 0));
  if (abort_at >= 0) begin
    wait (he_open);
    he_write_at(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, 0),
                he_cur.rise + abort_at, abort_t);
  end
  he_wait_te(what, status, 4 * longint'(rom_words(r)) * (w / n + 2) + 4000);
  wait_clk(8);
  if (he_sess.size() != 1) begin
    he_error($sformatf("%s: %0d sessions seen, 1 expected", what, he_sess.size()));
    he_stop();
    return;
  end
  first = he_sess[0];

  // the pass is compared only when its whole stream was read
  reg_read(slot_reg(SM_REG_ROM_TE_SIG, r), sig);
  if (first.ops == 2 * rom_words(r))
    tb_check_eq(sig, node.rom_stores[r].good_signature(), {what, ": ROM_TE_SIG of a whole pass"});
  else tb_check_eq(sig, 0, $sformatf("%s: ROM_TE_SIG of a pass cut after %0d reads", what,
                                     first.ops));
  tb_check(!status[SM_TST_FAIL], $sformatf("%s: TE_STATUS %08h with FAIL", what, status));
  if (abort_t >= 0 && abort_t < first.fall)
    tb_check(status[SM_TST_ABORTED], $sformatf("%s: TE_STATUS %08h without ABORTED", what,
                                               status));

  // next session: a new run of the same ROM, aborted after its first reads
  he_full[16+r] = 2 * rom_words(r);
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
  reg_write(SM_REG_INT_STATUS, 32'h1FF);
  reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b1, 1'b0, 0));
  he_wait_sessions(1, 2, 4000);
  reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, 0));
  he_wait_te({what, ", next run"}, status);
  he_stop();
  tb_check(he_sess.size() == 2, $sformatf("%s: %0d sessions with the next run", what,
                                          he_sess.size()));
  ok = 1'b1;
endtask

task automatic he_te_rom_case(int r, int n, int w, int hold_kind);
  he_sess_t first;
  bit       ok;
  longint   abort_t;
  longint   ref_last;
  int       hold;
  bit       hit[longint];
  string    name;
  name = $sformatf("in-field rom%0d share %0d/%0d", r, n, w);
  node.rom_stores[r].clear_faults();

  // hold kinds: 0 none, 1 limit met just after the last read, 2 a pause
  // that begins just before it
  he_te_rom_run(r, n, w, 0, -1, {name, " reference"}, first, abort_t, ok);
  if (!ok) return;
  hold = 0;
  if (hold_kind != 0) begin
    longint g = first.first_grant;
    hold = int'(first.last_ops[3] - g) - ((hold_kind == 1) ? 0 : 3);
    he_te_rom_run(r, n, w, hold, -1, $sformatf("%s HOLD_LIMIT %0d reference", name, hold), first,
                  abort_t, ok);
    if (!ok) return;
  end
  name     = $sformatf("%s HOLD_LIMIT %0d", name, hold);
  ref_last = first.last_ops[3] - first.rise;
  $display("HOLD-END %s reference: %s", name, he_sess_text(first, first.rise));

  for (longint d = -8; d <= 10; d++) begin
    string what = $sformatf("%s ABORT %0d cycles from the last read at the macro", name, d);
    he_te_rom_run(r, n, w, hold, ref_last + d, what, first, abort_t, ok);
    if (abort_t >= 0) hit[abort_t - first.rise - ref_last] = 1'b1;
    $display("HOLD-END %s: ABORT accepted at %0d, %s", what,
             (abort_t >= 0) ? abort_t - first.rise - ref_last : -999,
             he_sess_text(first, first.rise + ref_last));
  end
  for (longint d = -6; d <= 8; d++)
    if (!hit.exists(d))
      he_error($sformatf("%s: no ABORT accepted %0d cycles from the last read at the macro", name,
                         d));
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
endtask

task automatic he_test_te_rom_abort();
  he_reset_setup();
  he_te_rom_case(2, 1, 1, 0);
  he_te_rom_case(2, 1, 1, 1);
  he_te_rom_case(2, 1, 1, 2);
  he_te_rom_case(2, 8, 64, 1);
  he_te_rom_case(1, 1, 1, 0);
  he_te_rom_case(1, 1, 1, 1);
  he_te_rom_case(1, 1, 1, 2);
endtask

// ============================================================================
// March sessions of RAM and ROM slots
// ============================================================================
// Acknowledgement to request of a March session with nothing before it,
// the reference for every later March session of the test
task automatic he_march_reference(int slot);
  bit ok;
  he_owners(1'b0);
  he_enable(16'h1 << slot, 4'h0);
  he_full[slot] = 20;
  he_march_lat  = -1;
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
  reg_write(SM_REG_LOOPS, 32'd1);
  reg_write(SM_REG_STOP_N, 32'd0);
  set_window(0, 3);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0));
  he_begin();
  start_run();
  wait_done(20000, ok);
  he_stop();
  if (he_sess.size() != 1 || he_sess[0].req < 0) begin
    he_error("March reference session not seen");
    return;
  end
  he_march_lat = int'(he_sess[0].req - he_sess[0].ack);
  $display("HOLD-END March reference: pwr_req %0d cycles after quiesce_ack", he_march_lat);
  tb_check(he_march_lat >= 1 && he_march_lat <= 4,
           $sformatf("March session requests %0d cycles after its acknowledgement",
                     he_march_lat));
endtask

// One March run with LOOPS 2, so that every session has a next one
task automatic he_march_run(bit [15:0] ram, bit [3:0] roms, int port_mode, int lo, int hi,
                            int hold, string what, output he_sess_t first, output bit ok);
  bit        done;
  int        sessions = 0;
  ok = 1'b0;
  he_owners(1'b0);
  he_enable(ram, roms);
  for (int m = 0; m < S; m++) if (ram[m]) he_full[m] = 5 * (hi - lo + 1);
  for (int r = 0; r < SM_ROMS; r++) if (roms[r]) he_full[16+r] = 2 * rom_words(r);
  for (int m = 0; m < S; m++) sessions += ram[m];
  for (int r = 0; r < SM_ROMS; r++) sessions += roms[r];
  reg_write(SM_REG_HOLD_LIMIT, 32'(hold));
  reg_write(SM_REG_LOOPS, 32'd2);
  reg_write(SM_REG_STOP_N, 32'd0);
  set_window(lo, hi);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0) |
                         (32'(port_mode) << SM_MODE_PORT_LSB));
  he_begin();
  start_run();
  wait_done(200000, done);
  he_stop();
  reg_write(SM_REG_LOOPS, 32'd1);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0));
  if (he_sess.size() != 2 * sessions) begin
    he_error($sformatf("%s: %0d sessions seen, %0d expected", what, he_sess.size(),
                       2 * sessions));
    return;
  end
  first = he_sess[0];
  tb_check(run_pass === 1'b1, {what, ": run did not pass"});
  reg_check(SM_REG_SESS_COUNT, 32'(2 * sessions), {what, ": SESS_COUNT"});
  reg_check(SM_REG_SLOT_DONE, 32'(ram), {what, ": SLOT_DONE"});
  if (roms != '0) begin
    reg_check(SM_REG_ROM_DONE, 32'(roms), {what, ": ROM_DONE"});
    reg_check(SM_REG_ROM_FAIL, 32'd0, {what, ": ROM_FAIL"});
  end
  foreach (he_sess[i]) begin
    automatic int full = he_sess_full(he_sess[i].members);
    tb_check(he_sess[i].ops == full,
             $sformatf("%s: session %0d (%s) made %0d operations, %0d expected", what, i,
                       he_members_text(he_sess[i].members), he_sess[i].ops, full));
  end
  ok = 1'b1;
endtask

task automatic he_march_case(bit [15:0] ram, bit [3:0] roms, int port_mode, int lo, int hi,
                             string name);
  he_sess_t first;
  bit       ok;
  longint   g;
  longint   last;
  longint   fall;
  he_march_run(ram, roms, port_mode, lo, hi, 0, {name, " reference"}, first, ok);
  if (!ok) return;
  g    = first.first_grant;
  last = first.last_ops[3] - g;
  fall = first.fall - g;
  $display("HOLD-END %s reference: %s", name, he_sess_text(first, g));

  // every limit from 12 before the last operation to 3 past the end
  for (longint h = last - 12; h <= fall + 3; h++) begin
    string what = $sformatf("%s HOLD_LIMIT %0d", name, h);
    he_march_run(ram, roms, port_mode, lo, hi, int'(h), what, first, ok);
    $display("HOLD-END %s (last operation +%0d, end +%0d): %s", what, last, fall,
             he_sess_text(first, first.first_grant));
  end
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
endtask

task automatic he_test_march_ram();
  he_reset_setup();
  mem[12].clear_faults();
  mem[14].clear_faults();
  he_march_reference(12);
  he_march_case(16'h1000, 4'h0, 0, 0, 31, "March mem12");
  he_march_case(16'h4000, 4'h0, 2, 0, 31, "March mem14 port B");
endtask

task automatic he_test_march_rom();
  he_reset_setup();
  for (int r = 0; r < SM_ROMS; r++) node.rom_stores[r].clear_faults();
  he_march_reference(12);
  he_march_case(16'h0000, 4'h4, 0, 0, 3, "ROM session rom2");
  he_march_case(16'h0000, 4'h2, 0, 0, 3, "ROM session rom1");
endtask

// ============================================================================
// Stop on the Nth fail and a full fail FIFO at the last operation
// ============================================================================
// up(w0); up(r0) over words 0 to 31 of mem9 and then of mem12, sequential,
// with a cell of one of them stuck at 1 so that its read fails. STOP_N is 1, and
// every stop is resumed as soon as STOPPED is read.
task automatic he_stop_run(int faulty, int fail_addr, string what, output he_sess_t stopped,
                           output int stops, output bit ok);
  bit [31:0] data;
  int        count = 0;
  ok    = 1'b0;
  stops = 0;
  mem[12].clear_faults();
  mem[9].clear_faults();
  mem[faulty].add_fault(make_fault(FK_SAF, faulty, fail_addr, 0, .value(1'b1)));
  he_owners(1'b0);
  he_enable(16'h1200, 4'h0);
  he_full[12] = 64;
  he_full[9]  = 64;
  reg_write(slot_reg(SM_REG_UCODE, 0), march_element("up(w0)"));
  reg_write(slot_reg(SM_REG_UCODE, 1), march_element("up(r0)"));
  reg_write(SM_REG_PROG, 32'd2);
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
  reg_write(SM_REG_STOP_N, 32'd1);
  set_window(0, 31);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_UCODE, 1'b0));
  he_begin();
  start_run();
  do begin
    reg_read(SM_REG_STATUS, data);
    if (data[SM_ST_STOPPED]) begin
      stops++;
      reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
    end
    count++;
  end while (!(data[SM_ST_DONE] && !data[SM_ST_STOPPED]) && count < 4000);
  he_stop();
  reg_write(SM_REG_STOP_N, 32'd0);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0));
  mem[faulty].clear_faults();
  if (!data[SM_ST_DONE]) begin
    he_error($sformatf("%s: run not done, STATUS %08h", what, data));
    return;
  end
  tb_check(stops == 1, $sformatf("%s: %0d stops, 1 expected", what, stops));
  reg_check(slot_reg(SM_REG_FAIL_CNT, faulty), 32'd1, {what, ": FAIL_CNT of the faulty slot"});
  reg_check(SM_REG_SLOT_FAIL, 32'h1 << faulty, {what, ": SLOT_FAIL"});
  reg_check(SM_REG_SLOT_DONE, 32'h1200, {what, ": SLOT_DONE"});
  reg_check(SM_REG_SESS_COUNT, 32'd2, {what, ": SESS_COUNT"});
  if (he_sess.size() != 2) begin
    he_error($sformatf("%s: %0d sessions seen, 2 expected", what, he_sess.size()));
    return;
  end
  foreach (he_sess[i])
    tb_check(he_sess[i].ops == 64, $sformatf("%s: session %0d made %0d operations", what, i,
                                             he_sess[i].ops));
  stopped = he_sess[(faulty == 9) ? 0 : 1];
  ok      = 1'b1;
endtask

// up(w0); up(r1) fails every read. mem9 and then mem14 run it over words 0
// to last, with LOG_EN, so the FIFO of 64 records and the queues behind it
// fill at or before the end of a session, the sweep moving the point.
// Records are read one at a time, once the hold has lasted 60 cycles.
task automatic he_fifo_run(int last, string what, output he_sess_t first, output bit ok);
  bit [31:0] data;
  int        popped = 0;
  int        count  = 0;
  int        quiet  = 0;
  bit        done   = 1'b0;
  bit        full_seen = 1'b0;
  ok = 1'b0;
  mem[9].clear_faults();
  mem[14].clear_faults();
  he_owners(1'b0);
  he_enable(16'h4200, 4'h0);
  he_full[9]  = 2 * (last + 1);
  he_full[14] = 2 * (last + 1);
  reg_write(slot_reg(SM_REG_UCODE, 0), march_element("up(w0)"));
  reg_write(slot_reg(SM_REG_UCODE, 1), march_element("up(r1)"));
  reg_write(SM_REG_PROG, 32'd2);
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
  reg_write(SM_REG_STOP_N, 32'd0);
  set_window(0, last);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_UCODE, 1'b1) |
                         (32'(1) << SM_MODE_PORT_LSB));
  he_begin();
  start_run();
  do begin
    bit [31:0] word;
    reg_read(SM_REG_FIFO_STAT, data);
    if (data[9] && !full_seen) begin
      full_seen = 1'b1;
      wait_clk(60);
    end
    if ((full_seen || done) && !data[8]) begin
      reg_read(SM_REG_FIFO_DATA1, word);
      popped++;
    end
    quiet = (done && data[8]) ? quiet + 1 : 0;
    reg_read(SM_REG_STATUS, word);
    done = word[SM_ST_DONE];
    count++;
  end while (quiet < 3 && count < 3000);
  wait_clk(8);
  he_stop();
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0));
  tb_check(done, {what, ": run not done"});
  tb_check(full_seen, {what, ": FIFO never full"});
  tb_check(popped == 2 * (last + 1),
           $sformatf("%s: %0d records read, %0d expected", what, popped, 2 * (last + 1)));
  reg_check(slot_reg(SM_REG_FAIL_CNT, 9), 32'(last + 1), {what, ": FAIL_CNT9"});
  reg_check(slot_reg(SM_REG_FAIL_CNT, 14), 32'(last + 1), {what, ": FAIL_CNT14"});
  reg_check(SM_REG_SESS_COUNT, 32'd2, {what, ": SESS_COUNT"});
  reg_read(SM_REG_FIFO_STAT, data);
  tb_check(data[8] && !data[10], $sformatf("%s: FIFO_STAT %03h at the end", what, data));
  if (he_sess.size() != 2) begin
    he_error($sformatf("%s: %0d sessions seen, 2 expected", what, he_sess.size()));
    return;
  end
  first = he_sess[0];
  ok    = 1'b1;
endtask

task automatic he_test_stop();
  he_sess_t first;
  bit       ok;
  int       stops;
  int       slots[2] = '{9, 12};
  he_reset_setup();
  he_march_reference(12);
  // the failing read is the j-th from the end of the first session, then
  // of the last session of the run
  foreach (slots[i])
    for (int j = 0; j <= 24; j++) begin
      string what = $sformatf("stop on the read of mem%0d word %0d of 31", slots[i], 31 - j);
      he_stop_run(slots[i], 31 - j, what, first, stops, ok);
      $display("HOLD-END %s: %s, %0d requests timed by RESUME", what,
               he_sess_text(first, first.first_grant), he_resumed_reqs);
    end
endtask

task automatic he_test_fifo_full();
  he_sess_t first;
  bit       ok;
  he_reset_setup();
  he_march_reference(12);
  for (int last = 56; last <= 99; last++) begin
    string what = $sformatf("full FIFO with %0d failing reads a session", last + 1);
    he_fifo_run(last, what, first, ok);
    $display("HOLD-END %s: %s", what, he_sess_text(first, first.first_grant));
  end
endtask

// ============================================================================
// Sessions of weight 0
// ============================================================================
task automatic he_w0_run(int hold, string what, output he_sess_t first, output bit ok);
  bit done;
  ok = 1'b0;
  mem[12].clear_faults();
  mem[14].clear_faults();
  he_owners(1'b0);
  he_enable(16'h5000, 4'h0, 16'h1000);
  he_full[12] = 160;
  he_full[14] = 160;
  reg_write(SM_REG_HOLD_LIMIT, 32'(hold));
  reg_write(SM_REG_LOOPS, 32'd1);
  reg_write(SM_REG_STOP_N, 32'd0);
  set_window(0, 31);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0));
  he_begin();
  start_run();
  wait_done(50000, done);
  he_stop();
  tb_check(run_pass === 1'b1, {what, ": run did not pass"});
  reg_check(SM_REG_SESS_COUNT, 32'd2, {what, ": SESS_COUNT"});
  if (he_sess.size() != 2) begin
    he_error($sformatf("%s: %0d sessions seen, 2 expected", what, he_sess.size()));
    return;
  end
  foreach (he_sess[i])
    tb_check(he_sess[i].ops == 160, $sformatf("%s: session %0d made %0d operations", what, i,
                                              he_sess[i].ops));
  tb_check(he_sess[0].grants == 0 && he_sess[0].rels == 0,
           $sformatf("%s: session of weight 0 saw %0d grants and %0d releases", what,
                     he_sess[0].grants, he_sess[0].rels));
  first = he_sess[0];
  ok    = 1'b1;
endtask

task automatic he_test_weight0();
  he_sess_t first;
  bit       ok;
  longint   last;
  longint   fall;
  he_reset_setup();
  he_march_reference(14);
  he_w0_run(0, "weight 0 reference", first, ok);
  if (ok) begin
    last = first.last_ops[3] - first.ack;
    fall = first.fall - first.ack;
    $display("HOLD-END weight 0 March reference: %s", he_sess_text(first, first.ack));
    for (longint h = last - 14; h <= fall + 3; h++) begin
      string what = $sformatf("weight 0 March HOLD_LIMIT %0d", h);
      he_w0_run(int'(h), what, first, ok);
      $display("HOLD-END %s (last operation +%0d, end +%0d from the ack): %s", what, last, fall,
               he_sess_text(first, first.ack));
    end
  end
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
  // in-field session of weight 0, then one of weight 1
  he_te_ram_case(12, 14, SM_TE_PORT_A, 1, 1, 1'b1);
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_hold_end_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "hold_end_te_ram":       he_test_te_ram();
    "hold_end_te_rom_abort": he_test_te_rom_abort();
    "hold_end_march_ram":    he_test_march_ram();
    "hold_end_march_rom":    he_test_march_rom();
    "hold_end_stop":         he_test_stop();
    "hold_end_fifo_full":    he_test_fifo_full();
    "hold_end_weight0":      he_test_weight0();
    default:                 found = 1'b0;
  endcase
  if (found) $display("HOLD-END %s: %0d monitor errors, %0d grants handed back after an ABORT",
                      name, he_errors, he_excused);
endtask
