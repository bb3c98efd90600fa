// ============================================================================
// tests_tap_trst.svh : trst_n around the update of an ACCESS post
// ============================================================================

// ----------------------------------------------------------------------------
// Trial points
// ----------------------------------------------------------------------------
// Offsets are taken from E, the rising tck edge that ends Update-DR. A point
// on a rising edge places the fall either ahead of the processes of that
// edge or after them, the two orders of a zero-delay simulation.
typedef struct {
  real offset;
  bit  on_edge;
  int  rise;      // rising edge E + rise when on an edge
  bit  ahead;
  bit  brief;     // released a quarter period after the fall
} trst_point_t;

typedef enum int {TRST_NOTHING, TRST_POSTED, TRST_EITHER} trst_outcome_e;

function automatic trst_point_t trst_edge_point(int rise, bit ahead);
  return '{offset: rise * TCK_PERIOD, on_edge: 1'b1, rise: rise, ahead: ahead, brief: 1'b0};
endfunction

function automatic trst_point_t trst_time_point(real offset, bit brief);
  return '{offset: offset, on_edge: 1'b0, rise: 0, ahead: 1'b0, brief: brief};
endfunction

// One period before E to two after, in eighths, and a picosecond either side
// of E. Brief pulses are placed only after E, where the scan has ended and
// tms can be held high for the release.
function automatic void trst_update_points(ref trst_point_t points[$]);
  points.delete();
  for (int k = -8; k <= 16; k++) begin
    if (k % 8 == 0) begin
      points.push_back(trst_edge_point(k / 8, 1'b1));
      points.push_back(trst_edge_point(k / 8, 1'b0));
    end else points.push_back(trst_time_point(k * TCK_PERIOD / 8.0, k > 0 && k % 2 == 1));
  end
  points.push_back(trst_time_point(-0.001, 1'b0));
  points.push_back(trst_time_point(0.001, 1'b0));
  points.push_back(trst_time_point(0.001, 1'b1));
endfunction

// The scan takes Exit1-DR, Pause-DR and Exit2-DR, so Exit2-DR is entered
// two edges before E. The points span that state from its first edge to
// its last.
function automatic void trst_exit2_points(ref trst_point_t points[$]);
  points.delete();
  points.push_back(trst_edge_point(-2, 1'b1));
  points.push_back(trst_edge_point(-2, 1'b0));
  for (int k = 1; k < 8; k++) points.push_back(trst_time_point(-2.0 * TCK_PERIOD +
                                                k * TCK_PERIOD / 8.0, 1'b0));
  points.push_back(trst_edge_point(-1, 1'b1));
  points.push_back(trst_edge_point(-1, 1'b0));
endfunction

// A fall before E posts nothing and a fall after it posts the access whole.
// In the same time step as E either outcome is allowed.
function automatic trst_outcome_e trst_rule(trst_point_t point);
  if (point.on_edge && point.rise == 0) return TRST_EITHER;
  return (point.offset > 0.0) ? TRST_POSTED : TRST_NOTHING;
endfunction

function automatic string trst_point_text(trst_point_t point);
  string sign = (point.offset < 0.0) ? "-" : "+";
  if (point.on_edge)
    return $sformatf("on edge E%s%0d, %s", sign, (point.rise < 0) ? -point.rise : point.rise,
                     point.ahead ? "ahead of its flops" : "after its flops");
  return $sformatf("at E%s%0.3f ns%s", sign, (point.offset < 0.0) ? -point.offset : point.offset,
                   point.brief ? ", brief pulse" : "");
endfunction

// ----------------------------------------------------------------------------
// Watched state
// ----------------------------------------------------------------------------
// Every offset from 0x000 to 0x28C but the constant GEOM and ROM words is
// read over APB after each trial and compared with the values the trial
// allows. The addresses of every trial differ only in bits 2 to 6, so a
// mixed address stays in that range, and a mixed write to CTRL, BD_CMD,
// REPAIR_CTRL or TE_CTRL shows in the status and result registers there.
typedef struct {
  bit        err;
  bit [31:0] data;
} trst_reg_t;

trst_reg_t   trst_expected[bit [11:0]];
int unsigned trst_mem_writes[S];
int unsigned trst_mem_reads[S];
bit          trst_post_done;
int unsigned trst_tally[string];

task automatic trst_read_all(ref trst_reg_t seen[bit [11:0]]);
  bit [31:0] data;
  bit        err;
  seen.delete();
  for (int a = 0; a <= 'h28C; a += 4) begin
    if ((a >= 'h100 && a < 'h140) || (a >= 'h1C0 && a < 'h200)) continue;
    apb.read(12'(a), data, err);
    seen[12'(a)] = '{err: err, data: data};
  end
endtask

task automatic trst_sync(string what);
  trst_read_all(trst_expected);
  for (int s = 0; s < S; s++) begin
    trst_mem_writes[s] = mem[s].writes;
    trst_mem_reads[s]  = mem[s].reads;
  end
endtask

task automatic trst_apb_write(bit [11:0] addr, bit [31:0] value, bit [31:0] mask);
  reg_write(addr, value);
  trst_expected[addr] = '{err: 1'b0, data: value & mask};
endtask

// Compares every watched offset and the macro access counts, then takes
// what was seen as the new reference, so one fault is reported once
task automatic trst_compare(string what, int write_slot, int writes);
  trst_reg_t seen[bit [11:0]];
  int        shown;
  shown = 0;
  trst_read_all(seen);
  foreach (seen[a]) begin
    if (seen[a].err !== trst_expected[a].err || seen[a].data !== trst_expected[a].data) begin
      if (shown < 8)
        tb_error($sformatf("%s: 0x%03h reads %h (pslverr %b), expected %h (pslverr %b)", what,
                           a, seen[a].data, seen[a].err, trst_expected[a].data,
                           trst_expected[a].err));
      shown++;
    end
  end
  if (shown > 8) tb_error($sformatf("%s: %0d offsets differ in all", what, shown));
  trst_expected = seen;

  for (int s = 0; s < S; s++) begin
    int expected_writes = trst_mem_writes[s] + ((s == write_slot) ? writes : 0);
    if (mem[s].writes != expected_writes)
      tb_error($sformatf("%s: slot %0d macro took %0d writes, expected %0d", what, s,
                         mem[s].writes - trst_mem_writes[s], expected_writes - trst_mem_writes[s]));
    if (s != write_slot && mem[s].reads != trst_mem_reads[s])
      tb_error($sformatf("%s: slot %0d macro took %0d reads", what, s,
                         mem[s].reads - trst_mem_reads[s]));
    trst_mem_writes[s] = mem[s].writes;
    trst_mem_reads[s]  = mem[s].reads;
  end
endtask

function automatic bit [31:0] trst_draw(bit [31:0] mask, bit [31:0] old_value);
  bit [31:0] value;
  do value = $urandom & mask; while (value == old_value || value == 0);
  return value;
endfunction

// ----------------------------------------------------------------------------
// Placing the fall
// ----------------------------------------------------------------------------
// Waits for the last bit of the post, places the fall of trst_n at the
// point, and releases it with tms high. The TAP is then left for two more
// rising edges with tms high.
task automatic trst_place(trst_point_t point, bit exit2_path);
  int unsigned first_rise;
  int unsigned edge_e;
  int unsigned target;

  @(jtag.last_shift);
  first_rise = tck_rises;
  edge_e     = first_rise + (exit2_path ? 4 : 2);

  if (point.on_edge) begin
    target = edge_e + point.rise;
    if (point.ahead) begin
      trst_ahead_of = target;
      wait (trst_n === 1'b0);
    end else begin
      while (tck_rises < target) @(posedge tck);
      trst_n <= 1'b0;
      @(negedge trst_n);
    end
    if (tck_rises != target)
      tb_error($sformatf("trst_n placed at rising edge %0d, meant for %0d", tck_rises, target));
  end else begin
    #(real'(edge_e - first_rise) * TCK_PERIOD + point.offset);
    trst_n = 1'b0;
  end

  if (point.brief) begin
    if (!trst_post_done) tb_error("brief trst_n pulse placed before the scan ended");
    jtag_bus.tms = 1'b1;
    #(TCK_PERIOD / 4.0);
    trst_n = 1'b1;
  end else begin
    wait (trst_post_done);
    @(negedge tck);
    jtag_bus.tms <= 1'b1;
    repeat ($urandom_range(3, 1)) @(posedge tck);
    #(real'($urandom_range(6000, 100)) / 100.0);
    trst_n = 1'b1;
  end
  repeat (2) @(posedge tck);
endtask

// ----------------------------------------------------------------------------
// One trial
// ----------------------------------------------------------------------------
// Access A writes a register through the TAP. The ACCESS scan of access B
// is then shifted with GO set and trst_n falls at the point. B is a write
// of another register (pair 0 to 2), a read (kind "read") or a backdoor
// write of a word of slot 10 (kind "backdoor").
int trst_bd_slot = 10;

task automatic trst_trial(string kind, int pair, trst_point_t point, bit exit2_path);
  bit [11:0] pair_a[3] = '{SM_REG_LOOPS, SM_REG_QTIMEOUT, SM_REG_REPAIR_MODE};
  bit [31:0] mask_a[3] = '{32'hFFFF, 32'hFFFF, 32'h3};
  bit [11:0] pair_b[3] = '{SM_REG_MODE, SM_REG_TESTMODE, SM_REG_TE_SLOTS};
  bit [31:0] mask_b[3] = '{32'h7F, 32'hF, 32'hFFFF};  // TESTMODE.EN kept clear

  sm_tb_jtag_pkg::access_capture_t prior;
  sm_tb_jtag_pkg::access_capture_t result;
  string              what;
  bit [11:0]          addr_a;
  bit [31:0]          value_a;
  bit                 write_b;
  bit [11:0]          addr_b;
  bit [31:0]          wdata_b;
  bit [31:0]          old_b;
  bit [31:0]          new_b;
  int                 word;
  bit [71:0]          bd_data;
  bit [SM_PHYS_W-1:0] old_word;
  bit [SM_PHYS_W-1:0] new_word;
  bit [SM_PHYS_W-1:0] seen_word;
  bit [63:0]          out;
  bit                 core_reset;
  bit                 pending_first;
  bit                 pending_last;
  bit                 took;
  bit                 skipped;
  trst_outcome_e      rule;
  string              outcome;

  what = $sformatf("%s trial, trst_n %s%s", kind, trst_point_text(point),
                   exit2_path ? " with Exit2-DR" : "");

  // set-up of A and B
  write_b = 1'b1;
  case (kind)
    "backdoor": begin
      word     = $urandom_range(slot_words(trst_bd_slot) - 1);
      addr_a   = SM_REG_BD_ADDR;
      value_a  = {12'd0, 4'(trst_bd_slot), 2'd0, 14'(word)};
      addr_b   = SM_REG_BD_CMD;
      wdata_b  = {19'd0, 9'h1FF, 4'b0011};
      old_word = mem[trst_bd_slot].peek(word);
      do begin
        bd_data  = {$urandom, $urandom, $urandom};
        new_word = (old_word & ~be_to_mask(trst_bd_slot, 9'h1FF)) |
                   (SM_PHYS_W'(bd_data) & be_to_mask(trst_bd_slot, 9'h1FF));
      end while (new_word == old_word);
      trst_apb_write(SM_REG_BD_DATA0, bd_data[31:0], 32'hFFFF_FFFF);
      trst_apb_write(SM_REG_BD_DATA1, bd_data[63:32], 32'hFFFF_FFFF);
      trst_apb_write(SM_REG_BD_DATA2, {24'd0, bd_data[71:64]}, 32'hFF);
    end
    "read": begin
      addr_a  = SM_REG_LOOPS;
      value_a = trst_draw(32'hFFFF, trst_expected[addr_a].data);
      write_b = 1'b0;
      addr_b  = SM_REG_PAUSE;
      wdata_b = $urandom;
      new_b   = trst_draw(32'hFF_FFFF, trst_expected[addr_b].data);
      trst_apb_write(addr_b, new_b, 32'hFF_FFFF);
      old_b   = new_b;
    end
    default: begin
      addr_a  = pair_a[pair];
      value_a = trst_draw(mask_a[pair], trst_expected[addr_a].data);
      addr_b  = pair_b[pair];
      old_b   = trst_expected[addr_b].data;
      new_b   = trst_draw(mask_b[pair], old_b);
      wdata_b = new_b;
    end
  endcase

  // access A completes through the TAP
  tap_write_ok(addr_a, value_a, {what, ": access A"});
  trst_expected[addr_a] = '{err: 1'b0, data: value_a};

  // access B shifted with GO, trst_n placed
  jtag.select(sm_tb_jtag_pkg::IR_ACCESS);
  if (exit2_path) jtag.exit2_pause = 0;
  trst_post_done = 1'b0;
  fork
    begin
      jtag.post(write_b, addr_b, wdata_b, prior);
      trst_post_done = 1'b1;
    end
    trst_place(point, exit2_path);
  join
  jtag.forget();
  tb_check(prior.done && prior.status == TAP_OK && prior.rdata == 0, $sformatf(
           "%s: capture before B shows DONE %b, %s, read data %h", what, prior.done,
           sm_tb_jtag_pkg::status_name(prior.status), prior.rdata));

  // Test-Logic-Reset with IDCODE selected
  jtag.scan_dr(64'($urandom), sm_tb_jtag_pkg::IDCODE_W, out);
  if (out[31:0] !== 32'h1534_D001)
    tb_error($sformatf("%s: first data scan after trst_n gave %h, not IDCODE", what, out[31:0]));

  // TAP status, then the ACCESS capture once done
  jtag.read_status(core_reset, pending_first);
  tb_check(!core_reset, {what, ": CORE_RESET set after trst_n"});
  jtag.wait_done(400, result);
  jtag.read_status(core_reset, pending_last);
  tb_check(!core_reset && !pending_last, $sformatf("%s: STATUS after DONE shows CORE_RESET %b, PENDING %b",
           what, core_reset, pending_last));
  tb_check(result.status == TAP_OK, $sformatf("%s: ACCESS capture status %s", what,
           sm_tb_jtag_pkg::status_name(result.status)));

  // outcome of B
  took    = 1'b0;
  skipped = 1'b0;
  case (kind)
    "backdoor": begin
      seen_word = mem[trst_bd_slot].peek(word);
      took      = seen_word == new_word;
      skipped   = seen_word == old_word;
      if (!took && !skipped)
        tb_error($sformatf("%s: slot %0d word %0d holds %h, neither the old %h nor B's %h", what,
                           trst_bd_slot, word, seen_word, old_word, new_word));
      tb_check(result.rdata == 0, $sformatf("%s: read data %h after writes", what,
               result.rdata));
    end
    "read": begin
      took    = result.rdata == new_b;
      skipped = result.rdata == 0;
      if (!took && !skipped)
        tb_error($sformatf("%s: read data %h, neither B's %h nor A's 0", what, result.rdata,
                           new_b));
    end
    default: begin
      bit [31:0] seen_b;
      bit        err;
      apb.read(addr_b, seen_b, err);
      took    = !err && seen_b == new_b;
      skipped = !err && seen_b == old_b;
      if (!took && !skipped)
        tb_error($sformatf("%s: 0x%03h reads %h (pslverr %b), neither the old %h nor B's %h",
                           what, addr_b, seen_b, err, old_b, new_b));
      tb_check(result.rdata == 0, $sformatf("%s: read data %h after writes", what,
               result.rdata));
      if (took) trst_expected[addr_b] = '{err: 1'b0, data: new_b};
    end
  endcase
  if (skipped) tb_check(!pending_first, {what, ": PENDING set with nothing posted"});

  rule    = trst_rule(point);
  outcome = took ? "posted" : skipped ? "nothing" : "neither";
  if (rule == TRST_NOTHING && !skipped) tb_error({what, ": the access ran, nothing may be posted"});
  if (rule == TRST_POSTED && !took) tb_error({what, ": the access did not run whole"});
  trst_tally[{kind, " ", outcome}]++;
  tb_note({what, ": ", outcome});

  // every other watched offset and macro unchanged
  trst_compare(what, (kind == "backdoor") ? trst_bd_slot : -1, (kind == "backdoor" && took));

  // A and B read back through the TAP
  tap_check(addr_a, value_a, {what, ": A read through the TAP"});
  if (kind != "backdoor") tap_check(addr_b, took ? new_b : old_b, {what, ": B read through the TAP"});
endtask

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
// +TRST_KINDS=<list> names the kinds of B that a run sweeps: reg, read and
// backdoor, all three by default
task automatic test_tap_trst_update();
  trst_point_t points[$];
  string       kinds[$];
  string       list;
  int          start;

  if (jtag.detour_pct != 0) tb_error("tap_trst_update times the scan on the shortest path");
  if (!$value$plusargs("TRST_KINDS=%s", list)) list = "reg,read,backdoor";
  tap_start();
  trst_update_points(points);

  start = 0;
  for (int i = 0; i <= list.len(); i++) begin
    if (i == list.len() || list[i] == ",") begin
      kinds.push_back(list.substr(start, i - 1));
      start = i + 1;
    end
  end

  foreach (kinds[k]) begin
    if (kinds[k] != "reg" && kinds[k] != "read" && kinds[k] != "backdoor") begin
      tb_error({"unknown kind ", kinds[k], " in +TRST_KINDS"});
      continue;
    end
    if (kinds[k] == "backdoor") enter_test_mode(trst_bd_slot);
    trst_sync({kinds[k], " set-up"});
    foreach (points[p]) trst_trial(kinds[k], p % 3, points[p], 1'b0);
    if (kinds[k] == "backdoor") begin
      reg_write(SM_REG_TESTMODE, 32'd0);
      wait_status_bit(8, 1'b0, 200, "test mode off");
    end
  end

  foreach (trst_tally[key]) tb_note($sformatf("trials %s: %0d", key, trst_tally[key]));
  foreach (kinds[k]) begin
    tb_check(trst_tally.exists({kinds[k], " posted"}), {"no ", kinds[k], " trial posted B"});
    tb_check(trst_tally.exists({kinds[k], " nothing"}), {"no ", kinds[k], " trial left B out"});
  end
endtask

// trst_n while the TAP is in Exit2-DR, after the last bit of a post
task automatic test_tap_trst_exit2();
  trst_point_t points[$];

  if (jtag.detour_pct != 0) tb_error("tap_trst_exit2 times the scan on a fixed path");
  tap_start();
  trst_exit2_points(points);
  trst_sync("Exit2-DR set-up");
  foreach (points[p]) trst_trial((p % 2 == 0) ? "reg" : "read", p % 3, points[p], 1'b1);
  foreach (trst_tally[key]) tb_note($sformatf("trials %s: %0d", key, trst_tally[key]));
endtask

task automatic run_tap_trst_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "tap_trst_update": test_tap_trst_update();
    "tap_trst_exit2":  test_tap_trst_exit2();
    default:           found = 1'b0;
  endcase
endtask
