// ============================================================================
// sm_tap.v : IEEE 1149.1 TAP controller and data registers
// ============================================================================
module sm_tap (
    tck,
    trst_n,
    por_n,
    tms,
    tdi,
    tdo,
    tdo_en,
    post,
    post_write,
    post_addr,
    post_wdata,
    status_capture,
    acc_done,
    acc_status,
    acc_rdata,
    pending,
    core_reset
);

  `include "sm_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire tck;
  input wire trst_n;
  input wire por_n;

  // JTAG
  input wire tms;
  input wire tdi;
  output wire tdo;
  output wire tdo_en;

  // access post and results, tck domain
  output wire post;
  output wire post_write;
  output wire [SM_PADDR_W-1:0] post_addr;
  output wire [31:0] post_wdata;
  output wire status_capture;
  input wire acc_done;
  input wire [1:0] acc_status;
  input wire [31:0] acc_rdata;
  input wire pending;
  input wire core_reset;

  // ==========================================================================
  // Controller states
  // ==========================================================================
  localparam [3:0] ST_EXIT2_DR = 4'h0;
  localparam [3:0] ST_EXIT1_DR = 4'h1;
  localparam [3:0] ST_SHIFT_DR = 4'h2;
  localparam [3:0] ST_PAUSE_DR = 4'h3;
  localparam [3:0] ST_SELECT_IR = 4'h4;
  localparam [3:0] ST_UPDATE_DR = 4'h5;
  localparam [3:0] ST_CAPTURE_DR = 4'h6;
  localparam [3:0] ST_SELECT_DR = 4'h7;
  localparam [3:0] ST_EXIT2_IR = 4'h8;
  localparam [3:0] ST_EXIT1_IR = 4'h9;
  localparam [3:0] ST_SHIFT_IR = 4'hA;
  localparam [3:0] ST_PAUSE_IR = 4'hB;
  localparam [3:0] ST_IDLE = 4'hC;
  localparam [3:0] ST_UPDATE_IR = 4'hD;
  localparam [3:0] ST_CAPTURE_IR = 4'hE;
  localparam [3:0] ST_RESET = 4'hF;

  localparam DR_W = SM_TAP_ACCESS_W;

  // por_n reaches here through a tck reset synchronizer, and trst_n is
  // released with tms high, so both leave the controller in Test-Logic-Reset
  // on the first edge.
  wire tap_rst_n = trst_n & por_n;

  // ==========================================================================
  // State machine
  // ==========================================================================
  reg [3:0] tap_state_q;
  reg [3:0] tap_state_d;

  always @(*) begin
    case (tap_state_q)
      ST_RESET:      tap_state_d = tms ? ST_RESET : ST_IDLE;
      ST_IDLE:       tap_state_d = tms ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_DR:  tap_state_d = tms ? ST_SELECT_IR : ST_CAPTURE_DR;
      ST_CAPTURE_DR: tap_state_d = tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_SHIFT_DR:   tap_state_d = tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_EXIT1_DR:   tap_state_d = tms ? ST_UPDATE_DR : ST_PAUSE_DR;
      ST_PAUSE_DR:   tap_state_d = tms ? ST_EXIT2_DR : ST_PAUSE_DR;
      ST_EXIT2_DR:   tap_state_d = tms ? ST_UPDATE_DR : ST_SHIFT_DR;
      ST_UPDATE_DR:  tap_state_d = tms ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_IR:  tap_state_d = tms ? ST_RESET : ST_CAPTURE_IR;
      ST_CAPTURE_IR: tap_state_d = tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_SHIFT_IR:   tap_state_d = tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_EXIT1_IR:   tap_state_d = tms ? ST_UPDATE_IR : ST_PAUSE_IR;
      ST_PAUSE_IR:   tap_state_d = tms ? ST_EXIT2_IR : ST_PAUSE_IR;
      ST_EXIT2_IR:   tap_state_d = tms ? ST_UPDATE_IR : ST_SHIFT_IR;
      default:       tap_state_d = tms ? ST_SELECT_DR : ST_IDLE;
    endcase
  end

  always @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      tap_state_q <= ST_RESET;
    end else begin
      tap_state_q <= tap_state_d;
    end
  end

  wire tap_in_reset = (tap_state_q == ST_RESET);
  wire tap_capture_ir = (tap_state_q == ST_CAPTURE_IR);
  wire tap_shift_ir = (tap_state_q == ST_SHIFT_IR);
  wire tap_update_ir = (tap_state_q == ST_UPDATE_IR);
  wire tap_capture_dr = (tap_state_q == ST_CAPTURE_DR);
  wire tap_shift_dr = (tap_state_q == ST_SHIFT_DR);
  wire tap_update_dr = (tap_state_q == ST_UPDATE_DR);

  // ==========================================================================
  // Instruction register
  // ==========================================================================
  reg [SM_TAP_IR_W-1:0] tap_ir_q;
  reg [SM_TAP_IR_W-1:0] tap_ir_shift_q;

  always @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      tap_ir_shift_q <= SM_TAP_IR_CAPTURE;
      tap_ir_q       <= SM_IR_IDCODE;
    end else begin
      if (tap_capture_ir) tap_ir_shift_q <= SM_TAP_IR_CAPTURE;
      else if (tap_shift_ir) tap_ir_shift_q <= {tdi, tap_ir_shift_q[SM_TAP_IR_W-1:1]};

      if (tap_in_reset) tap_ir_q <= SM_IR_IDCODE;
      else if (tap_update_ir) tap_ir_q <= tap_ir_shift_q;
    end
  end

  wire tap_sel_idcode = (tap_ir_q == SM_IR_IDCODE);
  wire tap_sel_access = (tap_ir_q == SM_IR_ACCESS);
  wire tap_sel_status = (tap_ir_q == SM_IR_STATUS);

  // ==========================================================================
  // Data registers
  // ==========================================================================
  // One shift register serves every data register. A shorter register takes
  // tdi at its own top bit, and the bits above it stay 0.
  reg  [DR_W-1:0] tap_dr_q;
  reg  [DR_W-1:0] tap_capture;
  reg  [DR_W-1:0] tap_shifted;

  wire [DR_W-1:0] tap_dr_down = {1'b0, tap_dr_q[DR_W-1:1]};

  always @(*) begin
    if (tap_sel_access) begin
      tap_capture = {
        acc_rdata,
        {(SM_TAP_ACC_DATA_LO - SM_TAP_ACC_ADDR_LO - 2) {1'b0}},
        acc_status,
        1'b0,
        acc_done
      };
      tap_shifted = tap_dr_down | ({{(DR_W - 1) {1'b0}}, tdi} << (SM_TAP_ACCESS_W - 1));
    end else if (tap_sel_idcode) begin
      tap_capture = {{(DR_W - SM_TAP_IDCODE_W) {1'b0}}, SM_TAP_IDCODE};
      tap_shifted = tap_dr_down | ({{(DR_W - 1) {1'b0}}, tdi} << (SM_TAP_IDCODE_W - 1));
    end else if (tap_sel_status) begin
      tap_capture = {{(DR_W - 2) {1'b0}}, pending, core_reset};
      tap_shifted = tap_dr_down | ({{(DR_W - 1) {1'b0}}, tdi} << (SM_TAP_STATUS_W - 1));
    end else begin
      tap_capture = {DR_W{1'b0}};
      tap_shifted = {{(DR_W - SM_TAP_BYPASS_W) {1'b0}}, tdi};
    end
  end

  always @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      tap_dr_q <= {DR_W{1'b0}};
    end else if (tap_capture_dr) begin
      tap_dr_q <= tap_capture;
    end else if (tap_shift_dr) begin
      tap_dr_q <= tap_shifted;
    end
  end

  // ==========================================================================
  // trst_n crossing
  // ==========================================================================
  // trst_n clears the controller and the instruction and shift registers at
  // any moment, so a por_n flop that loads from them can catch half a clear.
  // The live flag falls with trst_n and is set again at the next rising
  // edge. Its synchronized copy passes a post or a STATUS clear only if
  // trst_n stayed high from the rising edge before the falling-edge latch to
  // the rising edge after it.
  reg tap_live_q;
  reg tap_live_meta_q;
  reg tap_live_sync_q;

  always @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      tap_live_q <= 1'b0;
    end else begin
      tap_live_q <= 1'b1;
    end
  end

  // The second stage is on the falling edge, so the post is late by one
  // rising edge only. Each stage has half a tck period to settle.
  always @(posedge tck or negedge por_n) begin
    if (!por_n) begin
      tap_live_meta_q <= 1'b0;
    end else begin
      tap_live_meta_q <= tap_live_q;
    end
  end

  always @(negedge tck or negedge por_n) begin
    if (!por_n) begin
      tap_live_sync_q <= 1'b0;
    end else begin
      tap_live_sync_q <= tap_live_meta_q;
    end
  end

  // ==========================================================================
  // Update stage
  // ==========================================================================
  // Latched on the falling edge in Update-DR or Capture-DR, on por_n only.
  reg                  tap_post_update_q;
  reg                  tap_write_update_q;
  reg [SM_PADDR_W-1:0] tap_addr_update_q;
  reg [31:0]           tap_wdata_update_q;
  reg                  tap_status_capture_update_q;

  wire tap_post_now = tap_update_dr & tap_sel_access & tap_dr_q[SM_TAP_ACC_GO];

  always @(negedge tck or negedge por_n) begin
    if (!por_n) begin
      tap_post_update_q           <= 1'b0;
      tap_write_update_q          <= 1'b0;
      tap_addr_update_q           <= {SM_PADDR_W{1'b0}};
      tap_wdata_update_q          <= 32'd0;
      tap_status_capture_update_q <= 1'b0;
    end else begin
      tap_post_update_q           <= tap_post_now;
      tap_status_capture_update_q <= tap_capture_dr & tap_sel_status;
      if (tap_post_now) begin
        tap_write_update_q <= tap_dr_q[SM_TAP_ACC_WRITE];
        tap_addr_update_q  <= tap_dr_q[SM_TAP_ACC_ADDR_LO+:SM_PADDR_W];
        tap_wdata_update_q <= tap_dr_q[SM_TAP_ACC_DATA_LO+:32];
      end
    end
  end

  // ==========================================================================
  // Access post and status capture
  // ==========================================================================
  // one rising edge after the edge that ends Update-DR or Capture-DR
  reg tap_post_q;
  reg tap_status_capture_q;

  always @(posedge tck or negedge por_n) begin
    if (!por_n) begin
      tap_post_q           <= 1'b0;
      tap_status_capture_q <= 1'b0;
    end else begin
      tap_post_q           <= tap_post_update_q;
      tap_status_capture_q <= tap_status_capture_update_q;
    end
  end

  assign post           = tap_post_q & tap_live_sync_q;
  assign post_write     = tap_write_update_q;
  assign post_addr      = tap_addr_update_q;
  assign post_wdata     = tap_wdata_update_q;
  assign status_capture = tap_status_capture_q & tap_live_sync_q;

  // ==========================================================================
  // Serial output on the falling edge
  // ==========================================================================
  reg tap_tdo_q;
  reg tap_tdo_en_q;

  always @(negedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      tap_tdo_q    <= 1'b0;
      tap_tdo_en_q <= 1'b0;
    end else begin
      tap_tdo_en_q <= tap_shift_ir | tap_shift_dr;
      if (tap_shift_ir) tap_tdo_q <= tap_ir_shift_q[0];
      else if (tap_shift_dr) tap_tdo_q <= tap_dr_q[0];
      else tap_tdo_q <= 1'b0;
    end
  end

  assign tdo = tap_tdo_q;
  assign tdo_en = tap_tdo_en_q;

endmodule
