// ============================================================================
// sm_ref_te_rom_pkg.sv : in-field ROM pass reference model
// ============================================================================
package sm_ref_te_rom_pkg;

  import sm_ref_rom_pkg::*;
  import sm_ref_te_pkg::TE_ST_DONE;
  import sm_ref_te_pkg::TE_ST_FAIL;
  import sm_ref_te_pkg::TE_ST_ABORTED;
  import sm_ref_te_pkg::TE_ST_SLOT_LSB;
  import sm_ref_te_pkg::TE_PORT_RSVD;

`include "sm_defs.vh"
`include "sm_config.vh"

  // ==========================================================================
  // Register fields the ROM slots add
  // ==========================================================================
  // Written out from the interface text, not taken from the include files
  localparam int TE_ROM_STATUS_ROM     = 12;
  localparam int TE_ROM_ADDR_SLOT      = 21;
  localparam int TE_ROM_ADDR_ROM       = 26;
  localparam int TE_ROM_ADDR_VALID     = 31;
  localparam int TE_ROM_SHARE_MAX      = 16;

  // One memory of the in-field lists
  typedef struct {
    bit rom;
    int index;
  } te_member_t;

  function automatic string te_member_name(te_member_t m);
    return $sformatf("%s%0d", m.rom ? "rom" : "mem", m.index);
  endfunction

  // ==========================================================================
  // Run configuration and TE START rules
  // ==========================================================================
  class sm_ref_te_rom_cfg;
    bit [15:0] ram_slots;
    bit [3:0]  rom_slots;
    int        port;
    int        share_n;
    int        share_w;
    int        budget;
    bit        ram_enable[SM_SLOTS];
    int        ram_weight[SM_SLOTS];
    bit        rom_enable[SM_ROM_MAX];
    int        rom_weight[SM_ROM_MAX];

    // state of the other units that refuses a start
    bit        march_busy;
    bit        testmode_en;
    bit        repair_busy;
    bit        te_busy;
    bit        abort_too;

    function new();
      ram_slots = '0;
      rom_slots = '0;
      port      = 0;
      share_n   = 8;
      share_w   = 64;
      budget    = 8'hFF;
      foreach (ram_enable[m]) begin
        ram_enable[m] = 1'b0;
        ram_weight[m] = 1;
      end
      foreach (rom_enable[r]) begin
        rom_enable[r] = 1'b0;
        rom_weight[r] = 1;
      end
      march_busy  = 1'b0;
      testmode_en = 1'b0;
      repair_busy = 1'b0;
      te_busy     = 1'b0;
      abort_too   = 1'b0;
    endfunction

    // ROM_TE_SLOTS as the register holds it: bits of absent ROMs ignored
    function bit [3:0] rom_slots_held();
      bit [3:0] held = '0;
      for (int r = 0; r < rom_count() && r < SM_ROM_MAX; r++) held[r] = rom_slots[r];
      return held;
    endfunction

    function bit start_allowed();
      bit [3:0] roms = rom_slots_held();
      if (te_busy || march_busy || testmode_en || repair_busy || abort_too) return 0;
      if (ram_slots == '0 && roms == '0) return 0;
      for (int m = 0; m < SM_SLOTS; m++)
        if (ram_slots[m] && (!ram_enable[m] || ram_weight[m] > budget)) return 0;
      for (int r = 0; r < SM_ROM_MAX; r++)
        if (roms[r] && (!rom_enable[r] || rom_weight[r] > budget)) return 0;
      if (share_n == 0 || share_n > TE_ROM_SHARE_MAX || share_w < share_n) return 0;
      if (port == TE_PORT_RSVD) return 0;
      return 1;
    endfunction

    // Sessions of the run in order, RAM list first, timed-out ones included
    function void requests(ref te_member_t list[$]);
      bit [3:0] roms = rom_slots_held();
      list.delete();
      for (int m = 0; m < SM_SLOTS; m++) if (ram_slots[m]) list.push_back('{1'b0, m});
      for (int r = 0; r < SM_ROM_MAX; r++) if (roms[r]) list.push_back('{1'b1, r});
    endfunction

    function string describe();
      return $sformatf("ram %04h rom %01h port %0d share %0d in %0d budget %0d", ram_slots,
                       rom_slots_held(), port, share_n, share_w, budget);
    endfunction
  endclass

  // ==========================================================================
  // Results of a run
  // ==========================================================================
  // The RAM part comes from the RAM model (its TE_FAIL mask and first fail
  // address), the ROM part from the words each pass reads. A pass cut by
  // ABORT before its last take is given as not complete.
  class sm_ref_te_rom_model;
    te_member_t requested[$];
    te_member_t tested[$];
    te_member_t last;
    bit [15:0]  ram_fail;
    bit [3:0]   rom_fail;
    bit [3:0]   rom_qtimed;
    bit [3:0]   sig_valid;           // ROM_TE_SIG written in this run
    rom_sig_t   rom_sig[SM_ROM_MAX];
    bit [31:0]  fail_addr;
    bit         aborted;

    function new();
      clear();
    endfunction

    // What an accepted TE START leaves. ROM_TE_SIG is cleared too.
    function void clear();
      requested.delete();
      tested.delete();
      last       = '{1'b0, 0};
      ram_fail   = '0;
      rom_fail   = '0;
      rom_qtimed = '0;
      sig_valid  = '0;
      foreach (rom_sig[r]) rom_sig[r] = '0;
      fail_addr  = '0;
      aborted    = 1'b0;
    endfunction

    function void start(sm_ref_te_rom_cfg c);
      clear();
      c.requests(requested);
    endfunction

    // RAM sessions as the RAM model gives them
    function void ram_result(bit [15:0] te_fail, bit [31:0] first_fail, int last_ram);
      ram_fail = te_fail;
      if (first_fail[TE_ROM_ADDR_VALID] && !fail_addr[TE_ROM_ADDR_VALID]) fail_addr = first_fail;
      last = '{1'b0, last_ram};
    endfunction

    function void rom_timed_out(int r);
      rom_qtimed[r] = 1'b1;
      last          = '{1'b1, r};
    endfunction

    // A pass of ROM r over the words read in stream order, compared against
    // expected when complete
    function void rom_pass(int r, const ref rom_word_t reads[$], input rom_sig_t expected,
                           input bit complete = 1'b1);
      rom_sig_t sig = ROM_SIG_INIT;
      last = '{1'b1, r};
      tested.push_back('{1'b1, r});
      if (!complete) return;
      foreach (reads[i]) sig = crc_word(sig, reads[i], rom_width(r));
      rom_sig[r]   = sig;
      sig_valid[r] = 1'b1;
      if (sig != expected) begin
        rom_fail[r] = 1'b1;
        if (!fail_addr[TE_ROM_ADDR_VALID]) begin
          fail_addr                        = '0;
          fail_addr[TE_ROM_ADDR_SLOT+:4]   = 4'(r);
          fail_addr[TE_ROM_ADDR_ROM]       = 1'b1;
          fail_addr[TE_ROM_ADDR_VALID]     = 1'b1;
        end
      end
    endfunction

    function bit any_fail();
      return ram_fail != '0 || rom_fail != '0;
    endfunction

    function bit [31:0] status_word();
      bit [31:0] v = '0;
      v[TE_ST_DONE]          = 1'b1;
      v[TE_ST_FAIL]          = any_fail();
      v[TE_ST_ABORTED]       = aborted;
      v[TE_ST_SLOT_LSB+:4]   = 4'(last.index);
      v[TE_ROM_STATUS_ROM]   = last.rom;
      return v;
    endfunction

    // infield_alarm from the sticky bits, LOAD_ERR given by the caller
    function bit alarm(bit load_err);
      return any_fail() || load_err;
    endfunction
  endclass

  // ==========================================================================
  // Read streams
  // ==========================================================================
  // Words an in-field pass reads, from a function of the address that the
  // caller evaluates per read
  function automatic void pass_reads(int r, const ref rom_word_t image[],
                                     ref rom_word_t reads[$]);
    int stream[$];
    pass_stream(rom_words(r), stream);
    reads.delete();
    foreach (stream[i]) reads.push_back(image[stream[i]] & rom_data_mask(r));
  endfunction

  // ==========================================================================
  // Share of the direct port
  // ==========================================================================
  // A take is allowed exactly when fewer than N takes lie in the previous
  // W-1 cycles and none was in the previous cycle. A pass takes each read in
  // the first allowed cycle, so with nothing else in the way the take times
  // follow from the share alone.
  class sm_te_rom_share;
    int     n;
    int     w;
    longint takes[$];

    function new(int n, int w);
      this.n = n;
      this.w = w;
    endfunction

    function int recent(longint t);
      int count = 0;
      foreach (takes[i]) if (takes[i] < t && takes[i] > t - w) count++;
      return count;
    endfunction

    function bit allowed(longint t);
      if (takes.size() > 0 && takes[takes.size()-1] == t - 1) return 0;
      return recent(t) < n;
    endfunction

    function void take(longint t);
      takes.push_back(t);
      while (takes.size() > 0 && takes[0] <= t - w) void'(takes.pop_front());
    endfunction

    // Most takes in any w consecutive cycles of those recorded
    function int densest(const ref longint all[$]);
      int best = 0;
      foreach (all[i]) begin
        int count = 0;
        for (int k = i; k < all.size() && all[k] < all[i] + w; k++) count++;
        if (count > best) best = count;
      end
      return best;
    endfunction
  endclass

  // Cycles from the first take of a pass of `reads` reads to its last, on an
  // empty window
  function automatic longint pass_span(int reads, int n, int w);
    sm_te_rom_share share = new(n, w);
    longint         t     = 0;
    for (int k = 0; k < reads; k++) begin
      while (!share.allowed(t)) t++;
      share.take(t);
      if (k < reads - 1) t++;
    end
    return t;
  endfunction

  // The approximation of the interface, 2*N_r*max(W/N, 2)
  function automatic longint pass_estimate(int words, int n, int w);
    real per = real'(w) / real'(n);
    if (per < 2.0) per = 2.0;
    return longint'(2.0 * real'(words) * per);
  endfunction

  // ==========================================================================
  // Self-check
  // ==========================================================================
  function automatic int te_rom_self_check();
    int                 errors = 0;
    sm_ref_te_rom_cfg   c      = new();
    sm_ref_te_rom_model model  = new();
    rom_word_t          reads[$];
    te_member_t         list[$];

    // the worked example read as a pass gives the example signature
    reads = '{72'hA5, 72'h3C, 72'h0F, 72'h0F, 72'h3C, 72'hA5};
    model.start(c);
    model.rom_pass(rom_count() > 2 ? 2 : 0, reads, 32'hAE4F_B2A7);
    if (rom_count() > 2 && rom_width(2) == 8) begin
      if (model.rom_fail != '0 || model.rom_sig[2] != 32'hAE4F_B2A7) begin
        errors++;
        $display("FAIL TE ROM model: example pass gives 0x%08h", model.rom_sig[2]);
      end
      if (model.fail_addr != '0) begin
        errors++;
        $display("FAIL TE ROM model: a good pass set TE_FAIL_ADDR 0x%08h", model.fail_addr);
      end
      reads[5] ^= 72'h1;
      model.rom_pass(2, reads, 32'hAE4F_B2A7);
      if (model.rom_fail != 4'b0100 || model.fail_addr != 32'h8440_0000) begin
        errors++;
        $display("FAIL TE ROM model: a fault on the last read gives fail %b addr 0x%08h",
                 model.rom_fail, model.fail_addr);
      end
      if (model.status_word() != 32'h0000_1206) begin
        errors++;
        $display("FAIL TE ROM model: status 0x%08h after a ROM 2 fail", model.status_word());
      end
    end

    // a RAM fail first keeps its address
    model.start(c);
    model.ram_result(16'h0008, 32'h8060_0005, 3);
    reads = '{72'h1};
    model.rom_pass(0, reads, 32'h0);
    if (model.fail_addr != 32'h8060_0005 || model.rom_fail != 4'b0001 ||
        !model.alarm(1'b0)) begin
      errors++;
      $display("FAIL TE ROM model: RAM fail address 0x%08h, rom fail %b", model.fail_addr,
               model.rom_fail);
    end

    // TE START rules
    if (c.start_allowed()) begin
      errors++;
      $display("FAIL TE ROM model: TE START with both lists empty allowed");
    end
    // the ROM rules need ROM 0
    if (rom_count() > 0) begin
      c.rom_slots = 4'b0001;
      if (c.start_allowed()) begin
        errors++;
        $display("FAIL TE ROM model: TE START with ROM 0 disabled allowed");
      end
      c.rom_enable[0] = 1'b1;
      if (!c.start_allowed()) begin
        errors++;
        $display("FAIL TE ROM model: ROM-only TE START refused");
      end
      c.rom_weight[0] = 9;
      c.budget        = 8;
      if (c.start_allowed()) begin
        errors++;
        $display("FAIL TE ROM model: TE START with a ROM above BUDGET allowed");
      end
      c.rom_weight[0] = 1;
      c.port          = 3;
      if (c.start_allowed()) begin
        errors++;
        $display("FAIL TE ROM model: TE START with PORT 3 allowed");
      end
      c.port      = 0;
      c.ram_slots     = 16'h0002;
      c.ram_enable[1] = 1'b1;
      c.rom_slots = 4'b1111;
      for (int r = 0; r < SM_ROM_MAX; r++) c.rom_enable[r] = 1'b1;
      c.requests(list);
      if (list.size() != 1 + rom_count() || list[0].rom || list[1].rom != 1'b1 ||
          list[1].index != 0) begin
        errors++;
        $display("FAIL TE ROM model: session order of %s", c.describe());
      end
    end

    // share: 16 in 16 is one read every 2 cycles, 8 in 64 eight reads a window
    if (pass_span(10, 16, 16) != 18) begin
      errors++;
      $display("FAIL TE ROM model: 10 reads at 16 in 16 span %0d cycles", pass_span(10, 16, 16));
    end
    if (pass_span(9, 8, 64) != 64) begin
      errors++;
      $display("FAIL TE ROM model: 9 reads at 8 in 64 span %0d cycles", pass_span(9, 8, 64));
    end
    if (pass_span(17, 8, 64) != 128 || pass_estimate(256, 8, 64) != 4096) begin
      errors++;
      $display("FAIL TE ROM model: 17 reads at 8 in 64 span %0d cycles", pass_span(17, 8, 64));
    end
    return errors;
  endfunction

endpackage
