// ============================================================================
// sm_repair_fuse.v : fuse load and fuse program sequencers
// ============================================================================
module sm_repair_fuse (
    clk,
    por_n,
    rst_n,
    fuse_rd_req,
    fuse_rd_addr,
    fuse_rd_data,
    fuse_rd_valid,
    fuse_pgm_req,
    fuse_pgm_addr,
    fuse_pgm_data,
    fuse_pgm_done,
    word_valid,
    word_fused,
    word_addr,
    col_valid,
    col_fused,
    col_bit,
    load_write,
    load_slot,
    load_kind,
    load_entry,
    load_index,
    load_err,
    loading,
    loaded,
    load_event,
    fuse_used,
    fuse_full,
    pgm_start,
    pgm_busy,
    pgm_mark,
    pgm_mark_slot,
    pgm_mark_entry,
    pgm_end,
    pgm_end_full,
    pgm_end_timeout
);

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"
`include "sm_config.vh"

  localparam S        = SM_SLOTS;
  localparam W        = SM_SPARE_WORDS;
  localparam ENTRY_W  = 3;
  localparam TIMER_W  = 12;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                        clk;
  input  wire                        por_n;
  input  wire                        rst_n;

  // fuse macro
  output wire                        fuse_rd_req;
  output wire [SM_FUSE_ADDR_W-1:0]   fuse_rd_addr;
  input  wire [31:0]                 fuse_rd_data;
  input  wire                        fuse_rd_valid;
  output wire                        fuse_pgm_req;
  output wire [SM_FUSE_ADDR_W-1:0]   fuse_pgm_addr;
  output wire [31:0]                 fuse_pgm_data;
  input  wire                        fuse_pgm_done;

  // repair entries
  input  wire [S*W-1:0]              word_valid;
  input  wire [S*W-1:0]              word_fused;
  input  wire [S*W*SM_ADDR_W-1:0]    word_addr;
  input  wire [S-1:0]                col_valid;
  input  wire [S-1:0]                col_fused;
  input  wire [S*SM_BIT_W-1:0]       col_bit;

  // load
  output wire                        load_write;
  output wire [SM_SLOT_W-1:0]        load_slot;
  output wire                        load_kind;
  output wire [SM_SPARE_IDX_W-1:0]   load_entry;
  output wire [SM_ADDR_W-1:0]        load_index;
  output reg  [S-1:0]                load_err;
  output reg                         loading;
  output reg                         loaded;
  output wire                        load_event;
  output reg  [SM_FUSE_CNT_W-1:0]    fuse_used;
  output wire                        fuse_full;

  // program
  input  wire                        pgm_start;
  output wire                        pgm_busy;
  output wire                        pgm_mark;
  output wire [SM_SLOT_W-1:0]        pgm_mark_slot;
  output wire [ENTRY_W-1:0]          pgm_mark_entry;
  output wire                        pgm_end;
  output wire                        pgm_end_full;
  output wire                        pgm_end_timeout;
  // verilog_format: on

  // ==========================================================================
  // Slot geometry tables
  // ==========================================================================
  // A record's SLOT field can name any of the SLOT_N slot numbers, so the
  // tables and the repair state are padded to SLOT_N entries. A slot that is
  // not built has a zero geometry and no spare in use, and it gets no error
  // bit.
  localparam SLOT_N = 1 << SM_SLOT_W;

  wire [SLOT_N*SM_WORDS_W-1:0]  rep_words_table;
  wire [  SLOT_N*SM_BIT_W-1:0]  rep_width_table;
  wire [         SLOT_N-1:0]    rep_built;
  wire [       SLOT_N*W-1:0]    rep_word_valid_all;
  wire [       SLOT_N*W-1:0]    rep_word_fused_all;
  wire [SLOT_N*W*SM_ADDR_W-1:0] rep_word_addr_all;
  wire [         SLOT_N-1:0]    rep_col_valid_all;
  wire [         SLOT_N-1:0]    rep_col_fused_all;
  wire [  SLOT_N*SM_BIT_W-1:0]  rep_col_bit_all;

  genvar m;
  generate
    for (m = 0; m < SLOT_N; m = m + 1) begin : g_geom
      if (m < S) begin : g_built
        localparam WORDS = sm_cfg_words(m);
        localparam WIDTH = sm_cfg_width(m);

        assign rep_words_table[m*SM_WORDS_W+:SM_WORDS_W]          = WORDS[SM_WORDS_W-1:0];
        assign rep_width_table[m*SM_BIT_W+:SM_BIT_W]              = WIDTH[SM_BIT_W-1:0];
        assign rep_built[m]                                       = 1'b1;
        assign rep_word_valid_all[m*W+:W]                         = word_valid[m*W+:W];
        assign rep_word_fused_all[m*W+:W]                         = word_fused[m*W+:W];
        assign rep_word_addr_all[m*W*SM_ADDR_W+:W*SM_ADDR_W]      = word_addr[m*W*SM_ADDR_W+:W*SM_ADDR_W];
        assign rep_col_valid_all[m]                               = col_valid[m];
        assign rep_col_fused_all[m]                               = col_fused[m];
        assign rep_col_bit_all[m*SM_BIT_W+:SM_BIT_W]              = col_bit[m*SM_BIT_W+:SM_BIT_W];
      end else begin : g_absent
        assign rep_words_table[m*SM_WORDS_W+:SM_WORDS_W]          = {SM_WORDS_W{1'b0}};
        assign rep_width_table[m*SM_BIT_W+:SM_BIT_W]              = {SM_BIT_W{1'b0}};
        assign rep_built[m]                                       = 1'b0;
        assign rep_word_valid_all[m*W+:W]                         = {W{1'b0}};
        assign rep_word_fused_all[m*W+:W]                         = {W{1'b0}};
        assign rep_word_addr_all[m*W*SM_ADDR_W+:W*SM_ADDR_W]      = {(W * SM_ADDR_W) {1'b0}};
        assign rep_col_valid_all[m]                               = 1'b0;
        assign rep_col_fused_all[m]                               = 1'b0;
        assign rep_col_bit_all[m*SM_BIT_W+:SM_BIT_W]              = {SM_BIT_W{1'b0}};
      end
    end
  endgenerate

  // ==========================================================================
  // Zero count of a record's information bits
  // ==========================================================================
  function [SM_FR_CHECK_W-1:0] zero_count;
    input [SM_FR_INFO_W-1:0] info;
    integer i;
    begin
      zero_count = {SM_FR_CHECK_W{1'b0}};
      for (i = 0; i < SM_FR_INFO_W; i = i + 1) begin
        zero_count = zero_count + {{(SM_FR_CHECK_W - 1) {1'b0}}, ~info[i]};
      end
    end
  endfunction

  // ==========================================================================
  // Fuse load state, on por_n
  // ==========================================================================
  localparam [1:0] LD_START = 2'd0;
  localparam [1:0] LD_READ = 2'd1;
  localparam [1:0] LD_TREAT = 2'd2;
  localparam [1:0] LD_DONE = 2'd3;

  localparam LAST_RECORD_I = SM_FUSE_RECORDS - 1;
  localparam [SM_FUSE_ADDR_W-1:0] LAST_RECORD = LAST_RECORD_I[SM_FUSE_ADDR_W-1:0];

  reg [                 1:0] rep_ld_state_q;
  reg [SM_FUSE_ADDR_W-1:0] rep_ld_addr_q;
  reg [                31:0] rep_ld_data_q;
  reg                        rep_ld_pending_q;

  assign fuse_rd_req  = (rep_ld_state_q == LD_READ);
  assign fuse_rd_addr = rep_ld_addr_q;

  // ==========================================================================
  // Record fields and checks
  // ==========================================================================
  wire                       rec_commit = rep_ld_data_q[SM_FR_COMMIT];
  wire [  SM_FR_CHECK_W-1:0] rec_check = rep_ld_data_q[SM_FR_CHECK_LSB+:SM_FR_CHECK_W];
  wire [   SM_FR_INFO_W-1:0] rec_info = rep_ld_data_q[SM_FR_INFO_W-1:0];
  wire [      SM_SLOT_W-1:0] rec_slot = rep_ld_data_q[SM_FR_SLOT_LSB+:SM_SLOT_W];
  wire                       rec_kind = rep_ld_data_q[SM_FR_KIND];
  wire [   SM_FR_RSVD_W-1:0] rec_rsvd = rep_ld_data_q[SM_FR_RSVD_LSB+:SM_FR_RSVD_W];
  wire [      SM_ADDR_W-1:0] rec_index = rep_ld_data_q[SM_FR_ADDR_LSB+:SM_ADDR_W];

  wire [              S-1:0] rec_slot_hot;

  generate
    for (m = 0; m < S; m = m + 1) begin : g_slot_hot
      localparam [SM_SLOT_W-1:0] SLOT = m;

      assign rec_slot_hot[m] = (rec_slot == SLOT);
    end
  endgenerate

  wire [     SM_WORDS_W-1:0] rec_words = rep_words_table[rec_slot*SM_WORDS_W+:SM_WORDS_W];
  wire [       SM_BIT_W-1:0] rec_width = rep_width_table[rec_slot*SM_BIT_W+:SM_BIT_W];
  wire [              W-1:0] rec_word_valid = rep_word_valid_all[rec_slot*W+:W];
  wire [W*SM_ADDR_W-1:0] rec_word_addr = rep_word_addr_all[rec_slot*W*SM_ADDR_W+:W*SM_ADDR_W];
  wire                       rec_col_valid = rep_col_valid_all[rec_slot];
  wire [       SM_BIT_W-1:0] rec_col_bit = rep_col_bit_all[rec_slot*SM_BIT_W+:SM_BIT_W];

  // A record with COMMIT clear is cut short and is only counted as used.
  wire rec_free = (rep_ld_data_q == 32'd0);

  wire rec_word_range = {1'b0, rec_index} < rec_words;
  wire rec_bit_range  = (rec_index[SM_ADDR_W-1:SM_BIT_W] == {(SM_ADDR_W - SM_BIT_W) {1'b0}}) &&
                        (rec_index[SM_BIT_W-1:0] < rec_width);
  wire rec_corrupt    = (rec_check != zero_count(rec_info)) || (rec_rsvd != {SM_FR_RSVD_W{1'b0}}) ||
                        !rep_built[rec_slot] || (rec_kind ? !rec_bit_range : !rec_word_range);

  // duplicate and free entry of the record's slot
  reg                      rec_word_dup;
  reg                      rec_word_room;
  reg [SM_SPARE_IDX_W-1:0] rec_free_entry;
  integer k;

  always @(*) begin
    rec_word_dup   = 1'b0;
    rec_word_room  = 1'b0;
    rec_free_entry = {SM_SPARE_IDX_W{1'b0}};
    for (k = W - 1; k >= 0; k = k - 1) begin
      if (rec_word_valid[k] && (rec_word_addr[k*SM_ADDR_W+:SM_ADDR_W] == rec_index)) begin
        rec_word_dup = 1'b1;
      end
      if (!rec_word_valid[k]) begin
        rec_word_room  = 1'b1;
        rec_free_entry = k[SM_SPARE_IDX_W-1:0];
      end
    end
  end

  wire rec_dup = rec_kind ? (rec_col_valid && (rec_col_bit == rec_index[SM_BIT_W-1:0])) : rec_word_dup;
  wire rec_room = rec_kind ? !rec_col_valid : rec_word_room;

  // A duplicate is skipped without an error. A core reset or a timeout can
  // withdraw a COMMIT request that the macro still programs, and the entry
  // is then programmed again in a new record.
  wire rep_ld_treat = (rep_ld_state_q == LD_TREAT);
  wire rep_ld_good = rec_commit && !rec_corrupt && !rec_dup && rec_room;
  wire rep_ld_bad = rec_commit && (rec_corrupt || (!rec_dup && !rec_room));

  assign load_write = rep_ld_treat && rep_ld_good;
  assign load_slot  = rec_slot;
  assign load_kind  = rec_kind;
  assign load_entry = rec_free_entry;
  assign load_index = rec_index;

  // ==========================================================================
  // Load sequencer
  // ==========================================================================
  // Records are read one at a time, and the request is dropped for the
  // cycle in which the record is treated.
  reg rep_core_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_core_live_q <= 1'b0;
    end else begin
      rep_core_live_q <= 1'b1;
    end
  end

  wire rep_ld_last = (rep_ld_addr_q == LAST_RECORD);

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      rep_ld_state_q   <= LD_START;
      rep_ld_addr_q    <= {SM_FUSE_ADDR_W{1'b0}};
      rep_ld_data_q    <= 32'd0;
      rep_ld_pending_q <= 1'b0;
      load_err         <= {S{1'b0}};
      loading          <= 1'b1;
      loaded           <= 1'b0;
    end else begin
      case (rep_ld_state_q)
        // the first request rises one cycle after por_n release
        LD_START: rep_ld_state_q <= LD_READ;

        LD_READ: begin
          if (fuse_rd_valid) begin
            rep_ld_data_q  <= fuse_rd_data;
            rep_ld_state_q <= LD_TREAT;
          end
        end
        LD_TREAT: begin
          if (rep_ld_bad) begin
            load_err <= load_err | rec_slot_hot;
          end
          if (rep_ld_last) begin
            rep_ld_state_q   <= LD_DONE;
            rep_ld_pending_q <= 1'b1;
            loading          <= 1'b0;
            loaded           <= 1'b1;
          end else begin
            rep_ld_addr_q  <= rep_ld_addr_q + 1'b1;
            rep_ld_state_q <= LD_READ;
          end
        end
        default: begin
          // The end of the load is reported once the core is out of reset.
          if (rep_core_live_q) begin
            rep_ld_pending_q <= 1'b0;
          end
        end
      endcase
    end
  end

  assign load_event = rep_ld_pending_q && rep_core_live_q;

  // ==========================================================================
  // Program sequencer, on the core reset
  // ==========================================================================
  // A core reset drops a request in progress and leaves the entry not fused,
  // so the next program writes it again in a new record.
  localparam [2:0] PG_IDLE = 3'd0;
  localparam [2:0] PG_SCAN = 3'd1;
  localparam [2:0] PG_USE = 3'd2;
  localparam [2:0] PG_BODY = 3'd3;
  localparam [2:0] PG_GAP = 3'd4;
  localparam [2:0] PG_COMMIT = 3'd5;
  localparam [2:0] PG_MARK = 3'd6;

  localparam [ENTRY_W-1:0] COL_ENTRY = W;
  localparam LAST_SLOT_I = S - 1;
  localparam LAST_TICK_I = SM_FUSE_PGM_TIMEOUT - 1;
  localparam [SM_SLOT_W-1:0] LAST_SLOT = LAST_SLOT_I[SM_SLOT_W-1:0];
  localparam [TIMER_W-1:0] LAST_TICK = LAST_TICK_I[TIMER_W-1:0];
  localparam [SM_FUSE_CNT_W-1:0] RECORDS = SM_FUSE_RECORDS;

  reg [          2:0] rep_pg_state_q;
  reg [SM_SLOT_W-1:0] rep_pg_slot_q;
  reg [  ENTRY_W-1:0] rep_pg_entry_q;
  reg [         31:0] rep_pg_rec_q;
  reg [SM_FUSE_ADDR_W-1:0] rep_pg_addr_q;
  reg [  TIMER_W-1:0] rep_pg_timer_q;

  assign fuse_full = (fuse_used == RECORDS);

  // entry under the pointer
  wire [W-1:0] pg_word_valid = rep_word_valid_all[rep_pg_slot_q*W+:W];
  wire [W-1:0] pg_word_fused = rep_word_fused_all[rep_pg_slot_q*W+:W];
  wire [W*SM_ADDR_W-1:0] pg_word_addr = rep_word_addr_all[rep_pg_slot_q*W*SM_ADDR_W+:W*SM_ADDR_W];
  wire [SM_SPARE_IDX_W-1:0] pg_word_idx = rep_pg_entry_q[SM_SPARE_IDX_W-1:0];
  wire pg_is_col = (rep_pg_entry_q == COL_ENTRY);
  wire pg_valid = pg_is_col ? rep_col_valid_all[rep_pg_slot_q] : pg_word_valid[pg_word_idx];
  wire pg_fused = pg_is_col ? rep_col_fused_all[rep_pg_slot_q] : pg_word_fused[pg_word_idx];
  wire pg_pending = pg_valid && !pg_fused;

  wire [SM_ADDR_W-1:0] pg_index = pg_is_col ?
      {{(SM_ADDR_W - SM_BIT_W) {1'b0}}, rep_col_bit_all[rep_pg_slot_q*SM_BIT_W+:SM_BIT_W]} :
      pg_word_addr[pg_word_idx*SM_ADDR_W+:SM_ADDR_W];
  wire [SM_FR_INFO_W-1:0] pg_info = {rep_pg_slot_q, pg_is_col, {SM_FR_RSVD_W{1'b0}}, pg_index};
  wire [31:0] pg_record = {1'b1, zero_count(pg_info), pg_info};

  wire pg_last = (rep_pg_slot_q == LAST_SLOT) && pg_is_col;

  // next entry: spare words 0 to 3, the column, then the next memory
  wire [SM_SLOT_W-1:0] pg_next_slot  = rep_pg_slot_q + {{(SM_SLOT_W - 1) {1'b0}}, pg_is_col};
  wire [  ENTRY_W-1:0] pg_next_entry = pg_is_col ? {ENTRY_W{1'b0}} : rep_pg_entry_q + 1'b1;
  wire pg_in_req = (rep_pg_state_q == PG_BODY) || (rep_pg_state_q == PG_COMMIT);
  wire pg_timed_out = pg_in_req && !fuse_pgm_done && (rep_pg_timer_q == LAST_TICK);
  wire pg_scan = (rep_pg_state_q == PG_SCAN);
  wire pg_use = pg_scan && pg_pending && !fuse_full;
  wire pg_full = pg_scan && pg_pending && fuse_full;
  wire pg_done = (pg_scan && !pg_pending && pg_last) || ((rep_pg_state_q == PG_MARK) && pg_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_pg_state_q   <= PG_IDLE;
      rep_pg_slot_q    <= {SM_SLOT_W{1'b0}};
      rep_pg_entry_q   <= {ENTRY_W{1'b0}};
      rep_pg_rec_q     <= 32'd0;
      rep_pg_addr_q    <= {SM_FUSE_ADDR_W{1'b0}};
      rep_pg_timer_q   <= {TIMER_W{1'b0}};
    end else begin
      case (rep_pg_state_q)
        PG_IDLE: begin
          if (pgm_start) begin
            rep_pg_slot_q  <= {SM_SLOT_W{1'b0}};
            rep_pg_entry_q <= {ENTRY_W{1'b0}};
            rep_pg_state_q <= PG_SCAN;
          end
        end

        PG_SCAN: begin
          if (pg_full) begin
            rep_pg_state_q <= PG_IDLE;
          end else if (pg_pending) begin
            rep_pg_rec_q   <= pg_record;
            rep_pg_addr_q  <= fuse_used[SM_FUSE_ADDR_W-1:0];
            rep_pg_state_q <= PG_USE;
          end else if (pg_last) begin
            rep_pg_state_q <= PG_IDLE;
          end else begin
            rep_pg_slot_q  <= pg_next_slot;
            rep_pg_entry_q <= pg_next_entry;
          end
        end

        // FUSE_USED has counted the record one cycle before its request
        PG_USE: begin
          rep_pg_timer_q <= {TIMER_W{1'b0}};
          rep_pg_state_q <= PG_BODY;
        end

        PG_BODY, PG_COMMIT: begin
          rep_pg_timer_q <= rep_pg_timer_q + 1'b1;
          if (fuse_pgm_done) begin
            rep_pg_state_q <= (rep_pg_state_q == PG_BODY) ? PG_GAP : PG_MARK;
          end else if (pg_timed_out) begin
            rep_pg_state_q <= PG_IDLE;
          end
        end

        PG_GAP: begin
          rep_pg_timer_q <= {TIMER_W{1'b0}};
          rep_pg_state_q <= PG_COMMIT;
        end

        PG_MARK: begin
          if (pg_last) begin
            rep_pg_state_q <= PG_IDLE;
          end else begin
            rep_pg_slot_q  <= pg_next_slot;
            rep_pg_entry_q <= pg_next_entry;
            rep_pg_state_q <= PG_SCAN;
          end
        end

        default: rep_pg_state_q <= PG_IDLE;
      endcase
    end
  end

  assign fuse_pgm_req    = pg_in_req;
  assign fuse_pgm_addr   = rep_pg_addr_q;
  assign fuse_pgm_data   = (rep_pg_state_q == PG_COMMIT) ? (32'd1 << SM_FR_COMMIT) :
                           (rep_pg_state_q == PG_BODY) ? (rep_pg_rec_q & ~(32'd1 << SM_FR_COMMIT)) :
                           32'd0;

  assign pgm_busy        = (rep_pg_state_q != PG_IDLE);
  assign pgm_mark        = (rep_pg_state_q == PG_MARK);
  assign pgm_mark_slot   = rep_pg_slot_q;
  assign pgm_mark_entry  = rep_pg_entry_q;
  assign pgm_end         = pg_done || pg_full || pg_timed_out;
  assign pgm_end_full    = pg_full;
  assign pgm_end_timeout = pg_timed_out;

  // ==========================================================================
  // Records used, on por_n
  // ==========================================================================
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      fuse_used <= {SM_FUSE_CNT_W{1'b0}};
    end else if (rep_ld_treat && !rec_free) begin
      fuse_used <= {1'b0, rep_ld_addr_q} + 1'b1;
    end else if (pg_use) begin
      fuse_used <= fuse_used + 1'b1;
    end
  end

endmodule
