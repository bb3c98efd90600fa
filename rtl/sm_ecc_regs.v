// ============================================================================
// sm_ecc_regs.v : ECC sticky bits and code geometry
// ============================================================================
module sm_ecc_regs (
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
    start,
    corr_a,
    corr_b,
    uncorr_a,
    uncorr_b,
    partial,
    enc_fail,
    ecc_event
);

  `include "sm_defs.vh"
  `include "sm_config.vh"
  `include "sm_ecc.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  localparam S = SM_SLOTS;
  localparam N = 1 << SM_SLOT_W;

  // verilog_format: off (port table)
  input  wire                  clk;
  input  wire                  rst_n;

  // register target
  input  wire                  reg_valid;
  input  wire                  reg_write;
  input  wire [SM_PADDR_W-1:0] reg_addr;
  input  wire [31:0]           reg_wdata;
  input  wire [3:0]            reg_strb;
  output wire                  reg_ready;
  output wire                  reg_rvalid;
  output wire [31:0]           reg_rdata;
  output wire                  reg_err;

  // accepted START
  input  wire                  start;

  // collar events, one bit per slot
  input  wire [S-1:0]          corr_a;
  input  wire [S-1:0]          corr_b;
  input  wire [S-1:0]          uncorr_a;
  input  wire [S-1:0]          uncorr_b;
  input  wire [S-1:0]          partial;
  input  wire [S-1:0]          enc_fail;

  // INT_STATUS.ECC source
  output wire                  ecc_event;
  // verilog_format: on

  // ==========================================================================
  // Code geometry
  // ==========================================================================
  localparam [N-1:0] ECC_SLOTS = sm_cfg_slot_set(SM_SET_ECC);

  wire [S-1:0]            ecc_mask = ECC_SLOTS[S-1:0];
  wire [N*32-1:0]         ecc_geom_table;

  genvar n;
  generate
    for (n = 0; n < N; n = n + 1) begin : g_geom
      if (n < S) begin : g_slot
        localparam integer FLAG = sm_cfg_ecc(n);
        localparam integer CHECK = sm_cfg_check_bits(n);
        localparam integer DATA = sm_cfg_data_bits(n);
        localparam [31:0] WORD = (FLAG << SM_EGEOM_ECC) | (CHECK << SM_EGEOM_C_LSB) |
            (DATA << SM_EGEOM_K_LSB);

        assign ecc_geom_table[n*32+:32] = WORD;
      end else begin : g_absent
        assign ecc_geom_table[n*32+:32] = 32'd0;
      end
    end
  endgenerate

  // ==========================================================================
  // Event stage
  // ==========================================================================
  // The collar flags come straight from the decoders of the read path, so
  // they are registered before they reach the sticky bits and the interrupt.
  reg [S-1:0] ecc_corr_ev_q;
  reg [S-1:0] ecc_uncorr_ev_q;
  reg [S-1:0] ecc_partial_ev_q;
  reg [S-1:0] ecc_enc_fail_ev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corr_ev_q     <= {S{1'b0}};
      ecc_uncorr_ev_q   <= {S{1'b0}};
      ecc_partial_ev_q  <= {S{1'b0}};
      ecc_enc_fail_ev_q <= {S{1'b0}};
    end else begin
      ecc_corr_ev_q     <= (corr_a | corr_b) & ecc_mask;
      ecc_uncorr_ev_q   <= (uncorr_a | uncorr_b) & ecc_mask;
      ecc_partial_ev_q  <= partial & ecc_mask;
      ecc_enc_fail_ev_q <= enc_fail & ecc_mask;
    end
  end

  assign ecc_event = |(ecc_corr_ev_q | ecc_uncorr_ev_q | ecc_partial_ev_q);

  // ==========================================================================
  // Access decode
  // ==========================================================================
  localparam [SM_PADDR_W-1:6] BLK_GEOM = SM_REG_ECC_GEOM[SM_PADDR_W-1:6];

  reg  [S-1:0]            ecc_corr_q;
  reg  [S-1:0]            ecc_uncorr_q;
  reg  [S-1:0]            ecc_partial_q;
  reg  [S-1:0]            ecc_enc_fail_q;

  wire [SM_PADDR_W-1:0]   ecc_word;
  wire                    ecc_wr_ok;
  wire [SM_PADDR_W-1:6]   ecc_block = reg_addr[SM_PADDR_W-1:6];
  wire [SM_SLOT_W-1:0]    ecc_entry = reg_addr[5:2];

  // W1C takes the masked write bits of the slot lanes alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    ecc_wr;
  wire [31:0]             ecc_lane_mask;
  wire [31:0]             ecc_wr_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                     ecc_hit;
  reg                     ecc_read_only;
  reg  [31:0]             ecc_rd_val;

  always @* begin
    ecc_hit       = 1'b1;
    ecc_read_only = 1'b0;
    ecc_rd_val    = 32'd0;
    case (ecc_word)
      SM_REG_ECC_CORR:     ecc_rd_val = {{(32 - S) {1'b0}}, ecc_corr_q};
      SM_REG_ECC_UNCORR:   ecc_rd_val = {{(32 - S) {1'b0}}, ecc_uncorr_q};
      SM_REG_ECC_PARTIAL:  ecc_rd_val = {{(32 - S) {1'b0}}, ecc_partial_q};
      SM_REG_ECC_ENC_FAIL: ecc_rd_val = {{(32 - S) {1'b0}}, ecc_enc_fail_q};
      default: begin
        if (ecc_block == BLK_GEOM) begin
          ecc_read_only = 1'b1;
          ecc_rd_val    = ecc_geom_table[ecc_entry*32+:32];
        end else begin
          ecc_hit = 1'b0;
        end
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
      .word      (ecc_word),
      .wr        (ecc_wr),
      .lane_mask (ecc_lane_mask),
      .wr_bits   (ecc_wr_bits),
      .hit       (ecc_hit),
      .read_only (ecc_read_only),
      .locked    (1'b0),
      .lock      (1'b0),
      .refused   (1'b0),
      .rd_val    (ecc_rd_val),
      .wr_ok     (ecc_wr_ok)
  );

  // ==========================================================================
  // Sticky bits
  // ==========================================================================
  // An event in the cycle of the write that clears its bit leaves it set.
  wire [S-1:0] ecc_clr_corr = (ecc_wr_ok & (ecc_word == SM_REG_ECC_CORR)) ? ecc_wr_bits[S-1:0] :
      {S{1'b0}};
  wire [S-1:0] ecc_clr_uncorr = (ecc_wr_ok & (ecc_word == SM_REG_ECC_UNCORR)) ?
      ecc_wr_bits[S-1:0] : {S{1'b0}};
  wire [S-1:0] ecc_clr_partial = (ecc_wr_ok & (ecc_word == SM_REG_ECC_PARTIAL)) ?
      ecc_wr_bits[S-1:0] : {S{1'b0}};
  wire [S-1:0] ecc_clr_enc_fail = (ecc_wr_ok & (ecc_word == SM_REG_ECC_ENC_FAIL)) ?
      ecc_wr_bits[S-1:0] : {S{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corr_q     <= {S{1'b0}};
      ecc_uncorr_q   <= {S{1'b0}};
      ecc_partial_q  <= {S{1'b0}};
      ecc_enc_fail_q <= {S{1'b0}};
    end else begin
      ecc_corr_q    <= (ecc_corr_q & ~ecc_clr_corr) | ecc_corr_ev_q;
      ecc_uncorr_q  <= (ecc_uncorr_q & ~ecc_clr_uncorr) | ecc_uncorr_ev_q;
      ecc_partial_q <= (ecc_partial_q & ~ecc_clr_partial) | ecc_partial_ev_q;
      if (start) ecc_enc_fail_q <= ecc_enc_fail_ev_q;
      else ecc_enc_fail_q <= (ecc_enc_fail_q & ~ecc_clr_enc_fail) | ecc_enc_fail_ev_q;
    end
  end

endmodule
