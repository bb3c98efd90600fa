// ============================================================================
// fv_bound.sv : formal harness, restore bound of the in-field engine
// ============================================================================
module fv_bound #(
    parameter SLOT   = 14,
    parameter LEMMAS = 1
) (
    input wire        clk,
    input wire        por_n,
    input wire        rst_n,
    input wire        reg_valid,
    input wire        reg_write,
    input wire [11:0] reg_addr,
    input wire [31:0] reg_wdata,
    input wire [3:0]  reg_strb,
    input wire        march_busy,
    input wire        testmode_en,
    input wire        repair_loading,
    input wire        repair_busy,
    input wire [7:0]  budget,
    input wire [63:0] slot_weight,
    input wire        slot_enable,
    input wire        sess_grant,
    input wire        sess_qtimed,
    input wire        sess_hold,
    input wire        transparent,
    input wire        col_dir_ready,
    input wire [71:0] col_dir_rdata
);

`include "sm_defs.vh"

  localparam S = SM_SLOTS;

  // ==========================================================================
  // Reset sequencing and engine
  // ==========================================================================
  wire fv_core_rst_n;
  wire fv_core_block;

  /* verilator lint_off PINCONNECTEMPTY */
  sm_reset_ctrl u_reset (
      .clk       (clk),
      .por_n     (por_n),
      .rst_n     (rst_n),
      .por_rst_n (),
      .core_rst_n(fv_core_rst_n),
      .core_block(fv_core_block)
  );

  wire                 sess_req;
  wire [SM_SLOT_W-1:0] sess_slot;
  wire                 word_idle;
  wire [S-1:0]         dir_req;
  wire [SM_DOP_W-1:0]  dir_op;
  wire                 col_dir_rvalid;

  wire [S-1:0]           fv_dir_ready  = {{(S - 1) {1'b0}}, col_dir_ready} << SLOT;
  wire [S-1:0]           fv_dir_rvalid = {{(S - 1) {1'b0}}, col_dir_rvalid} << SLOT;
  wire [S*SM_DATA_W-1:0] fv_dir_rdata  = {{((S - 1) * SM_DATA_W) {1'b0}}, col_dir_rdata} << (SLOT * SM_DATA_W);

  sm_tengine u_engine (
      .clk           (clk),
      .rst_n         (fv_core_rst_n),
      .reg_valid     (reg_valid),
      .reg_write     (reg_write),
      .reg_addr      (reg_addr),
      .reg_wdata     (reg_wdata),
      .reg_strb      (reg_strb),
      .reg_ready     (),
      .reg_rvalid    (),
      .reg_rdata     (),
      .reg_err       (),
      .march_busy    (march_busy),
      .testmode_en   (testmode_en),
      .repair_loading(repair_loading),
      .repair_busy   (repair_busy),
      .log_en        (1'b0),
      .fifo_clr      (1'b0),
      .budget        (budget),
      .slot_weight   (slot_weight),
      .slot_enable   ({{(S - 1) {1'b0}}, slot_enable} << SLOT),
      .sess_req      (sess_req),
      .sess_slot     (sess_slot),
      .sess_grant    (sess_grant),
      .sess_qtimed   (sess_qtimed),
      .sess_hold     (sess_hold),
      .word_idle     (word_idle),
      .sess_done     (),
      .dir_req       (dir_req),
      .dir_op        (dir_op),
      .dir_port      (),
      .dir_addr      (),
      .dir_wdata     (),
      .dir_be        (),
      .dir_ready     (fv_dir_ready),
      .dir_rvalid    (fv_dir_rvalid),
      .dir_rdata     (fv_dir_rdata),
      .rec_valid     (),
      .rec_data      (),
      .rec_ready     (1'b1),
      .busy          (),
      .done_event    (),
      .fail_event    (),
      .alarm         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Collar side of the direct-access port
  // ==========================================================================
  // Read data returns SM_DIR_LAT cycles after the take of a read, as the
  // collar returns it.
  wire                  fv_take = dir_req[SLOT] && col_dir_ready;
  wire                  fv_read = (dir_op == SM_DOP_ARM) || (dir_op == SM_DOP_CHECK);
  reg  [SM_DIR_LAT-1:0] fv_read_q;
  reg                   fv_started_q = 1'b0;
  reg                   fv_take_q;

  always @(posedge clk or negedge fv_core_rst_n) begin
    if (!fv_core_rst_n) begin
      fv_read_q <= {SM_DIR_LAT{1'b0}};
      fv_take_q <= 1'b0;
    end else begin
      fv_read_q <= {fv_read_q[SM_DIR_LAT-2:0], fv_take && fv_read};
      fv_take_q <= fv_take;
    end
  end

  assign col_dir_rvalid = fv_read_q[SM_DIR_LAT-1];

  always @(posedge clk) begin
    fv_started_q <= 1'b1;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg fv_grant_q;
  reg fv_transparent_q;
  reg fv_word_idle_q;

  always @(posedge clk) begin
    fv_grant_q       <= sess_grant;
    fv_transparent_q <= transparent;
    fv_word_idle_q   <= word_idle;
  end

  always @* begin
    // E1 power-on reset once, at the start
    assume (por_n == fv_started_q);

    // B1 the collar's port is ready in transparent mode, except in the
    // cycle after a take and while the macro is blocked
    if (transparent && !fv_core_block && !fv_take_q) assume (col_dir_ready);
    if (col_dir_ready) assume (transparent && !fv_core_block && !fv_take_q);

    // B2 transparent mode only for the engine's session on this memory, and
    // always while it is granted
    if (transparent) assume (sess_req && (sess_slot == SLOT));
    if (sess_grant && (sess_slot == SLOT)) assume (transparent);
    if (sess_grant) assume (sess_req);

    // B3 a quiesce timeout only ends a session that is not granted
    if (sess_qtimed) assume (sess_req && !sess_grant);

    // B4 grant and transparent mode stay while a word is in flight, unless
    // the core reset blocks the macro
    if (fv_started_q && !fv_core_block && !fv_word_idle_q) begin
      assume (!(fv_grant_q && !sess_grant));
      assume (!(fv_transparent_q && !transparent));
    end
  end

  // ==========================================================================
  // Property
  // ==========================================================================
  // A word's RESTORE is taken at most 3*W + 16 cycles after its ARM, W being
  // the share window of the run, unless a core reset blocks the macro.
  reg  [11:0] fv_age_q;

  always @(posedge clk or negedge fv_core_rst_n) begin
    if (!fv_core_rst_n) begin
      fv_age_q <= 12'd0;
    end else if (fv_core_block) begin
      fv_age_q <= 12'd0;
    end else if (fv_take && (dir_op == SM_DOP_ARM)) begin
      fv_age_q <= 12'd1;
    end else if (fv_take && (dir_op == SM_DOP_RESTORE)) begin
      fv_age_q <= 12'd0;
    end else if ((fv_age_q != 12'd0) && (fv_age_q != 12'hFFF)) begin
      fv_age_q <= fv_age_q + 12'd1;
    end
  end

  wire [11:0] fv_bound = 12'd3 * {2'd0, u_engine.te_share_w_q} + 12'd16;

  always @* begin
    if (fv_started_q) begin
      p2_restore_bound : assert (fv_age_q <= fv_bound);
    end
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================
  // Each operation of a word is taken at most W + 4 cycles after the
  // previous one: four cycles of waiting for its data, then at most W - 1
  // cycles until the share timer it waits for runs out.
  wire [13:0] fv_w       = {4'd0, u_engine.te_share_w_q};
  wire        fv_word    = u_engine.te_word_q;
  wire [1:0]  fv_op      = u_engine.te_op_q;
  wire        fv_waiting = u_engine.te_op_wait_q;
  wire [13:0] fv_wait    = {11'd0, u_engine.te_wait_q};
  wire [3:0]  fv_ptr     = u_engine.u_share.te_ptr_q;
  wire [13:0] fv_timer   = {4'd0, u_engine.u_share.te_timer_q[fv_ptr]};
  wire [13:0] fv_gap     = fv_w + 14'd4;
  wire [13:0] fv_age     = {2'd0, fv_age_q};

  genvar timer_index;
  generate
    for (timer_index = 0; timer_index < SM_TE_SHARE_MAX; timer_index = timer_index + 1) begin : g_timer
      always @* begin
        if (fv_started_q && LEMMAS != 0 && u_engine.te_busy_q) begin
          l_timer_window : assert (u_engine.u_share.te_timer_q[timer_index] < u_engine.te_share_w_q);
        end
      end
    end
  endgenerate

  always @* begin
    if (fv_started_q && LEMMAS != 0) begin
      l_window_set : assert (!u_engine.te_busy_q || (u_engine.te_share_w_q != 10'd0));
      l_state_busy : assert ((u_engine.te_state_q != 3'd0) == u_engine.te_busy_q);
      l_run_taken : assert (!(fv_word && (fv_op != 2'd0 || fv_waiting)) || !u_engine.u_share.te_fresh_q);
      l_word_busy : assert (!fv_word || (u_engine.te_busy_q && (u_engine.te_state_q == 3'd3)));
      l_wait_range : assert (!fv_waiting || (fv_word && (u_engine.te_slot_q == SLOT) && (fv_wait >= 14'd1) &&
                                             (fv_wait <= 14'd4)));
      l_read_data : assert (fv_read_q == ((fv_waiting && u_engine.te_op_read) ?
                                          (4'd1 << (3'd4 - u_engine.te_wait_q)) : 4'd0));
      l_idle_age : assert (fv_word || (fv_age_q == 12'd0));
      l_arm_age : assert (!(fv_word && fv_op == 2'd0) || (fv_waiting ? (fv_age + fv_wait == 14'd5) :
                                                                        (fv_age_q == 12'd0)));
      l_cpl_age : assert (!(fv_word && fv_op == 2'd1) ||
                          (fv_waiting ? (fv_age + fv_wait <= fv_gap + 14'd5) : (fv_age + fv_timer <= fv_gap)));
      l_check_age : assert (!(fv_word && fv_op == 2'd2) ||
                            (fv_waiting ? (fv_age + fv_wait <= 14'd2 * fv_gap + 14'd5) :
                                          (fv_age + fv_timer <= 14'd2 * fv_gap)));
      l_restore_age : assert (!(fv_word && fv_op == 2'd3) ||
                              (fv_waiting ? (fv_age_q == 12'd0) : (fv_age + fv_timer <= 14'd3 * fv_gap)));
      l_armed_open : assert (!(fv_word && fv_age_q != 12'd0 && !fv_core_block) || transparent);
    end
  end

endmodule
