// ============================================================================
// sm_te_word.v : in-field word issue, check and fail records
// ============================================================================
module sm_te_word (
    clk,
    rst_n,
    clear,
    sess_begin,
    arm_allow,
    slot,
    run_port,
    two_port,
    last_addr,
    data_mask,
    share_n,
    share_w,
    ext_take,
    share_allow,
    log_en,
    fifo_clr,
    dir_req,
    dir_op,
    dir_port,
    dir_addr,
    dir_wdata,
    dir_be,
    dir_ready,
    dir_rdata,
    rec_valid,
    rec_data,
    rec_ready,
    word_idle,
    last_word,
    drained,
    fail_event,
    fail_addr,
    fail_port,
    fail_bit
);

  `include "sm_defs.vh"

  // ==========================================================================
  // Sizes and operations
  // ==========================================================================
  // verilog_format: off (constants and ports)
  localparam S         = SM_SLOTS;
  localparam BIT_CNT_W = SM_BIT_W;

  localparam [1:0] OP_ARM     = 2'd0;
  localparam [1:0] OP_CPL     = 2'd1;
  localparam [1:0] OP_CHECK   = 2'd2;
  localparam [1:0] OP_RESTORE = 2'd3;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                   clk;
  input  wire                   rst_n;
  input  wire                   clear;
  input  wire                   sess_begin;
  input  wire                   arm_allow;

  // session and memory
  input  wire [SM_SLOT_W-1:0]   slot;
  input  wire [1:0]             run_port;
  input  wire                   two_port;
  input  wire [SM_ADDR_W-1:0]   last_addr;
  input  wire [SM_DATA_W-1:0]   data_mask;
  input  wire [SM_TE_N_W-1:0]   share_n;
  input  wire [SM_TE_WIN_W-1:0] share_w;
  // ROM reads of the run, which take from the same share
  input  wire                   ext_take;
  output wire                   share_allow;
  input  wire                   log_en;
  input  wire                   fifo_clr;

  // collar direct-access port
  output wire [S-1:0]           dir_req;
  output wire [SM_DOP_W-1:0]    dir_op;
  output wire                   dir_port;
  output wire [SM_ADDR_W-1:0]   dir_addr;
  output wire [SM_DATA_W-1:0]   dir_wdata;
  output wire [SM_BE_W-1:0]     dir_be;
  input  wire [S-1:0]           dir_ready;
  input  wire [S*SM_DATA_W-1:0] dir_rdata;

  // fail record to the fail FIFO
  output wire                   rec_valid;
  output wire [SM_REC_W-1:0]    rec_data;
  input  wire                   rec_ready;

  // word and check state
  output wire                   word_idle;
  output wire                   last_word;
  output wire                   drained;
  output wire                   fail_event;
  output wire [SM_ADDR_W-1:0]   fail_addr;
  output wire                   fail_port;
  output wire [BIT_CNT_W-1:0]   fail_bit;
  // verilog_format: on

  genvar slot_index;

  // ==========================================================================
  // Word state
  // ==========================================================================
  reg  [1:0]             te_op_q;
  reg  [SM_ADDR_W-1:0]   te_addr_q;
  reg                    te_last_word_q;
  reg                    te_v_ready_q;
  reg  [SM_DATA_W-1:0]   te_value_q;
  reg                    te_idle_q;
  reg                    te_restore_s1_q;
  reg  [SM_DIR_LAT-1:0]  te_arm_pipe_q;
  reg  [SM_DIR_LAT-1:0]  te_check_pipe_q;
  reg                    te_check_end_q;
  reg  [SM_ADDR_W-1:0]   te_check_addr_q;
  reg                    te_check_port_q;

  wire te_word_port = two_port
                    & ((run_port == SM_TE_PORT_B) | ((run_port == SM_TE_PORT_ALT) & te_addr_q[0]));

  // ==========================================================================
  // Record registers
  // ==========================================================================
  // Two fail records can wait for the FIFO, the head in entry 0. Only the
  // newest one can still wait for its word's RESTORE.
  reg  [1:0]             te_rec_count_q;
  reg  [SM_REC_W-1:0]    te_rec_data_q   [0:1];
  reg  [1:0]             te_rec_restored_q;
  reg                    te_rec_last_q;

  // A compare is pending from the cycle after the CHECK take to the cycle its
  // result comes out of the compare, inclusive.
  wire te_check_busy = (|te_check_pipe_q) | te_check_end_q;

  // The next word starts before the last compare is known only with both
  // record registers free, and never while the last word's own record waits.
  wire te_rec_allow  = (te_rec_count_q == 2'd0) | (~te_check_busy & ~te_rec_last_q);

  // ==========================================================================
  // Operation requests
  // ==========================================================================
  wire te_share_allow;
  wire te_op_arm     = (te_op_q == OP_ARM);
  wire te_op_cpl     = (te_op_q == OP_CPL);
  wire te_op_restore = (te_op_q == OP_RESTORE);

  wire te_request = te_share_allow
                  & (te_op_arm ? (arm_allow & ~te_last_word_q & te_rec_allow) :
                     te_op_cpl ? te_v_ready_q : 1'b1);
  wire te_take         = te_request & dir_ready[slot];
  wire te_arm_take     = te_take & te_op_arm;
  wire te_check_take   = te_take & (te_op_q == OP_CHECK);
  wire te_restore_take = te_take & te_op_restore;

  sm_te_share u_share (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .share_n(share_n),
      .share_w(share_w),
      .take   (te_take | ext_take),
      .allow  (te_share_allow)
  );

  // ==========================================================================
  // Issue order and word address
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_op_q         <= OP_ARM;
      te_addr_q       <= {SM_ADDR_W{1'b0}};
      te_last_word_q  <= 1'b0;
      te_idle_q       <= 1'b1;
      te_restore_s1_q <= 1'b0;
    end else begin
      te_restore_s1_q <= te_restore_take;

      if (te_take) begin
        te_op_q <= te_op_q + 1'b1;
      end

      if (sess_begin) begin
        te_addr_q      <= {SM_ADDR_W{1'b0}};
        te_last_word_q <= 1'b0;
      end else if (te_restore_take) begin
        te_addr_q      <= te_addr_q + 1'b1;
        te_last_word_q <= (te_addr_q == last_addr);
      end

      // idle again once the RESTORE has been at the macro pins
      if (te_arm_take) begin
        te_idle_q <= 1'b0;
      end else if (te_restore_s1_q) begin
        te_idle_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read returns
  // ==========================================================================
  // Read data comes back exactly SM_DIR_LAT cycles after the take, so a
  // delay line of the takes tells which read the data belongs to. v is
  // registered before the complement is formed, which keeps the collars'
  // read path apart from the CPL write data.
  wire [SM_DATA_W-1:0] te_rdata = dir_rdata[slot*SM_DATA_W+:SM_DATA_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_arm_pipe_q   <= {SM_DIR_LAT{1'b0}};
      te_check_pipe_q <= {SM_DIR_LAT{1'b0}};
      te_check_end_q  <= 1'b0;
      te_v_ready_q    <= 1'b0;
    end else begin
      te_arm_pipe_q   <= {te_arm_pipe_q[SM_DIR_LAT-2:0], te_arm_take};
      te_check_pipe_q <= {te_check_pipe_q[SM_DIR_LAT-2:0], te_check_take};
      te_check_end_q  <= te_check_pipe_q[SM_DIR_LAT-1];
      if (te_arm_pipe_q[SM_DIR_LAT-1]) begin
        te_v_ready_q <= 1'b1;
      end else if (te_take && te_op_cpl) begin
        te_v_ready_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (te_arm_pipe_q[SM_DIR_LAT-1]) begin
      te_value_q <= te_rdata & data_mask;
    end
  end

  always @(posedge clk) begin
    if (te_check_take) begin
      te_check_addr_q <= te_addr_q;
      te_check_port_q <= te_word_port;
    end
  end

  // ==========================================================================
  // Check compare
  // ==========================================================================
  // The next word's v loads at the earliest four cycles after the CHECK data,
  // so te_value_q still holds this word's v at the compare.
  wire                 te_mismatch;
  wire                 te_multi;
  wire [BIT_CNT_W-1:0] te_fail_bit;

  /* verilator lint_off PINCONNECTEMPTY */
  sm_collar_cmp u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmp_en     (te_check_pipe_q[SM_DIR_LAT-1]),
      .rdata      ({1'b0, te_rdata}),
      .expect_data({1'b0, ~te_value_q}),
      .cmp_mask   ({1'b0, data_mask}),
      .fail_valid (te_mismatch),
      .fail_vec   (),
      .fail_bit   (te_fail_bit),
      .fail_multi (te_multi)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [31:0] te_fail_word0 = {1'b1, te_check_port_q, SM_TE_REC_ELEM, slot, te_multi, te_fail_bit,
                               te_check_addr_q};
  wire [SM_REC_W-33:0] te_fail_word1 = {{(SM_REC_W - 32 - SM_PHASE_W) {1'b0}}, SM_TE_REC_PHASE};

  // ==========================================================================
  // Record queue
  // ==========================================================================
  // A record is offered once its word's RESTORE has been taken. FIFO_CLR
  // drops the records that wait and one made in the same cycle.
  wire       te_rec_pop   = rec_valid & rec_ready;
  wire       te_rec_push  = te_mismatch & log_en & ~fifo_clr;
  wire       te_push_done = ~te_op_restore | te_restore_take;
  wire [1:0] te_rec_left  = te_rec_count_q - {1'b0, te_rec_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_rec_count_q    <= 2'd0;
      te_rec_restored_q <= 2'b00;
      te_rec_last_q     <= 1'b0;
    end else if (clear || fifo_clr) begin
      te_rec_count_q    <= 2'd0;
      te_rec_restored_q <= 2'b00;
      te_rec_last_q     <= 1'b0;
    end else begin
      te_rec_count_q <= te_rec_left + {1'b0, te_rec_push};

      if (te_rec_pop) begin
        te_rec_restored_q <= {1'b0, te_rec_restored_q[1]};
      end
      if (te_restore_take) begin
        te_rec_restored_q <= 2'b11;
      end
      if (te_rec_push) begin
        te_rec_restored_q[te_rec_left[0]] <= te_push_done;
      end

      if (te_rec_push) begin
        te_rec_last_q <= 1'b1;
      end else if (te_check_end_q || (te_rec_left == 2'd0)) begin
        te_rec_last_q <= 1'b0;
      end
    end
  end

  // Entry 1 moves up on a pop. A push lands in the first free entry after it.
  always @(posedge clk) begin
    if (te_rec_pop) begin
      te_rec_data_q[0] <= te_rec_data_q[1];
    end
    if (te_rec_push) begin
      te_rec_data_q[te_rec_left[0]] <= {te_fail_word1, te_fail_word0};
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  generate
    for (slot_index = 0; slot_index < S; slot_index = slot_index + 1) begin : g_dir
      assign dir_req[slot_index] = te_request & (slot == slot_index);
    end
  endgenerate

  reg [SM_DOP_W-1:0] te_dir_op;

  always @(*) begin
    case (te_op_q)
      OP_ARM:   te_dir_op = SM_DOP_ARM;
      OP_CPL:   te_dir_op = SM_DOP_CPL;
      OP_CHECK: te_dir_op = SM_DOP_CHECK;
      default:  te_dir_op = SM_DOP_RESTORE;
    endcase
  end

  assign share_allow = te_share_allow;

  assign dir_op    = te_dir_op;
  assign dir_port  = te_word_port;
  assign dir_addr  = te_addr_q;
  assign dir_wdata = te_op_cpl ? ~te_value_q : {SM_DATA_W{1'b0}};
  assign dir_be    = te_op_cpl ? {SM_BE_W{1'b1}} : {SM_BE_W{1'b0}};

  assign rec_valid = (te_rec_count_q != 2'd0) & te_rec_restored_q[0];
  assign rec_data  = te_rec_data_q[0];

  assign word_idle  = te_idle_q & ~te_arm_take;
  assign last_word  = te_last_word_q;
  assign drained    = ~te_check_busy & (te_rec_count_q == 2'd0);
  assign fail_event = te_mismatch;
  assign fail_addr  = te_check_addr_q;
  assign fail_port  = te_check_port_q;
  assign fail_bit   = te_fail_bit;

endmodule
