// ============================================================================
// sm_regfile.v : common register set and command checks
// ============================================================================
module sm_regfile (
    clk,
    rst_n,
    reg_valid,
    reg_write,
    reg_addr,
    reg_wdata,
    reg_strb,
    reg_ready,
    reg_rvalid,
    reg_rdata,
    reg_err,
    parallel,
    log_en,
    port_mode,
    enc_path,
    bg_sel,
    loops,
    addr_lo,
    addr_hi,
    pause_len,
    stop_n,
    budget,
    wait_limit,
    hold_limit,
    qtimeout,
    testmode_en,
    testmode_slot,
    slot_weight,
    slot_group,
    slot_enable,
    cmd_start,
    cmd_abort,
    cmd_resume,
    cmd_fifo_clr,
    prog_idx,
    prog_elem,
    prog_count,
    prog_fast_row,
    seq_busy,
    seq_run_end,
    seq_aborted,
    seq_sess_active,
    seq_sess_cycles,
    seq_run_cycles,
    seq_sess_count,
    fc_stopped,
    fc_slot_fail,
    fc_fail_count,
    fc_fifo_rdata,
    fc_fifo_level,
    fc_fifo_overflow,
    fifo_pop,
    sch_tokens_held,
    sch_wait_over,
    sch_wait_cycles,
    sch_unsched,
    sch_qtimed,
    sch_slot_done,
    sch_slot_test,
    te_busy,
    te_done_event,
    te_fail_event,
    rep_loading,
    rep_busy,
    rep_event,
    rep_bira_en,
    ecc_event,
    rr_rom_enable,
    rr_rom_fail,
    run_busy,
    irq,
    run_done,
    run_pass
);

  `include "sm_defs.vh"
  `include "sm_config.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  localparam S = SM_SLOTS;
  localparam R = SM_ROM_LANES;
  localparam C = SM_CANDS;

  input wire clk;
  input wire rst_n;

  // register access
  input wire reg_valid;
  input wire reg_write;
  input wire [SM_PADDR_W-1:0] reg_addr;
  input wire [31:0] reg_wdata;
  input wire [3:0] reg_strb;
  output wire reg_ready;
  output wire reg_rvalid;
  output wire [31:0] reg_rdata;
  output wire reg_err;

  // configuration
  output wire parallel;
  output wire log_en;
  output wire [1:0] port_mode;
  output wire enc_path;
  output wire [SM_BG_KINDS-1:0] bg_sel;
  output wire [15:0] loops;
  output wire [SM_ADDR_W-1:0] addr_lo;
  output wire [SM_ADDR_W-1:0] addr_hi;
  output wire [23:0] pause_len;
  output wire [15:0] stop_n;
  output wire [SM_TOK_W-1:0] budget;
  output wire [23:0] wait_limit;
  output wire [23:0] hold_limit;
  output wire [15:0] qtimeout;
  output wire testmode_en;
  output wire [SM_CAND_W-1:0] testmode_slot;
  output wire [S*SM_WEIGHT_W-1:0] slot_weight;
  output wire [S*SM_GROUP_W-1:0] slot_group;
  output wire [S-1:0] slot_enable;

  // commands
  output reg cmd_start;
  output reg cmd_abort;
  output reg cmd_resume;
  output reg cmd_fifo_clr;

  // program read
  input wire [SM_ELEM_W-1:0] prog_idx;
  output wire [31:0] prog_elem;
  output wire [SM_ELEM_W:0] prog_count;
  output wire prog_fast_row;

  // sequencer status
  input wire seq_busy;
  input wire seq_run_end;
  input wire seq_aborted;
  input wire seq_sess_active;
  input wire [31:0] seq_sess_cycles;
  input wire [31:0] seq_run_cycles;
  input wire [15:0] seq_sess_count;

  // failure capture status
  input wire fc_stopped;
  input wire [S-1:0] fc_slot_fail;
  input wire [S*16-1:0] fc_fail_count;
  // the record valid bit is rebuilt from the FIFO level
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SM_REC_W-1:0] fc_fifo_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SM_FIFO_LVL_W-1:0] fc_fifo_level;
  input wire fc_fifo_overflow;
  output wire fifo_pop;

  // scheduler status
  input wire sch_tokens_held;
  input wire sch_wait_over;
  input wire [31:0] sch_wait_cycles;
  input wire [C-1:0] sch_unsched;
  input wire [C-1:0] sch_qtimed;
  input wire [S-1:0] sch_slot_done;
  input wire [C-1:0] sch_slot_test;

  // in-field engine and repair status
  input wire te_busy;
  input wire te_done_event;
  input wire te_fail_event;
  input wire rep_loading;
  input wire rep_busy;
  input wire rep_event;
  input wire rep_bira_en;
  input wire ecc_event;

  // ROM slot registers
  input wire [R-1:0] rr_rom_enable;
  input wire rr_rom_fail;

  // outputs
  output wire irq;
  output wire run_done;
  output wire run_pass;
  output wire run_busy;

  // ==========================================================================
  // Field layout and reset values
  // ==========================================================================
  localparam MODE_W = SM_MODE_ENC_PATH + 1;
  localparam PROG_W = SM_ELEM_W + 1;
  localparam INT_W = SM_INT_W;
  localparam REC0_W = 31;
  localparam REC1_W = SM_REC_W - 32;
  localparam SLOT_CFG_GROUP_LSB = 4;
  localparam SLOT_CFG_ENABLE = 8;
  localparam FIFO_ST_EMPTY = 8;
  localparam FIFO_ST_OVERFLOW = 10;

  localparam [SM_FIFO_LVL_W-1:0] FIFO_FULL_LEVEL = SM_FIFO_DEPTH;

  localparam [SM_BG_KINDS-1:0] RST_BGSEL = 5'h01;
  localparam [15:0] RST_LOOPS = 16'd1;
  localparam [SM_ADDR_W-1:0] RST_ADDR_HI = 14'h3FFF;
  localparam [SM_TOK_W-1:0] RST_BUDGET = 8'hFF;
  localparam [23:0] RST_WAIT_LIMIT = 24'hFFFFFF;
  localparam [15:0] RST_QTIMEOUT = 16'd1024;
  localparam [SM_WEIGHT_W-1:0] RST_WEIGHT = 4'd1;

  localparam [SM_PADDR_W-1:6] BLK_FAIL_CNT = SM_REG_FAIL_CNT[SM_PADDR_W-1:6];
  localparam [SM_PADDR_W-1:6] BLK_GEOM = SM_REG_GEOM[SM_PADDR_W-1:6];
  localparam [SM_PADDR_W-1:6] BLK_SLOT_CFG = SM_REG_SLOT_CFG[SM_PADDR_W-1:6];
  localparam [SM_PADDR_W-1:6] BLK_UCODE = SM_REG_UCODE[SM_PADDR_W-1:6];
  localparam [SM_PADDR_W-1:6] BLK_ROM = SM_REG_ROM[SM_PADDR_W-1:6];

  // ==========================================================================
  // Storage
  // ==========================================================================
  reg [MODE_W-1:0] rf_mode_q;
  reg [PROG_W-1:0] rf_prog_q;
  reg [SM_BG_KINDS-1:0] rf_bgsel_q;
  reg [15:0] rf_loops_q;
  reg [SM_ADDR_W-1:0] rf_addr_lo_q;
  reg [SM_ADDR_W-1:0] rf_addr_hi_q;
  reg [23:0] rf_pause_q;
  reg [15:0] rf_stop_n_q;
  reg [SM_TOK_W-1:0] rf_budget_q;
  reg [23:0] rf_wait_limit_q;
  reg [23:0] rf_hold_limit_q;
  reg [15:0] rf_qtimeout_q;
  reg [INT_W-1:0] rf_int_en_q;
  reg [INT_W-1:0] rf_int_st_q;
  reg [S*SM_WEIGHT_W-1:0] rf_weight_q;
  reg [S*SM_GROUP_W-1:0] rf_group_q;
  reg [S-1:0] rf_enable_q;
  reg [SM_ELEMS*32-1:0] rf_ucode_q;

  // run state
  reg rf_run_busy_q;
  reg rf_done_q;
  reg rf_aborted_q;
  reg rf_abort_seen_q;
  reg rf_wait_over_q;

  // event edges
  reg rf_stopped_last_q;
  reg rf_full_last_q;
  reg rf_wait_over_last_q;
  reg [C-1:0] rf_qtimed_last_q;

  // ==========================================================================
  // Access decode
  // ==========================================================================
  wire [SM_PADDR_W-1:0] rf_word;
  wire [SM_PADDR_W-1:6] rf_block = reg_addr[SM_PADDR_W-1:6];
  wire [SM_ELEM_W-1:0] rf_entry = reg_addr[5:2];
  wire rf_wr;
  wire [31:0] rf_lane_mask;
  wire [31:0] rf_wr_bits;
  wire rf_wr_ok;
  wire rf_tm_en;
  wire rf_tm_refused;
  wire rf_tm_active;
  wire [31:0] rf_tm_rd_val;

  wire rf_busy = rf_run_busy_q | seq_busy;
  wire rf_fifo_empty = (fc_fifo_level == {SM_FIFO_LVL_W{1'b0}});
  wire rf_fifo_full = (fc_fifo_level == FIFO_FULL_LEVEL);
  wire [1:0] rf_algo = rf_mode_q[SM_MODE_ALGO_LSB+:2];

  // ==========================================================================
  // Slot geometry table
  // ==========================================================================
  wire [S*32-1:0] rf_geom_table;

  sm_rf_geom u_geom (.geom_table(rf_geom_table));

  // ==========================================================================
  // Program store and microcode checks
  // ==========================================================================
  wire [SM_ELEMS*32-1:0] rf_rom_table;
  wire            rf_ucode_ok;

  sm_rf_prog u_prog (
      .algo         (rf_algo),
      .elem_count   (rf_prog_q),
      .ucode        (rf_ucode_q),
      .prog_idx     (prog_idx),
      .prog_elem    (prog_elem),
      .prog_count   (prog_count),
      .prog_fast_row(prog_fast_row),
      .ucode_ok     (rf_ucode_ok),
      .rom_table    (rf_rom_table)
  );

  // ==========================================================================
  // START checks
  // ==========================================================================
  // An encoder-path run must not feed the analyzers and needs the walking
  // background, the only one that drives every check bit both ways.
  wire rf_unit_busy = te_busy | rep_loading | rep_busy;
  wire rf_enc_path = rf_mode_q[SM_MODE_ENC_PATH];
  wire rf_enc_path_ok = ~rf_enc_path | (~rep_bira_en & rf_bgsel_q[SM_BG_WALK]);

  // The pattern rules hold only for a run with RAM slots in it.
  wire rf_ram_ok = (|rf_bgsel_q) & (rf_addr_lo_q <= rf_addr_hi_q) & (rf_algo != SM_ALGO_RSVD) &
                   ((rf_algo != SM_ALGO_UCODE) | rf_ucode_ok) & rf_enc_path_ok;
  wire rf_start_ok = ~rf_busy & ~rf_tm_en & ~rf_unit_busy & (~(|rf_enable_q) | rf_ram_ok) &
                     ((|rf_enable_q) | (|rr_rom_enable));

  wire rf_ctrl_wr = rf_wr & (rf_word == SM_REG_CTRL);
  wire rf_go_start = rf_wr_bits[SM_CMD_START];
  wire rf_go_abort = rf_wr_bits[SM_CMD_ABORT];
  wire rf_go_resume = rf_wr_bits[SM_CMD_RESUME];
  wire rf_go_clear = rf_wr_bits[SM_CMD_FIFO_CLR];
  wire rf_cmd_multi = (rf_go_start & rf_go_abort) | (rf_go_start & rf_go_resume) |
                   (rf_go_abort & rf_go_resume);
  wire rf_cmd_refused = rf_ctrl_wr & (rf_cmd_multi | (rf_go_start & ~rf_start_ok));
  wire rf_cmd_taken = rf_ctrl_wr & ~rf_cmd_refused;
  wire rf_start_fire = rf_cmd_taken & rf_go_start;
  wire rf_abort_take = rf_cmd_taken & rf_go_abort & rf_busy;

  // ==========================================================================
  // Read mux and access type
  // ==========================================================================
  reg rf_hit;
  reg rf_read_only;
  reg rf_locked;
  reg rf_te_locked;
  reg [31:0] rf_rd_val;

  wire rf_pass_now = rf_done_q & ~rf_aborted_q & ~(|fc_slot_fail) & ~(|sch_unsched) & ~(|sch_qtimed) &
                     ~rr_rom_fail;

  always @* begin
    rf_hit       = 1'b1;
    rf_read_only = 1'b0;
    rf_locked    = 1'b0;
    rf_te_locked = 1'b0;
    rf_rd_val    = 32'd0;
    case (rf_word)
      SM_REG_ID: begin
        rf_read_only = 1'b1;
        rf_rd_val    = SM_ID_VALUE;
      end
      SM_REG_CTRL: rf_rd_val = 32'd0;
      SM_REG_MODE: begin
        rf_locked = 1'b1;
        rf_rd_val = {{(32 - MODE_W) {1'b0}}, rf_mode_q};
      end
      SM_REG_PROG: begin
        rf_locked = 1'b1;
        rf_rd_val = {{(32 - PROG_W) {1'b0}}, rf_prog_q};
      end
      SM_REG_BGSEL: begin
        rf_locked = 1'b1;
        rf_rd_val = {{(32 - SM_BG_KINDS) {1'b0}}, rf_bgsel_q};
      end
      SM_REG_LOOPS: begin
        rf_locked = 1'b1;
        rf_rd_val = {16'd0, rf_loops_q};
      end
      SM_REG_ADDR_LO: begin
        rf_locked = 1'b1;
        rf_rd_val = {{(32 - SM_ADDR_W) {1'b0}}, rf_addr_lo_q};
      end
      SM_REG_ADDR_HI: begin
        rf_locked = 1'b1;
        rf_rd_val = {{(32 - SM_ADDR_W) {1'b0}}, rf_addr_hi_q};
      end
      SM_REG_PAUSE: begin
        rf_locked = 1'b1;
        rf_rd_val = {8'd0, rf_pause_q};
      end
      SM_REG_STOP_N: begin
        rf_locked = 1'b1;
        rf_rd_val = {16'd0, rf_stop_n_q};
      end
      SM_REG_BUDGET: begin
        rf_locked    = 1'b1;
        rf_te_locked = 1'b1;
        rf_rd_val    = {{(32 - SM_TOK_W) {1'b0}}, rf_budget_q};
      end
      SM_REG_WAIT_LIMIT: begin
        rf_locked = 1'b1;
        rf_rd_val = {8'd0, rf_wait_limit_q};
      end
      SM_REG_HOLD_LIMIT: begin
        rf_locked    = 1'b1;
        rf_te_locked = 1'b1;
        rf_rd_val    = {8'd0, rf_hold_limit_q};
      end
      SM_REG_QTIMEOUT: begin
        rf_locked = 1'b1;
        rf_rd_val = {16'd0, rf_qtimeout_q};
      end
      SM_REG_TESTMODE: begin
        rf_locked = 1'b1;
        rf_rd_val = rf_tm_rd_val;
      end
      SM_REG_STATUS: begin
        rf_read_only = 1'b1;
        rf_rd_val = {
          23'd0,
          rf_tm_active,
          seq_sess_active,
          sch_tokens_held,
          rf_wait_over_q,
          rf_aborted_q,
          fc_stopped,
          rf_pass_now,
          rf_done_q,
          rf_busy
        };
      end
      SM_REG_SLOT_FAIL: begin
        rf_read_only = 1'b1;
        rf_rd_val    = {{(32 - S) {1'b0}}, fc_slot_fail};
      end
      SM_REG_SLOT_DONE: begin
        rf_read_only = 1'b1;
        rf_rd_val    = {{(32 - S) {1'b0}}, sch_slot_done};
      end
      SM_REG_UNSCHED: begin
        rf_read_only = 1'b1;
        rf_rd_val    = {{(32 - S) {1'b0}}, sch_unsched[S-1:0]};
      end
      SM_REG_QTIMED: begin
        rf_read_only = 1'b1;
        rf_rd_val    = {{(32 - S) {1'b0}}, sch_qtimed[S-1:0]};
      end
      SM_REG_INT_EN: rf_rd_val = {{(32 - INT_W) {1'b0}}, rf_int_en_q};
      SM_REG_INT_STATUS: rf_rd_val = {{(32 - INT_W) {1'b0}}, rf_int_st_q};
      SM_REG_SESS_CYC: begin
        rf_read_only = 1'b1;
        rf_rd_val    = seq_sess_cycles;
      end
      SM_REG_RUN_CYC: begin
        rf_read_only = 1'b1;
        rf_rd_val    = seq_run_cycles;
      end
      SM_REG_WAIT_CYC: begin
        rf_read_only = 1'b1;
        rf_rd_val    = sch_wait_cycles;
      end
      SM_REG_SESS_COUNT: begin
        rf_read_only = 1'b1;
        rf_rd_val    = {16'd0, seq_sess_count};
      end
      SM_REG_FIFO_STAT: begin
        rf_read_only = 1'b1;
        rf_rd_val = {
          {(32 - FIFO_ST_OVERFLOW - 1) {1'b0}},
          fc_fifo_overflow,
          rf_fifo_full,
          rf_fifo_empty,
          {(FIFO_ST_EMPTY - SM_FIFO_LVL_W) {1'b0}},
          fc_fifo_level
        };
      end
      SM_REG_FIFO_DATA0: begin
        rf_read_only = 1'b1;
        rf_rd_val    = rf_fifo_empty ? 32'd0 : {1'b1, fc_fifo_rdata[REC0_W-1:0]};
      end
      SM_REG_FIFO_DATA1: begin
        rf_read_only = 1'b1;
        rf_rd_val = rf_fifo_empty ? 32'd0 : {{(32 - REC1_W) {1'b0}}, fc_fifo_rdata[SM_REC_W-1:32]};
      end
      default: begin
        case (rf_block)
          BLK_FAIL_CNT: begin
            rf_read_only = 1'b1;
            rf_rd_val    = {16'd0, fc_fail_count[rf_entry*16+:16]};
          end
          BLK_GEOM: begin
            rf_read_only = 1'b1;
            rf_rd_val    = rf_geom_table[rf_entry*32+:32];
          end
          BLK_SLOT_CFG: begin
            rf_locked    = 1'b1;
            rf_te_locked = 1'b1;
            rf_rd_val    = {
              {(32 - SLOT_CFG_ENABLE - 1) {1'b0}},
              rf_enable_q[rf_entry],
              rf_group_q[rf_entry*SM_GROUP_W+:SM_GROUP_W],
              rf_weight_q[rf_entry*SM_WEIGHT_W+:SM_WEIGHT_W]
            };
          end
          BLK_UCODE: begin
            rf_locked = 1'b1;
            rf_rd_val = rf_ucode_q[rf_entry*32+:32];
          end
          BLK_ROM: begin
            rf_read_only = 1'b1;
            rf_rd_val    = rf_rom_table[rf_entry*32+:32];
          end
          default: rf_hit = 1'b0;
        endcase
      end
    endcase
  end

  // ==========================================================================
  // Access checks and response
  // ==========================================================================
  // The budget, the hold limit and the slot settings stay locked through an
  // in-field run, whose sessions hold tokens against them.
  wire rf_lock = rf_busy | (rf_te_locked & te_busy);

  sm_reg_target u_target (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_valid (reg_valid),
      .reg_write (reg_write),
      .reg_addr  (reg_addr),
      .reg_wdata (reg_wdata),
      .reg_strb  (reg_strb),
      .reg_ready (reg_ready),
      .reg_rvalid(reg_rvalid),
      .reg_rdata (reg_rdata),
      .reg_err   (reg_err),
      .word      (rf_word),
      .wr        (rf_wr),
      .lane_mask (rf_lane_mask),
      .wr_bits   (rf_wr_bits),
      .hit       (rf_hit),
      .read_only (rf_read_only),
      .locked    (rf_locked),
      .lock      (rf_lock),
      .refused   (rf_cmd_refused | rf_tm_refused),
      .rd_val    (rf_rd_val),
      .wr_ok     (rf_wr_ok)
  );

  sm_rf_testmode u_testmode (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr           (rf_wr & (rf_word == SM_REG_TESTMODE)),
      .wr_ok        (rf_wr_ok & (rf_word == SM_REG_TESTMODE)),
      .lane_mask    (rf_lane_mask),
      .wr_bits      (rf_wr_bits),
      .refused      (rf_tm_refused),
      .rd_val       (rf_tm_rd_val),
      .busy         (rf_busy),
      .sess_active  (seq_sess_active),
      .slot_test    (sch_slot_test),
      .testmode_en  (rf_tm_en),
      .testmode_cand(testmode_slot),
      .active       (rf_tm_active)
  );

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_mode_q       <= {MODE_W{1'b0}};
      rf_prog_q       <= {PROG_W{1'b0}};
      rf_bgsel_q      <= RST_BGSEL;
      rf_loops_q      <= RST_LOOPS;
      rf_addr_lo_q    <= {SM_ADDR_W{1'b0}};
      rf_addr_hi_q    <= RST_ADDR_HI;
      rf_pause_q      <= 24'd0;
      rf_stop_n_q     <= 16'd0;
      rf_budget_q     <= RST_BUDGET;
      rf_wait_limit_q <= RST_WAIT_LIMIT;
      rf_hold_limit_q <= 24'd0;
      rf_qtimeout_q   <= RST_QTIMEOUT;
      rf_int_en_q     <= {INT_W{1'b0}};
    end else if (rf_wr_ok) begin
      case (rf_word)
        SM_REG_MODE: rf_mode_q <= (rf_mode_q & ~rf_lane_mask[MODE_W-1:0]) | rf_wr_bits[MODE_W-1:0];
        SM_REG_PROG: rf_prog_q <= (rf_prog_q & ~rf_lane_mask[PROG_W-1:0]) | rf_wr_bits[PROG_W-1:0];
        SM_REG_BGSEL:
        rf_bgsel_q <= (rf_bgsel_q & ~rf_lane_mask[SM_BG_KINDS-1:0]) | rf_wr_bits[SM_BG_KINDS-1:0];
        SM_REG_LOOPS: rf_loops_q <= (rf_loops_q & ~rf_lane_mask[15:0]) | rf_wr_bits[15:0];
        SM_REG_ADDR_LO:
        rf_addr_lo_q <= (rf_addr_lo_q & ~rf_lane_mask[SM_ADDR_W-1:0]) | rf_wr_bits[SM_ADDR_W-1:0];
        SM_REG_ADDR_HI:
        rf_addr_hi_q <= (rf_addr_hi_q & ~rf_lane_mask[SM_ADDR_W-1:0]) | rf_wr_bits[SM_ADDR_W-1:0];
        SM_REG_PAUSE: rf_pause_q <= (rf_pause_q & ~rf_lane_mask[23:0]) | rf_wr_bits[23:0];
        SM_REG_STOP_N: rf_stop_n_q <= (rf_stop_n_q & ~rf_lane_mask[15:0]) | rf_wr_bits[15:0];
        SM_REG_BUDGET:
        rf_budget_q <= (rf_budget_q & ~rf_lane_mask[SM_TOK_W-1:0]) | rf_wr_bits[SM_TOK_W-1:0];
        SM_REG_WAIT_LIMIT:
        rf_wait_limit_q <= (rf_wait_limit_q & ~rf_lane_mask[23:0]) | rf_wr_bits[23:0];
        SM_REG_HOLD_LIMIT:
        rf_hold_limit_q <= (rf_hold_limit_q & ~rf_lane_mask[23:0]) | rf_wr_bits[23:0];
        SM_REG_QTIMEOUT: rf_qtimeout_q <= (rf_qtimeout_q & ~rf_lane_mask[15:0]) | rf_wr_bits[15:0];
        SM_REG_INT_EN:
        rf_int_en_q <= (rf_int_en_q & ~rf_lane_mask[INT_W-1:0]) | rf_wr_bits[INT_W-1:0];
        default: ;
      endcase
    end
  end

  // per-slot configuration and microcode
  wire [SM_ELEMS-1:0] rf_entry_hot = {{(SM_ELEMS - 1) {1'b0}}, 1'b1} << rf_entry;
  wire [S-1:0] rf_slot_cfg_wr = {S{rf_wr_ok & (rf_block == BLK_SLOT_CFG)}} & rf_entry_hot[S-1:0];
  wire [SM_ELEMS-1:0] rf_ucode_wr = {SM_ELEMS{rf_wr_ok & (rf_block == BLK_UCODE)}} & rf_entry_hot;

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < S; i = i + 1) begin
        rf_weight_q[i*SM_WEIGHT_W+:SM_WEIGHT_W] <= RST_WEIGHT;
        rf_group_q[i*SM_GROUP_W+:SM_GROUP_W]    <= {SM_GROUP_W{1'b0}};
        rf_enable_q[i]                          <= 1'b1;
      end
      rf_ucode_q <= {SM_ELEMS * 32{1'b0}};
    end else begin
      for (i = 0; i < S; i = i + 1) begin
        if (rf_slot_cfg_wr[i]) begin
          rf_weight_q[i*SM_WEIGHT_W+:SM_WEIGHT_W] <=
              (rf_weight_q[i*SM_WEIGHT_W+:SM_WEIGHT_W] & ~rf_lane_mask[SM_WEIGHT_W-1:0]) |
              rf_wr_bits[SM_WEIGHT_W-1:0];
          rf_group_q[i*SM_GROUP_W+:SM_GROUP_W] <=
              (rf_group_q[i*SM_GROUP_W+:SM_GROUP_W] & ~rf_lane_mask[SLOT_CFG_GROUP_LSB+:SM_GROUP_W]) |
              rf_wr_bits[SLOT_CFG_GROUP_LSB+:SM_GROUP_W];
          rf_enable_q[i] <= (rf_enable_q[i] & ~rf_lane_mask[SLOT_CFG_ENABLE]) | rf_wr_bits[SLOT_CFG_ENABLE];
        end
      end
      for (i = 0; i < SM_ELEMS; i = i + 1) begin
        if (rf_ucode_wr[i])
          rf_ucode_q[i*32+:32] <= (rf_ucode_q[i*32+:32] & ~rf_lane_mask) | rf_wr_bits;
      end
    end
  end

  // ==========================================================================
  // Commands
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_start    <= 1'b0;
      cmd_abort    <= 1'b0;
      cmd_resume   <= 1'b0;
      cmd_fifo_clr <= 1'b0;
    end else begin
      cmd_start    <= rf_start_fire;
      cmd_abort    <= rf_abort_take;
      cmd_resume   <= rf_cmd_taken & rf_go_resume & fc_stopped;
      cmd_fifo_clr <= rf_cmd_taken & rf_go_clear;
    end
  end

  // The pop is issued in the cycle the read is taken, so an access in the
  // next cycle already sees the following record.
  assign fifo_pop = reg_valid & ~reg_write & (rf_word == SM_REG_FIFO_DATA1) & ~rf_fifo_empty;

  // ==========================================================================
  // Run status and interrupts
  // ==========================================================================
  wire rf_wait_over_rise = sch_wait_over & ~rf_wait_over_last_q;
  wire [INT_W-1:0] rf_int_set;
  wire [INT_W-1:0] rf_int_clear = (rf_wr_ok & (rf_word == SM_REG_INT_STATUS)) ? rf_wr_bits[INT_W-1:0] : {INT_W{1'b0}};

  assign rf_int_set[SM_INT_DONE]      = seq_run_end;
  assign rf_int_set[SM_INT_STOP]      = fc_stopped & ~rf_stopped_last_q;
  assign rf_int_set[SM_INT_FIFO]      = rf_fifo_full & ~rf_full_last_q;
  assign rf_int_set[SM_INT_QTIMEOUT]  = |(sch_qtimed & ~rf_qtimed_last_q);
  assign rf_int_set[SM_INT_WAIT_OVER] = rf_wait_over_rise;
  assign rf_int_set[SM_INT_REPAIR]    = rep_event;
  assign rf_int_set[SM_INT_TE_DONE]   = te_done_event;
  assign rf_int_set[SM_INT_TE_FAIL]   = te_fail_event;
  assign rf_int_set[SM_INT_ECC]       = ecc_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_run_busy_q       <= 1'b0;
      rf_done_q           <= 1'b0;
      rf_aborted_q        <= 1'b0;
      rf_abort_seen_q     <= 1'b0;
      rf_wait_over_q      <= 1'b0;
      rf_stopped_last_q   <= 1'b0;
      rf_full_last_q      <= 1'b0;
      rf_wait_over_last_q <= 1'b0;
      rf_qtimed_last_q    <= {C{1'b0}};
      rf_int_st_q         <= {INT_W{1'b0}};
    end else begin
      if (rf_start_fire) begin
        rf_run_busy_q   <= 1'b1;
        rf_done_q       <= 1'b0;
        rf_aborted_q    <= 1'b0;
        rf_abort_seen_q <= 1'b0;
        rf_wait_over_q  <= 1'b0;
      end else begin
        // An ABORT taken while BUSY ends the run as aborted even when it
        // meets the last cycles, where the sequencer has already settled
        // on a normal end.
        if (seq_run_end) begin
          rf_run_busy_q <= 1'b0;
          rf_done_q     <= 1'b1;
          rf_aborted_q  <= seq_aborted | rf_abort_seen_q | rf_abort_take;
        end
        if (rf_abort_take) rf_abort_seen_q <= 1'b1;
        if (rf_wait_over_rise) rf_wait_over_q <= 1'b1;
      end
      rf_stopped_last_q   <= fc_stopped;
      rf_full_last_q      <= rf_fifo_full;
      rf_wait_over_last_q <= sch_wait_over;
      rf_qtimed_last_q    <= sch_qtimed;
      rf_int_st_q         <= (rf_int_st_q & ~rf_int_clear) | rf_int_set;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign parallel      = rf_mode_q[SM_MODE_PARALLEL];
  assign log_en        = rf_mode_q[SM_MODE_LOG_EN];
  assign port_mode     = rf_mode_q[SM_MODE_PORT_LSB+:2];
  assign enc_path      = rf_enc_path;
  assign bg_sel        = rf_bgsel_q;
  assign loops         = rf_loops_q;
  assign addr_lo       = rf_addr_lo_q;
  assign addr_hi       = rf_addr_hi_q;
  assign pause_len     = rf_pause_q;
  assign stop_n        = rf_stop_n_q;
  assign budget        = rf_budget_q;
  assign wait_limit    = rf_wait_limit_q;
  assign hold_limit    = rf_hold_limit_q;
  assign qtimeout      = rf_qtimeout_q;
  assign testmode_en   = rf_tm_en;
  assign slot_weight   = rf_weight_q;
  assign slot_group    = rf_group_q;
  assign slot_enable   = rf_enable_q;

  assign irq           = |(rf_int_st_q & rf_int_en_q);
  assign run_done      = rf_done_q;
  assign run_pass      = rf_pass_now;
  assign run_busy      = rf_busy;

endmodule
