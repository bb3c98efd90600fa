// ============================================================================
// tests_ecc_tap.svh : ECC sticky bits cleared through the TAP
// ============================================================================

// ----------------------------------------------------------------------------
// Expected registers
// ----------------------------------------------------------------------------
// Sticky bits, the ECC source and INT_EN for the events this test makes.
// The flag of each read is the reference decode of the macro word.
bit [15:0] tap_clear_corr;
bit [15:0] tap_clear_uncorr;
bit [15:0] tap_clear_partial;
bit        tap_clear_int;
bit [8:0]  tap_clear_int_en;

localparam int TAP_CLEAR_WORDS = 8;

// Word 1 holds one flipped data cell, word 2 one flipped check cell, word 3
// two data cells and word 4 a data and a check cell
task automatic tap_clear_prepare(ref int slots[$]);
  foreach (slots[i]) begin
    int s = slots[i];
    ecc_owner_setup(s, 0, TAP_CLEAR_WORDS - 1);
    for (int a = 0; a < TAP_CLEAR_WORDS; a++) ecc_request(s, a, a % 2, 1'b1, random_data(), '1);
  end
  owners_drain();

  foreach (slots[i]) begin
    int s  = slots[i];
    int k  = slot_data_bits(s);
    int d0 = $urandom_range(k - 1, 0);
    int d1 = (d0 + 1 + $urandom_range(k - 2, 0)) % k;
    int c0 = k + $urandom_range(slot_check_bits(s) - 1, 0);
    mem[s].clear_faults();
    ecc_flip_logical(s, 1, d0);
    ecc_flip_logical(s, 2, c0);
    ecc_flip_logical(s, 3, d0);
    ecc_flip_logical(s, 3, d1);
    ecc_flip_logical(s, 4, d1);
    ecc_flip_logical(s, 4, c0);
    for (int a = 1; a <= 4; a++)
      for (int p = 0; p <= slot_two_port(s); p++) begin
        ecc_predict_t predict = ecc_predict(s, p, a);
        tb_check(predict.valid && (a <= 2 ? predict.corrected && !predict.uncorrectable
                                          : predict.uncorrectable && !predict.corrected),
                 $sformatf("mem%0d word %0d port %0d: reference decode corr %b uncorr %b", s, a,
                           p, predict.corrected, predict.uncorrectable));
      end
  end
endtask

// ----------------------------------------------------------------------------
// Events
// ----------------------------------------------------------------------------
typedef enum int {
  TAP_CLEAR_CORR,
  TAP_CLEAR_UNCORR,
  TAP_CLEAR_PARTIAL
} tap_clear_event_e;

