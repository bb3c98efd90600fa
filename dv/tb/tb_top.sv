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
  import sm_ref_ecc_pkg::*;
  import sm_ref_rom_pkg::rom_sig_t;
  import sm_ref_rom_pkg::rom_word_t;
  import sm_ref_rom_pkg::rom_words;
  import sm_ref_rom_pkg::rom_width;
  import sm_ref_rom_pkg::rom_rd_lat;
  import sm_ref_rom_pkg::rom_session_bound;
  import sm_ref_rom_pkg::cand_cfg_t;
  import sm_ref_rom_pkg::cand_sess_t;
  import sm_ref_rom_pkg::cand_plan_t;
  import sm_ref_rom_pkg::cand_default;
  import sm_ref_rom_pkg::cand_plan;
  import sm_ref_rom_pkg::cand_sess_text;
  import sm_tb_rom_pkg::*;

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
  int unsigned tck_rises;
  int unsigned trst_ahead_of;

  initial begin
    tck       = 1'b0;
    tck_phase = real'($urandom_range(6000, 100)) / 100.0;
    #(tck_phase);
    forever begin
      #(TCK_PERIOD / 2.0);
      // A trst_n fall placed ahead of rising edge trst_ahead_of is made by
      // this process, so every process of that edge already sees it low
      if (!tck && trst_ahead_of != 0 && trst_ahead_of == tck_rises + 1) begin
        trst_n        = 1'b0;
        trst_ahead_of = 0;
      end
      tck = ~tck;
      if (tck) tck_rises++;
    end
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

  wire  [S-1:0]             func_corr     = node.func_corr;
  wire  [S-1:0]             func_uncorr   = node.func_uncorr;
  wire  [S-1:0]             func_b_corr   = node.func_b_corr;
  wire  [S-1:0]             func_b_uncorr = node.func_b_uncorr;

  wire  [S-1:0]             quiesce_mode  = node.quiesce_mode;
  wire  [S-1:0]             quiesce_ack   = node.quiesce_ack;

  wire  [SM_ROM_LANES-1:0]             rom_req          = node.rom_req;
  wire  [SM_ROM_LANES*SM_ADDR_W-1:0]   rom_addr         = node.rom_addr;
  wire  [SM_ROM_LANES-1:0]             rom_ready        = node.rom_ready;
  wire  [SM_ROM_LANES-1:0]             rom_rvalid       = node.rom_rvalid;
  wire  [SM_ROM_LANES*SM_DATA_W-1:0]   rom_rdata        = node.rom_rdata;
  wire  [SM_ROM_LANES-1:0]             rom_mem_en       = node.rom_mem_en;
  wire  [SM_ROM_LANES*SM_ADDR_W-1:0]   rom_mem_addr     = node.rom_mem_addr;
  wire  [SM_ROM_LANES*SM_DATA_W-1:0]   rom_mem_rdata    = node.rom_mem_rdata;
  wire  [SM_ROM_LANES-1:0]             rom_quiesce_req  = node.rom_quiesce_req;
  wire  [SM_ROM_LANES-1:0]             rom_quiesce_mode = node.rom_quiesce_mode;
  wire  [SM_ROM_LANES-1:0]             rom_quiesce_ack  = node.rom_quiesce_ack;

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

  function automatic bit [SM_PHYS_W-1:0] mission_unsteer(int s, bit [SM_PHYS_W-1:0] phys);
    bit [SM_PHYS_W-1:0] logical;
    logical = '0;
    for (int i = 0; i < slot_width(s); i++)
      logical[i] = phys[(mission_col[s] >= 0 && i >= mission_col[s]) ? i + 1 : i];
    return logical;
  endfunction

  // Codeword that an ECC slot's write of the owner's data places, logical
  // bits 0 to D-1
  function automatic bit [SM_PHYS_W-1:0] mission_codeword(int s, logic [SM_DATA_W-1:0] data);
    return SM_PHYS_W'(ecc_encode(slot_width(s), ecc_word_t'(data & slot_func_mask(s))));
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
    else if (we === 1'b1 && slot_ecc(s)) begin
      if (ecc_write_kind(s, f_be) != ECC_WRITE_WHOLE) begin
        if (mask !== '0)
          tb_error($sformatf("mem%0d port %s ECC write with byte enables %h stored mask %h", s,
                             port, f_be, mask));
      end else if (mask !== mission_steer(s, SM_PHYS_W'(slot_data_mask(s))))
        tb_error($sformatf("mem%0d port %s ECC write mask %h is not the whole codeword", s, port,
                           mask));
      else if ((wdata & mask) !== (mission_steer(s, mission_codeword(s, f_wdata)) & mask))
        tb_error($sformatf("mem%0d port %s ECC write stores %h, codeword of %h is %h", s, port,
                           wdata & mask, f_wdata & slot_func_mask(s),
                           mission_steer(s, mission_codeword(s, f_wdata))));
    end else if (we === 1'b1) begin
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
  // ECC slots: read flags, predicted decodes and sticky status
  // ==========================================================================
  // Spare-word addresses that tests have loaded on ECC slots, keyed
  // slot * 16384 + address, with the codeword their spare register holds
  bit [SM_PHYS_W-1:0] mission_spare_cw[int];

  // Sticky bits and the ECC interrupt source as the register file must
  // hold them, from the events at the ports and the W1C writes on APB
  bit [15:0]   ecc_corr_model;
  bit [15:0]   ecc_uncorr_model;
  bit [15:0]   ecc_partial_model;
  bit          ecc_int_model;
  int          ecc_core_quiet;
  int unsigned ecc_flag_errors;
  int unsigned ecc_w1c_same_cycle;   // W1C writes that met an event of their bit

  // An event may reach its register up to two cycles after the read valid,
  // as the visibility rule allows, so a W1C in those two cycles may or may
  // not clear it. Such bits are unsure until the next register read.
  bit [15:0]   ecc_unsure[4];        // ECC_CORR, ECC_UNCORR, ECC_PARTIAL, INT_STATUS.ECC
  bit [15:0]   ecc_recent[4][2];     // events one and two cycles back
  int unsigned ecc_unsure_reads;
  longint      ecc_slot_event_cycle[S];

  // TAP write of one of the four registers, from its post until a capture
  // shows it done
  bit          ecc_scan_open;
  bit          ecc_scan_ambiguous;   // posted while an earlier access was open
  int          ecc_scan_index;
  bit [15:0]   ecc_scan_ones;
  bit [15:0]   ecc_scan_touched;     // events from two edges before the post
  int unsigned ecc_scan_clears;      // resolved with the status OK
  int unsigned ecc_scan_unresolved;  // left unsure until the next read
  int unsigned ecc_busy_compares;    // checks made while some owners had traffic on

  function automatic bit [15:0] ecc_w1c(int index, bit [15:0] model, bit [15:0] ones,
                                        bit [15:0] now);
    if ((ones & now) != '0) ecc_w1c_same_cycle++;
    ecc_unsure[index] = (ecc_unsure[index] & ~ones) |
                        (ones & (ecc_recent[index][0] | ecc_recent[index][1]) & ~now);
    return model & ~ones;
  endfunction

  function automatic void mission_spare_load(int s, int addr, bit [SM_PHYS_W-1:0] codeword = '0);
    mission_spare_cw[s * 16384 + addr] = codeword;
  endfunction

  function automatic void mission_spare_clear();
    mission_spare_cw.delete();
  endfunction

  // Macro word as the next edge reads it on one port, with no side effect
  // but retention decay
  function automatic bit [SM_PHYS_W-1:0] ecc_macro_word(int s, int addr, bit port_b);
    sm_mem_store        store  = mem[s];
    int                 target = store.map_address(addr, port_b);
    bit [SM_PHYS_W-1:0] value;
    store.decay(target);
    value = store.stuck(target, store.cells[target]);
    if (port_b) foreach (store.b_read[i]) value[store.b_read[i].bit_idx] = store.b_read[i].value;
    return value;
  endfunction

  function automatic bit ecc_transparent(int s);
    return quiesce_mode[s] === 1'b1 && (quiesce_req[s] === 1'b1 || quiesce_ack[s] === 1'b1);
  endfunction

  function automatic bit ecc_slot_faulty(int s);
    sm_mem_store store = mem[s];
    return store.faults.size() != 0 || store.b_read.size() != 0 || store.b_write.size() != 0 ||
           store.b_af_target.size() != 0;
  endfunction

  // Decode of the read presented on one port. A spare word decodes its
  // spare register. In a transparent session the word in flight is served
  // from the collar's record, so only words of a fault-free macro that the
  // owner wrote whole are predicted there.
  function automatic ecc_predict_t ecc_predict(int s, bit port_b, int addr);
    ecc_predict_t       predict;
    ecc_result_t        result;
    bit [SM_PHYS_W-1:0] codeword;
    int                 key = s * 16384 + addr;
    predict = '{default: '0};
    if (addr < 0 || addr >= slot_words(s)) return predict;
    if (mission_spare_cw.exists(key)) codeword = mission_spare_cw[key];
    else if (ecc_transparent(s)) begin
      if (ecc_slot_faulty(s) || !owner[s].known.exists(addr) ||
          owner[s].known[addr] != slot_func_mask(s))
        return predict;
      codeword = mission_codeword(s, owner[s].shadow[addr]);
    end else codeword = mission_unsteer(s, ecc_macro_word(s, addr, port_b));
    result                = ecc_decode(slot_width(s), ecc_word_t'(codeword));
    predict.valid         = 1'b1;
    predict.data          = data_word_t'(result.data);
    predict.corrected     = result.corrected;
    predict.uncorrectable = result.uncorrectable;
    return predict;
  endfunction

  initial begin
    if (ecc_table_errors != 0)
      tb_error($sformatf("reference column tables fail their check %0d times", ecc_table_errors));
    @(posedge clk);
    for (int s = 0; s < S; s++) if (owner[s] != null) owner[s].ecc_hooked = 1'b1;
  end

  // Predictions and flags reach the owners at the falling edge, where the
  // requests and the macro contents of the cycle are stable
  always @(negedge clk) begin
    for (int s = 0; s < S; s++) begin
      if (owner[s] == null || !slot_ecc(s)) continue;
      owner[s].flags_now[0] = {func_uncorr[s] === 1'b1, func_corr[s] === 1'b1};
      owner[s].flags_now[1] = {func_b_uncorr[s] === 1'b1, func_b_corr[s] === 1'b1};
      owner[s].predict_now[0] = '{default: '0};
      owner[s].predict_now[1] = '{default: '0};
      if (func_req[s] === 1'b1 && func_we[s] === 1'b0)
        owner[s].predict_now[0] = ecc_predict(s, 1'b0, int'(func_addr[s*SM_ADDR_W +: SM_ADDR_W]));
      if (slot_two_port(s) != 0 && func_b_req[s] === 1'b1 && func_b_we[s] === 1'b0)
        owner[s].predict_now[1] = ecc_predict(s, 1'b1,
                                              int'(func_b_addr[s*SM_ADDR_W +: SM_ADDR_W]));
    end
  end

  function automatic void ecc_flag_error(string msg);
    ecc_flag_errors++;
    if (ecc_flag_errors <= 20) tb_error(msg);
  endfunction

  // Flags only with a read valid of an ECC slot, never both
  function automatic void ecc_flag_check(int s, string port, logic valid, logic corr,
                                         logic uncorr);
    if ($isunknown({corr, uncorr}))
      ecc_flag_error($sformatf("mem%0d port %s ECC flags unknown: %b%b", s, port, uncorr, corr));
    else if ((corr || uncorr) && valid !== 1'b1)
      ecc_flag_error($sformatf("mem%0d port %s ECC flag without a read valid", s, port));
    else if ((corr || uncorr) && !slot_ecc(s))
      ecc_flag_error($sformatf("mem%0d port %s ECC flag on a slot without ECC", s, port));
    else if (corr && uncorr)
      ecc_flag_error($sformatf("mem%0d port %s read both corrected and uncorrectable", s, port));
  endfunction

  function automatic bit ecc_take(logic req, logic ready, logic we, int s, logic [SM_BE_W-1:0] be,
                                  ecc_write_e kind);
    return req === 1'b1 && ready === 1'b1 && we === 1'b1 && ecc_write_kind(s, be) == kind;
  endfunction

  // Sticky model: the W1C write of a cycle first, then its events, so an
  // event in the cycle of the clearing write leaves the bit set
  always @(posedge clk) begin
    bit [15:0] corr_now;
    bit [15:0] uncorr_now;
    bit [15:0] partial_now;
    corr_now    = '0;
    uncorr_now  = '0;
    partial_now = '0;

    if (armed) begin
      for (int s = 0; s < S; s++) begin
        int a_key;
        int b_key;
        a_key = s * 16384 + int'(func_addr[s*SM_ADDR_W +: SM_ADDR_W]);
        b_key = s * 16384 + int'(func_b_addr[s*SM_ADDR_W +: SM_ADDR_W]);
        ecc_flag_check(s, "A", func_rvalid[s], func_corr[s], func_uncorr[s]);
        ecc_flag_check(s, "B", func_b_rvalid[s], func_b_corr[s], func_b_uncorr[s]);
        if (slot_two_port(s) == 0 && (func_b_corr[s] !== 1'b0 || func_b_uncorr[s] !== 1'b0))
          ecc_flag_error($sformatf("mem%0d port B ECC flag on a single-port slot", s));
        if (!slot_ecc(s)) continue;
        corr_now[s]    = (func_rvalid[s] === 1'b1 && func_corr[s] === 1'b1) ||
                         (func_b_rvalid[s] === 1'b1 && func_b_corr[s] === 1'b1);
        uncorr_now[s]  = (func_rvalid[s] === 1'b1 && func_uncorr[s] === 1'b1) ||
                         (func_b_rvalid[s] === 1'b1 && func_b_uncorr[s] === 1'b1);
        partial_now[s] = ecc_take(func_req[s], func_ready[s], func_we[s], s,
                                  func_be[s*SM_BE_W +: SM_BE_W], ECC_WRITE_PARTIAL) ||
                         (slot_two_port(s) != 0 &&
                          ecc_take(func_b_req[s], func_b_ready[s], func_b_we[s], s,
                                   func_b_be[s*SM_BE_W +: SM_BE_W], ECC_WRITE_PARTIAL));

        // spare registers take whole-word writes, port A last so that it wins
        if (slot_two_port(s) != 0 && mission_spare_cw.exists(b_key) &&
            ecc_take(func_b_req[s], func_b_ready[s], func_b_we[s], s,
                     func_b_be[s*SM_BE_W +: SM_BE_W], ECC_WRITE_WHOLE))
          mission_spare_cw[b_key] = mission_codeword(s, func_b_wdata[s*SM_DATA_W +: SM_DATA_W]);
        if (mission_spare_cw.exists(a_key) &&
            ecc_take(func_req[s], func_ready[s], func_we[s], s, func_be[s*SM_BE_W +: SM_BE_W],
                     ECC_WRITE_WHOLE))
          mission_spare_cw[a_key] = mission_codeword(s, func_wdata[s*SM_DATA_W +: SM_DATA_W]);
      end
    end

    if (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready === 1'b1 &&
        apb_bus.pwrite === 1'b1 && apb_bus.pslverr === 1'b0) begin
      bit [31:0] ones;
      ones = apb_bus.pwdata;
      for (int b = 0; b < 4; b++) if (apb_bus.pstrb[b] !== 1'b1) ones[8*b +: 8] = 8'h00;
      case ({apb_bus.paddr[11:2], 2'b00})
        SM_REG_ECC_CORR:    ecc_corr_model = ecc_w1c(0, ecc_corr_model, ones[15:0], corr_now);
        SM_REG_ECC_UNCORR:
          ecc_uncorr_model = ecc_w1c(1, ecc_uncorr_model, ones[15:0], uncorr_now);
        SM_REG_ECC_PARTIAL:
          ecc_partial_model = ecc_w1c(2, ecc_partial_model, ones[15:0], partial_now);
        SM_REG_INT_STATUS:
          ecc_int_model = ecc_w1c(3, 16'(ecc_int_model), 16'(ones[SM_INT_ECC]),
                                  16'((corr_now | uncorr_now | partial_now) != '0)) != '0;
        default: ;
      endcase
    end

    if ((corr_now | uncorr_now | partial_now) != '0) begin
      ecc_corr_model    |= corr_now;
      ecc_uncorr_model  |= uncorr_now;
      ecc_partial_model |= partial_now;
      ecc_int_model      = 1'b1;
      for (int s = 0; s < S; s++)
        if (corr_now[s] || uncorr_now[s] || partial_now[s])
          ecc_slot_event_cycle[s] = longint'(cycle);
      ecc_unsure[0]     &= ~corr_now;
      ecc_unsure[1]     &= ~uncorr_now;
      ecc_unsure[2]     &= ~partial_now;
      ecc_unsure[3]      = '0;
    end
    ecc_scan_edge(corr_now, uncorr_now, partial_now);

    // Shift element by element, because Verilator assigns a pattern that
    // reads its own target one element at a time
    for (int i = 0; i < 4; i++) ecc_recent[i][1] = ecc_recent[i][0];
    ecc_recent[0][0] = corr_now;
    ecc_recent[1][0] = uncorr_now;
    ecc_recent[2][0] = partial_now;
    ecc_recent[3][0] = 16'((corr_now | uncorr_now | partial_now) != '0);

    // The core reset clears them at its fourth edge, and no event can come
    // from then until a few edges after its release
    if (por_n !== 1'b1 || rst_n !== 1'b1) ecc_core_quiet = 5;
    else if (ecc_core_quiet > 0) ecc_core_quiet--;
    if (ecc_core_quiet > 0) begin
      ecc_corr_model    = '0;
      ecc_uncorr_model  = '0;
      ecc_partial_model = '0;
      ecc_int_model     = 1'b0;
      ecc_unsure        = '{default: '0};
      ecc_scan_open     = 1'b0;
    end
  end

  initial foreach (ecc_slot_event_cycle[s]) ecc_slot_event_cycle[s] = -100;

  // ==========================================================================
  // ECC slots: TAP writes of the sticky registers, decoded from the pins
  // ==========================================================================
  // A TAP write lands at an edge between its post and the capture that shows
  // it done, which the pins do not give. Its bits are unsure in that time.
  // Once a capture shows it done with status OK, a bit without an event
  // between two edges before the post and that capture is known clear, and
  // any other stays unsure until the next read. Short scans leave GO at a captured bit.
  sm_tb_jtag_pkg::sm_tap_watch ecc_tap_watch = new();

  // handed from the tck side to the clk side
  bit          ecc_scan_post_flag;
  bit          ecc_scan_post_write;
  bit [11:0]   ecc_scan_post_addr;
  bit [31:0]   ecc_scan_post_wdata;
  bit          ecc_scan_capture_flag;
  int          ecc_scan_capture_length;
  bit [3:0]    ecc_scan_capture_bits;
  bit          ecc_scan_lost_flag;
  bit          pwr_tap_abort_flag;

  // ACCESS scan about to enter Update-DR: its capture, then its post
  always @(posedge tck or negedge trst_n or negedge por_n) begin
    sm_tb_jtag_pkg::access_scan_t scan;
    if (trst_n !== 1'b1 || por_n !== 1'b1) ecc_tap_watch.reset();
    else if (ecc_tap_watch.step(jtag_bus.tms === 1'b1, jtag_bus.tdi === 1'b1, tdo === 1'b1,
                                scan)) begin
      ecc_scan_capture_flag   = 1'b1;
      ecc_scan_capture_length = scan.length;
      ecc_scan_capture_bits   = scan.captured[3:0];
      if (scan.post && scan.write && abort_write(scan.addr, scan.wdata, 1'b1))
        pwr_tap_abort_flag = 1'b1;
      if (scan.post) begin
        ecc_scan_post_flag  = 1'b1;
        ecc_scan_post_write = scan.write;
        ecc_scan_post_addr  = scan.addr;
        ecc_scan_post_wdata = scan.wdata;
      end
      if (scan.lost) ecc_scan_lost_flag = 1'b1;
    end
  end

  function automatic int ecc_reg_index(bit [11:0] addr);
    case (addr)
      SM_REG_ECC_CORR:    return 0;
      SM_REG_ECC_UNCORR:  return 1;
      SM_REG_ECC_PARTIAL: return 2;
      SM_REG_INT_STATUS:  return 3;
      default:            return -1;
    endcase
  endfunction

  // Clock side, with the events of the edge and the two before them
  function automatic void ecc_scan_edge(bit [15:0] corr_now, bit [15:0] uncorr_now,
                                        bit [15:0] partial_now);
    bit [15:0] events[4];
    events[0] = corr_now;
    events[1] = uncorr_now;
    events[2] = partial_now;
    events[3] = 16'((corr_now | uncorr_now | partial_now) != '0);
    if (ecc_scan_open) ecc_scan_touched |= events[ecc_scan_index];

    // capture first, as it shows the state before the post of its scan
    if (ecc_scan_capture_flag) begin
      ecc_scan_capture_flag = 1'b0;
      if (ecc_scan_open && ecc_scan_capture_length >= 4 && ecc_scan_capture_bits[0]) begin
        if (!ecc_scan_ambiguous && ecc_scan_capture_bits[3:2] == 2'd0) begin
          bit [15:0] cleared;
          cleared = ecc_scan_ones & ~ecc_scan_touched;
          case (ecc_scan_index)
            0: ecc_corr_model &= ~cleared;
            1: ecc_uncorr_model &= ~cleared;
            2: ecc_partial_model &= ~cleared;
            default: if (cleared[0]) ecc_int_model = 1'b0;
          endcase
          ecc_unsure[ecc_scan_index] &= ~cleared;
          ecc_scan_clears++;
        end else ecc_scan_unresolved++;
        ecc_scan_open = 1'b0;
      end
    end

    if (ecc_scan_post_flag) begin
      int index;
      ecc_scan_post_flag = 1'b0;
      index              = ecc_reg_index(ecc_scan_post_addr);
      if (ecc_scan_open) ecc_scan_unresolved++;
      if (ecc_scan_post_write && index >= 0) begin
        ecc_scan_ambiguous = ecc_scan_open;
        ecc_scan_open      = 1'b1;
        ecc_scan_index     = index;
        ecc_scan_ones      = (index == 3) ? 16'(ecc_scan_post_wdata[SM_INT_ECC])
                                          : ecc_scan_post_wdata[15:0];
        ecc_scan_touched   = events[index] | ecc_recent[index][0] | ecc_recent[index][1];
      end else if (ecc_scan_open) ecc_scan_ambiguous = 1'b1;
    end

    if (ecc_scan_lost_flag) begin
      ecc_scan_lost_flag = 1'b0;
      ecc_unsure         = '{16'hFFFF, 16'hFFFF, 16'hFFFF, 16'h0001};
    end
    if (ecc_scan_open) ecc_unsure[ecc_scan_index] |= ecc_scan_ones;
  endfunction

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

  // ABORT writes that complete on APB and ABORT posts of the TAP, for the
  // power manager's check of grants handed back
  logic        pwr_abort_done;
  logic        pwr_abort_posted;

  function automatic bit abort_write(bit [11:0] addr, bit [31:0] data, bit lane0);
    if (!lane0) return 1'b0;
    if ({addr[11:2], 2'b00} == SM_REG_CTRL) return data[SM_CMD_ABORT];
    if ({addr[11:2], 2'b00} == SM_REG_TE_CTRL) return data[SM_TE_CTRL_ABORT];
    return 1'b0;
  endfunction

  initial begin
    pwr_abort_done   = 1'b0;
    pwr_abort_posted = 1'b0;
  end

  always @(posedge clk) begin
    pwr_abort_done <= apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 &&
                      apb_bus.pready === 1'b1 && apb_bus.pwrite === 1'b1 &&
                      apb_bus.pslverr === 1'b0 &&
                      abort_write(apb_bus.paddr, apb_bus.pwdata, apb_bus.pstrb[0] === 1'b1);
    pwr_abort_posted   <= pwr_tap_abort_flag;
    pwr_tap_abort_flag  = 1'b0;
  end

  sm_tb_pwr u_pwr (
      .clk          (clk),
      .por_n        (pwr_por_n),
      .pwr_req      ({pwr_req_b, pwr_req}),
      .pwr_req_count({pwr_req_count_b, pwr_req_count}),
      .pwr_grant    (pwr_grants),
      .pwr_rel      ({pwr_rel_b, pwr_rel}),
      .pwr_rel_count({pwr_rel_count_b, pwr_rel_count}),
      .rst_n        ({1'b1, rst_n}),
      .abort_done   ({1'b0, pwr_abort_done}),
      .abort_posted ({1'b0, pwr_abort_posted})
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

  // Owner's shadow image against the macro model's cells. An ECC slot holds
  // the codeword of each word its owner wrote whole.
  task automatic check_shadow(int slot);
    bit [SM_DATA_W-1:0] mask = slot_data_mask(slot);
    if (slot_ecc(slot)) begin
      check_shadow_ecc(slot);
      return;
    end
    foreach (owner[slot].shadow[addr]) begin
      bit [SM_PHYS_W-1:0] stored  = mem[slot].peek(addr);
      bit [SM_DATA_W-1:0] known = owner[slot].known[addr] & mask;
      if (((stored[SM_DATA_W-1:0] ^ owner[slot].shadow[addr]) & known) != '0)
        tb_error($sformatf("mem%0d word %0d holds %h, owner wrote %h under %h", slot, addr,
                           stored, owner[slot].shadow[addr], known));
    end
  endtask

  task automatic check_shadow_ecc(int slot);
    int bad = 0;
    foreach (owner[slot].shadow[addr]) begin
      bit [SM_PHYS_W-1:0] stored;
      bit [SM_PHYS_W-1:0] expected;
      if (owner[slot].known[addr] == '0) continue;
      if (owner[slot].known[addr] != slot_func_mask(slot))
        tb_error($sformatf("mem%0d word %0d known in part on an ECC slot: %h", slot, addr,
                           owner[slot].known[addr]));
      stored   = mission_unsteer(slot, mem[slot].peek(addr));
      expected = mission_codeword(slot, owner[slot].shadow[addr]);
      if (stored != expected) begin
        bad++;
        if (bad <= 4)
          tb_error($sformatf("mem%0d word %0d holds codeword %h, owner wrote %h, codeword %h",
                             slot, addr, stored, owner[slot].shadow[addr], expected));
      end
    end
    if (bad > 4)
      tb_error($sformatf("mem%0d: %0d words differ from the owner's codewords", slot, bad));
  endtask

  // ECC_CORR, ECC_UNCORR, ECC_PARTIAL and INT_STATUS.ECC against the model,
  // once the last event is three cycles old (four by the bench's count,
  // which may step in the edge that records the event). The ports of the
  // slots compared must be quiet. The bits of an ECC slot whose owner has
  // traffic on, and INT_STATUS.ECC with any of them, are left out.
  task automatic check_ecc_status(string what);
    bit [15:0] busy;
    bit        waiting;
    busy = '0;
    for (int s = 0; s < S; s++) if (owner[s].traffic_en && slot_ecc(s)) busy[s] = 1'b1;
    if (busy != '0) begin
      tb_note($sformatf("%s: sticky ECC bits of slots 0x%04h and INT_STATUS.ECC not compared, their owners have traffic on",
                        what, busy));
      ecc_busy_compares++;
    end
    do begin
      waiting = 1'b0;
      for (int s = 0; s < S; s++)
        if (!busy[s] && longint'(cycle) - ecc_slot_event_cycle[s] < 4) waiting = 1'b1;
      if (waiting) @(posedge clk);
    end while (waiting);
    ecc_status_reg(what, "ECC_CORR", SM_REG_ECC_CORR, 0, ~busy, ecc_corr_model);
    ecc_status_reg(what, "ECC_UNCORR", SM_REG_ECC_UNCORR, 1, ~busy, ecc_uncorr_model);
    ecc_status_reg(what, "ECC_PARTIAL", SM_REG_ECC_PARTIAL, 2, ~busy, ecc_partial_model);
    if (busy == '0) begin
      bit [15:0] int_model = 16'(ecc_int_model);
      ecc_status_reg(what, "INT_STATUS.ECC", SM_REG_INT_STATUS, 3, 16'h0001, int_model,
                     SM_INT_ECC);
      ecc_int_model = int_model[0];
    end
  endtask

  // One register against the model on the bits of mask. An unsure bit
  // takes the value read.
  task automatic ecc_status_reg(string what, string name, bit [11:0] addr, int index,
                                bit [15:0] mask, ref bit [15:0] model, input int shift = 0);
    bit [31:0] data;
    bit [15:0] seen;
    bit [15:0] taken;
    reg_read(addr, data);
    seen = 16'(data >> shift) & mask;
    if (shift == 0 && data[31:16] != '0)
      tb_error($sformatf("%s: %s 0x%08h has bits above 15", what, name, data));
    if (((seen ^ model) & ~ecc_unsure[index] & mask) != '0)
      tb_error($sformatf("%s: %s 0x%04h, expected 0x%04h (bits compared 0x%04h)", what, name,
                         seen, model & mask, mask & ~ecc_unsure[index]));
    taken = ecc_unsure[index] & mask;
    if (taken != '0) ecc_unsure_reads++;
    model             = (model & ~taken) | (seen & taken);
    ecc_unsure[index] = ecc_unsure[index] & ~mask;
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
