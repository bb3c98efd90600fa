// ============================================================================
// sm_tengine.v : transparent in-field test engine
// ============================================================================
module sm_tengine (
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
    march_busy,
    testmode_en,
    repair_loading,
    repair_busy,
    log_en,
    fifo_clr,
    budget,
    slot_weight,
    slot_enable,
    rom_te_slots,
    rom_enable,
    rom_weight,
    sess_req,
    sess_slot,
    sess_grant,
    sess_qtimed,
    sess_hold,
    word_idle,
    sess_done,
    dir_req,
    dir_op,
    dir_port,
    dir_addr,
    dir_wdata,
    dir_be,
    dir_ready,
    dir_rvalid,
    dir_rdata,
    rom_sig_init,
    rom_sig_cmp,
    sig_done,
    sig_fail,
    rec_valid,
    rec_data,
    rec_ready,
    busy,
    te_start,
    rom_qtimed,
    done_event,
    fail_event,
    alarm
);

  `include "sm_defs.vh"
  `include "sm_config.vh"

  // ==========================================================================
  // Sizes and states
  // ==========================================================================
  // verilog_format: off (constants and ports)
  localparam S         = SM_SLOTS;
  localparam R         = SM_ROM_LANES;
  localparam C         = SM_CANDS;
  localparam BIT_CNT_W = SM_BIT_W;

  localparam [SM_CAND_W-1:0] ROM_BASE = S;   // candidate index of ROM 0

  localparam [2:0] ST_IDLE   = 3'd0;
  localparam [2:0] ST_PICK   = 3'd1;   // choose the next memory
  localparam [2:0] ST_REQ    = 3'd2;   // session requested, waiting for the grant
  localparam [2:0] ST_RUN    = 3'd3;   // session live, words in turn
  localparam [2:0] ST_END    = 3'd4;   // session done pulse
  localparam [2:0] ST_FINISH = 3'd5;   // last record out, then DONE


  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                       clk;
  input  wire                       rst_n;

  // register target
  input  wire                       reg_valid;
  input  wire                       reg_write;
  input  wire [SM_PADDR_W-1:0]      reg_addr;
  input  wire [31:0]                reg_wdata;
  input  wire [3:0]                 reg_strb;
  output wire                       reg_ready;
  output wire                       reg_rvalid;
  output wire [31:0]                reg_rdata;
  output wire                       reg_err;

  // START checks and logging
  input  wire                       march_busy;
  input  wire                       testmode_en;
  input  wire                       repair_loading;
  input  wire                       repair_busy;
  input  wire                       log_en;
  input  wire                       fifo_clr;
  input  wire [SM_TOK_W-1:0]        budget;
  input  wire [S*SM_WEIGHT_W-1:0]   slot_weight;
  input  wire [S-1:0]               slot_enable;
  input  wire [R-1:0]               rom_te_slots;
  input  wire [R-1:0]               rom_enable;
  input  wire [R*SM_WEIGHT_W-1:0]   rom_weight;

  // scheduler
  output wire                       sess_req;
  output wire [SM_CAND_W-1:0]       sess_slot;
  input  wire                       sess_grant;
  input  wire                       sess_qtimed;
  input  wire                       sess_hold;
  output wire                       word_idle;
  output wire                       sess_done;

  // collar direct-access port, RAM slots then ROM slots
  output wire [C-1:0]               dir_req;
  output wire [SM_DOP_W-1:0]        dir_op;
  output wire                       dir_port;
  output wire [SM_ADDR_W-1:0]       dir_addr;
  output wire [SM_DATA_W-1:0]       dir_wdata;
  output wire [SM_BE_W-1:0]         dir_be;
  input  wire [C-1:0]               dir_ready;
  // Read data follows its take by exactly SM_DIR_LAT cycles, so the engine
  // times it from the take, and the valid is only checked by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [C-1:0]               dir_rvalid;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire [C*SM_DATA_W-1:0]     dir_rdata;

  // ROM signatures
  output wire [R-1:0]               rom_sig_init;
  output wire [R-1:0]               rom_sig_cmp;
  input  wire [R-1:0]               sig_done;
  input  wire [R-1:0]               sig_fail;

  // fail record to the fail FIFO
  output wire                       rec_valid;
  output wire [SM_REC_W-1:0]        rec_data;
  input  wire                       rec_ready;

  // status
  output wire                       busy;
  output wire                       te_start;
  output wire [R-1:0]               rom_qtimed;
  output wire                       done_event;
  output wire                       fail_event;
  output wire                       alarm;
  // verilog_format: on

  genvar slot_index;

  // ==========================================================================
  // Slot geometry
  // ==========================================================================
  wire [SM_ADDR_W-1:0] te_last_addr [0:S-1];
  wire [SM_DATA_W-1:0] te_data_mask [0:S-1];
  wire [S-1:0]         te_two_port;
  wire [S-1:0]         te_heavy;

  generate
    for (slot_index = 0; slot_index < S; slot_index = slot_index + 1) begin : g_geom
      localparam integer LAST = sm_cfg_words(slot_index) - 1;
      localparam integer WIDTH = sm_cfg_width(slot_index);
      localparam integer TWO_PORT = sm_cfg_two_port(slot_index);

      assign te_last_addr[slot_index] = LAST[SM_ADDR_W-1:0];
      assign te_data_mask[slot_index] = {SM_DATA_W{1'b1}} >> (SM_DATA_W - WIDTH);
      assign te_two_port[slot_index]  = (TWO_PORT != 0);
      assign te_heavy[slot_index]     =
          ({{(SM_TOK_W - SM_WEIGHT_W) {1'b0}}, slot_weight[slot_index*SM_WEIGHT_W+:SM_WEIGHT_W]} > budget);
    end
  endgenerate

  wire [R-1:0] te_rom_heavy;

  generate
    for (slot_index = 0; slot_index < R; slot_index = slot_index + 1) begin : g_rom_geom
      assign te_rom_heavy[slot_index] =
          ({{(SM_TOK_W - SM_WEIGHT_W) {1'b0}}, rom_weight[slot_index*SM_WEIGHT_W+:SM_WEIGHT_W]} > budget);
    end
  endgenerate

  // ==========================================================================
  // Register state
  // ==========================================================================
  reg  [1:0]             te_port_q;
  reg  [SM_TE_N_W-1:0]   te_share_n_q;
  reg  [SM_TE_WIN_W-1:0] te_share_w_q;
  reg  [S-1:0]           te_slots_q;
  reg                    te_busy_q;
  reg                    te_done_q;
  reg                    te_failed_q;
  reg                    te_aborted_q;
  reg  [SM_SLOT_W-1:0]   te_slot_q;
  reg                    te_rom_sess_q;
  reg  [SM_ROM_W-1:0]    te_rom_q;
  reg  [S-1:0]           te_fail_q;
  reg  [31:0]            te_fail_addr_q;
  reg  [S-1:0]           te_qtimed_q;

  // ==========================================================================
  // Access decode
  // ==========================================================================
  wire [SM_PADDR_W-1:0] te_word;
  wire                  te_wr;
  wire [31:0]           te_lanes;
  wire [31:0]           te_wr_bits;
  wire                  te_wr_ok;

  wire [31:0] te_ctrl_view   = {26'd0, te_port_q, 4'd0};
  wire [31:0] te_share_view  = {6'd0, te_share_w_q, 11'd0, te_share_n_q};
  wire [31:0] te_slots_view  = {{(32 - S) {1'b0}}, te_slots_q};
  wire [SM_SLOT_W-1:0] te_status_slot = te_rom_sess_q ? {{(SM_SLOT_W - SM_ROM_W) {1'b0}}, te_rom_q}
                                                      : te_slot_q;
  wire [31:0] te_status_view = {19'd0, te_rom_sess_q, te_status_slot, 3'd0, sess_req & sess_grant,
                                te_aborted_q, te_failed_q, te_done_q, te_busy_q};

  // written value under the byte lanes, of which only the fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] te_ctrl_new  = (te_ctrl_view & ~te_lanes) | te_wr_bits;
  wire [31:0] te_share_new = (te_share_view & ~te_lanes) | te_wr_bits;
  wire [31:0] te_slots_new = (te_slots_view & ~te_lanes) | te_wr_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SM_TE_N_W-1:0]   te_new_n    = te_share_new[SM_TE_SHARE_N_LSB+:SM_TE_N_W];
  wire [SM_TE_WIN_W-1:0] te_new_w    = te_share_new[SM_TE_SHARE_W_LSB+:SM_TE_WIN_W];
  wire [1:0]             te_new_port = te_ctrl_new[SM_TE_CTRL_PORT_LSB+:2];

  reg         te_hit;
  reg         te_read_only;
  reg         te_locked;
  reg  [31:0] te_rd_val;

  always @(*) begin
    te_hit       = 1'b1;
    te_read_only = 1'b0;
    te_locked    = 1'b0;
    te_rd_val    = 32'd0;
    case (te_word)
      SM_REG_TE_CTRL: te_rd_val = te_ctrl_view;
      SM_REG_TE_SHARE: begin
        te_locked = 1'b1;
        te_rd_val = te_share_view;
      end
      SM_REG_TE_SLOTS: begin
        te_locked = 1'b1;
        te_rd_val = te_slots_view;
      end
      SM_REG_TE_STATUS: begin
        te_read_only = 1'b1;
        te_rd_val    = te_status_view;
      end
      SM_REG_TE_FAIL: begin
        te_read_only = 1'b1;
        te_rd_val    = {{(32 - S) {1'b0}}, te_fail_q};
      end
      SM_REG_TE_FAIL_ADDR: begin
        te_read_only = 1'b1;
        te_rd_val    = te_fail_addr_q;
      end
      SM_REG_TE_QTIMED: begin
        te_read_only = 1'b1;
        te_rd_val    = {{(32 - S) {1'b0}}, te_qtimed_q};
      end
      default: te_hit = 1'b0;
    endcase
  end

  // ==========================================================================
  // Commands and START checks
  // ==========================================================================
  // A write with both START and ABORT set is refused, as on CTRL.
  wire te_ctrl_wr  = te_wr & (te_word == SM_REG_TE_CTRL);
  wire te_go_start = te_ctrl_wr & reg_wdata[SM_TE_CTRL_START] & reg_strb[0];
  wire te_go_abort = te_ctrl_wr & reg_wdata[SM_TE_CTRL_ABORT] & reg_strb[0];

  wire te_share_ok = (te_share_n_q != {SM_TE_N_W{1'b0}})
                   & (te_share_n_q <= SM_TE_SHARE_MAX[SM_TE_N_W-1:0])
                   & ({{(SM_TE_WIN_W - SM_TE_N_W) {1'b0}}, te_share_n_q} <= te_share_w_q);
  wire te_slots_ok = ((te_slots_q != {S{1'b0}}) | (rom_te_slots != {R{1'b0}}))
                   & ~(|(te_slots_q & ~slot_enable))
                   & ~(|(te_slots_q & te_heavy))
                   & ~(|(rom_te_slots & ~rom_enable))
                   & ~(|(rom_te_slots & te_rom_heavy));
  wire te_start_ok = ~te_busy_q & ~march_busy & ~testmode_en & ~repair_loading & ~repair_busy
                   & te_share_ok & te_slots_ok & (te_new_port != SM_TE_PORT_RSVD);

  wire te_cmd_refused = te_go_start & (te_go_abort | ~te_start_ok);

  assign te_start = te_wr_ok & te_go_start;
  wire te_abort = te_wr_ok & te_go_abort & te_busy_q;

  // ==========================================================================
  // Register writes and response
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_port_q    <= SM_TE_PORT_A;
      te_share_n_q <= SM_TE_SHARE_RESET[SM_TE_SHARE_N_LSB+:SM_TE_N_W];
      te_share_w_q <= SM_TE_SHARE_RESET[SM_TE_SHARE_W_LSB+:SM_TE_WIN_W];
      te_slots_q   <= {S{1'b0}};
    end else if (te_wr_ok) begin
      case (te_word)
        SM_REG_TE_CTRL: te_port_q <= te_new_port;
        SM_REG_TE_SHARE: begin
          te_share_n_q <= te_new_n;
          te_share_w_q <= te_new_w;
        end
        SM_REG_TE_SLOTS: te_slots_q <= te_slots_new[S-1:0];
        default: ;
      endcase
    end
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
      .word      (te_word),
      .wr        (te_wr),
      .lane_mask (te_lanes),
      .wr_bits   (te_wr_bits),
      .hit       (te_hit),
      .read_only (te_read_only),
      .locked    (te_locked),
      .lock      (te_busy_q),
      .refused   (te_cmd_refused),
      .rd_val    (te_rd_val),
      .wr_ok     (te_wr_ok)
  );

  // ==========================================================================
  // Run control
  // ==========================================================================
  reg  [2:0]           te_state_q;
  reg  [S-1:0]         te_left_q;
  reg  [R-1:0]         te_rom_left_q;
  reg  [1:0]           te_run_port_q;
  reg                  te_abort_q;

  // lowest memory still to test
  reg                  te_left_any;
  reg  [SM_SLOT_W-1:0] te_left_first;
  integer              slot_scan;

  always @(*) begin
    te_left_any   = 1'b0;
    te_left_first = {SM_SLOT_W{1'b0}};
    for (slot_scan = S - 1; slot_scan >= 0; slot_scan = slot_scan - 1) begin
      if (te_left_q[slot_scan]) begin
        te_left_any   = 1'b1;
        te_left_first = slot_scan[SM_SLOT_W-1:0];
      end
    end
  end

  wire [R-1:0] te_rom_bit;

  generate
    for (slot_index = 0; slot_index < R; slot_index = slot_index + 1) begin : g_rom_bit
      assign te_rom_bit[slot_index] = (te_rom_q == slot_index);
    end
  endgenerate

  // lowest ROM still to test, after every RAM slot
  reg                  te_rom_left_any;
  reg  [SM_ROM_W-1:0]  te_rom_left_first;
  integer              rom_scan;

  always @(*) begin
    te_rom_left_any   = 1'b0;
    te_rom_left_first = {SM_ROM_W{1'b0}};
    for (rom_scan = R - 1; rom_scan >= 0; rom_scan = rom_scan - 1) begin
      if (te_rom_left_q[rom_scan]) begin
        te_rom_left_any   = 1'b1;
        te_rom_left_first = rom_scan[SM_ROM_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Word pipeline
  // ==========================================================================
  wire                 te_word_idle;
  wire                 te_last_word;
  wire                 te_drained;
  wire                 te_mismatch;
  wire [SM_ADDR_W-1:0] te_fail_word_addr;
  wire                 te_fail_port;
  wire [BIT_CNT_W-1:0] te_fail_bit;

  // An ARM not taken yet is dropped by ABORT or a hold, because it has not
  // touched the memory. A taken word runs through its RESTORE.
  wire te_read_allow = (te_state_q == ST_RUN) & sess_grant & ~sess_hold & ~te_abort_q;
  wire te_arm_allow  = te_read_allow & ~te_rom_sess_q;

  wire [S-1:0]           te_ram_dir_req;
  wire [SM_DOP_W-1:0]    te_ram_dir_op;
  wire                   te_ram_dir_port;
  wire [SM_ADDR_W-1:0]   te_ram_dir_addr;
  wire                   te_share_allow;
  wire                   te_rom_take;

  sm_te_word u_word (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (te_start),
      .sess_begin(te_state_q == ST_PICK),
      .arm_allow (te_arm_allow),
      .slot      (te_slot_q),
      .run_port  (te_run_port_q),
      .two_port  (te_two_port[te_slot_q]),
      .last_addr (te_last_addr[te_slot_q]),
      .data_mask (te_data_mask[te_slot_q]),
      .share_n   (te_share_n_q),
      .share_w   (te_share_w_q),
      .ext_take  (te_rom_take),
      .share_allow(te_share_allow),
      .log_en    (log_en),
      .fifo_clr  (fifo_clr),
      .dir_req   (te_ram_dir_req),
      .dir_op    (te_ram_dir_op),
      .dir_port  (te_ram_dir_port),
      .dir_addr  (te_ram_dir_addr),
      .dir_wdata (dir_wdata),
      .dir_be    (dir_be),
      .dir_ready (dir_ready[S-1:0]),
      .dir_rdata (dir_rdata[S*SM_DATA_W-1:0]),
      .rec_valid (rec_valid),
      .rec_data  (rec_data),
      .rec_ready (rec_ready),
      .word_idle (te_word_idle),
      .last_word (te_last_word),
      .drained   (te_drained),
      .fail_event(te_mismatch),
      .fail_addr (te_fail_word_addr),
      .fail_port (te_fail_port),
      .fail_bit  (te_fail_bit)
  );

  // ==========================================================================
  // ROM passes
  // ==========================================================================
  // The signature starts over in the first request cycle of each pass,
  // before any read of it can be taken.
  reg                  te_rom_begin_q;
  wire [R-1:0]         te_rom_dir_req;
  wire [SM_ADDR_W-1:0] te_rom_dir_addr;
  wire                 te_rom_idle;
  wire                 te_rom_all_taken;
  wire                 te_rom_compared;
  wire                 te_rom_mismatch;

  sm_te_rom u_rom (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (te_start),
      .pass_begin (te_rom_begin_q),
      .pass_rom   (te_rom_q),
      .read_allow (te_read_allow & te_rom_sess_q),
      .share_allow(te_share_allow),
      .dir_ready  (dir_ready[C-1:S]),
      .sig_done   (sig_done),
      .sig_fail   (sig_fail),
      .dir_req    (te_rom_dir_req),
      .dir_addr   (te_rom_dir_addr),
      .take       (te_rom_take),
      .sig_init   (rom_sig_init),
      .sig_cmp    (rom_sig_cmp),
      .word_idle  (te_rom_idle),
      .all_taken  (te_rom_all_taken),
      .compared   (te_rom_compared),
      .mismatch   (te_rom_mismatch)
  );

  wire te_idle = te_word_idle & te_rom_idle;

  // A RAM session ends once the last RESTORE has been at the macro pins. The
  // last compare and record may still be under way, and the run waits for
  // them. A ROM pass ends only after its compare, or on ABORT with a read
  // not taken, which compares nothing.
  wire te_ram_over  = te_last_word | te_abort_q;
  wire te_rom_over  = te_rom_compared | (te_abort_q & ~te_rom_all_taken);
  wire te_sess_over = (te_state_q == ST_RUN) & te_idle & (te_rom_sess_q ? te_rom_over : te_ram_over);

  // A session with nothing left to issue shows no word idle until it ends,
  // so a hold keeps its tokens to that end and no token request follows an
  // ABORT. The accept pulse counts, because a request wanted in its cycle
  // would rise after the ABORT.
  wire te_closing = ((te_state_q == ST_RUN) & te_rom_sess_q & te_rom_all_taken)
                  | (((te_state_q == ST_REQ) | (te_state_q == ST_RUN)) & (te_abort | te_abort_q));

  // ==========================================================================
  // Run state machine
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_state_q    <= ST_IDLE;
      te_left_q     <= {S{1'b0}};
      te_run_port_q <= SM_TE_PORT_A;
      te_abort_q    <= 1'b0;
      te_busy_q     <= 1'b0;
      te_done_q     <= 1'b0;
      te_aborted_q  <= 1'b0;
      te_slot_q     <= {SM_SLOT_W{1'b0}};
      te_qtimed_q   <= {S{1'b0}};
      te_rom_left_q <= {R{1'b0}};
      te_rom_sess_q <= 1'b0;
      te_rom_q      <= {SM_ROM_W{1'b0}};
    end else if (te_start) begin
      te_state_q    <= ST_PICK;
      te_left_q     <= te_slots_q;
      te_rom_left_q <= rom_te_slots;
      te_run_port_q <= te_new_port;
      te_abort_q    <= 1'b0;
      te_busy_q     <= 1'b1;
      te_done_q     <= 1'b0;
      te_aborted_q  <= 1'b0;
      te_qtimed_q   <= {S{1'b0}};
    end else begin
      if (te_abort) begin
        te_abort_q <= 1'b1;
      end

      case (te_state_q)
        ST_PICK: begin
          if (te_abort_q || !(te_left_any || te_rom_left_any)) begin
            te_state_q <= ST_FINISH;
          end else if (te_left_any) begin
            te_slot_q     <= te_left_first;
            te_rom_sess_q <= 1'b0;
            te_state_q    <= ST_REQ;
          end else begin
            te_rom_q      <= te_rom_left_first;
            te_rom_sess_q <= 1'b1;
            te_state_q    <= ST_REQ;
          end
        end

        // the scheduler drops a request that timed out, so no done pulse
        ST_REQ: begin
          if (sess_qtimed) begin
            if (te_rom_sess_q) begin
              te_rom_left_q <= te_rom_left_q & ~te_rom_bit;
            end else begin
              te_qtimed_q[te_slot_q] <= 1'b1;
              te_left_q[te_slot_q]   <= 1'b0;
            end
            te_state_q <= ST_PICK;
          end else if (te_abort_q) begin
            te_state_q <= ST_END;
          end else if (sess_grant) begin
            te_state_q <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (te_sess_over) begin
            te_state_q <= ST_END;
          end
        end

        ST_END: begin
          if (te_rom_sess_q) begin
            te_rom_left_q <= te_rom_left_q & ~te_rom_bit;
          end else begin
            te_left_q[te_slot_q] <= 1'b0;
          end
          te_state_q <= ST_PICK;
        end

        ST_FINISH: begin
          if (te_drained) begin
            te_state_q   <= ST_IDLE;
            te_busy_q    <= 1'b0;
            te_done_q    <= 1'b1;
            te_aborted_q <= te_abort_q;
          end
        end

        default: te_state_q <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Fail status
  // ==========================================================================
  // A ROM mismatch names the ROM alone, its address and bit fields are 0.
  reg [31:0] te_rom_fail_addr;

  always @(*) begin
    te_rom_fail_addr = 32'd0;
    te_rom_fail_addr[SM_TFA_VALID] = 1'b1;
    te_rom_fail_addr[SM_TFA_ROM] = 1'b1;
    te_rom_fail_addr[SM_TFA_SLOT_LSB+:SM_ROM_W] = te_rom_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_failed_q    <= 1'b0;
      te_fail_q      <= {S{1'b0}};
      te_fail_addr_q <= 32'd0;
    end else if (te_start) begin
      te_failed_q    <= 1'b0;
      te_fail_q      <= {S{1'b0}};
      te_fail_addr_q <= 32'd0;
    end else if (te_mismatch) begin
      te_failed_q          <= 1'b1;
      te_fail_q[te_slot_q] <= 1'b1;
      if (!te_fail_addr_q[SM_TFA_VALID]) begin
        te_fail_addr_q <= {1'b1, 5'd0, te_fail_port, te_slot_q, te_fail_bit, te_fail_word_addr};
      end
    end else if (te_rom_mismatch) begin
      te_failed_q <= 1'b1;
      if (!te_fail_addr_q[SM_TFA_VALID]) begin
        te_fail_addr_q <= te_rom_fail_addr;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign sess_req  = (te_state_q == ST_REQ) | (te_state_q == ST_RUN) | (te_state_q == ST_END);
  assign sess_slot = te_rom_sess_q ? (ROM_BASE + {{(SM_CAND_W - SM_ROM_W) {1'b0}}, te_rom_q})
                                   : {{(SM_CAND_W - SM_SLOT_W) {1'b0}}, te_slot_q};
  assign sess_done = (te_state_q == ST_END);
  assign word_idle = te_idle & ~te_closing;

  // the rise of DONE is the end of a run
  reg te_done_pulse_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_done_pulse_q <= 1'b0;
      te_rom_begin_q  <= 1'b0;
    end else begin
      te_done_pulse_q <= (te_state_q == ST_FINISH) & te_drained;
      te_rom_begin_q  <= (te_state_q == ST_PICK) & ~te_abort_q & ~te_left_any & te_rom_left_any;
    end
  end

  // A ROM read needs no data here, because its word enters the collar's
  // signature.
  /* verilator lint_off UNUSEDSIGNAL */
  wire te_rom_rdata_unused = ^dir_rdata[C*SM_DATA_W-1:S*SM_DATA_W];
  /* verilator lint_on UNUSEDSIGNAL */

  wire te_rom_req = |te_rom_dir_req;

  assign dir_req    = {te_rom_dir_req, te_ram_dir_req};
  assign dir_op     = te_rom_req ? SM_DOP_SREAD : te_ram_dir_op;
  assign dir_port   = te_ram_dir_port & ~te_rom_req;
  assign dir_addr   = te_rom_req ? te_rom_dir_addr : te_ram_dir_addr;

  // the scheduler's timeout while the request was a ROM's
  assign rom_qtimed = te_rom_bit & {R{(te_state_q == ST_REQ) & te_rom_sess_q & sess_qtimed}};

  assign busy       = te_busy_q;
  assign done_event = te_done_pulse_q;
  assign fail_event = te_mismatch | te_rom_mismatch;
  assign alarm      = |te_fail_q;

endmodule
