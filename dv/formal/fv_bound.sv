// ============================================================================
// fv_bound.sv : formal harness, restore bound of the in-field engine
// ============================================================================
module fv_bound #(
    parameter SLOT   = 14,
    parameter CHECK  = 0,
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
    input wire        log_en_free,
    input wire        fifo_clr_free,
    input wire        rec_ready_free,
    input wire        col_dir_ready,
    input wire [71:0] col_dir_rdata
);

`include "sm_defs.vh"

  localparam S = SM_SLOTS;
  localparam R = SM_ROMS;
  localparam C = SM_CANDS;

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
  wire [SM_CAND_W-1:0] sess_slot;
  wire                 word_idle;
  wire                 sess_done;
  wire                 rec_valid;
  wire                 busy;
  wire                 fail_event;

  // Fail records are logged only in the record harness. Elsewhere LOG_EN
  // is 0, so no record holds the engine back between words.
  wire                 fv_log_en    = (CHECK == 2) && log_en_free;
  wire                 fv_fifo_clr  = (CHECK == 2) && fifo_clr_free;
  wire                 fv_rec_ready = (CHECK != 2) || rec_ready_free;
  wire [C-1:0]         dir_req;
  wire [SM_DOP_W-1:0]  dir_op;
  wire                 col_dir_rvalid;

  // No ROM is in the in-field list, so no ROM pass runs.
  wire [C-1:0]           fv_dir_ready  = {{(C - 1) {1'b0}}, col_dir_ready} << SLOT;
  wire [C-1:0]           fv_dir_rvalid = {{(C - 1) {1'b0}}, col_dir_rvalid} << SLOT;
  wire [C*SM_DATA_W-1:0] fv_dir_rdata  = {{((C - 1) * SM_DATA_W) {1'b0}}, col_dir_rdata} << (SLOT * SM_DATA_W);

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
      .log_en        (fv_log_en),
      .fifo_clr      (fv_fifo_clr),
      .budget        (budget),
      .slot_weight   (slot_weight),
      .slot_enable   ({{(S - 1) {1'b0}}, slot_enable} << SLOT),
      .rom_te_slots  ({R{1'b0}}),
      .rom_enable    ({R{1'b0}}),
      .rom_weight    ({(R * SM_WEIGHT_W) {1'b0}}),
      .sess_req      (sess_req),
      .sess_slot     (sess_slot),
      .sess_grant    (sess_grant),
      .sess_qtimed   (sess_qtimed),
      .sess_hold     (sess_hold),
      .word_idle     (word_idle),
      .sess_done     (sess_done),
      .dir_req       (dir_req),
      .dir_op        (dir_op),
      .dir_port      (),
      .dir_addr      (),
      .dir_wdata     (),
      .dir_be        (),
      .dir_ready     (fv_dir_ready),
      .dir_rvalid    (fv_dir_rvalid),
      .dir_rdata     (fv_dir_rdata),
      .rom_sig_init  (),
      .rom_sig_cmp   (),
      .sig_done      ({R{1'b0}}),
      .sig_fail      ({R{1'b0}}),
      .rec_valid     (rec_valid),
      .rec_data      (),
      .rec_ready     (fv_rec_ready),
      .busy          (busy),
      .te_start      (),
      .rom_qtimed    (),
      .done_event    (),
      .fail_event    (fail_event),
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
  wire                  fv_arm_take = fv_take && (dir_op == SM_DOP_ARM);
  wire                  fv_restore_take = fv_take && (dir_op == SM_DOP_RESTORE);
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
  // Word in flight, as seen at the port
  // ==========================================================================
  // fv_open_q is set from the cycle after an ARM take to the cycle of its
  // RESTORE take. fv_age_q counts the cycles since that ARM, fv_since_q
  // those since the engine's last take.
  reg         fv_open_q;
  reg         fv_restore_q;
  reg  [11:0] fv_age_q;
  reg  [11:0] fv_since_q;

  always @(posedge clk or negedge fv_core_rst_n) begin
    if (!fv_core_rst_n) begin
      fv_open_q    <= 1'b0;
      fv_restore_q <= 1'b0;
      fv_age_q     <= 12'd0;
      fv_since_q   <= 12'hFFF;
    end else begin
      fv_restore_q <= fv_restore_take;
      if (fv_arm_take) begin
        fv_open_q <= 1'b1;
      end else if (fv_restore_take) begin
        fv_open_q <= 1'b0;
      end

      if (fv_arm_take) begin
        fv_age_q <= 12'd1;
      end else if (fv_restore_take) begin
        fv_age_q <= 12'd0;
      end else if ((fv_age_q != 12'd0) && (fv_age_q != 12'hFFF)) begin
        fv_age_q <= fv_age_q + 12'd1;
      end

      if (fv_take) begin
        fv_since_q <= 12'd1;
      end else if (fv_since_q != 12'hFFF) begin
        fv_since_q <= fv_since_q + 12'd1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The RESTORE of a word is taken at most max(W,5) + 2*max(W,2) cycles
  // after its ARM, W being the share window of the run.
  wire [13:0] fv_w      = {4'd0, u_engine.te_share_w_q};
  wire [13:0] fv_w2     = (fv_w < 14'd2) ? 14'd2 : fv_w;
  wire [13:0] fv_w5     = (fv_w < 14'd5) ? 14'd5 : fv_w;
  wire [13:0] fv_bound  = fv_w5 + fv_w2 + fv_w2;
  wire [13:0] fv_age    = {2'd0, fv_age_q};
  wire [13:0] fv_since  = {2'd0, fv_since_q};

  generate
    if (CHECK == 0) begin : g_bound
      always @* begin
        if (fv_started_q && !fv_core_block) begin
          p2_restore_bound : assert (fv_age <= fv_bound);
        end
      end
    end
  endgenerate

  // The word-idle level is low from the cycle an ARM is taken to the macro
  // cycle of the word's RESTORE, and from the cycle an ABORT is accepted in
  // a requested or granted session to its end, and high otherwise. It falls
  // only when the session is granted and not held or on that ABORT, and a
  // session ends only while it is high.
  wire fv_abort_closing = ((u_engine.te_state_q == 3'd2) || (u_engine.te_state_q == 3'd3)) &&
                          (u_engine.te_abort || u_engine.te_abort_q);

  generate
    if (CHECK == 1) begin : g_idle
      always @* begin
        if (fv_started_q) begin
          p3_idle_level : assert (word_idle == !(fv_arm_take || fv_open_q || fv_restore_q || fv_abort_closing));
          p3_idle_fall : assert (!(fv_word_idle_q && !word_idle) || (sess_grant && !sess_hold) || fv_abort_closing);
          p3_idle_done : assert (!sess_done || word_idle);
        end
      end
    end
  endgenerate

  // Every logged check mismatch gives a record that waits until the fail
  // FIFO takes it or FIFO_CLR drops it. No more than two ever wait, which the
  // engine's two record registers hold, and none waits once the run has
  // ended.
  reg  [2:0] fv_owed_q;

  wire       fv_push = fail_event && fv_log_en && !fv_fifo_clr;
  wire       fv_pop  = rec_valid && fv_rec_ready;

  always @(posedge clk or negedge fv_core_rst_n) begin
    if (!fv_core_rst_n) begin
      fv_owed_q <= 3'd0;
    end else if (fv_fifo_clr) begin
      fv_owed_q <= 3'd0;
    end else begin
      fv_owed_q <= fv_owed_q + {2'd0, fv_push} - {2'd0, fv_pop};
    end
  end

  generate
    if (CHECK == 2) begin : g_record
      always @* begin
        if (fv_started_q) begin
          p4_records_kept : assert (fv_owed_q <= 3'd2);
          p4_record_owed : assert (!rec_valid || (fv_owed_q != 3'd0));
          p4_run_drained : assert (busy || (fv_owed_q == 3'd0));
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Lemmas
  // ==========================================================================
  // The share timers of the takes so far expire at most W cycles after the
  // last take. CPL waits for v and then for the share, CHECK and RESTORE for
  // the share alone.
  wire [1:0]  fv_op       = u_engine.u_word.te_op_q;
  wire [3:0]  fv_ptr      = u_engine.u_word.u_share.te_ptr_q;
  wire [3:0]  fv_arm_pipe = u_engine.u_word.te_arm_pipe_q;
  wire [13:0] fv_cpl_age  = fv_age - fv_since;

  wire        fv_run = u_engine.te_busy_q && (u_engine.te_state_q == 3'd3);
  wire [2:0]  fv_rst_state = {u_reset.rst_leave_q, u_reset.rst_block_q, u_reset.rst_core_q};

  // With no ROM in the list the ROM pass state never leaves its reset value.
  wire fv_no_rom = !u_engine.te_rom_sess_q && (u_engine.te_rom_left_q == {R{1'b0}}) &&
                   (u_engine.u_rom.te_read_pipe_q == {SM_DIR_LAT{1'b0}});

  always @* begin
    if (fv_started_q && LEMMAS != 0) begin
      l_no_rom : assert (fv_no_rom);
      l_reset_state : assert (fv_rst_state == 3'b001 || fv_rst_state == 3'b011 || fv_rst_state == 3'b010 ||
                              fv_rst_state == 3'b111);
      l_leave_closed : assert (!u_reset.rst_leave_q || !(fv_open_q || fv_restore_q));
      l_state_busy : assert ((u_engine.te_state_q != 3'd0) == u_engine.te_busy_q);
      l_open_op : assert (fv_open_q == (fv_op != 2'd0));
      l_open_run : assert (!(fv_open_q || fv_restore_q) || fv_run);
      l_idle_reg : assert (u_engine.u_word.te_idle_q == !(fv_open_q || fv_restore_q));
      l_restore_reg : assert (u_engine.u_word.te_restore_s1_q == fv_restore_q);
    end
  end

  wire [1:0] fv_rec_count = u_engine.u_word.te_rec_count_q;
  wire [3:0] fv_check_pipe = u_engine.u_word.te_check_pipe_q;
  wire       fv_check_busy = (|fv_check_pipe) || u_engine.u_word.te_check_end_q;

  generate
    if (CHECK == 2) begin : g_record_lemmas
      always @* begin
        if (fv_started_q && LEMMAS != 0) begin
          l_owed_count : assert (fv_owed_q == {1'b0, fv_rec_count});
          l_pending_room : assert (!fv_check_busy || (fv_rec_count <= 2'd1));
          l_full_last : assert (!(fv_rec_count == 2'd2) || (u_engine.u_word.te_rec_last_q && !fv_check_busy));
          l_open_room : assert (!(fv_open_q && (fv_op != 2'd3)) ||
                                ((fv_rec_count <= 2'd1) && (!fv_check_busy || (fv_rec_count == 2'd0))));
          l_read_data : assert (fv_read_q == (fv_arm_pipe | u_engine.u_word.te_check_pipe_q));
          l_check_one : assert (((fv_check_pipe & (fv_check_pipe - 4'd1)) == 4'd0) &&
                                !((fv_check_pipe != 4'd0) && u_engine.u_word.te_check_end_q));
          l_check_word : assert (!((fv_check_pipe != 4'd0) && fv_open_q && (fv_op != 2'd3)) &&
                                 !(u_engine.u_word.te_check_end_q && fv_open_q && (fv_op == 2'd2)));
          l_mismatch_end : assert (!u_engine.u_word.u_check.fail_valid || u_engine.u_word.te_check_end_q);
          l_idle_drained : assert (u_engine.te_busy_q || ((fv_rec_count == 2'd0) && !fv_check_busy));
        end
      end
    end
  endgenerate

  genvar timer_index;
  generate
    if (CHECK == 0) begin : g_bound_lemmas
      for (timer_index = 0; timer_index < SM_TE_SHARE_MAX; timer_index = timer_index + 1) begin : g_timer
        wire [13:0] fv_timer = {4'd0, u_engine.u_word.u_share.te_timer_q[timer_index]};

        always @* begin
          if (fv_started_q && LEMMAS != 0 && u_engine.te_busy_q) begin
            l_timer_since : assert ((fv_timer == 14'd0) || (fv_timer + fv_since <= fv_w));
          end
        end
      end

      always @* begin
        if (fv_started_q && LEMMAS != 0) begin
          l_window_set : assert (!u_engine.te_busy_q || (u_engine.te_share_w_q != 10'd0));
          l_open_slot : assert (!fv_open_q || ((u_engine.te_slot_q == SLOT) && !u_engine.u_word.u_share.te_fresh_q));
          l_take_since : assert (fv_take_q == (fv_since_q == 12'd1));
          l_last_take : assert (!u_engine.u_word.u_share.te_last_take_q || (fv_since_q == 12'd1));
          l_read_data : assert (fv_read_q == (fv_arm_pipe | u_engine.u_word.te_check_pipe_q));
          l_arm_pipe : assert (fv_arm_pipe == (((fv_op == 2'd1) && (fv_age >= 14'd1) && (fv_age <= 14'd4)) ?
                                               (4'd1 << (fv_age_q[1:0] - 2'd1)) : 4'd0));
          l_v_ready : assert (u_engine.u_word.te_v_ready_q == ((fv_op == 2'd1) && (fv_age >= 14'd5)));
          l_idle_age : assert (fv_open_q || (fv_age_q == 12'd0));
          l_cpl_age : assert (!(fv_op == 2'd1) || ((fv_age == fv_since) && (fv_age <= fv_w5)));
          l_check_age : assert (!(fv_op == 2'd2) || ((fv_age > fv_since) && (fv_cpl_age >= 14'd5) &&
                                                     (fv_cpl_age <= fv_w5) && (fv_since <= fv_w2)));
          l_restore_age : assert (!(fv_op == 2'd3) || ((fv_age > fv_since) && (fv_cpl_age <= fv_w5 + fv_w2) &&
                                                       (fv_since <= fv_w2)));
          l_armed_open : assert (!(fv_open_q && !fv_core_block) || (transparent && sess_grant));
        end
      end
    end
  endgenerate

endmodule
