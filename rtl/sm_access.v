// ============================================================================
// sm_access.v : register access manager and backdoor port
// ============================================================================
module sm_access (
    clk,
    rst_n,
    apb_valid,
    apb_write,
    apb_addr,
    apb_wdata,
    apb_strb,
    apb_prot,
    apb_rsp_valid,
    apb_rsp_rdata,
    apb_rsp_err,
    tap_valid,
    tap_write,
    tap_addr,
    tap_wdata,
    tap_rsp_valid,
    tap_rsp_rdata,
    tap_rsp_err,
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
    slot_test,
    sess_active,
    te_busy,
    dir_req,
    dir_op,
    dir_port,
    dir_addr,
    dir_wdata,
    dir_be,
    dir_ready,
    dir_rvalid,
    dir_rdata,
    dir_corr,
    dir_uncorr
);

  `include "sm_defs.vh"
  `include "sm_config.vh"
  `include "sm_ecc.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  localparam S = SM_SLOTS;
  localparam R = SM_ROMS;
  localparam C = SM_CANDS;

  input wire clk;
  input wire rst_n;

  // APB master side
  input wire apb_valid;
  input wire apb_write;
  input wire [SM_PADDR_W-1:0] apb_addr;
  input wire [31:0] apb_wdata;
  input wire [3:0] apb_strb;
  // only the privileged bit of PPROT is checked
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] apb_prot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire apb_rsp_valid;
  output wire [31:0] apb_rsp_rdata;
  output wire apb_rsp_err;

  // TAP master side
  input wire tap_valid;
  input wire tap_write;
  input wire [SM_PADDR_W-1:0] tap_addr;
  input wire [31:0] tap_wdata;
  output wire tap_rsp_valid;
  output wire [31:0] tap_rsp_rdata;
  output wire tap_rsp_err;

  // register file
  output wire reg_valid;
  output wire reg_write;
  output wire [SM_PADDR_W-1:0] reg_addr;
  output wire [31:0] reg_wdata;
  output wire [3:0] reg_strb;
  input wire reg_ready;
  input wire reg_rvalid;
  input wire [31:0] reg_rdata;
  input wire reg_err;

  // run state
  input wire busy;
  input wire [C-1:0] slot_test;
  input wire sess_active;
  input wire te_busy;

  // collar direct-access port, RAM slots then ROM slots
  output wire [C-1:0] dir_req;
  output wire [SM_DOP_W-1:0] dir_op;
  output wire dir_port;
  output wire [SM_ADDR_W-1:0] dir_addr;
  output wire [SM_DATA_W-1:0] dir_wdata;
  output wire [SM_BE_W-1:0] dir_be;
  input wire [C-1:0] dir_ready;
  input wire [C-1:0] dir_rvalid;
  input wire [C*SM_DATA_W-1:0] dir_rdata;
  input wire [S-1:0] dir_corr;
  input wire [S-1:0] dir_uncorr;

  // ==========================================================================
  // Local definitions
  // ==========================================================================
  localparam [1:0] BD_IDLE = 2'd0;
  localparam [1:0] BD_CHECK = 2'd1;
  localparam [1:0] BD_REQ = 2'd2;
  localparam [1:0] BD_WAIT = 2'd3;

  localparam BD_CMD_GO = SM_BD_GO;
  localparam BD_CMD_WRITE = SM_BD_WRITE;
  localparam BD_CMD_BE_LO = SM_BD_BE_LSB;
  localparam BD_SLOT_LSB = 16;
  localparam DATA2_W = SM_DATA_W - 64;
  localparam SLOT_N = 1 << SM_SLOT_W;
  localparam CAND_N = 1 << SM_CAND_W;
  localparam BD_ROM_BIT = SM_BD_ADDR_ROM;
  localparam [0:0] HAS_ROM = (R > 0) ? 1'b1 : 1'b0;

  localparam [SM_CAND_W-1:0] RAM_END = S;
  localparam [SM_ROM_MAX-1:0] ROM_BUILT = (1 << R) - 1;
  localparam [SM_CAND_W-1:0] NO_CAND = CAND_N - 1;

  reg [1:0] acc_bd_state_q;
  reg acc_bd_tap_q;
  reg acc_bd_we_q;
  reg acc_bd_decode_q;
  reg acc_bd_port_q;
  reg acc_bd_corr_q;
  reg acc_bd_uncorr_q;
  reg acc_bd_decoded_q;
  reg [SM_BE_W-1:0] acc_bd_be_q;
  reg [SM_ADDR_W-1:0] acc_bd_addr_q;
  reg [SM_SLOT_W-1:0] acc_bd_slot_q;
  reg acc_bd_rom_q;
  reg [31:0] acc_bd_data0_q;
  reg [31:0] acc_bd_data1_q;
  reg [DATA2_W-1:0] acc_bd_data2_q;

  reg acc_tap_pend_q;
  reg acc_apb_pend_q;

  reg acc_rsp_valid_q;
  reg acc_rsp_tap_q;
  reg acc_reg_tap_q;
  reg [31:0] acc_rsp_rdata_q;
  reg acc_rsp_err_q;

  // ==========================================================================
  // Arbitration, TAP first
  // ==========================================================================
  wire acc_bd_idle = (acc_bd_state_q == BD_IDLE);
  wire acc_tap_cand = tap_valid & ~acc_tap_pend_q & acc_bd_idle;
  wire acc_apb_cand = apb_valid & ~acc_apb_pend_q & acc_bd_idle;
  wire acc_pick_tap = acc_tap_cand;

  wire acc_sel_cand = acc_tap_cand | acc_apb_cand;
  wire acc_sel_write = acc_pick_tap ? tap_write : apb_write;
  wire [SM_PADDR_W-1:0] acc_sel_addr = acc_pick_tap ? tap_addr : apb_addr;
  wire [31:0] acc_sel_wdata = acc_pick_tap ? tap_wdata : apb_wdata;
  wire [3:0] acc_sel_strb = acc_pick_tap ? 4'hF : apb_strb;
  wire acc_sel_priv = acc_pick_tap | apb_prot[0];

  // ==========================================================================
  // Request decode
  // ==========================================================================
  wire [SM_PADDR_W-1:0] acc_sel_word = {acc_sel_addr[SM_PADDR_W-1:2], 2'b00};
  wire acc_hit_bd_addr = (acc_sel_word == SM_REG_BD_ADDR);
  wire acc_hit_bd_cmd = (acc_sel_word == SM_REG_BD_CMD);
  wire acc_hit_bd_data0 = (acc_sel_word == SM_REG_BD_DATA0);
  wire acc_hit_bd_data1 = (acc_sel_word == SM_REG_BD_DATA1);
  wire acc_hit_bd_data2 = (acc_sel_word == SM_REG_BD_DATA2);
  wire acc_hit_bd_flags = (acc_sel_word == SM_REG_BD_FLAGS);
  wire acc_hit_bd = acc_hit_bd_addr | acc_hit_bd_cmd | acc_hit_bd_data0 | acc_hit_bd_data1 |
      acc_hit_bd_data2 | acc_hit_bd_flags;

  // BD_FLAGS is read-only, and a write without byte lanes completes without
  // error as it does in the register targets.
  wire acc_unpriv_write = acc_sel_write & ~acc_sel_priv;
  wire acc_ro_write = acc_sel_write & acc_hit_bd_flags & (|acc_sel_strb);
  wire acc_local_err = acc_unpriv_write | acc_ro_write;
  wire acc_local_req = acc_hit_bd | acc_unpriv_write;
  wire acc_take = acc_sel_cand & (acc_local_req | reg_ready);
  wire acc_tap_take = acc_take & acc_pick_tap;
  wire acc_apb_take = acc_take & ~acc_pick_tap;

  wire [31:0] acc_lane_mask = {{8{acc_sel_strb[3]}}, {8{acc_sel_strb[2]}}, {8{acc_sel_strb[1]}}, {8{acc_sel_strb[0]}}};
  wire [31:0] acc_wr_bits = acc_sel_wdata & acc_lane_mask;
  wire acc_local_write = acc_take & ~acc_local_err & acc_sel_write;
  wire acc_bd_go = acc_local_write & acc_hit_bd_cmd & acc_wr_bits[BD_CMD_GO];

  // ==========================================================================
  // Register file request
  // ==========================================================================
  assign reg_valid = acc_sel_cand & ~acc_local_req;
  assign reg_write = acc_sel_write;
  assign reg_addr  = acc_sel_addr;
  assign reg_wdata = acc_sel_wdata;
  assign reg_strb  = acc_sel_strb;

  // ==========================================================================
  // Backdoor registers
  // ==========================================================================
  wire [31:0] acc_bd_addr_word = {
    {(31 - BD_ROM_BIT) {1'b0}},
    acc_bd_rom_q,
    {(BD_ROM_BIT - BD_SLOT_LSB - SM_SLOT_W) {1'b0}},
    acc_bd_slot_q,
    {(BD_SLOT_LSB - SM_ADDR_W) {1'b0}},
    acc_bd_addr_q
  };

  reg [31:0] acc_local_rdata;

  always @* begin
    acc_local_rdata = 32'd0;
    if (!acc_sel_write) begin
      if (acc_hit_bd_addr) acc_local_rdata = acc_bd_addr_word;
      if (acc_hit_bd_data0) acc_local_rdata = acc_bd_data0_q;
      if (acc_hit_bd_data1) acc_local_rdata = acc_bd_data1_q;
      if (acc_hit_bd_data2) acc_local_rdata = {{(32 - DATA2_W) {1'b0}}, acc_bd_data2_q};
      if (acc_hit_bd_flags) begin
        acc_local_rdata[SM_BDF_CORR]    = acc_bd_corr_q;
        acc_local_rdata[SM_BDF_UNCORR]  = acc_bd_uncorr_q;
        acc_local_rdata[SM_BDF_DECODED] = acc_bd_decoded_q;
      end
    end
  end

  // ==========================================================================
  // Slot kinds
  // ==========================================================================
  // Constants first, because Verilator will not call the slot-table
  // functions from a continuous assignment
  localparam [SLOT_N-1:0] ECC_SLOTS = sm_cfg_slot_set(SM_SET_ECC);
  localparam [SLOT_N-1:0] TWO_PORT_SLOTS = sm_cfg_slot_set(SM_SET_TWO_PORT);

  wire [SLOT_N-1:0] acc_ecc_slots      = ECC_SLOTS;
  wire [SLOT_N-1:0] acc_two_port_slots = TWO_PORT_SLOTS;

  // ==========================================================================
  // Backdoor target
  // ==========================================================================
  // A slot or ROM that is not built gets an index that matches no candidate,
  // so that its command is refused as one whose memory is not in test mode.
  wire [SM_CAND_W-1:0] acc_bd_ram = {{(SM_CAND_W - SM_SLOT_W) {1'b0}}, acc_bd_slot_q};
  wire [SM_CAND_W-1:0] acc_bd_rom = {{(SM_CAND_W - SM_ROM_W) {1'b0}}, acc_bd_slot_q[SM_ROM_W-1:0]};
  wire                 acc_bd_rom_absent = ~ROM_BUILT[acc_bd_slot_q[SM_ROM_W-1:0]];
  wire [SM_CAND_W-1:0] acc_bd_ram_cand = acc_bd_ram | {SM_CAND_W{acc_bd_ram >= RAM_END}};
  wire [SM_CAND_W-1:0] acc_bd_cand = acc_bd_rom_q ?
      (acc_bd_rom_absent ? NO_CAND : RAM_END + acc_bd_rom) : acc_bd_ram_cand;

  wire [CAND_N-1:0] acc_test_all = {{(CAND_N - C) {1'b0}}, slot_test};
  wire [CAND_N-1:0] acc_ready_all = {{(CAND_N - C) {1'b0}}, dir_ready};
  wire [CAND_N-1:0] acc_rvalid_all = {{(CAND_N - C) {1'b0}}, dir_rvalid};
  wire [CAND_N*SM_DATA_W-1:0] acc_rdata_all = {{((CAND_N - C) * SM_DATA_W) {1'b0}}, dir_rdata};

  // ==========================================================================
  // Backdoor command
  // ==========================================================================
  // A ROM takes a raw read alone.
  wire acc_bd_ram_bad = (acc_bd_decode_q & acc_bd_we_q) |
      (acc_bd_decode_q & ~acc_ecc_slots[acc_bd_slot_q]) | (acc_bd_port_q & ~acc_bd_decode_q) |
      (acc_bd_port_q & ~acc_two_port_slots[acc_bd_slot_q]);
  wire acc_bd_rom_bad = acc_bd_we_q | acc_bd_decode_q | acc_bd_port_q | acc_bd_rom_absent;
  wire acc_bd_cmd_bad = acc_bd_rom_q ? acc_bd_rom_bad : acc_bd_ram_bad;

  // Acceptance is checked the cycle after the command is taken, when a START
  // accepted just before it has already raised the run state.
  wire                 acc_bd_slot_test = acc_test_all[acc_bd_cand];
  wire                 acc_bd_slot_ready = acc_ready_all[acc_bd_cand];
  wire                 acc_bd_slot_rvalid = acc_rvalid_all[acc_bd_cand];
  wire                 acc_bd_allowed = ~busy & ~sess_active & ~te_busy & acc_bd_slot_test &
      ~acc_bd_cmd_bad;
  wire                 acc_bd_refuse = (acc_bd_state_q == BD_CHECK) & ~acc_bd_allowed;
  wire                 acc_bd_asking = ((acc_bd_state_q == BD_CHECK) & acc_bd_allowed) | (acc_bd_state_q == BD_REQ);
  wire                 acc_bd_lost = (acc_bd_state_q == BD_REQ) & ~acc_bd_slot_ready & ~acc_bd_slot_test;
  wire                 acc_bd_finish = (acc_bd_state_q == BD_WAIT) & acc_bd_slot_rvalid;
  wire [SM_DATA_W-1:0] acc_bd_rdata = acc_rdata_all[acc_bd_cand*SM_DATA_W+:SM_DATA_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_bd_state_q <= BD_IDLE;
      acc_bd_tap_q <= 1'b0;
      acc_bd_we_q  <= 1'b0;
      acc_bd_decode_q <= 1'b0;
      acc_bd_port_q <= 1'b0;
      acc_bd_be_q  <= {SM_BE_W{1'b0}};
    end else begin
      case (acc_bd_state_q)
        BD_IDLE: begin
          if (acc_bd_go) begin
            acc_bd_state_q <= BD_CHECK;
            acc_bd_tap_q <= acc_pick_tap;
            acc_bd_we_q  <= acc_wr_bits[BD_CMD_WRITE];
            acc_bd_decode_q <= acc_wr_bits[SM_BD_DECODE];
            acc_bd_port_q <= acc_wr_bits[SM_BD_PORT];
            acc_bd_be_q  <= acc_wr_bits[BD_CMD_BE_LO+:SM_BE_W];
          end
        end
        BD_CHECK: begin
          if (!acc_bd_allowed) acc_bd_state_q <= BD_IDLE;
          else if (acc_bd_slot_ready) acc_bd_state_q <= BD_WAIT;
          else acc_bd_state_q <= BD_REQ;
        end
        BD_REQ: begin
          if (acc_bd_slot_ready) acc_bd_state_q <= BD_WAIT;
          else if (!acc_bd_slot_test) acc_bd_state_q <= BD_IDLE;
        end
        default: begin
          if (acc_bd_slot_rvalid) acc_bd_state_q <= BD_IDLE;
        end
      endcase
    end
  end

  // register writes and read capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_bd_addr_q  <= {SM_ADDR_W{1'b0}};
      acc_bd_slot_q  <= {SM_SLOT_W{1'b0}};
      acc_bd_rom_q   <= 1'b0;
      acc_bd_data0_q <= 32'd0;
      acc_bd_data1_q <= 32'd0;
      acc_bd_data2_q <= {DATA2_W{1'b0}};
      acc_bd_corr_q <= 1'b0;
      acc_bd_uncorr_q <= 1'b0;
      acc_bd_decoded_q <= 1'b0;
    end else begin
      if (acc_local_write & acc_hit_bd_addr) begin
        acc_bd_addr_q <= (acc_bd_addr_q & ~acc_lane_mask[SM_ADDR_W-1:0]) | acc_wr_bits[SM_ADDR_W-1:0];
        acc_bd_slot_q <= (acc_bd_slot_q & ~acc_lane_mask[BD_SLOT_LSB+:SM_SLOT_W]) |
            acc_wr_bits[BD_SLOT_LSB+:SM_SLOT_W];
        acc_bd_rom_q <= ((acc_bd_rom_q & ~acc_lane_mask[BD_ROM_BIT]) | acc_wr_bits[BD_ROM_BIT]) &
            HAS_ROM;
      end
      if (acc_local_write & acc_hit_bd_data0)
        acc_bd_data0_q <= (acc_bd_data0_q & ~acc_lane_mask) | acc_wr_bits;
      if (acc_local_write & acc_hit_bd_data1)
        acc_bd_data1_q <= (acc_bd_data1_q & ~acc_lane_mask) | acc_wr_bits;
      if (acc_local_write & acc_hit_bd_data2) begin
        acc_bd_data2_q <= (acc_bd_data2_q & ~acc_lane_mask[DATA2_W-1:0]) | acc_wr_bits[DATA2_W-1:0];
      end
      if (acc_bd_finish & ~acc_bd_we_q) begin
        acc_bd_data0_q <= acc_bd_rdata[31:0];
        acc_bd_data1_q <= acc_bd_rdata[63:32];
        acc_bd_data2_q <= acc_bd_rdata[SM_DATA_W-1:64];
      end
      if (acc_bd_finish) begin
        acc_bd_corr_q <= acc_bd_decode_q & dir_corr[acc_bd_slot_q];
        acc_bd_uncorr_q <= acc_bd_decode_q & dir_uncorr[acc_bd_slot_q];
        acc_bd_decoded_q <= acc_bd_decode_q;
      end
    end
  end

  // ==========================================================================
  // Direct-access port
  // ==========================================================================
  wire [C-1:0] acc_bd_cand_hot = {{(C - 1) {1'b0}}, 1'b1} << acc_bd_cand;

  assign dir_req   = {C{acc_bd_asking}} & acc_bd_cand_hot;

  assign dir_op    = acc_bd_we_q ? SM_DOP_WRITE : (acc_bd_decode_q ? SM_DOP_DREAD : SM_DOP_READ);
  assign dir_port  = acc_bd_port_q;
  assign dir_addr  = acc_bd_addr_q;
  assign dir_wdata = {acc_bd_data2_q, acc_bd_data1_q, acc_bd_data0_q};
  assign dir_be    = acc_bd_be_q;

  // ==========================================================================
  // Response stage
  // ==========================================================================
  // A local answer and a register file answer never meet in one cycle,
  // because nothing is taken while a backdoor command is open.
  wire acc_local_done = acc_take & acc_local_req & ~acc_bd_go;
  wire acc_bd_done = acc_bd_refuse | acc_bd_lost | acc_bd_finish;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_rsp_valid_q <= 1'b0;
      acc_rsp_tap_q   <= 1'b0;
      acc_reg_tap_q   <= 1'b0;
      acc_rsp_rdata_q <= 32'd0;
      acc_rsp_err_q   <= 1'b0;
    end else begin
      acc_rsp_valid_q <= acc_local_done | acc_bd_done;
      if (acc_bd_done) begin
        acc_rsp_tap_q   <= acc_bd_tap_q;
        acc_rsp_rdata_q <= 32'd0;
        acc_rsp_err_q   <= acc_bd_refuse | acc_bd_lost;
      end else if (acc_local_done) begin
        acc_rsp_tap_q   <= acc_pick_tap;
        acc_rsp_rdata_q <= acc_local_rdata;
        acc_rsp_err_q   <= acc_local_err;
      end
      if (reg_valid & reg_ready) acc_reg_tap_q <= acc_pick_tap;
    end
  end

  wire acc_rsp_tap = (acc_rsp_valid_q & acc_rsp_tap_q) | (reg_rvalid & acc_reg_tap_q);
  wire acc_rsp_apb = (acc_rsp_valid_q & ~acc_rsp_tap_q) | (reg_rvalid & ~acc_reg_tap_q);

  // requests taken and not yet answered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_tap_pend_q <= 1'b0;
      acc_apb_pend_q <= 1'b0;
    end else begin
      acc_tap_pend_q <= acc_tap_take | (acc_tap_pend_q & ~acc_rsp_tap);
      acc_apb_pend_q <= acc_apb_take | (acc_apb_pend_q & ~acc_rsp_apb);
    end
  end

  wire [31:0] acc_rsp_rdata = acc_rsp_valid_q ? acc_rsp_rdata_q : reg_rdata;
  wire        acc_rsp_err = acc_rsp_valid_q ? acc_rsp_err_q : reg_err;

  assign apb_rsp_valid = acc_rsp_apb;
  assign apb_rsp_rdata = acc_rsp_rdata;
  assign apb_rsp_err   = acc_rsp_err;
  assign tap_rsp_valid = acc_rsp_tap;
  assign tap_rsp_rdata = acc_rsp_rdata;
  assign tap_rsp_err   = acc_rsp_err;

endmodule