// One mission event on one port, with the bits it must set
task automatic tap_clear_raise(int s, tap_clear_event_e kind, bit port_b);
  bit port = port_b && slot_two_port(s) != 0;
  case (kind)
    TAP_CLEAR_PARTIAL: begin
      bit [SM_BE_W-1:0] be = ecc_partial_be(s);
      ecc_request(s, $urandom_range(TAP_CLEAR_WORDS - 1, 5), port, 1'b1, random_data(), be);
      if (ecc_write_kind(s, be) == ECC_WRITE_PARTIAL) begin
        tap_clear_partial[s] = 1'b1;
        tap_clear_int        = 1'b1;
      end
    end
    default: begin
      int           addr = (kind == TAP_CLEAR_CORR) ? $urandom_range(2, 1) : $urandom_range(4, 3);
      ecc_predict_t predict = ecc_predict(s, port, addr);
      ecc_request(s, addr, port, 1'b0);
      if (predict.corrected) tap_clear_corr[s] = 1'b1;
      if (predict.uncorrectable) tap_clear_uncorr[s] = 1'b1;
      if (predict.corrected || predict.uncorrectable) tap_clear_int = 1'b1;
    end
  endcase
endtask

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
// Directed requests of the slots not in busy done
task automatic tap_clear_drain(bit [15:0] busy);
  int count;
  bit waiting;
  count = 0;
  do begin
    waiting = 1'b0;
    for (int s = 0; s < S; s++)
      if (!busy[s] && (!owner[s].idle() || func_req[s] === 1'b1 || func_b_req[s] === 1'b1))
        waiting = 1'b1;
    if (waiting) @(posedge clk);
    count++;
  end while (waiting && count < 2000);
  if (waiting) tb_error("owners did not drain");
endtask

// Every register through APB and through the TAP, irq against INT_EN, and
// the bench's own sticky model. No other interrupt source has an event in
// this test, so INT_STATUS holds the ECC bit alone. The bits of the slots
// in busy, whose owners have traffic on, and then the ECC source and irq
// are left out.
task automatic tap_clear_check(string what, bit [15:0] busy = '0);
  bit [11:0] addrs[4];
  bit [31:0] expected[4];
  bit [31:0] masks[4];
  bit [31:0] data;
  bit [1:0]  status;
  tap_clear_drain(busy);
  wait_clk(4);
  addrs    = '{SM_REG_ECC_CORR, SM_REG_ECC_UNCORR, SM_REG_ECC_PARTIAL, SM_REG_INT_STATUS};
  expected = '{32'(tap_clear_corr), 32'(tap_clear_uncorr), 32'(tap_clear_partial),
               32'(tap_clear_int) << SM_INT_ECC};
  masks    = '{~32'(busy), ~32'(busy), ~32'(busy), 32'hFFFF_FFFF};
  if (busy != '0) masks[3][SM_INT_ECC] = 1'b0;
  for (int r = 0; r < 4; r++) begin
    reg_check(addrs[r], expected[r], {what, ", APB"}, masks[r]);
    tap_read(addrs[r], data, status);
    if (status != TAP_OK)
      tb_error($sformatf("%s: TAP read of 0x%03h ended %s", what, addrs[r],
                         sm_tb_jtag_pkg::status_name(status)));
    else if ((data & masks[r]) !== (expected[r] & masks[r]))
      tb_error($sformatf("%s, TAP: 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)", what,
                         addrs[r], data, expected[r], masks[r]));
  end
  reg_check(SM_REG_INT_EN, 32'(tap_clear_int_en), {what, ", APB"});
  tap_check(SM_REG_INT_EN, 32'(tap_clear_int_en), {what, ", TAP"});
  if (busy == '0)
    tb_check(irq === (tap_clear_int && tap_clear_int_en[SM_INT_ECC]),
             $sformatf("%s: irq %b with INT_STATUS.ECC %b and INT_EN 0x%03h", what, irq,
                       tap_clear_int, tap_clear_int_en));
  check_ecc_status(what);
endtask

// TAP write with the effect the specification gives it
task automatic tap_clear_write(bit [11:0] addr, bit [31:0] data, string what,
                               bit [15:0] busy = '0);
  tap_write_ok(addr, data, what);
  case (addr)
    SM_REG_ECC_CORR:    tap_clear_corr &= ~data[15:0];
    SM_REG_ECC_UNCORR:  tap_clear_uncorr &= ~data[15:0];
    SM_REG_ECC_PARTIAL: tap_clear_partial &= ~data[15:0];
    SM_REG_INT_STATUS:  if (data[SM_INT_ECC]) tap_clear_int = 1'b0;
    SM_REG_INT_EN:      tap_clear_int_en = data[8:0];
    default:            tb_error($sformatf("%s: no model of register 0x%03h", what, addr));
  endcase
  tap_clear_check($sformatf("%s (0x%08h to 0x%03h)", what, data, addr), busy);
endtask

// ----------------------------------------------------------------------------
// Events in the cycles around the landing of a TAP clear
// ----------------------------------------------------------------------------
// The landing edge of a TAP write is not visible at the ports. With only
// INT_EN.ECC set, irq falls right after the edge at which a W1C of
// INT_STATUS.ECC lands, because irq is the OR of the enabled sources. The
// landing is counted in clk edges from the falling edge after the scan's
// last shift. It is measured before and after each trial, because it can
// move by an edge from one access to the next, and a trial whose two
// measures differ is bracketed by them. A W1C of ECC_CORR is taken to land at the edge that a
// W1C of INT_STATUS lands at, as both are register writes of one access.
localparam int TAP_CLEAR_WATCH = 160;

int tap_clear_exact[2];        // trials with the event at the landing edge, by register
int tap_clear_open[2];         // trials with the event one or two edges before it
int tap_clear_unplaced;        // INT_STATUS landings outside the two measures
int tap_clear_dips;            // irq low for a while with the event at the landing edge

// Post a write and watch the edges after its last shift. A read of word 1
// on port A is pushed at the falling edge push_at, -1 for none. Returned
// edges count from start: the edge ending the read valid with the
// corrected flag, the first edge after which irq is low and the first after
// that with irq high again.
task automatic tap_clear_post(int s, bit [11:0] addr, bit [31:0] data, int push_at,
                              output int event_edge, output int irq_low,
                              output int irq_high);
  sm_tb_jtag_pkg::access_capture_t prior;
  sm_tb_jtag_pkg::access_capture_t result;
  longint start;
  event_edge = -1;
  irq_low    = -1;
  irq_high   = -1;
  jtag.select(sm_tb_jtag_pkg::IR_ACCESS);
  fork
    jtag.post(1'b1, addr, data, prior);
    begin
      @(jtag.shift_end);
      @(negedge clk);
      start = longint'(cycle);
      for (int n = 0; n < TAP_CLEAR_WATCH; n++) begin
        if (event_edge < 0 && func_rvalid[s] === 1'b1 && func_corr[s] === 1'b1)
          event_edge = n + 1;
        if (irq_low < 0 && irq !== 1'b1) irq_low = n;
        if (irq_low >= 0 && irq_high < 0 && irq === 1'b1) irq_high = n;
        if (n == push_at) ecc_request(s, 1, 1'b0, 1'b0);
        @(negedge clk);
      end
    end
  join
  jtag.wait_done(400, result);
  tb_check(result.status == TAP_OK,
           $sformatf("TAP write to 0x%03h ended %s", addr,
                     sm_tb_jtag_pkg::status_name(result.status)));
endtask

// Corrected read of word 1 long before the next clear: ECC_CORR[s] and
// INT_STATUS.ECC set, irq high
task automatic tap_clear_arm(int s);
  ecc_request(s, 1, 1'b0, 1'b0);
  owners_drain();
  wait_clk(6);
  tap_clear_corr[s] = 1'b1;
  tap_clear_int     = 1'b1;
  tb_check(irq === 1'b1, "irq low with INT_STATUS.ECC set and enabled");
endtask

task automatic tap_clear_landing(int s, output int landing);
  int event_edge;
  int irq_high;
  tap_clear_arm(s);
  tap_clear_post(s, SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC, -1, event_edge, landing,
                 irq_high);
  tap_clear_int = 1'b0;
  if (landing < 0)
    tb_error($sformatf("irq still high %0d edges after a TAP clear of INT_STATUS.ECC",
                       TAP_CLEAR_WATCH));
endtask

// One trial: register 0 is INT_STATUS.ECC, 1 is ECC_CORR[s]. The read is
// timed so that its read valid ends offset edges after the measured landing.
task automatic tap_clear_trial(int s, int target, int offset, ref int landing);
  int        landing_first;
  int        landing_second;
  int        low;
  int        high;
  int        event_edge;
  int        irq_low;
  int        irq_high;
  int        push_at;
  bit [31:0] data;
  bit        seen;
  string     what;

  landing_first = landing;
  push_at       = landing_first + offset - 2 - slot_func_lat(s);
  if (push_at < 0) begin
    tb_error($sformatf("landing %0d edges after the scan leaves no time to time a read",
                       landing_first));
    return;
  end
  tap_clear_arm(s);
  if (target == 0)
    tap_clear_post(s, SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC, push_at, event_edge, irq_low,
                   irq_high);
  else tap_clear_post(s, SM_REG_ECC_CORR, 32'h1 << s, push_at, event_edge, irq_low, irq_high);
  owners_drain();
  wait_clk(4);
  if (target == 0) begin
    reg_read(SM_REG_INT_STATUS, data);
    seen = data[SM_INT_ECC];
  end else begin
    reg_read(SM_REG_ECC_CORR, data);
    seen = data[s];
  end
  tap_clear_landing(s, landing_second);
  landing = landing_second;
  low     = (landing_first < landing_second) ? landing_first : landing_second;
  high    = (landing_first < landing_second) ? landing_second : landing_first;
  what    = $sformatf("%s clear, read valid at edge %0d, landing measured at %0d and %0d",
                      target == 0 ? "INT_STATUS.ECC" : $sformatf("ECC_CORR[%0d]", s),
                      event_edge, landing_first, landing_second);
  $display("tap clear trial: %s, irq low from %0d to %0d, bit reads %b", what, irq_low,
           irq_high, seen);
  if (event_edge < 0 || landing_first < 0 || landing_second < 0) begin
    tb_error({what, ": the read or the landing was not seen"});
    return;
  end

  // An INT_STATUS clear that reaches a bit still clear of the event shows
  // its landing edge exactly, as irq falls after it. The event itself may
  // reach the register up to two edges after its read valid, so irq can
  // fall for a cycle even where the bit is left set. Without a fall the
  // clear met the event in the register, which places the read valid at
  // most two edges before the landing.
  if (target == 0 && irq_low >= 0) begin
    if (irq_low < low || irq_low > high) tap_clear_unplaced++;
    low  = irq_low;
    high = irq_low;
  end else if (target == 0) begin
    tb_check(seen, {what, ": irq stayed high, but the bit reads clear"});
    tb_check(event_edge >= low - 2 && event_edge <= high,
             {what, ": irq stayed high with the read valid outside the landing bracket"});
  end
  if (event_edge >= high) tb_check(seen, {what, ": event at or after the landing lost"});
  if (event_edge <= low - 3) tb_check(!seen, {what, ": bit set after the clear"});
  if (low == high && event_edge == low) begin
    tap_clear_exact[target]++;
    if (target == 0 && irq_low >= 0) begin
      tap_clear_dips++;
      tb_check(irq_high == irq_low + 1 || irq_high == irq_low + 2,
               {what, ": irq low for more than two cycles"});
    end
  end
  if (low == high && event_edge < low && event_edge >= low - 2) tap_clear_open[target]++;

  // the second measure left ECC_CORR[s] set and the source clear
  tap_clear_check(what);
endtask

task automatic tap_clear_same_cycle(int s);
  int landing;
  tap_clear_exact    = '{0, 0};
  tap_clear_open     = '{0, 0};
  tap_clear_unplaced = 0;
  tap_clear_dips     = 0;
  tap_clear_landing(s, landing);
  for (int offset = -5; offset <= 2; offset++)
    for (int target = 0; target < 2; target++) tap_clear_trial(s, target, offset, landing);

  // again at the landing edge, until one trial falls on a landing both measures agree on
  for (int target = 0; target < 2; target++)
    for (int round = 0; round < 8 && tap_clear_exact[target] == 0; round++)
      tap_clear_trial(s, target, 0, landing);
  tb_note($sformatf("events at the landing edge: %0d INT_STATUS and %0d ECC_CORR trials, one or two edges before it: %0d and %0d, landings off the measure: %0d, irq low with the event at the landing edge: %0d",
                    tap_clear_exact[0], tap_clear_exact[1], tap_clear_open[0],
                    tap_clear_open[1], tap_clear_unplaced, tap_clear_dips));
  tb_check(tap_clear_exact[0] > 0 && tap_clear_exact[1] > 0,
           "no trial placed its event at the measured landing edge of both registers");
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
task automatic test_ecc_tap_clear();
  int          slots[$];
  int          two_port[$];
  int          s;
  bit [15:0]   busy;
  int unsigned compares;

  tap_start();
  ecc_slot_list(slots);
  foreach (slots[i]) if (slot_two_port(slots[i]) != 0) two_port.push_back(slots[i]);
  tb_check(slots.size() >= 2 && two_port.size() >= 1,
           $sformatf("%0d ECC slots, %0d of them two-port", slots.size(), two_port.size()));
  tap_clear_prepare(slots);
  reg_write(SM_REG_INT_STATUS, 32'h1FF);
  reg_write(SM_REG_INT_EN, 32'h0);
  ecc_clear_sticky();
  tap_clear_corr    = '0;
  tap_clear_uncorr  = '0;
  tap_clear_partial = '0;
  tap_clear_int     = 1'b0;
  tap_clear_int_en  = '0;
  tap_clear_check("after the set-up");

  // first events: each kind on each slot, both ports of the two-port slots
  foreach (slots[i]) begin
    s = slots[i];
    tap_clear_raise(s, TAP_CLEAR_CORR, i % 2);
    tap_clear_raise(s, TAP_CLEAR_UNCORR, (i + 1) % 2);
    if (i != slots.size() - 1) tap_clear_raise(s, TAP_CLEAR_PARTIAL, i % 2);
  end
  tap_clear_check("first events");
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_ECC);
  tap_clear_int_en = 9'h1 << SM_INT_ECC;
  tap_clear_check("INT_EN.ECC set");

  // single-bit, mixed, all-ones and empty masks, then the source
  tap_clear_write(SM_REG_ECC_CORR, 32'h1 << slots[1], "single bit");
  tap_clear_write(SM_REG_ECC_UNCORR,
                  32'hA5A5_0000 | (32'h1 << slots[0]) | (32'h1 << slots[slots.size() - 1]) |
                  (32'($urandom) & ~32'(ecc_slot_mask()) & 32'hFFFF), "mixed mask");
  tap_clear_write(SM_REG_ECC_PARTIAL, 32'hFFFF_FFFF, "all ones");
  tap_clear_write(SM_REG_ECC_CORR, 32'h0, "empty mask");
  tap_clear_write(SM_REG_INT_STATUS, ~(32'h1 << SM_INT_ECC), "every source but ECC");
  tap_clear_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC, "ECC source");
  tap_clear_write(SM_REG_INT_EN, 32'h0, "INT_EN through the TAP");

  // second events on the other ports, the source cleared ahead of the bits
  foreach (slots[i]) begin
    s = slots[i];
    tap_clear_raise(s, TAP_CLEAR_CORR, (i + 1) % 2);
    tap_clear_raise(s, TAP_CLEAR_UNCORR, i % 2);
    tap_clear_raise(s, TAP_CLEAR_PARTIAL, (i + 1) % 2);
  end
  foreach (two_port[i]) begin
    tap_clear_raise(two_port[i], TAP_CLEAR_CORR, 1'b1);
    tap_clear_raise(two_port[i], TAP_CLEAR_UNCORR, 1'b1);
    tap_clear_raise(two_port[i], TAP_CLEAR_PARTIAL, 1'b1);
  end
  tap_clear_check("second events");
  tap_clear_write(SM_REG_INT_STATUS, 32'h1FF, "every source");
  tap_clear_write(SM_REG_INT_EN, 32'h1 << SM_INT_ECC, "INT_EN.ECC through the TAP");
  tap_clear_raise(slots[0], TAP_CLEAR_CORR, 1'b0);
  tap_clear_check("source raised again");
  tap_clear_write(SM_REG_ECC_PARTIAL, 32'h1 << two_port[0], "single bit");
  tap_clear_write(SM_REG_ECC_CORR, 32'hFFFF_FFFF, "all ones");
  tap_clear_write(SM_REG_ECC_UNCORR, 32'h0000_FFFF, "all ones of the low half");
  tap_clear_write(SM_REG_ECC_PARTIAL, 32'h0000_FFFF, "all ones of the low half");
  tap_clear_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC, "ECC source");

  // an event in the cycle of the clearing write
  tap_clear_same_cycle(slots[$urandom_range(slots.size() - 1, 0)]);

  // clears beside traffic on one slot, whose bits and the source are open
  busy = 16'h1 << slots[0];
  owner[slots[0]].partial_pct = 20;
  owner[slots[0]].traffic_en  = 1'b1;
  compares                    = ecc_busy_compares;
  foreach (slots[i])
    if (i > 0) begin
      tap_clear_raise(slots[i], TAP_CLEAR_CORR, i % 2);
      tap_clear_raise(slots[i], TAP_CLEAR_UNCORR, (i + 1) % 2);
      tap_clear_raise(slots[i], TAP_CLEAR_PARTIAL, i % 2);
    end
  tap_clear_check("events beside traffic", busy);
  tap_clear_write(SM_REG_ECC_CORR, 32'h1 << slots[1], "single bit beside traffic", busy);
  tap_clear_write(SM_REG_ECC_UNCORR, 32'hFFFF_FFFF, "all ones beside traffic", busy);
  tap_clear_write(SM_REG_ECC_PARTIAL, 32'h1 << slots[slots.size() - 1] | 32'h1 << slots[0],
                  "mixed mask beside traffic", busy);
  tb_check(ecc_busy_compares > compares,
           "the bench's sticky model compared nothing while an owner had traffic on");
  owner[slots[0]].traffic_en  = 1'b0;
  owner[slots[0]].partial_pct = 0;
  owners_drain();
  tap_clear_write(SM_REG_ECC_CORR, 32'hFFFF_FFFF, "all ones after traffic", busy);
  tap_clear_write(SM_REG_ECC_UNCORR, 32'hFFFF_FFFF, "all ones after traffic", busy);
  tap_clear_write(SM_REG_ECC_PARTIAL, 32'hFFFF_FFFF, "all ones after traffic", busy);
  tap_clear_write(SM_REG_INT_STATUS, 32'hFFFF_FFFF, "all ones after traffic", busy);
  tap_clear_check("every bit cleared after traffic");
  foreach (slots[i]) mem[slots[i]].clear_faults();

  tb_check(ecc_scan_clears > 0, "the bench's sticky model resolved no TAP clear");
  tb_check(node.u_ecc_sticky.tap_clears > 0, "the sticky-bit monitor counted no TAP clear");
  tb_note($sformatf("TAP clears: %0d resolved and %0d left unsure by the bench's model, %0d counted by the monitor",
                    ecc_scan_clears, ecc_scan_unresolved, node.u_ecc_sticky.tap_clears));
endtask

task automatic run_ecc_tap_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ecc_tap_clear": test_ecc_tap_clear();
    default:         found = 1'b0;
  endcase
endtask
