// ============================================================================
// sm_repair.v : repair registers, merge and repair commands
// ============================================================================
module sm_repair (
    clk,
    por_n,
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
    run_busy,
    te_busy,
    start,
    slot_done,
    fuse_rd_req,
    fuse_rd_addr,
    fuse_rd_data,
    fuse_rd_valid,
    fuse_pgm_req,
    fuse_pgm_addr,
    fuse_pgm_data,
    fuse_pgm_done,
    bira_feasible,
    bira_col_valid,
    bira_col_bit,
    bira_word_valid,
    bira_word_addr,
    word_valid,
    word_addr,
    col_valid,
    col_bit,
    raw,
    loading,
    busy,
    bira_en,
    bira_clear,
    repair_event,
    load_alarm
);

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"

  localparam S       = SM_SLOTS;
  localparam W       = SM_SPARE_WORDS;
  localparam A       = SM_ADDR_W;
  localparam ENTRY_W = 3;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                      clk;
  input  wire                      por_n;
  input  wire                      rst_n;

  // register access
  input  wire                      reg_valid;
  input  wire                      reg_write;
  input  wire [SM_PADDR_W-1:0]     reg_addr;
  input  wire [31:0]               reg_wdata;
  input  wire [3:0]                reg_strb;
  output wire                      reg_ready;
  output wire                      reg_rvalid;
  output wire [31:0]               reg_rdata;
  output wire                      reg_err;

  // run state
  input  wire                      run_busy;
  input  wire                      te_busy;
  input  wire                      start;
  input  wire [S-1:0]              slot_done;

  // fuse macro
  output wire                      fuse_rd_req;
  output wire [SM_FUSE_ADDR_W-1:0] fuse_rd_addr;
  input  wire [31:0]               fuse_rd_data;
  input  wire                      fuse_rd_valid;
  output wire                      fuse_pgm_req;
  output wire [SM_FUSE_ADDR_W-1:0] fuse_pgm_addr;
  output wire [31:0]               fuse_pgm_data;
  input  wire                      fuse_pgm_done;

  // analyzers
  input  wire [S-1:0]              bira_feasible;
  input  wire [S-1:0]              bira_col_valid;
  input  wire [S*SM_BIT_W-1:0]     bira_col_bit;
  input  wire [S*W-1:0]            bira_word_valid;
  input  wire [S*W*A-1:0]          bira_word_addr;

  // repair configuration
  output wire [S*W-1:0]            word_valid;
  output wire [S*W*A-1:0]          word_addr;
  output wire [S-1:0]              col_valid;
  output wire [S*SM_BIT_W-1:0]     col_bit;
  output wire                      raw;
  output wire                      loading;
  output wire                      busy;
  output wire                      bira_en;
  output reg                       bira_clear;

  // events
  output reg                       repair_event;
  output wire                      load_alarm;
  // verilog_format: on

  // ==========================================================================
  // Repair entries, on por_n
  // ==========================================================================
  // Each entry is a register of its own in the slot loop below.
  wire [            S*W-1:0] rep_wvalid_q;
  wire [            S*W-1:0] rep_wfused_q;
  wire [          S*W*A-1:0] rep_waddr_q;
  wire [              S-1:0] rep_cvalid_q;
  wire [              S-1:0] rep_cfused_q;
  wire [     S*SM_BIT_W-1:0] rep_cbit_q;
  wire [         S*8*32-1:0] rep_slot_table;

  // fuse sequencers
  wire                       rep_load_write;
  wire [      SM_SLOT_W-1:0] rep_load_slot;
  wire                       rep_load_kind;
  wire [ SM_SPARE_IDX_W-1:0] rep_load_entry;
  wire [                A-1:0] rep_load_index;
  wire [              S-1:0] rep_load_err;
  wire                       rep_loading;
  wire                       rep_loaded;
  wire                       rep_load_event;
  wire [  SM_FUSE_CNT_W-1:0] rep_fuse_used;
  wire                       rep_fuse_full;
  wire                       rep_pgm_start;
  wire                       rep_pgm_busy;
  wire                       rep_pgm_mark;
  wire [      SM_SLOT_W-1:0] rep_pgm_mark_slot;
  wire [        ENTRY_W-1:0] rep_pgm_mark_entry;
  wire                       rep_pgm_end;
  wire                       rep_pgm_end_full;
  wire                       rep_pgm_end_timeout;

  sm_repair_fuse u_fuse (
      .clk            (clk),
      .por_n          (por_n),
      .rst_n          (rst_n),
      .fuse_rd_req    (fuse_rd_req),
      .fuse_rd_addr   (fuse_rd_addr),
      .fuse_rd_data   (fuse_rd_data),
      .fuse_rd_valid  (fuse_rd_valid),
      .fuse_pgm_req   (fuse_pgm_req),
      .fuse_pgm_addr  (fuse_pgm_addr),
      .fuse_pgm_data  (fuse_pgm_data),
      .fuse_pgm_done  (fuse_pgm_done),
      .word_valid     (rep_wvalid_q),
      .word_fused     (rep_wfused_q),
      .word_addr      (rep_waddr_q),
      .col_valid      (rep_cvalid_q),
      .col_fused      (rep_cfused_q),
      .col_bit        (rep_cbit_q),
      .load_write     (rep_load_write),
      .load_slot      (rep_load_slot),
      .load_kind      (rep_load_kind),
      .load_entry     (rep_load_entry),
      .load_index     (rep_load_index),
      .load_err       (rep_load_err),
      .loading        (rep_loading),
      .loaded         (rep_loaded),
      .load_event     (rep_load_event),
      .fuse_used      (rep_fuse_used),
      .fuse_full      (rep_fuse_full),
      .pgm_start      (rep_pgm_start),
      .pgm_busy       (rep_pgm_busy),
      .pgm_mark       (rep_pgm_mark),
      .pgm_mark_slot  (rep_pgm_mark_slot),
      .pgm_mark_entry (rep_pgm_mark_entry),
      .pgm_end        (rep_pgm_end),
      .pgm_end_full   (rep_pgm_end_full),
      .pgm_end_timeout(rep_pgm_end_timeout)
  );

  // ==========================================================================
  // Register access decode
  // ==========================================================================
  localparam [SM_PADDR_W-1:0] SLOT_SPAN = SM_REPAIR_SLOT_STRIDE * S;
  localparam [SM_PADDR_W-1:0] FUSE_USED_W = SM_FUSE_USED_FULL + 1;

  wire [SM_PADDR_W-1:0] rep_word;
  wire                  rep_wr;
  // only REPAIR_MODE is written under the lane mask
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          31:0] rep_lane_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          31:0] rep_wr_bits;
  wire                  rep_wr_ok;

  wire [SM_PADDR_W-1:0] slot_offset = rep_word - SM_REG_REPAIR_SLOT;
  wire                  in_slot_window = (rep_word >= SM_REG_REPAIR_SLOT) && (slot_offset < SLOT_SPAN);
  wire [ SM_SLOT_W-1:0] reg_slot = slot_offset[8:5];
  wire [           2:0] reg_entry = slot_offset[4:2];

  // ==========================================================================
  // Mode, merge and status state, on the core reset
  // ==========================================================================
  reg [1:0] rep_mode_q;
  reg       rep_merge_busy_q;
  reg [1:0] rep_merge_count_q;
  reg       rep_merged_q;
  reg       rep_pgm_done_q;
  reg       rep_pgm_full_q;
  reg       rep_pgm_timeout_q;
  reg [S-1:0] rep_tested_q;
  reg       rep_bira_run_q;
  reg [S-1:0] rep_unfit_q;

  // allocations that do not fit the free entries, found by the merge
  wire [S-1:0] rep_merge_unfit;
  reg  [S-1:0] rep_merge_err_q;
  wire [S-1:0] rep_table_err = rep_load_err | rep_merge_err_q;

  wire rep_busy = rep_merge_busy_q || rep_pgm_busy;

  // ==========================================================================
  // Verdicts
  // ==========================================================================
  wire [S-1:0] rep_repairable = rep_tested_q & bira_feasible;
  wire [S-1:0] rep_unrepairable = (rep_tested_q & ~bira_feasible) | rep_unfit_q;

  // ==========================================================================
  // REPAIR_CTRL commands
  // ==========================================================================
  wire ctrl_wr = rep_wr && (rep_word == SM_REG_REPAIR_CTRL);
  wire cmd_merge = rep_wr_bits[SM_RCMD_MERGE];
  wire cmd_program = rep_wr_bits[SM_RCMD_PROGRAM];
  wire cmd_clear = rep_wr_bits[SM_RCMD_CLEAR];
  wire cmd_any = cmd_merge || cmd_program || cmd_clear;
  wire cmd_multi = (cmd_merge && cmd_program) || (cmd_merge && cmd_clear) || (cmd_program && cmd_clear);
  wire cmd_blocked = run_busy || te_busy || rep_loading || rep_busy;
  wire cmd_refused = ctrl_wr && cmd_any && (cmd_multi || cmd_blocked);
  wire cmd_taken = ctrl_wr && !cmd_refused;

  wire merge_fire = cmd_taken && cmd_merge;
  wire clear_fire = cmd_taken && cmd_clear;
  assign rep_pgm_start = cmd_taken && cmd_program;

  // The analyzer outputs account for fails four cycles old, so the merge
  // samples them a few cycles after the command.
  localparam [1:0] MERGE_APPLY = 2'd2;
  wire merge_apply = rep_merge_busy_q && (rep_merge_count_q == MERGE_APPLY);

  // ==========================================================================
  // Read mux and access type
  // ==========================================================================
  reg        rep_hit;
  reg        rep_read_only;
  reg        rep_locked;
  reg [31:0] rep_rd_val;

  always @(*) begin
    rep_hit       = 1'b1;
    rep_read_only = 1'b1;
    rep_locked    = 1'b0;
    rep_rd_val    = 32'd0;
    case (rep_word)
      SM_REG_REPAIR_CTRL: rep_read_only = 1'b0;
      SM_REG_REPAIR_MODE: begin
        rep_read_only = 1'b0;
        rep_locked    = 1'b1;
        rep_rd_val    = {30'd0, rep_mode_q};
      end
      SM_REG_REPAIR_STATUS: begin
        rep_rd_val = {
          24'd0,
          |rep_table_err,
          rep_pgm_timeout_q,
          rep_pgm_full_q,
          rep_pgm_done_q,
          rep_merged_q,
          rep_busy,
          rep_loaded,
          rep_loading
        };
      end
      SM_REG_LOAD_ERR: rep_rd_val = {{(32 - S) {1'b0}}, rep_table_err};
      SM_REG_REPAIRABLE: rep_rd_val = {{(32 - S) {1'b0}}, rep_repairable};
      SM_REG_UNREPAIRABLE: rep_rd_val = {{(32 - S) {1'b0}}, rep_unrepairable};
      SM_REG_FUSE_USED: begin
        rep_rd_val = {{(32 - FUSE_USED_W) {1'b0}}, rep_fuse_full, rep_fuse_used};
      end
      default: begin
        if (in_slot_window) begin
          rep_rd_val = rep_slot_table[{reg_slot, reg_entry}*32+:32];
        end else begin
          rep_hit = 1'b0;
        end
      end
    endcase
  end

  // ==========================================================================
  // Access checks and response
  // ==========================================================================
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
      .word      (rep_word),
      .wr        (rep_wr),
      .lane_mask (rep_lane_mask),
      .wr_bits   (rep_wr_bits),
      .hit       (rep_hit),
      .read_only (rep_read_only),
      .locked    (rep_locked),
      .lock      (run_busy),
      .refused   (cmd_refused),
      .rd_val    (rep_rd_val),
      .wr_ok     (rep_wr_ok)
  );

  // ==========================================================================
  // Mode, merge, status and verdict scope
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_mode_q        <= 2'd0;
      rep_merge_busy_q  <= 1'b0;
      rep_merge_count_q <= 2'd0;
      rep_merged_q      <= 1'b0;
      rep_pgm_done_q    <= 1'b0;
      rep_pgm_full_q    <= 1'b0;
      rep_pgm_timeout_q <= 1'b0;
      rep_tested_q      <= {S{1'b0}};
      rep_bira_run_q    <= 1'b0;
      rep_unfit_q       <= {S{1'b0}};
      bira_clear        <= 1'b0;
      repair_event      <= 1'b0;
    end else begin
      if (rep_wr_ok && (rep_word == SM_REG_REPAIR_MODE)) begin
        rep_mode_q <= (rep_mode_q & ~rep_lane_mask[1:0]) | rep_wr_bits[1:0];
      end

      // merge
      if (merge_fire) begin
        rep_merge_busy_q  <= 1'b1;
        rep_merge_count_q <= 2'd0;
      end else if (merge_apply) begin
        rep_merge_busy_q <= 1'b0;
      end else if (rep_merge_busy_q) begin
        rep_merge_count_q <= rep_merge_count_q + 1'b1;
      end

      // outcome of the last merge or program
      if (merge_fire || rep_pgm_start) begin
        rep_merged_q      <= 1'b0;
        rep_pgm_done_q    <= 1'b0;
        rep_pgm_full_q    <= 1'b0;
        rep_pgm_timeout_q <= 1'b0;
      end else begin
        if (merge_apply) rep_merged_q <= 1'b1;
        if (rep_pgm_end) begin
          rep_pgm_done_q    <= !rep_pgm_end_full && !rep_pgm_end_timeout;
          rep_pgm_full_q    <= rep_pgm_end_full;
          rep_pgm_timeout_q <= rep_pgm_end_timeout;
        end
      end

      // memories tested in the last run with the analyzers on
      // A run without the analyzers keeps the verdicts of the last one that
      // had them, as the analyzers took no fails in between.
      if (start) begin
        rep_bira_run_q <= rep_mode_q[SM_RMODE_BIRA_EN];
        if (rep_mode_q[SM_RMODE_BIRA_EN]) begin
          rep_tested_q <= {S{1'b0}};
          rep_unfit_q  <= {S{1'b0}};
        end
      end else if (clear_fire || merge_apply) begin
        rep_bira_run_q <= 1'b0;
        rep_tested_q   <= {S{1'b0}};
        rep_unfit_q    <= rep_merge_unfit;
      end else if (rep_bira_run_q) begin
        rep_tested_q <= rep_tested_q | slot_done;
      end

      bira_clear   <= (start && rep_mode_q[SM_RMODE_BIRA_EN]) || clear_fire || merge_apply;
      repair_event <= merge_apply || rep_pgm_end || rep_load_event;
    end
  end

  // The merge error is kept with LOAD_ERR on por_n.
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      rep_merge_err_q <= {S{1'b0}};
    end else begin
      rep_merge_err_q <= rep_merge_err_q | rep_merge_unfit;
    end
  end

  // ==========================================================================
  // Entry updates: fuse load, merge, program
  // ==========================================================================
  genvar m;
  generate
    for (m = 0; m < S; m = m + 1) begin : g_slot
      localparam [SM_SLOT_W-1:0] SLOT = m;

      wire [      W-1:0] valid = rep_wvalid_q[m*W+:W];
      wire [      W-1:0] new_valid = bira_word_valid[m*W+:W];
      wire [    W*A-1:0] new_addr = bira_word_addr[m*W*A+:W*A];
      wire               load_here = rep_load_write && (rep_load_slot == SLOT);
      wire               merge_take = merge_apply && rep_repairable[m];
      wire               mark_here = rep_pgm_mark && (rep_pgm_mark_slot == SLOT);

      // rank of each free entry among the free entries below it
      reg  [2*W-1:0] rank;
      reg  [    2:0] free_count;
      integer e;
      integer j;

      always @(*) begin
        rank       = {(2 * W) {1'b0}};
        free_count = 3'd0;
        for (e = 0; e < W; e = e + 1) begin
          for (j = 0; j < e; j = j + 1) begin
            rank[e*2+:2] = rank[e*2+:2] + {1'b0, !valid[j]};
          end
          free_count = free_count + {2'b00, !valid[e]};
        end
      end

      // New word p lands in the free entry of rank p, so a word at or above
      // the free count, or a new column over a valid one, would be lost. Such
      // an allocation is refused whole.
      wire fit_words = ((new_valid >> free_count) == {W{1'b0}});
      wire fit_col   = !(bira_col_valid[m] && rep_cvalid_q[m]);
      wire merge_here = merge_take && fit_words && fit_col;

      assign rep_merge_unfit[m] = merge_take && !(fit_words && fit_col);

      genvar k;
      for (k = 0; k < W; k = k + 1) begin : g_word
        localparam [SM_SPARE_IDX_W-1:0] ENTRY = k;
        localparam [ENTRY_W-1:0] MARK_ENTRY = k;

        wire [1:0] pick = rank[k*2+:2];
        wire       load_word = load_here && !rep_load_kind && (rep_load_entry == ENTRY);
        wire       merge_word = merge_here && !valid[k] && new_valid[pick];

        wire       mark_word = mark_here && (rep_pgm_mark_entry == MARK_ENTRY);

        sm_repair_entry #(
            .INDEX_W(A)
        ) u_word (
            .clk        (clk),
            .por_n      (por_n),
            .load       (load_word),
            .load_index (rep_load_index),
            .merge      (merge_word),
            .merge_index(new_addr[pick*A+:A]),
            .mark       (mark_word),
            .valid      (rep_wvalid_q[m*W+k]),
            .fused      (rep_wfused_q[m*W+k]),
            .index      (rep_waddr_q[(m*W+k)*A+:A])
        );

        assign rep_slot_table[(m*8+k)*32+:32] = {
          14'd0,
          rep_wfused_q[m*W+k],
          rep_wvalid_q[m*W+k],
          {(16 - A) {1'b0}},
          rep_waddr_q[(m*W+k)*A+:A]
        };
      end

      localparam [ENTRY_W-1:0] COL_ENTRY = W;

      wire load_col = load_here && rep_load_kind;
      wire merge_col = merge_here && !rep_cvalid_q[m] && bira_col_valid[m];

      wire mark_col = mark_here && (rep_pgm_mark_entry == COL_ENTRY);

      sm_repair_entry #(
          .INDEX_W(SM_BIT_W)
      ) u_col (
          .clk        (clk),
          .por_n      (por_n),
          .load       (load_col),
          .load_index (rep_load_index[SM_BIT_W-1:0]),
          .merge      (merge_col),
          .merge_index(bira_col_bit[m*SM_BIT_W+:SM_BIT_W]),
          .mark       (mark_col),
          .valid      (rep_cvalid_q[m]),
          .fused      (rep_cfused_q[m]),
          .index      (rep_cbit_q[m*SM_BIT_W+:SM_BIT_W])
      );

      // REPAIR[m][4..7]; the analyzer's allocation shows only while repairable
      wire               alloc = rep_repairable[m];
      wire [SM_BIT_W-1:0] alloc_col_bit = bira_col_bit[m*SM_BIT_W+:SM_BIT_W] & {SM_BIT_W{alloc}};
      wire               alloc_col_valid = bira_col_valid[m] && alloc;
      wire [W-1:0]       alloc_valid = new_valid & {W{alloc}};
      wire [W*A-1:0]     alloc_addr = new_addr & {(W * A) {alloc}};

      assign rep_slot_table[(m*8+4)*32+:32] =
          {14'd0, rep_cfused_q[m], rep_cvalid_q[m], {(16 - SM_BIT_W) {1'b0}}, rep_cbit_q[m*SM_BIT_W+:SM_BIT_W]};
      assign rep_slot_table[(m*8+5)*32+:32] =
          {15'd0, alloc_col_valid, {(16 - SM_BIT_W) {1'b0}}, alloc_col_bit};
      assign rep_slot_table[(m*8+6)*32+:32] =
          {alloc_valid[1], 1'b0, alloc_addr[A+:A], alloc_valid[0], 1'b0, alloc_addr[0+:A]};
      assign rep_slot_table[(m*8+7)*32+:32] =
          {alloc_valid[3], 1'b0, alloc_addr[3*A+:A], alloc_valid[2], 1'b0, alloc_addr[2*A+:A]};
    end
  endgenerate

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign word_valid = rep_wvalid_q;
  assign word_addr  = rep_waddr_q;
  assign col_valid  = rep_cvalid_q;
  assign col_bit    = rep_cbit_q;
  assign raw        = rep_mode_q[SM_RMODE_RAW];
  assign bira_en    = rep_mode_q[SM_RMODE_BIRA_EN];
  assign loading    = rep_loading;
  assign busy       = rep_busy;
  assign load_alarm = |rep_table_err;

endmodule
