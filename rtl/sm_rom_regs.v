// ============================================================================
// sm_rom_regs.v : ROM slot registers and signature verdicts
// ============================================================================
module sm_rom_regs (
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
    busy,
    te_busy,
    start,
    te_start,
    unsched,
    qtimed,
    te_qtimed,
    seq_sig_cmp,
    te_sig_cmp,
    sig_done,
    sig_fail,
    sig_result,
    rom_enable,
    rom_weight,
    rom_group,
    rom_exp,
    rom_te_slots,
    rom_fail,
    te_alarm
);

  `include "sm_defs.vh"
  `include "sm_config.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  localparam R = SM_ROM_LANES;
  localparam N = SM_ROM_MAX;

  // verilog_format: off (port table)
  input  wire                    clk;
  input  wire                    rst_n;

  // register target
  input  wire                    reg_valid;
  input  wire                    reg_write;
  input  wire [SM_PADDR_W-1:0]   reg_addr;
  input  wire [31:0]             reg_wdata;
  input  wire [3:0]              reg_strb;
  output wire                    reg_ready;
  output wire                    reg_rvalid;
  output wire [31:0]             reg_rdata;
  output wire                    reg_err;

  // run state and accepted starts
  input  wire                    busy;
  input  wire                    te_busy;
  input  wire                    start;
  input  wire                    te_start;

  // scheduler and in-field engine, one bit per ROM
  input  wire [R-1:0]            unsched;
  input  wire [R-1:0]            qtimed;
  input  wire [R-1:0]            te_qtimed;

  // signature compares
  input  wire [R-1:0]            seq_sig_cmp;
  input  wire [R-1:0]            te_sig_cmp;
  input  wire [R-1:0]            sig_done;
  input  wire [R-1:0]            sig_fail;
  input  wire [R*SM_SIG_W-1:0]   sig_result;

  // settings and verdicts
  output wire [R-1:0]            rom_enable;
  output wire [R*SM_WEIGHT_W-1:0] rom_weight;
  output wire [R*SM_GROUP_W-1:0] rom_group;
  output wire [R*SM_SIG_W-1:0]   rom_exp;
  output wire [R-1:0]            rom_te_slots;
  output wire                    rom_fail;
  output wire                    te_alarm;
  // verilog_format: on

  // ==========================================================================
  // Field layout and reset values
  // ==========================================================================
  localparam CFG_GROUP_LSB = 4;
  localparam CFG_ENABLE = 8;
  localparam CFG_W = CFG_ENABLE + 1;

  localparam [SM_WEIGHT_W-1:0] RST_WEIGHT = 4'd1;

  localparam [SM_PADDR_W-1:4] BLK_GEOM = SM_REG_ROM_GEOM[SM_PADDR_W-1:4];
  localparam [SM_PADDR_W-1:4] BLK_CFG = SM_REG_ROM_CFG[SM_PADDR_W-1:4];
  localparam [SM_PADDR_W-1:4] BLK_EXP = SM_REG_ROM_EXP[SM_PADDR_W-1:4];
  localparam [SM_PADDR_W-1:4] BLK_SIG = SM_REG_ROM_SIG[SM_PADDR_W-1:4];
  localparam [SM_PADDR_W-1:4] BLK_TE_SIG = SM_REG_ROM_TE_SIG[SM_PADDR_W-1:4];

  // ==========================================================================
  // Access decode
  // ==========================================================================
  wire [SM_PADDR_W-1:0] rr_word;
  wire [SM_PADDR_W-1:4] rr_block = rr_word[SM_PADDR_W-1:4];
  wire [SM_ROM_W-1:0]   rr_entry = rr_word[3:2];
  wire [31:0]           rr_lane_mask;
  wire [31:0]           rr_wr_bits;
  wire                  rr_wr_ok;

  // writes are taken through wr_ok alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  rr_wr;
  /* verilator lint_on UNUSEDSIGNAL */

  // every ROM position, absent ones at zero
  wire [N-1:0]          rr_present;
  wire [N-1:0]          rr_done_all;
  wire [N-1:0]          rr_fail_all;
  wire [N-1:0]          rr_unsched_all;
  wire [N-1:0]          rr_qtimed_all;
  wire [N-1:0]          rr_te_slots_all;
  wire [N-1:0]          rr_te_fail_all;
  wire [N-1:0]          rr_te_qtimed_all;
  wire [N*32-1:0]       rr_geom_all;
  wire [N*32-1:0]       rr_cfg_all;
  wire [N*32-1:0]       rr_exp_all;
  wire [N*32-1:0]       rr_sig_all;
  wire [N*32-1:0]       rr_te_sig_all;

  reg                   rr_hit;
  reg                   rr_read_only;
  reg                   rr_locked;
  reg  [31:0]           rr_rd_val;

  // Settings of an absent ROM are refused like read-only registers.
  always @* begin
    rr_hit       = 1'b1;
    rr_read_only = 1'b0;
    rr_locked    = 1'b0;
    rr_rd_val    = 32'd0;
    case (rr_word)
      SM_REG_ROM_DONE: begin
        rr_read_only = 1'b1;
        rr_rd_val    = {{(32 - N) {1'b0}}, rr_done_all};
      end
      SM_REG_ROM_FAIL: begin
        rr_read_only = 1'b1;
        rr_rd_val    = {{(32 - N) {1'b0}}, rr_fail_all};
      end
      SM_REG_ROM_UNSCHED: begin
        rr_read_only = 1'b1;
        rr_rd_val    = {{(32 - N) {1'b0}}, rr_unsched_all};
      end
      SM_REG_ROM_QTIMED: begin
        rr_read_only = 1'b1;
        rr_rd_val    = {{(32 - N) {1'b0}}, rr_qtimed_all};
      end
      SM_REG_ROM_TE_SLOTS: begin
        rr_locked = te_busy;
        rr_rd_val = {{(32 - N) {1'b0}}, rr_te_slots_all};
      end
      SM_REG_ROM_TE_FAIL: begin
        rr_read_only = 1'b1;
        rr_rd_val    = {{(32 - N) {1'b0}}, rr_te_fail_all};
      end
      SM_REG_ROM_TE_QTIMED: begin
        rr_read_only = 1'b1;
        rr_rd_val    = {{(32 - N) {1'b0}}, rr_te_qtimed_all};
      end
      default: begin
        case (rr_block)
          BLK_GEOM: begin
            rr_read_only = 1'b1;
            rr_rd_val    = rr_geom_all[rr_entry*32+:32];
          end
          BLK_CFG: begin
            rr_read_only = ~rr_present[rr_entry];
            rr_locked    = busy | te_busy;
            rr_rd_val    = rr_cfg_all[rr_entry*32+:32];
          end
          BLK_EXP: begin
            rr_read_only = ~rr_present[rr_entry];
            rr_locked    = busy | te_busy;
            rr_rd_val    = rr_exp_all[rr_entry*32+:32];
          end
          BLK_SIG: begin
            rr_read_only = 1'b1;
            rr_rd_val    = rr_sig_all[rr_entry*32+:32];
          end
          BLK_TE_SIG: begin
            rr_read_only = 1'b1;
            rr_rd_val    = rr_te_sig_all[rr_entry*32+:32];
          end
          default: rr_hit = 1'b0;
        endcase
      end
    endcase
  end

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
      .word      (rr_word),
      .wr        (rr_wr),
      .lane_mask (rr_lane_mask),
      .wr_bits   (rr_wr_bits),
      .hit       (rr_hit),
      .read_only (rr_read_only),
      .locked    (rr_locked),
      .lock      (1'b1),
      .refused   (1'b0),
      .rd_val    (rr_rd_val),
      .wr_ok     (rr_wr_ok)
  );

  wire rr_te_slots_wr = rr_wr_ok & (rr_word == SM_REG_ROM_TE_SLOTS);
  wire rr_cfg_wr = rr_wr_ok & (rr_block == BLK_CFG);
  wire rr_exp_wr = rr_wr_ok & (rr_block == BLK_EXP);

  // ==========================================================================
  // Registers of each ROM
  // ==========================================================================
  // A compare is noted in the cycle of sig_cmp, so that the collar's answer
  // in the next cycle goes to the key-on or to the in-field verdict.
  genvar r;
  generate
    for (r = 0; r < N; r = r + 1) begin : g_rom
      if (r < SM_ROMS) begin : g_built
        localparam integer WORDS = sm_cfg_rom_words(r);
        localparam integer WIDTH = sm_cfg_rom_width(r);
        localparam integer RD_LAT = sm_cfg_rom_rd_lat(r);
        localparam [SM_ROM_W-1:0] INDEX = r;
        localparam [31:0] GEOM = (RD_LAT << SM_GEOM_LAT_LSB) | (WIDTH << SM_GEOM_WIDTH_LSB) |
            (WORDS << SM_GEOM_WORDS_LSB);

        reg  [SM_WEIGHT_W-1:0] rr_weight_q;
        reg  [SM_GROUP_W-1:0]  rr_group_q;
        reg                    rr_enable_q;
        reg  [SM_SIG_W-1:0]    rr_exp_q;
        reg                    rr_te_slot_q;
        reg                    rr_key_cmp_q;
        reg                    rr_te_cmp_q;
        reg                    rr_done_q;
        reg                    rr_fail_q;
        reg  [SM_SIG_W-1:0]    rr_sig_q;
        reg                    rr_te_fail_q;
        reg                    rr_te_qtimed_q;
        reg  [SM_SIG_W-1:0]    rr_te_sig_q;

        wire                   rr_this = (rr_entry == INDEX);
        wire [SM_SIG_W-1:0]    rr_result = sig_result[r*SM_SIG_W+:SM_SIG_W];
        wire                   rr_key_done = sig_done[r] & rr_key_cmp_q;
        wire                   rr_te_done = sig_done[r] & rr_te_cmp_q;

        // settings
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rr_weight_q  <= RST_WEIGHT;
            rr_group_q   <= {SM_GROUP_W{1'b0}};
            rr_enable_q  <= 1'b0;
            rr_exp_q     <= {SM_SIG_W{1'b0}};
            rr_te_slot_q <= 1'b0;
          end else begin
            if (rr_cfg_wr & rr_this) begin
              rr_weight_q <= (rr_weight_q & ~rr_lane_mask[SM_WEIGHT_W-1:0]) |
                  rr_wr_bits[SM_WEIGHT_W-1:0];
              rr_group_q <= (rr_group_q & ~rr_lane_mask[CFG_GROUP_LSB+:SM_GROUP_W]) |
                  rr_wr_bits[CFG_GROUP_LSB+:SM_GROUP_W];
              rr_enable_q <= (rr_enable_q & ~rr_lane_mask[CFG_ENABLE]) | rr_wr_bits[CFG_ENABLE];
            end
            if (rr_exp_wr & rr_this) rr_exp_q <= (rr_exp_q & ~rr_lane_mask) | rr_wr_bits;
            if (rr_te_slots_wr) rr_te_slot_q <= (rr_te_slot_q & ~rr_lane_mask[r]) | rr_wr_bits[r];
          end
        end

        // verdicts, an event winning over the clear of its start
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rr_key_cmp_q   <= 1'b0;
            rr_te_cmp_q    <= 1'b0;
            rr_done_q      <= 1'b0;
            rr_fail_q      <= 1'b0;
            rr_sig_q       <= {SM_SIG_W{1'b0}};
            rr_te_fail_q   <= 1'b0;
            rr_te_qtimed_q <= 1'b0;
            rr_te_sig_q    <= {SM_SIG_W{1'b0}};
          end else begin
            rr_key_cmp_q <= seq_sig_cmp[r];
            rr_te_cmp_q  <= te_sig_cmp[r];

            if (start) begin
              rr_done_q <= 1'b0;
              rr_fail_q <= 1'b0;
              rr_sig_q  <= {SM_SIG_W{1'b0}};
            end
            if (rr_key_done) begin
              rr_done_q <= 1'b1;
              if (sig_fail[r]) rr_fail_q <= 1'b1;
              if (!rr_fail_q) rr_sig_q <= rr_result;
            end

            if (te_start) begin
              rr_te_fail_q   <= 1'b0;
              rr_te_qtimed_q <= 1'b0;
              rr_te_sig_q    <= {SM_SIG_W{1'b0}};
            end
            if (rr_te_done) begin
              if (sig_fail[r]) rr_te_fail_q <= 1'b1;
              rr_te_sig_q <= rr_result;
            end
            if (te_qtimed[r]) rr_te_qtimed_q <= 1'b1;
          end
        end

        assign rr_present[r]       = 1'b1;
        assign rr_done_all[r]      = rr_done_q;
        assign rr_fail_all[r]      = rr_fail_q;
        assign rr_unsched_all[r]   = unsched[r];
        assign rr_qtimed_all[r]    = qtimed[r];
        assign rr_te_slots_all[r]  = rr_te_slot_q;
        assign rr_te_fail_all[r]   = rr_te_fail_q;
        assign rr_te_qtimed_all[r] = rr_te_qtimed_q;
        assign rr_geom_all[r*32+:32] = GEOM;
        assign rr_cfg_all[r*32+:32] = {
          {(32 - CFG_W) {1'b0}}, rr_enable_q, rr_group_q, rr_weight_q
        };
        assign rr_exp_all[r*32+:32] = rr_exp_q;
        assign rr_sig_all[r*32+:32] = rr_sig_q;
        assign rr_te_sig_all[r*32+:32] = rr_te_sig_q;

        assign rom_enable[r] = rr_enable_q;
        assign rom_weight[r*SM_WEIGHT_W+:SM_WEIGHT_W] = rr_weight_q;
        assign rom_group[r*SM_GROUP_W+:SM_GROUP_W] = rr_group_q;
        assign rom_exp[r*SM_SIG_W+:SM_SIG_W] = rr_exp_q;
        assign rom_te_slots[r] = rr_te_slot_q;
      end else begin : g_absent
        assign rr_present[r]       = 1'b0;
        assign rr_done_all[r]      = 1'b0;
        assign rr_fail_all[r]      = 1'b0;
        assign rr_unsched_all[r]   = 1'b0;
        assign rr_qtimed_all[r]    = 1'b0;
        assign rr_te_slots_all[r]  = 1'b0;
        assign rr_te_fail_all[r]   = 1'b0;
        assign rr_te_qtimed_all[r] = 1'b0;
        assign rr_geom_all[r*32+:32] = 32'd0;
        assign rr_cfg_all[r*32+:32] = 32'd0;
        assign rr_exp_all[r*32+:32] = 32'd0;
        assign rr_sig_all[r*32+:32] = 32'd0;
        assign rr_te_sig_all[r*32+:32] = 32'd0;

        // the tied-off lane of a table without a ROM row
        if (r < R) begin : g_lane
          assign rom_enable[r] = 1'b0;
          assign rom_weight[r*SM_WEIGHT_W+:SM_WEIGHT_W] = {SM_WEIGHT_W{1'b0}};
          assign rom_group[r*SM_GROUP_W+:SM_GROUP_W] = {SM_GROUP_W{1'b0}};
          assign rom_exp[r*SM_SIG_W+:SM_SIG_W] = {SM_SIG_W{1'b0}};
          assign rom_te_slots[r] = 1'b0;

          /* verilator lint_off UNUSEDSIGNAL */
          wire rr_lane_unused = ^{unsched[r], qtimed[r], te_qtimed[r], seq_sig_cmp[r],
              te_sig_cmp[r], sig_done[r], sig_fail[r], sig_result[r*SM_SIG_W+:SM_SIG_W], start,
              te_start, rr_lane_mask, rr_wr_bits, rr_te_slots_wr, rr_cfg_wr, rr_exp_wr};
          /* verilator lint_on UNUSEDSIGNAL */
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign rom_fail = |rr_fail_all;
  assign te_alarm = |rr_te_fail_all;

endmodule
