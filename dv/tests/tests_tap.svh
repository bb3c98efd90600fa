// ============================================================================
// tests_tap.svh : TAP tests at the top level
// ============================================================================

// ----------------------------------------------------------------------------
// TAP access helpers
// ----------------------------------------------------------------------------
localparam bit [1:0] TAP_OK    = sm_tb_jtag_pkg::ST_OK;
localparam bit [1:0] TAP_ERROR = sm_tb_jtag_pkg::ST_ERROR;
localparam bit [1:0] TAP_BUSY  = sm_tb_jtag_pkg::ST_BUSY;
localparam bit [1:0] TAP_RESET = sm_tb_jtag_pkg::ST_RESET;

task automatic tap_read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] status);
  jtag.access(1'b0, addr, 32'($urandom), status, data);
endtask

task automatic tap_write(bit [11:0] addr, bit [31:0] data, output bit [1:0] status);
  bit [31:0] rdata;
  jtag.access(1'b1, addr, data, status, rdata);
  if (status inside {TAP_OK, TAP_ERROR} && rdata !== 32'd0)
    tb_error($sformatf("TAP write to 0x%03h returned read data %h", addr, rdata));
endtask

task automatic tap_write_ok(bit [11:0] addr, bit [31:0] data, string what);
  bit [1:0] status;
  tap_write(addr, data, status);
  if (status != TAP_OK)
    tb_error($sformatf("%s: TAP write 0x%08h to 0x%03h ended %s", what, data, addr,
                       sm_tb_jtag_pkg::status_name(status)));
endtask

task automatic tap_check(bit [11:0] addr, bit [31:0] expected, string what);
  bit [31:0] data;
  bit [1:0]  status;
  tap_read(addr, data, status);
  if (status != TAP_OK)
    tb_error($sformatf("%s: TAP read of 0x%03h ended %s", what, addr,
                       sm_tb_jtag_pkg::status_name(status)));
  else if (data !== expected)
    tb_error($sformatf("%s: TAP read of 0x%03h gave %h, expected %h", what, addr, data,
                       expected));
endtask

// The core reset of power-on sets CORE_RESET, which refuses posts
task automatic tap_start();
  jtag.idle_max = $urandom_range(3, 0);
  jtag.clear_core_reset();
endtask

// APB transfer with its wait states
task automatic apb_transfer(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit err, output int waits);
  apb.transfer(write, addr, wdata, 4'hF, 3'b001, rdata, err);
  waits = apb.last_waits;
endtask

// Start an APB transfer a number of clk edges after the next post leaves
// Update-DR, while the post goes on
task automatic tap_post_with_apb(bit tap_write_op, bit [11:0] tap_addr, bit [31:0] tap_wdata,
                                 bit apb_write_op, bit [11:0] apb_addr, bit [31:0] apb_wdata,
                                 int offset, output bit [1:0] tap_status,
                                 output bit [31:0] tap_rdata, output bit [31:0] apb_rdata,
                                 output bit apb_err, output int apb_waits);
  sm_tb_jtag_pkg::access_capture_t prior;
  sm_tb_jtag_pkg::access_capture_t result;
  jtag.select(sm_tb_jtag_pkg::IR_ACCESS);
  fork
    jtag.post(tap_write_op, tap_addr, tap_wdata, prior);
    begin
      @(jtag.shift_end);
      @(posedge tck);
      @(posedge tck);
      repeat (offset) @(posedge clk);
      apb_transfer(apb_write_op, apb_addr, apb_wdata, apb_rdata, apb_err, apb_waits);
    end
  join
  jtag.wait_done(400, result);
  tap_status = result.status;
  tap_rdata  = result.rdata;
endtask

// ----------------------------------------------------------------------------
// IDCODE, BYPASS and the instruction register
// ----------------------------------------------------------------------------
task automatic test_tap_idcode_bypass();
  bit [63:0] out;
  bit [63:0] data;
  bit [3:0]  captured;
  bit [31:0] id;

  // power-on leaves Test-Logic-Reset with IDCODE
  jtag.scan_dr(64'($urandom), 32, out);
  tb_check_eq(out[31:0], 32'h1534_D001, "IDCODE after power-on");

  jtag.scan_ir(sm_tb_jtag_pkg::IR_BYPASS, captured);
  tb_check_eq(captured, 4'b0101, "Capture-IR");
  data = {$urandom, $urandom};
  jtag.scan_dr(data, 33, out);
  tb_check_eq(out[0], 0, "BYPASS capture");
  tb_check_eq(out[32:1], data[31:0], "BYPASS length");

  // an unlisted code selects BYPASS
  jtag.scan_ir(4'h6, captured);
  data = {$urandom, $urandom};
  jtag.scan_dr(data, 20, out);
  tb_check_eq(out[19:1], data[18:0], "unlisted instruction as BYPASS");

  jtag.read_idcode(id);
  tb_check_eq(id, 32'h1534_D001, "IDCODE instruction");

  // trst_n selects IDCODE again
  jtag.scan_ir(sm_tb_jtag_pkg::IR_BYPASS, captured);
  jtag_bus.tms <= 1'b1;
  pulse_trst(2);
  jtag.forget();
  jtag.scan_dr(64'($urandom), 32, out);
  tb_check_eq(out[31:0], 32'h1534_D001, "IDCODE after trst_n");
endtask

// ----------------------------------------------------------------------------
// Every register from the TAP as over APB
// ----------------------------------------------------------------------------
// Reads: same data, same error, reset values of the table
task automatic tap_regs_reads(ref reg_info_t regs[$]);
  bit [31:0] apb_data;
  bit [31:0] tap_data;
  bit [1:0]  status;
  bit        err;
  int        waits;

  foreach (regs[i]) begin
    if (regs[i].access == R_WO) continue;
    tap_read(regs[i].addr, tap_data, status);
    apb_transfer(1'b0, regs[i].addr, 32'd0, apb_data, err, waits);
    if (status != TAP_OK || err)
      tb_error($sformatf("read of %s: TAP %s, APB pslverr=%b", regs[i].name,
                         sm_tb_jtag_pkg::status_name(status), err));
    if (tap_data !== apb_data)
      tb_error($sformatf("read of %s: TAP %h, APB %h", regs[i].name, tap_data, apb_data));
    // The power-on fuse load sets the REPAIR interrupt source (interface 13.3).
    if (regs[i].check_reset && tap_data !== (regs[i].reset |
        ((regs[i].addr == SM_REG_INT_STATUS) ? 32'h1 << SM_INT_REPAIR : 32'h0)))
      tb_error($sformatf("TAP read of %s: %h, reset value %h", regs[i].name, tap_data,
                         regs[i].reset));
  end
endtask

task automatic tap_regs_offsets();
  bit [31:0] apb_data;
  bit [31:0] tap_data;
  bit [1:0]  status;
  bit        err;
  int        waits;
  bit [11:0] addr;

  // any offset: the TAP answers as APB does
  for (int k = 0; k < 16; k++) begin
    addr = 12'($urandom);
    tap_read(addr, tap_data, status);
    apb_transfer(1'b0, addr, 32'd0, apb_data, err, waits);
    tb_check((status == TAP_ERROR) == err && status inside {TAP_OK, TAP_ERROR},
             $sformatf("read of 0x%03h: TAP %s, APB pslverr=%b", addr,
                       sm_tb_jtag_pkg::status_name(status), err));
    if (!err) tb_check_eq(tap_data, apb_data, $sformatf("read of 0x%03h, TAP against APB", addr));
  end

  // offsets the map leaves free answer ERROR as APB answers PSLVERR
  for (int k = 0; k < 24; k++) begin
    if ($urandom_range(1, 0)) addr = 12'h090 + 12'(4 * $urandom_range(11, 0));
    else do addr = 12'($urandom_range(12'hFFF, 12'h500)); while (is_rom_window(addr));
    if (k == 0) addr = 12'h51C;
    tap_read(addr, tap_data, status);
    apb_transfer(1'b0, addr, 32'd0, apb_data, err, waits);
    tb_check(status == TAP_ERROR && err, $sformatf("unmapped 0x%03h: TAP %s, APB pslverr=%b",
             addr, sm_tb_jtag_pkg::status_name(status), err));
    tb_check_eq(tap_data, 0, "TAP read data of an unmapped offset");
    tap_write(addr, $urandom, status);
    tb_check(status == TAP_ERROR, $sformatf("TAP write to unmapped 0x%03h ended %s", addr,
             sm_tb_jtag_pkg::status_name(status)));
  end
endtask

// TAP writes read back over APB and the other way round
task automatic tap_regs_writes(ref reg_info_t regs[$]);
  bit [31:0] value;
  bit [1:0]  status;

  foreach (regs[i]) begin
    if (regs[i].access == R_RW) begin
      value = $urandom;
      if (regs[i].addr == SM_REG_TESTMODE) value[8] = 1'b0;
      tap_write_ok(regs[i].addr, value, $sformatf("TAP write of %s", regs[i].name));
      reg_check(regs[i].addr, value & regs[i].mask, $sformatf("APB read of %s after a TAP write",
                regs[i].name));
      value = $urandom;
      if (regs[i].addr == SM_REG_TESTMODE) value[8] = 1'b0;
      reg_write(regs[i].addr, value);
      tap_check(regs[i].addr, value & regs[i].mask, $sformatf("TAP read of %s after an APB write",
                regs[i].name));
      if (regs[i].check_reset) reg_write(regs[i].addr, regs[i].reset);
    end else if (regs[i].access == R_RO) begin
      tap_read(regs[i].addr, value, status);
      tap_write(regs[i].addr, ~value, status);
      tb_check(status == TAP_ERROR, $sformatf("TAP write to read-only %s ended %s",
               regs[i].name, sm_tb_jtag_pkg::status_name(status)));
      tap_check(regs[i].addr, value, $sformatf("%s after a refused TAP write", regs[i].name));
    end
  end
endtask

task automatic test_tap_regs();
  reg_info_t regs[$];
  tap_start();
  build_reg_table(regs);
  tap_regs_reads(regs);
  tap_regs_offsets();
  tap_regs_writes(regs);
endtask

// ----------------------------------------------------------------------------
// Backdoor from the TAP
// ----------------------------------------------------------------------------
task automatic tap_backdoor_write(int slot, int addr, bit [71:0] data, bit [8:0] be,
                                  output bit [1:0] status);
  tap_write_ok(SM_REG_BD_ADDR, {12'd0, 4'(slot), 2'd0, 14'(addr)}, "TAP BD_ADDR");
  tap_write_ok(SM_REG_BD_DATA0, data[31:0], "TAP BD_DATA0");
  tap_write_ok(SM_REG_BD_DATA1, data[63:32], "TAP BD_DATA1");
  tap_write_ok(SM_REG_BD_DATA2, {24'd0, data[71:64]}, "TAP BD_DATA2");
  tap_write(SM_REG_BD_CMD, {19'd0, be, 4'b0011}, status);
endtask

task automatic tap_backdoor_read(int slot, int addr, output bit [71:0] data,
                                 output bit [1:0] status);
  bit [1:0] word_status;
  bit [31:0] word;
  tap_write_ok(SM_REG_BD_ADDR, {12'd0, 4'(slot), 2'd0, 14'(addr)}, "TAP BD_ADDR");
  tap_write(SM_REG_BD_CMD, 32'h1, status);
  tap_read(SM_REG_BD_DATA0, word, word_status);
  data[31:0] = word;
  tap_read(SM_REG_BD_DATA1, word, word_status);
  data[63:32] = word;
  tap_read(SM_REG_BD_DATA2, word, word_status);
  data[71:64] = word[7:0];
endtask

// Backdoor writes and reads of one slot in test mode, against the macro model
task automatic tap_backdoor_slot(int s, int count);
  bit [71:0] data;
  bit [71:0] seen;
  bit [1:0]  status;

  enter_test_mode(s);
  for (int k = 0; k < count; k++) begin
    int                 addr = $urandom_range(slot_words(s) - 1);
    bit [8:0]           be   = (k == 0) ? 9'h1FF : 9'($urandom);
    bit [SM_PHYS_W-1:0] old_word;
    bit [SM_PHYS_W-1:0] expected;
    data     = random_data();
    old_word = mem[s].peek(addr);
    tap_backdoor_write(s, addr, data, be, status);
    tb_check(status == TAP_OK, $sformatf("TAP backdoor write slot %0d ended %s", s,
             sm_tb_jtag_pkg::status_name(status)));
    expected = (old_word & ~be_to_mask(s, be)) | (SM_PHYS_W'(data) & be_to_mask(s, be));
    if (mem[s].peek(addr) !== expected)
      tb_error($sformatf("TAP backdoor write slot %0d word %0d: macro holds %h, expected %h",
                         s, addr, mem[s].peek(addr), expected));
    tap_backdoor_read(s, addr, seen, status);
    tb_check(status == TAP_OK, $sformatf("TAP backdoor read slot %0d ended %s", s,
             sm_tb_jtag_pkg::status_name(status)));
    if (seen !== 72'(expected & SM_PHYS_W'(slot_data_mask(s))))
      tb_error($sformatf("TAP backdoor read slot %0d word %0d: %h, expected %h", s, addr,
                         seen, expected & SM_PHYS_W'(slot_data_mask(s))));
  end
  reg_write(SM_REG_TESTMODE, 32'd0);
  wait_status_bit(8, 1'b0, 200, "test mode off");
endtask

task automatic test_tap_backdoor();
  int        slots[3] = '{0, 6, 10};
  bit [1:0]  status;

  tap_start();

  // refused outside test mode
  tap_backdoor_write(3, 7, 72'h5A, 9'h1FF, status);
  tb_check(status == TAP_ERROR, $sformatf("TAP backdoor in mission mode ended %s",
           sm_tb_jtag_pkg::status_name(status)));

  foreach (slots[i]) tap_backdoor_slot(slots[i], 4);
endtask

// ----------------------------------------------------------------------------
// TAP and APB in the same cycle
// ----------------------------------------------------------------------------
// The TAP access is taken first when both arrive in one cycle, which shows at
// the APB port as one more wait state than the transfer has alone. The sweep
// moves the APB transfer across the cycle the TAP access arrives in.
task automatic test_tap_apb_same_cycle();
  bit [31:0] tap_rdata;
  bit [31:0] apb_rdata;
  bit [31:0] final_value;
  bit [31:0] tap_value;
  bit [31:0] apb_value;
  bit [31:0] old_value;
  bit [1:0]  status;
  bit        err;
  int        waits;
  int        met_ww;
  int        met_wr;
  int        met_rw;

  tap_start();
  met_ww = 0;
  met_wr = 0;
  met_rw = 0;

  for (int offset = 0; offset < 12; offset++) begin
    // both write LOOPS
    tap_value = 32'($urandom_range(16'hFFFF, 2));
    apb_value = 32'($urandom_range(16'hFFFF, 2));
    tap_post_with_apb(1'b1, SM_REG_LOOPS, tap_value, 1'b1, SM_REG_LOOPS, apb_value, offset,
                      status, tap_rdata, apb_rdata, err, waits);
    tb_check(status == TAP_OK && !err, "both writes of LOOPS complete");
    reg_read(SM_REG_LOOPS, final_value);
    tb_check(waits <= 1, $sformatf("APB write met by a TAP write took %0d wait states", waits));
    if (waits == 1) begin
      met_ww++;
      tb_check_eq(final_value, apb_value, "LOOPS after TAP and APB writes in one cycle");
    end else if (final_value != apb_value && final_value != tap_value)
      tb_error($sformatf("LOOPS %h after writes of %h (TAP) and %h (APB)", final_value,
                         tap_value, apb_value));

    // TAP writes BD_DATA0 while APB reads it
    old_value = $urandom;
    reg_write(SM_REG_BD_DATA0, old_value);
    tap_value = $urandom;
    tap_post_with_apb(1'b1, SM_REG_BD_DATA0, tap_value, 1'b0, SM_REG_BD_DATA0, 32'd0, offset,
                      status, tap_rdata, apb_rdata, err, waits);
    tb_check(status == TAP_OK && !err, "TAP write against APB read completes");
    tb_check(waits <= 2, $sformatf("APB read met by a TAP write took %0d wait states", waits));
    if (waits == 2) begin
      met_wr++;
      tb_check_eq(apb_rdata, tap_value, "APB read after a TAP write in the same cycle");
    end else if (apb_rdata != old_value && apb_rdata != tap_value)
      tb_error($sformatf("APB read %h, old %h, TAP wrote %h", apb_rdata, old_value, tap_value));

    // APB writes LOOPS while the TAP reads it
    old_value = 32'($urandom_range(16'hFFFF, 2));
    reg_write(SM_REG_LOOPS, old_value);
    apb_value = 32'($urandom_range(16'hFFFF, 2));
    tap_post_with_apb(1'b0, SM_REG_LOOPS, 32'($urandom), 1'b1, SM_REG_LOOPS, apb_value, offset,
                      status, tap_rdata, apb_rdata, err, waits);
    tb_check(status == TAP_OK && !err, "TAP read against APB write completes");
    reg_read(SM_REG_LOOPS, final_value);
    tb_check_eq(final_value, apb_value, "LOOPS after an APB write against a TAP read");
    if (waits == 1) begin
      met_rw++;
      tb_check_eq(tap_rdata, old_value, "TAP read ahead of an APB write in the same cycle");
    end else if (tap_rdata != old_value && tap_rdata != apb_value)
      tb_error($sformatf("TAP read %h, old %h, APB wrote %h", tap_rdata, old_value, apb_value));
  end

  tb_note($sformatf("same-cycle meetings: %0d write-write, %0d TAP write-APB read, %0d TAP read-APB write",
                    met_ww, met_wr, met_rw));
  tb_check(met_ww > 0 && met_wr > 0 && met_rw > 0, "the sweep never met the TAP access");
  reg_write(SM_REG_LOOPS, 32'd1);
endtask

// ----------------------------------------------------------------------------
// Both masters on the backdoor
// ----------------------------------------------------------------------------
// The TAP reads the word into BD_DATA while APB writes BD_DATA to it. With the
// TAP first the word keeps its old value, with APB first both end with the
// APB data. Nothing is taken while a backdoor command is open.
task automatic test_tap_backdoor_both();
  int                 slot = 6;
  int                 addr;
  bit [71:0]          old_data;
  bit [71:0]          new_data;
  bit [71:0]          seen;
  bit [SM_PHYS_W-1:0] stored;
  bit [31:0]          tap_rdata;
  bit [31:0]          apb_rdata;
  bit [1:0]           status;
  bit                 err;
  int                 waits;
  int                 alone;
  int                 met;

  tap_start();
  enter_test_mode(slot);
  met = 0;

  // wait states of an APB backdoor write alone
  new_data = random_data() & 72'(slot_data_mask(slot));
  backdoor_write(slot, 0, new_data, 9'h1FF, 1'b0, "backdoor write alone");
  alone = apb.last_waits;

  for (int offset = 0; offset < 12; offset++) begin
    addr     = $urandom_range(slot_words(slot) - 1);
    old_data = random_data() & 72'(slot_data_mask(slot));
    new_data = random_data() & 72'(slot_data_mask(slot));
    backdoor_write(slot, addr, old_data, 9'h1FF, 1'b0, "backdoor set-up");
    reg_write(SM_REG_BD_DATA0, new_data[31:0]);
    reg_write(SM_REG_BD_DATA1, new_data[63:32]);
    reg_write(SM_REG_BD_DATA2, {24'd0, new_data[71:64]});

    tap_post_with_apb(1'b1, SM_REG_BD_CMD, 32'h1, 1'b1, SM_REG_BD_CMD, {19'd0, 9'h1FF, 4'b0011},
                      offset, status, tap_rdata, apb_rdata, err, waits);
    tb_check(status == TAP_OK && !err, $sformatf("both backdoor commands: TAP %s, APB pslverr=%b",
             sm_tb_jtag_pkg::status_name(status), err));
    backdoor_read(slot, addr, seen, 1'b0, "backdoor read after both");
    stored = mem[slot].peek(addr);
    if (waits > alone) begin
      met++;
      tb_check(seen == old_data, $sformatf("TAP read first: word %h, expected the old %h", seen,
               old_data));
    end else if (seen != old_data && seen != new_data)
      tb_error($sformatf("word %h after both commands, old %h, APB data %h", seen, old_data,
                         new_data));
    if ((72'(stored) & 72'(slot_data_mask(slot))) != seen)
      tb_error($sformatf("macro holds %h, backdoor read %h", stored, seen));
  end
  tb_note($sformatf("backdoor meetings with the TAP first: %0d", met));
  tb_check(met > 0, "the TAP backdoor command never went ahead of the APB one");
  reg_write(SM_REG_TESTMODE, 32'd0);
endtask

// ----------------------------------------------------------------------------
// Reset of each domain alone in mid-access
// ----------------------------------------------------------------------------
// The TAP writes LOOPS and one reset falls a number of clk cycles after
// Update-DR. After it, LOOPS is read over APB at once and from the TAP.
task automatic tap_reset_case(string which, int offset);
  sm_tb_jtag_pkg::access_capture_t prior;
  sm_tb_jtag_pkg::access_capture_t result;
  bit [31:0] value;
  bit [31:0] loops;
  bit [1:0]  status;
  bit        err;
  int        waits;

  value = 32'($urandom_range(16'hFFFF, 2));
  jtag.select(sm_tb_jtag_pkg::IR_ACCESS);
  fork
    jtag.post(1'b1, SM_REG_LOOPS, value, prior);
    begin
      @(jtag.shift_end);
      @(posedge tck);
      @(posedge tck);
      repeat (offset) @(posedge clk);
      case (which)
        "trst": begin
          jtag_bus.tms <= 1'b1;
          pulse_trst($urandom_range(3, 1), real'($urandom_range(2000, 0)) / 100.0,
                     real'($urandom_range(2000, 0)) / 100.0);
        end
        "rst": pulse_rst($urandom_range(4, 2), real'($urandom_range(1400, 100)) / 100.0,
                         real'($urandom_range(1400, 100)) / 100.0);
        default: pulse_por($urandom_range(4, 2), real'($urandom_range(1400, 100)) / 100.0,
                           real'($urandom_range(1400, 100)) / 100.0);
      endcase
    end
  join
  if (which != "rst") jtag.forget();
  // the TAP leaves the power-on reset two tck edges after por_n rises
  if (which == "por") repeat (3) @(posedge tck);

  // APB in the first cycle after the reset ends
  apb_transfer(1'b0, SM_REG_LOOPS, 32'd0, loops, err, waits);
  tb_check(!err, $sformatf("%s at %0d: APB read after the reset refused", which, offset));

  if (which == "trst") begin
    // the access in flight completes and its result is kept
    if (loops != 1 && loops != value)
      tb_error($sformatf("trst_n at %0d: LOOPS %h, neither 1 nor the TAP's %h", offset, loops,
                         value));
    jtag.wait_done(400, result);
    tb_check(result.status == TAP_OK, $sformatf("trst_n at %0d: access ended %s", offset,
             sm_tb_jtag_pkg::status_name(result.status)));
    reg_check(SM_REG_LOOPS, value, $sformatf("LOOPS after trst_n at %0d", offset));
  end else begin
    // the core reset wipes the write whether it ran before it or not
    tb_check_eq(loops, 1, $sformatf("LOOPS after %s at %0d", which, offset));
    jtag.wait_done(400, result);
    if (which == "rst") begin
      tb_check(result.status inside {TAP_OK, TAP_RESET}, $sformatf("rst_n at %0d: access ended %s",
               offset, sm_tb_jtag_pkg::status_name(result.status)));
      tap_write(SM_REG_LOOPS, 32'd5, status);
      tb_check(status == TAP_RESET, $sformatf("post before CORE_RESET is captured ended %s",
               sm_tb_jtag_pkg::status_name(status)));
    end else begin
      tb_check(result.status == TAP_OK && result.rdata == 0, $sformatf(
               "por_n at %0d: TAP result %s, read data %h", offset,
               sm_tb_jtag_pkg::status_name(result.status), result.rdata));
    end
    reg_check(SM_REG_LOOPS, 32'd1, $sformatf("LOOPS after the %s TAP accesses", which));
    jtag.clear_core_reset();
  end

  // the first TAP access after the reset runs
  value = 32'($urandom_range(16'hFFFF, 2));
  tap_write_ok(SM_REG_LOOPS, value, $sformatf("first TAP write after %s", which));
  reg_check(SM_REG_LOOPS, value, $sformatf("LOOPS from the first TAP write after %s", which));
  tap_check(SM_REG_LOOPS, value, $sformatf("first TAP read after %s", which));
  reg_write(SM_REG_LOOPS, 32'd1);
endtask

task automatic test_tap_reset(string which);
  tap_start();
  for (int offset = 0; offset < 24; offset += 2) tap_reset_case(which, offset);
endtask

// ----------------------------------------------------------------------------
// Register and backdoor accesses on random TAP paths
// ----------------------------------------------------------------------------
// The TAP writes LOOPS with the post held in Pause-DR while one reset is
// applied. trst_n and por_n end the scan before Update-DR, so the write is
// never posted. After a core reset the held scan goes on and its post is
// refused with RESET.
task automatic tap_pause_reset_case(string which);
  sm_tb_jtag_pkg::access_capture_t prior;
  sm_tb_jtag_pkg::access_capture_t result;
  bit [31:0] old_value;
  bit [31:0] value;
  bit [1:0]  status;

  old_value = 32'($urandom_range(16'hFFFF, 2));
  tap_write_ok(SM_REG_LOOPS, old_value, {"LOOPS before ", which, " in Pause-DR"});
  value = 32'($urandom_range(16'hFFFF, 2));
  jtag.select(sm_tb_jtag_pkg::IR_ACCESS);
  jtag.pause_at   = $urandom_range(sm_tb_jtag_pkg::ACCESS_W - 1, 0);
  jtag.pause_hold = 1'b1;
  fork
    jtag.post(1'b1, SM_REG_LOOPS, value, prior);
    begin
      @(jtag.pause_entered);
      repeat ($urandom_range(6, 1)) @(posedge tck);
      if (which == "rst") begin
        pulse_rst($urandom_range(4, 2), real'($urandom_range(1400, 100)) / 100.0,
                  real'($urandom_range(1400, 100)) / 100.0);
        // CORE_RESET crosses back before the update
        repeat (40) @(posedge tck);
        jtag.pause_hold = 1'b0;
      end else begin
        jtag.pause_abandon = 1'b1;
        jtag.pause_hold    = 1'b0;
        repeat (2) @(posedge tck);
        jtag_bus.tms <= 1'b1;
        if (which == "trst") pulse_trst($urandom_range(3, 1));
        else pulse_por($urandom_range(4, 2), real'($urandom_range(1400, 100)) / 100.0,
                       real'($urandom_range(1400, 100)) / 100.0);
      end
    end
  join
  if (which != "rst") jtag.forget();
  if (which == "por") repeat (3) @(posedge tck);

  case (which)
    "trst": begin
      jtag.read_access(result);
      tb_check(result.done && result.status == TAP_OK && result.rdata == 0, $sformatf(
               "trst_n in Pause-DR: DONE %b, %s, read data %h", result.done,
               sm_tb_jtag_pkg::status_name(result.status), result.rdata));
      reg_check(SM_REG_LOOPS, old_value, "LOOPS after trst_n in Pause-DR");
    end
    "rst": begin
      jtag.wait_done(400, result);
      tb_check(result.status == TAP_RESET, $sformatf("post from Pause-DR after rst_n ended %s",
               sm_tb_jtag_pkg::status_name(result.status)));
      reg_check(SM_REG_LOOPS, 32'd1, "LOOPS after rst_n in Pause-DR");
      jtag.clear_core_reset();
    end
    default: begin
      jtag.read_access(result);
      tb_check(result.done && result.status == TAP_OK && result.rdata == 0, $sformatf(
               "por_n in Pause-DR: DONE %b, %s, read data %h", result.done,
               sm_tb_jtag_pkg::status_name(result.status), result.rdata));
      reg_check(SM_REG_LOOPS, 32'd1, "LOOPS after por_n in Pause-DR");
      jtag.clear_core_reset();
    end
  endcase

  value = 32'($urandom_range(16'hFFFF, 2));
  tap_write_ok(SM_REG_LOOPS, value, {"first TAP write after ", which, " in Pause-DR"});
  tap_check(SM_REG_LOOPS, value, {"first TAP read after ", which, " in Pause-DR"});
  reg_write(SM_REG_LOOPS, 32'd1);
endtask

task automatic test_tap_paths();
  reg_info_t regs[$];
  string     kinds[$] = '{"capture_exit1", "pause", "exit2_shift", "exit2_update",
                          "update_select"};

  if (jtag.detour_pct == 0) jtag.detour_pct = $urandom_range(50, 20);
  tb_note($sformatf("TAP detour rate %0d %%", jtag.detour_pct));

  test_tap_idcode_bypass();
  tap_start();

  // sixteen registers drawn from the map keep the run short
  build_reg_table(regs);
  regs.shuffle();
  while (regs.size() > 16) regs.pop_back();
  tap_regs_reads(regs);
  tap_regs_writes(regs);

  tap_backdoor_slot(6, 2);
  tap_backdoor_slot(12, 2);

  for (int offset = 0; offset < 12; offset += 6) begin
    tap_reset_case("trst", offset);
    tap_reset_case("rst", offset);
    tap_reset_case("por", offset);
  end
  tap_pause_reset_case("trst");
  tap_pause_reset_case("rst");
  tap_pause_reset_case("por");
  tap_backdoor_slot(0, 2);

  tb_note({"TAP detours:", jtag.detour_summary()});
  foreach (kinds[i]) begin
    tb_check(jtag.detours_taken({kinds[i], "_dr"}) > 0, {"no detour ", kinds[i], "_dr"});
    tb_check(jtag.detours_taken({kinds[i], "_ir"}) > 0, {"no detour ", kinds[i], "_ir"});
  end
endtask

// ----------------------------------------------------------------------------
// Dispatcher
// ----------------------------------------------------------------------------
task automatic run_tap_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "tap_idcode_bypass":   test_tap_idcode_bypass();
    "tap_regs":            test_tap_regs();
    "tap_backdoor":        test_tap_backdoor();
    "tap_apb_same_cycle":  test_tap_apb_same_cycle();
    "tap_backdoor_both":   test_tap_backdoor_both();
    "tap_reset_trst":      test_tap_reset("trst");
    "tap_reset_core":      test_tap_reset("rst");
    "tap_reset_por":       test_tap_reset("por");
    "tap_paths":           test_tap_paths();
    default:               found = 1'b0;
  endcase
endtask
