// ============================================================================
// tb_top.sv : top-level testbench of sm_top
// ============================================================================
`timescale 1ns/1ps

module tb;
  import sm_tb_pkg::*;
  import sm_fault_pkg::*;
  import sm_tb_mem_pkg::*;
  import sm_tb_apb_pkg::*;
  import sm_tb_owner_pkg::*;
  import sm_tb_pwr_pkg::*;
  import sm_tb_fuse_pkg::*;
  import sm_ref_repair_pkg::*;

  localparam int  S          = SM_SLOTS;
  localparam real CLK_PERIOD = 15.625;
  localparam real TCK_PERIOD = 62.5;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  logic clk;
  logic tck;
  logic por_n;
  logic rst_n;
  logic trst_n;

  real  tck_phase;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2.0) clk = ~clk;
  end

  // TCK runs from its own random phase, asynchronous to clk
  initial begin
    tck       = 1'b0;
    tck_phase = real'($urandom_range(6000, 100)) / 100.0;
    #(tck_phase);
    forever #(TCK_PERIOD / 2.0) tck = ~tck;
  end

  always @(posedge clk) cycle++;

  // ==========================================================================
  // Design under test, macros, owners and fuses
  // ==========================================================================
  sm_apb_if apb_bus (.clk(clk));
  sm_jtag_if jtag_bus (.tck(tck));

  wire                      pwr_req;
  wire  [SM_TOK_W-1:0]      pwr_req_count;
  wire                      pwr_grant;
  wire                      pwr_rel;
  wire  [SM_TOK_W-1:0]      pwr_rel_count;
  wire                      irq;
  wire                      run_done;
  wire                      run_pass;
  wire  [S-1:0]             quiesce_req;

  sm_sys_node node (
      .clk          (clk),
      .tck          (tck),
      .por_n        (por_n),
      .rst_n        (rst_n),
      .trst_n       (trst_n),
      .apb          (apb_bus),
      .tms          (jtag_bus.tms),
      .tdi          (jtag_bus.tdi),
      .tdo          (jtag_bus.tdo),
      .tdo_en       (jtag_bus.tdo_en),
      .pwr_req      (pwr_req),
      .pwr_req_count(pwr_req_count),
      .pwr_grant    (pwr_grant),
      .pwr_rel      (pwr_rel),
      .pwr_rel_count(pwr_rel_count),
      .irq          (irq),
      .run_done     (run_done),
      .run_pass     (run_pass),
      .quiesce_req  (quiesce_req)
  );

  // Node nets under the names the tests use
  wire                      tdo           = node.tdo;
  wire                      tdo_en        = node.tdo_en;
  wire                      infield_alarm = node.infield_alarm;

  wire  [S-1:0]             func_req      = node.func_req;
  wire  [S-1:0]             func_we       = node.func_we;
  wire  [S*SM_ADDR_W-1:0]   func_addr     = node.func_addr;
  wire  [S*SM_DATA_W-1:0]   func_wdata    = node.func_wdata;
  wire  [S*SM_BE_W-1:0]     func_be       = node.func_be;
  wire  [S-1:0]             func_ready    = node.func_ready;
  wire  [S-1:0]             func_rvalid   = node.func_rvalid;
  wire  [S*SM_DATA_W-1:0]   func_rdata    = node.func_rdata;
  wire  [S-1:0]             func_b_req    = node.func_b_req;
  wire  [S-1:0]             func_b_we     = node.func_b_we;
  wire  [S*SM_ADDR_W-1:0]   func_b_addr   = node.func_b_addr;
  wire  [S*SM_DATA_W-1:0]   func_b_wdata  = node.func_b_wdata;
  wire  [S*SM_BE_W-1:0]     func_b_be     = node.func_b_be;
  wire  [S-1:0]             func_b_ready  = node.func_b_ready;
  wire  [S-1:0]             func_b_rvalid = node.func_b_rvalid;
  wire  [S*SM_DATA_W-1:0]   func_b_rdata  = node.func_b_rdata;

  wire  [S-1:0]             mem_en        = node.mem_en;
  wire  [S-1:0]             mem_we        = node.mem_we;
  wire  [S*SM_ADDR_W-1:0]   mem_addr      = node.mem_addr;
  wire  [S*SM_PHYS_W-1:0]   mem_wdata     = node.mem_wdata;
  wire  [S*SM_PHYS_W-1:0]   mem_wmask     = node.mem_wmask;
  wire  [S*SM_PHYS_W-1:0]   mem_rdata     = node.mem_rdata;
  wire  [S-1:0]             mem_b_en      = node.mem_b_en;
  wire  [S-1:0]             mem_b_we      = node.mem_b_we;
  wire  [S*SM_ADDR_W-1:0]   mem_b_addr    = node.mem_b_addr;
  wire  [S*SM_PHYS_W-1:0]   mem_b_wdata   = node.mem_b_wdata;
  wire  [S*SM_PHYS_W-1:0]   mem_b_wmask   = node.mem_b_wmask;
  wire  [S*SM_PHYS_W-1:0]   mem_b_rdata   = node.mem_b_rdata;

  wire  [S-1:0]             quiesce_mode  = node.quiesce_mode;
  wire  [S-1:0]             quiesce_ack   = node.quiesce_ack;

  wire                      fuse_rd_req   = node.fuse_rd_req;
  wire  [6:0]               fuse_rd_addr  = node.fuse_rd_addr;
  wire  [31:0]              fuse_rd_data  = node.fuse_rd_data;
  wire                      fuse_rd_valid = node.fuse_rd_valid;
  wire                      fuse_pgm_req  = node.fuse_pgm_req;
  wire  [6:0]               fuse_pgm_addr = node.fuse_pgm_addr;
  wire  [31:0]              fuse_pgm_data = node.fuse_pgm_data;
  wire                      fuse_pgm_done = node.fuse_pgm_done;

  // ==========================================================================
  // Mission path checks
  // ==========================================================================
  // Repaired column of each slot, -1 for none, set by the tests that load one
  int mission_col[S];

  initial foreach (mission_col[s]) mission_col[s] = -1;

  // Logical bits to physical bits around the repaired column
  function automatic logic [SM_PHYS_W-1:0] mission_steer(int s, logic [SM_PHYS_W-1:0] logical);
    logic [SM_PHYS_W-1:0] phys;
    phys = '0;
    for (int i = 0; i < slot_width(s); i++)
      phys[(mission_col[s] >= 0 && i >= mission_col[s]) ? i + 1 : i] = logical[i];
    return phys;
  endfunction

  // In mission mode every macro access of a port is the functional request
  // of the same port in the same cycle, with the byte enables expanded to
  // the bit mask and steered around a repaired column.
  task automatic mission_port_check(int s, string port, logic en, logic we,
                                    logic [SM_ADDR_W-1:0] addr, logic [SM_PHYS_W-1:0] wdata,
                                    logic [SM_PHYS_W-1:0] mask, logic req, logic ready,
                                    logic f_we, logic [SM_ADDR_W-1:0] f_addr,
                                    logic [SM_DATA_W-1:0] f_wdata, logic [SM_BE_W-1:0] f_be);
    if (en !== 1'b1) return;
    if (!(req === 1'b1 && ready === 1'b1 && addr === f_addr && we === f_we))
      tb_error($sformatf("mem%0d port %s access in mission mode not from the owner", s, port));
    else if (we === 1'b1) begin
      if (mask !== mission_steer(s, be_to_mask(s, f_be)))
        tb_error($sformatf("mem%0d port %s mission write mask %h for byte enables %h", s, port,
                           mask, f_be));
      else if ((wdata & mask) !== (mission_steer(s, SM_PHYS_W'(f_wdata)) & mask))
        tb_error($sformatf("mem%0d port %s mission write data differs from the owner's", s,
                           port));
    end
  endtask

  // Set by the in-field monitor when a core reset leaves a restore pending,
  // which the collar writes with both ports not ready
  bit te_restore_due[S];

  for (genvar s = 0; s < S; s++) begin : g_slot
    always @(posedge clk) begin
      if (armed && por_n === 1'b1 && quiesce_ack[s] !== 1'b1 && te_restore_due[s] &&
          func_ready[s] !== 1'b1 && func_b_ready[s] !== 1'b1 &&
          (mem_we[s] === 1'b1 || mem_b_we[s] === 1'b1))
        te_restore_due[s] = 1'b0;
      else if (armed && por_n === 1'b1 && quiesce_ack[s] !== 1'b1) begin
        mission_port_check(s, "A", mem_en[s], mem_we[s], mem_addr[s*SM_ADDR_W +: SM_ADDR_W],
                           mem_wdata[s*SM_PHYS_W +: SM_PHYS_W],
                           mem_wmask[s*SM_PHYS_W +: SM_PHYS_W], func_req[s], func_ready[s],
                           func_we[s], func_addr[s*SM_ADDR_W +: SM_ADDR_W],
                           func_wdata[s*SM_DATA_W +: SM_DATA_W], func_be[s*SM_BE_W +: SM_BE_W]);
        mission_port_check(s, "B", mem_b_en[s], mem_b_we[s],
                           mem_b_addr[s*SM_ADDR_W +: SM_ADDR_W],
                           mem_b_wdata[s*SM_PHYS_W +: SM_PHYS_W],
                           mem_b_wmask[s*SM_PHYS_W +: SM_PHYS_W], func_b_req[s], func_b_ready[s],
                           func_b_we[s], func_b_addr[s*SM_ADDR_W +: SM_ADDR_W],
                           func_b_wdata[s*SM_DATA_W +: SM_DATA_W],
                           func_b_be[s*SM_BE_W +: SM_BE_W]);
      end
    end
  end

  // ==========================================================================
  // Power manager, second port idle until a second instance joins
  // ==========================================================================
  logic [1:0]  pwr_por_n;
  logic        pwr_req_b;
  logic [7:0]  pwr_req_count_b;
  logic        pwr_rel_b;
  logic [7:0]  pwr_rel_count_b;
  wire  [1:0]  pwr_grants;

  assign pwr_por_n = {1'b1, por_n};
  assign pwr_grant = pwr_grants[0];

  initial begin
    pwr_req_b       = 1'b0;
    pwr_req_count_b = '0;
    pwr_rel_b       = 1'b0;
    pwr_rel_count_b = '0;
  end

  sm_tb_pwr u_pwr (
      .clk          (clk),
      .por_n        (pwr_por_n),
      .pwr_req      ({pwr_req_b, pwr_req}),
      .pwr_req_count({pwr_req_count_b, pwr_req_count}),
      .pwr_grant    (pwr_grants),
      .pwr_rel      ({pwr_rel_b, pwr_rel}),
      .pwr_rel_count({pwr_rel_count_b, pwr_rel_count})
  );

  // ==========================================================================
  // Environment handles
  // ==========================================================================
  sm_apb_master apb;
  sm_tb_jtag_pkg::sm_jtag_driver jtag;

  initial begin
    apb  = new(apb_bus);
    jtag = new(jtag_bus);
    apb.idle_bus();
  end

  // ==========================================================================
  // Reset control
  // ==========================================================================
  // The resets fall 1 ns after time 0, so that a design started from random
  // register values sees a falling edge on its asynchronous resets
  initial begin
    por_n  = 1'b1;
    rst_n  = 1'b1;
    trst_n = 1'b1;
    #1.0;
    por_n  = 1'b0;
    rst_n  = 1'b0;
    trst_n = 1'b0;
  end

  // Arm the X checks once por_n has been low for two edges
  initial begin
    repeat (2) @(posedge clk);
    armed = 1'b1;
  end

  task automatic wait_clk(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Assert a reset a given time after a clk edge, hold it, release it at
  // another phase. Times are in ns inside one period.
  task automatic pulse_por(int cycles, real assert_ns = 3.0, real release_ns = 5.0);
    @(posedge clk);
    #(assert_ns);
    por_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(release_ns);
    por_n = 1'b1;
  endtask

  task automatic pulse_rst(int cycles, real assert_ns = 3.0, real release_ns = 5.0);
    @(posedge clk);
    #(assert_ns);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(release_ns);
    rst_n = 1'b1;
  endtask

  task automatic pulse_trst(int cycles, real assert_ns = 7.0, real release_ns = 11.0);
    @(posedge tck);
    #(assert_ns);
    trst_n = 1'b0;
    repeat (cycles) @(posedge tck);
    #(release_ns);
    trst_n = 1'b1;
  endtask

  // Power-on start: all three resets low from time 0
  task automatic power_on();
    wait_clk(6);
    #(real'($urandom_range(1400, 100)) / 100.0);
    por_n  = 1'b1;
    rst_n  = 1'b1;
    trst_n = 1'b1;
    wait_clk(12);
    wait_fuse_quiet();
  endtask

  // The fuse load has ended once its read request has stayed low for 16
  // cycles. This needs no register access, so power-on adds no APB traffic.
  task automatic wait_fuse_quiet(int limit = 20000);
    int quiet = 0;
    int count = 0;
    while (quiet < 16 && count < limit) begin
      @(posedge clk);
      count++;
      quiet = (fuse_rd_req === 1'b0 && fuse_rd_valid === 1'b0) ? quiet + 1 : 0;
    end
    if (quiet < 16) tb_error($sformatf("fuse load still running after %0d cycles", limit));
  endtask

  // ==========================================================================
  // Register access helpers
  // ==========================================================================
  localparam bit [2:0] PROT_PRIV = 3'b001;

  task automatic reg_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    apb.write(addr, data, strb, PROT_PRIV, err);
    if (err) tb_error($sformatf("APB write 0x%08h to 0x%03h refused", data, addr));
  endtask

  // Write expecting a given PSLVERR
  task automatic reg_write_expect(bit [11:0] addr, bit [31:0] data, bit expect_err,
                                  string what, bit [3:0] strb = 4'hF,
                                  bit [2:0] prot = PROT_PRIV);
    bit err;
    apb.write(addr, data, strb, prot, err);
    if (err !== expect_err)
      tb_error($sformatf("%s: write 0x%08h to 0x%03h got pslverr=%b, expected %b", what, data,
                         addr, err, expect_err));
  endtask

  task automatic reg_read(bit [11:0] addr, output bit [31:0] data);
    bit err;
    apb.read(addr, data, err);
    if (err) tb_error($sformatf("APB read of 0x%03h refused", addr));
  endtask

  task automatic reg_check(bit [11:0] addr, bit [31:0] expected, string what,
                           bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (expected & mask))
      tb_error($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)", what, addr,
                         data, expected, mask));
  endtask

  // Poll REPAIR_STATUS until the fuse load after por_n has ended
  task automatic wait_fuse_load(int max_cycles = 4000);
    bit [31:0] status;
    longint    start = longint'(cycle);
    do begin
      reg_read(SM_REG_REPAIR_STATUS, status);
      if (status[SM_RSTAT_LOADED]) return;
    end while (longint'(cycle) - start < longint'(max_cycles));
    tb_error($sformatf("fuse load not ended after %0d cycles (REPAIR_STATUS 0x%08h)", max_cycles,
                       status));
  endtask

  function automatic bit [11:0] slot_reg(bit [11:0] base, int slot);
    return base + 12'(4 * slot);
  endfunction

  // SLOT_CFG of every slot: enable mask, weights and groups
  task automatic set_slots(bit [15:0] enable, int weight = 1, int group = 0);
    for (int s = 0; s < S; s++)
      reg_write(slot_reg(SM_REG_SLOT_CFG, s), {23'd0, enable[s], 4'(group), 4'(weight)});
  endtask

  task automatic set_slot(int slot, bit enable, int weight, int group);
    reg_write(slot_reg(SM_REG_SLOT_CFG, slot), {23'd0, enable, 4'(group), 4'(weight)});
  endtask

  task automatic set_window(int lo, int hi);
    reg_write(SM_REG_ADDR_LO, 32'(lo));
    reg_write(SM_REG_ADDR_HI, 32'(hi));
  endtask

  function automatic bit [31:0] mode_word(bit parallel, bit [1:0] algo, bit log_en);
    return {28'd0, log_en, algo, parallel};
  endfunction

  task automatic start_run();
    reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_START);
  endtask

  // Wait for run_done; ok = 0 after max_cycles
  task automatic wait_done(int max_cycles, output bit ok);
    int count;
    count = 0;
    ok    = 1'b0;
    while (count < max_cycles) begin
      @(posedge clk);
      count++;
      if (run_done === 1'b1) begin
        ok = 1'b1;
        break;
      end
    end
    if (!ok) tb_error($sformatf("run not done after %0d cycles", max_cycles));
  endtask

  task automatic read_status(output bit [31:0] status);
    reg_read(SM_REG_STATUS, status);
  endtask

  // ==========================================================================
  // Model helpers
  // ==========================================================================
  task automatic owners_traffic(bit [15:0] slots, bit on);
    for (int s = 0; s < S; s++) if (slots[s]) owner[s].traffic_en = on;
  endtask

  // Wait until owners have no directed request or read outstanding
  task automatic owners_drain(int max_cycles = 2000);
    int count;
    bit busy;
    count = 0;
    do begin
      busy = 1'b0;
      for (int s = 0; s < S; s++)
        if (!owner[s].idle() || func_req[s] === 1'b1 || func_b_req[s] === 1'b1) busy = 1'b1;
      if (busy) @(posedge clk);
      count++;
    end while (busy && count < max_cycles);
    if (busy) tb_error("owners did not drain");
  endtask

  // Owner's shadow image against the macro model's cells
  task automatic check_shadow(int slot);
    bit [SM_DATA_W-1:0] mask = slot_data_mask(slot);
    foreach (owner[slot].shadow[addr]) begin
      bit [SM_PHYS_W-1:0] stored  = mem[slot].peek(addr);
      bit [SM_DATA_W-1:0] known = owner[slot].known[addr] & mask;
      if (((stored[SM_DATA_W-1:0] ^ owner[slot].shadow[addr]) & known) != '0)
        tb_error($sformatf("mem%0d word %0d holds %h, owner wrote %h under %h", slot, addr,
                           stored, owner[slot].shadow[addr], known));
    end
  endtask

`include "tb_cov.svh"

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  longint max_cycles;

  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 4_000_000;
    wait (cycle >= max_cycles);
    tb_error($sformatf("watchdog: %0d cycles", max_cycles));
    finish_test();
  end

  function automatic void finish_test();
    if (cov != null) cov.report();
    if (march_sb != null) march_sb.report();
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "TEST %s FAILED", test_name);
    end
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
`include "tests.svh"

  initial begin
    string name;
    bit    found;

    if (!$value$plusargs("TEST=%s", name)) name = "regs_reset_values";
    test_name = name;
    if ($test$plusargs("QUIET")) infos_quiet = 1;
    power_on();
    if (!$value$plusargs("APB_IDLE=%d", apb.idle_max)) apb.idle_max = 0;
    run_named_test(name, found);
    if (!found) tb_error($sformatf("no test named %s", name));
    wait_clk(4);
    finish_test();
  end

endmodule
