// ============================================================================
// sm_bira.v : per-slot built-in redundancy analyzer
// ============================================================================
module sm_bira (
    clk,
    rst_n,
    clear,
    enable,
    raw,
    fail_valid,
    fail_addr,
    fail_vec,
    prior_word_valid,
    prior_word_addr,
    prior_col_valid,
    prior_col_bit,
    feasible,
    col_valid,
    col_bit,
    word_valid,
    word_addr
);

  parameter SLOT = 0;

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"
`include "sm_config.vh"

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam WIDTH  = sm_cfg_width(SLOT);
  localparam WORDS  = sm_cfg_words(SLOT);
  localparam PHYS   = WIDTH + 1;
  localparam AW     = SM_ADDR_W;
  localparam AB     = (WORDS > 2) ? $clog2(WORDS) : 1;   // address bits kept in the tables
  localparam TREE   = 1 << $clog2(PHYS);
  localparam BW     = SM_BIT_W;
  localparam SPARE  = SM_SPARE_WORDS;
  localparam CNT_W  = SM_SPARE_CNT_W;
  localparam FIRST  = SM_SPARE_WORDS + 1;     // first failing words, one column candidate each
  localparam LIST   = SM_SPARE_WORDS;         // uncovered words kept per column candidate
  localparam CANDS  = FIRST + 1;              // column candidates, then the no-column one
  localparam ENTRY  = FIRST + LIST;           // word sources of one candidate
  localparam COST_W = 4;
  localparam KEY_W  = COST_W + 1 + BW;

  localparam [CNT_W-1:0] SPARE_ALL = SPARE;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                      clk;
  input  wire                      rst_n;
  input  wire                      clear;
  input  wire                      enable;
  input  wire                      raw;

  // fail feed from the collar
  input  wire                      fail_valid;
  input  wire [AW-1:0]             fail_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_PHYS_W-1:0]      fail_vec;
  /* verilator lint_on UNUSEDSIGNAL */

  // current repair
  input  wire [SPARE-1:0]          prior_word_valid;
  input  wire [SPARE*AW-1:0]       prior_word_addr;
  input  wire                      prior_col_valid;
  input  wire [BW-1:0]             prior_col_bit;

  // chosen allocation
  output wire                      feasible;
  output wire                      col_valid;
  output wire [BW-1:0]             col_bit;
  output wire [SPARE-1:0]          word_valid;
  output wire [SPARE*AW-1:0]       word_addr;
  // verilog_format: on

  integer            i;
  integer            j;
  integer            s;

  // ==========================================================================
  // Input register
  // ==========================================================================
  // A fail with no differing bit carries nothing to repair and is not taken.
  wire               bira_take = fail_valid && enable && (|fail_vec[PHYS-1:0]);

  reg                bira_valid_s1;
  reg     [  AW-1:0] bira_addr_s1;
  reg     [PHYS-1:0] bira_vec_s1;
  reg                bira_raw_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_valid_s1 <= 1'b0;
    end else begin
      bira_valid_s1 <= bira_take && !clear;
    end
  end

  always @(posedge clk) begin
    if (bira_take) begin
      bira_addr_s1 <= fail_addr;
      bira_vec_s1  <= fail_vec[PHYS-1:0];
      bira_raw_s1  <= raw;
    end
  end

  // ==========================================================================
  // Fail summary
  // ==========================================================================
  // Any and more-than-one are reduced as a tree, pairs first, to keep the
  // depth at log2 of the width. The bit index is an OR of the indices of
  // every set bit, so it is only meaningful for a single-bit fail.
  reg     [TREE-1:0] bira_any_s1;
  reg     [TREE-1:0] bira_many_s1;
  reg     [  BW-1:0] bira_idx_s1;
  integer            half;

  always @* begin
    bira_any_s1           = {TREE{1'b0}};
    bira_any_s1[PHYS-1:0] = bira_vec_s1;
    bira_many_s1          = {TREE{1'b0}};
    for (half = TREE / 2; half > 0; half = half / 2) begin
      for (i = 0; i < half; i = i + 1) begin
        bira_many_s1[i] = bira_many_s1[2*i] | bira_many_s1[2*i+1]
                          | (bira_any_s1[2*i] & bira_any_s1[2*i+1]);
        bira_any_s1[i] = bira_any_s1[2*i] | bira_any_s1[2*i+1];
      end
    end

    for (s = 0; s < BW; s = s + 1) begin
      bira_idx_s1[s] = 1'b0;
      for (i = 0; i < PHYS; i = i + 1) begin
        if (((i >> s) & 1) == 1) begin
          bira_idx_s1[s] = bira_idx_s1[s] | bira_vec_s1[i];
        end
      end
    end
  end

  wire             bira_multi_s1 = bira_many_s1[0];
  wire             bira_data_s1 = |bira_vec_s1[WIDTH-1:0];

  // ==========================================================================
  // Prior repair
  // ==========================================================================
  reg              bira_prior_hit_s1;
  reg  [CNT_W-1:0] bira_free;

  always @* begin
    bira_prior_hit_s1 = 1'b0;
    bira_free         = SPARE_ALL;
    for (i = 0; i < SPARE; i = i + 1) begin
      if (prior_word_valid[i] && prior_word_addr[i*AW+:AW] == bira_addr_s1) begin
        bira_prior_hit_s1 = 1'b1;
      end
      bira_free = bira_free - {{(CNT_W - 1) {1'b0}}, prior_word_valid[i]};
    end
  end

  wire                     bira_used_s1 = bira_valid_s1 && !bira_prior_hit_s1;

  // ==========================================================================
  // Analysis state
  // ==========================================================================
  // first_*  the first FIRST distinct words failing at a data bit, in order.
  //          single: every fail of the word so far was the same one data bit.
  //          cand:   the word proposed its bit as a new column.
  // list_*   per column candidate, the words outside the first-word table
  //          that the candidate leaves uncovered, with an overflow flag.
  // Addresses keep only the bits of the slot's word count, because a fail is
  // never reported above it.
  // An address field is written only while its entry is invalid, so a valid
  // entry keeps its address. The output stage relies on that when it reads
  // addresses one cycle after the choice.
  reg  [        FIRST-1:0] bira_first_valid_q;
  reg  [        FIRST-1:0] bira_first_single_q;
  reg  [        FIRST-1:0] bira_cand_q;
  reg  [     FIRST*AB-1:0] bira_first_addr_q;
  reg  [     FIRST*BW-1:0] bira_first_bit_q;
  reg  [   FIRST*LIST-1:0] bira_list_valid_q;
  reg  [FIRST*LIST*AB-1:0] bira_list_addr_q;
  reg  [        FIRST-1:0] bira_list_ovf_q;
  reg                      bira_repaired_q;

  // Column of each candidate. With a prior column, candidate 0 is that
  // column and it is live from the start.
  wire [     FIRST*BW-1:0] bira_cand_bit;
  wire [        FIRST-1:0] bira_cand_live;

  assign bira_cand_bit  = prior_col_valid ? {bira_first_bit_q[FIRST*BW-1:BW], prior_col_bit}
                                          : bira_first_bit_q;
  assign bira_cand_live = bira_first_valid_q | {{(FIRST - 1) {1'b0}}, prior_col_valid};

  // ==========================================================================
  // Address match
  // ==========================================================================
  reg [     FIRST-1:0] bira_first_match_s1;
  reg [     FIRST-1:0] bira_first_slot_s1;
  reg [FIRST*LIST-1:0] bira_list_match_s1;
  reg [     FIRST-1:0] bira_uncov_s1;

  always @* begin
    for (i = 0; i < FIRST; i = i + 1) begin
      bira_first_match_s1[i] = bira_first_valid_q[i] && bira_first_addr_q[i*AB+:AB] == bira_addr_s1[AB-1:0];
      bira_first_slot_s1[i]  = !bira_first_valid_q[i]
                               && (i == 0 || bira_first_valid_q[(i == 0) ? 0 : i - 1]);
      bira_uncov_s1[i]       = bira_multi_s1
                               || !(bira_cand_live[i] && bira_idx_s1 == bira_cand_bit[i*BW+:BW]);
    end
    for (i = 0; i < FIRST * LIST; i = i + 1) begin
      bira_list_match_s1[i] = bira_list_valid_q[i] && bira_list_addr_q[i*AB+:AB] == bira_addr_s1[AB-1:0];
    end
  end

  wire bira_first_hit_s1 = |bira_first_match_s1;
  wire bira_list_hit_s1 = |bira_list_match_s1;
  wire bira_first_full = bira_first_valid_q[FIRST-1];

  // A new data-failing word enters the table while it has room. It is
  // single only when its first fail is one data bit and it has not failed
  // at the spare column before.
  wire bira_insert_s1 = bira_used_s1 && bira_data_s1 && !bira_first_hit_s1 && !bira_first_full;
  wire bira_single_s1 = !bira_multi_s1 && bira_data_s1 && !bira_list_hit_s1;
  wire bira_col_ok_s1 = bira_raw_s1 && !bira_repaired_q && !prior_col_valid;

  // ==========================================================================
  // First-word table update
  // ==========================================================================
  reg [FIRST-1:0] bira_first_valid_d;
  reg [FIRST-1:0] bira_first_single_d;
  reg [FIRST-1:0] bira_cand_d;
  reg bira_repaired_d;

  always @* begin
    bira_first_valid_d  = bira_first_valid_q;
    bira_first_single_d = bira_first_single_q;
    bira_cand_d         = bira_cand_q;
    for (i = 0; i < FIRST; i = i + 1) begin
      if (bira_insert_s1 && bira_first_slot_s1[i]) begin
        bira_first_valid_d[i]  = 1'b1;
        bira_first_single_d[i] = bira_single_s1;
        bira_cand_d[i]         = bira_single_s1 && bira_col_ok_s1 && (i[CNT_W-1:0] <= bira_free);
      end else if (bira_used_s1 && bira_first_match_s1[i]) begin
        bira_first_single_d[i] = bira_first_single_q[i] && !bira_multi_s1
                                 && bira_idx_s1 == bira_first_bit_q[i*BW+:BW];
      end
    end
    bira_repaired_d = bira_repaired_q || (bira_used_s1 && !bira_raw_s1);

    if (clear) begin
      bira_first_valid_d  = {FIRST{1'b0}};
      bira_first_single_d = {FIRST{1'b0}};
      bira_cand_d         = {FIRST{1'b0}};
      bira_repaired_d     = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_first_valid_q  <= {FIRST{1'b0}};
      bira_first_single_q <= {FIRST{1'b0}};
      bira_cand_q         <= {FIRST{1'b0}};
      bira_repaired_q     <= 1'b0;
    end else begin
      bira_first_valid_q  <= bira_first_valid_d;
      bira_first_single_q <= bira_first_single_d;
      bira_cand_q         <= bira_cand_d;
      bira_repaired_q     <= bira_repaired_d;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < FIRST; i = i + 1) begin
      if (bira_insert_s1 && bira_first_slot_s1[i]) begin
        bira_first_addr_q[i*AB+:AB] <= bira_addr_s1[AB-1:0];
        bira_first_bit_q[i*BW+:BW]  <= bira_idx_s1;
      end
    end
  end

  // ==========================================================================
  // Uncovered-word lists update
  // ==========================================================================
  // A word that enters the table leaves every list, because from then on the
  // table accounts for it. Until the table is full the lists only take words
  // whose fails were all at the spare column, which no candidate covers, so
  // a candidate proposed late finds its list already right.
  reg [   FIRST*LIST-1:0] bira_list_valid_d;
  reg [FIRST*LIST*AB-1:0] bira_list_addr_d;
  reg [        FIRST-1:0] bira_list_ovf_d;
  reg                     bira_placed_s1;

  always @* begin
    bira_list_valid_d = bira_list_valid_q;
    bira_list_addr_d  = bira_list_addr_q;
    bira_list_ovf_d   = bira_list_ovf_q;
    bira_placed_s1    = 1'b0;
    for (j = 0; j < FIRST; j = j + 1) begin
      if (bira_insert_s1) begin
        bira_list_valid_d[j*LIST+:LIST] = bira_list_valid_q[j*LIST+:LIST]
                                          & ~bira_list_match_s1[j*LIST+:LIST];
      end else if (bira_used_s1 && !bira_first_hit_s1 && bira_uncov_s1[j]
                   && !(|bira_list_match_s1[j*LIST+:LIST])) begin
        bira_placed_s1 = 1'b0;
        for (s = 0; s < LIST; s = s + 1) begin
          if (!bira_placed_s1 && !bira_list_valid_q[j*LIST+s]) begin
            bira_list_valid_d[j*LIST+s]         = 1'b1;
            bira_list_addr_d[(j*LIST+s)*AB+:AB] = bira_addr_s1[AB-1:0];
            bira_placed_s1                      = 1'b1;
          end
        end
        if (!bira_placed_s1) begin
          bira_list_ovf_d[j] = 1'b1;
        end
      end
    end

    if (clear) begin
      bira_list_valid_d = {(FIRST * LIST) {1'b0}};
      bira_list_ovf_d   = {FIRST{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_list_valid_q <= {(FIRST * LIST) {1'b0}};
      bira_list_ovf_q   <= {FIRST{1'b0}};
    end else begin
      bira_list_valid_q <= bira_list_valid_d;
      bira_list_ovf_q   <= bira_list_ovf_d;
    end
  end

  always @(posedge clk) begin
    bira_list_addr_q <= bira_list_addr_d;
  end

  // ==========================================================================
  // Candidate cost
  // ==========================================================================
  // Candidates 0 to FIRST-1 are columns, candidate FIRST is no column. The
  // key orders by cost, then no column first, then by column bit.
  reg [      FIRST-1:0] bira_covered;
  reg [FIRST*FIRST-1:0] bira_cand_unc;
  reg [     COST_W-1:0] bira_count;
  reg [      CANDS-1:0] bira_cand_ok;
  reg [CANDS*KEY_W-1:0] bira_cand_key;

  always @* begin
    bira_cand_unc = {(FIRST * FIRST) {1'b0}};
    bira_cand_ok  = {CANDS{1'b0}};
    bira_cand_key = {(CANDS * KEY_W) {1'b0}};
    bira_covered  = {FIRST{1'b0}};
    bira_count    = {COST_W{1'b0}};

    // column candidates
    for (j = 0; j < FIRST; j = j + 1) begin
      for (i = 0; i < FIRST; i = i + 1) begin
        bira_covered[i] = bira_first_single_q[i]
                          && bira_first_bit_q[i*BW+:BW] == bira_cand_bit[j*BW+:BW];
      end
      bira_cand_unc[j*FIRST+:FIRST] = bira_first_valid_q & ~bira_covered;
      bira_count = {COST_W{1'b0}};
      for (i = 0; i < FIRST; i = i + 1) begin
        bira_count = bira_count + {{(COST_W - 1) {1'b0}}, bira_cand_unc[j*FIRST+i]};
      end
      for (s = 0; s < LIST; s = s + 1) begin
        bira_count = bira_count + {{(COST_W - 1) {1'b0}}, bira_list_valid_q[j*LIST+s]};
      end
      bira_cand_ok[j] = (prior_col_valid ? (j == 0) : (bira_cand_q[j] && !bira_repaired_q))
                        && !bira_list_ovf_q[j]
                        && bira_count <= {{(COST_W - CNT_W) {1'b0}}, bira_free};
      bira_cand_key[j*KEY_W+:KEY_W] = {
        bira_count + {{(COST_W - 1) {1'b0}}, !prior_col_valid}, 1'b1, bira_cand_bit[j*BW+:BW]
      };
    end

    // no column
    bira_count = {COST_W{1'b0}};
    for (i = 0; i < FIRST; i = i + 1) begin
      bira_count = bira_count + {{(COST_W - 1) {1'b0}}, bira_first_valid_q[i]};
    end
    bira_cand_ok[FIRST] = !prior_col_valid && bira_count <= {{(COST_W - CNT_W) {1'b0}}, bira_free};
    bira_cand_key[FIRST*KEY_W+:KEY_W] = {bira_count, 1'b0, {BW{1'b0}}};
  end

  // ==========================================================================
  // Choice
  // ==========================================================================
  // Every pair is compared at once. Two columns with the same bit leave the
  // same words uncovered, and the lower index wins.
  reg [CANDS-1:0] bira_win;

  always @* begin
    for (i = 0; i < CANDS; i = i + 1) begin
      bira_win[i] = bira_cand_ok[i];
      for (j = 0; j < CANDS; j = j + 1) begin
        if (j != i && bira_cand_ok[j]
            && (bira_cand_key[j*KEY_W+:KEY_W] < bira_cand_key[i*KEY_W+:KEY_W]
                || (bira_cand_key[j*KEY_W+:KEY_W] == bira_cand_key[i*KEY_W+:KEY_W] && j < i))) begin
          bira_win[i] = 1'b0;
        end
      end
    end
  end

  reg             bira_feasible_d;
  reg             bira_col_valid_d;
  reg [   BW-1:0] bira_col_bit_d;
  reg [FIRST-1:0] bira_first_pick_d;
  reg [FIRST-1:0] bira_list_sel_d;
  reg [ LIST-1:0] bira_list_pick_d;

  always @* begin
    bira_feasible_d   = |bira_cand_ok;
    bira_col_valid_d  = 1'b0;
    bira_col_bit_d    = {BW{1'b0}};
    bira_first_pick_d = bira_win[FIRST] ? bira_first_valid_q : {FIRST{1'b0}};
    bira_list_sel_d   = bira_win[FIRST-1:0];
    bira_list_pick_d  = {LIST{1'b0}};
    for (j = 0; j < FIRST; j = j + 1) begin
      if (bira_win[j]) begin
        bira_col_valid_d  = !prior_col_valid;
        bira_col_bit_d    = prior_col_valid ? {BW{1'b0}} : bira_cand_bit[j*BW+:BW];
        bira_first_pick_d = bira_cand_unc[j*FIRST+:FIRST];
        bira_list_pick_d  = bira_list_valid_q[j*LIST+:LIST];
      end
    end

    // the empty analysis: no words, no column, feasible
    if (clear) begin
      bira_feasible_d   = 1'b1;
      bira_col_valid_d  = 1'b0;
      bira_col_bit_d    = {BW{1'b0}};
      bira_first_pick_d = {FIRST{1'b0}};
      bira_list_sel_d   = {FIRST{1'b0}};
      bira_list_pick_d  = {LIST{1'b0}};
    end
  end

  reg             bira_feasible_s3;
  reg             bira_col_valid_s3;
  reg [   BW-1:0] bira_col_bit_s3;
  reg [FIRST-1:0] bira_first_pick_s3;
  reg [FIRST-1:0] bira_list_sel_s3;
  reg [ LIST-1:0] bira_list_pick_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_feasible_s3   <= 1'b1;
      bira_col_valid_s3  <= 1'b0;
      bira_col_bit_s3    <= {BW{1'b0}};
      bira_first_pick_s3 <= {FIRST{1'b0}};
      bira_list_sel_s3   <= {FIRST{1'b0}};
      bira_list_pick_s3  <= {LIST{1'b0}};
    end else begin
      bira_feasible_s3   <= bira_feasible_d;
      bira_col_valid_s3  <= bira_col_valid_d;
      bira_col_bit_s3    <= bira_col_bit_d;
      bira_first_pick_s3 <= bira_first_pick_d;
      bira_list_sel_s3   <= bira_list_sel_d;
      bira_list_pick_s3  <= bira_list_pick_d;
    end
  end

  // ==========================================================================
  // Word packing
  // ==========================================================================
  // Picked words are packed from output 0, table words first. A feasible
  // choice never picks more words than there are free spare words.
  reg [   ENTRY-1:0] bira_entry_pick;
  reg [ENTRY*AB-1:0] bira_entry_addr;
  reg [  COST_W-1:0] bira_pos;
  reg [   SPARE-1:0] bira_word_valid_d;
  reg [SPARE*AW-1:0] bira_word_addr_d;

  always @* begin
    bira_entry_pick               = {bira_list_pick_s3, bira_first_pick_s3};
    bira_entry_addr               = {(ENTRY * AB) {1'b0}};
    bira_entry_addr[FIRST*AB-1:0] = bira_first_addr_q;
    for (j = 0; j < FIRST; j = j + 1) begin
      if (bira_list_sel_s3[j]) begin
        bira_entry_addr[ENTRY*AB-1:FIRST*AB] = bira_list_addr_q[j*LIST*AB+:LIST*AB];
      end
    end

    bira_pos          = {COST_W{1'b0}};
    bira_word_addr_d  = {(SPARE * AW) {1'b0}};
    bira_word_valid_d = {SPARE{1'b0}};
    for (i = 0; i < ENTRY; i = i + 1) begin
      if (bira_entry_pick[i]) begin
        for (s = 0; s < SPARE; s = s + 1) begin
          if (bira_pos == s[COST_W-1:0]) begin
            bira_word_addr_d[s*AW+:AB] = bira_entry_addr[i*AB+:AB];
            bira_word_valid_d[s]       = 1'b1;
          end
        end
        bira_pos = bira_pos + 1'b1;
      end
    end
  end

  reg                bira_feasible_s4;
  reg                bira_col_valid_s4;
  reg [      BW-1:0] bira_col_bit_s4;
  reg [   SPARE-1:0] bira_word_valid_s4;
  reg [SPARE*AW-1:0] bira_word_addr_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_feasible_s4   <= 1'b1;
      bira_col_valid_s4  <= 1'b0;
      bira_col_bit_s4    <= {BW{1'b0}};
      bira_word_valid_s4 <= {SPARE{1'b0}};
      bira_word_addr_s4  <= {(SPARE * AW) {1'b0}};
    end else begin
      bira_feasible_s4   <= bira_feasible_s3 || clear;
      bira_col_valid_s4  <= bira_col_valid_s3 && !clear;
      bira_col_bit_s4    <= clear ? {BW{1'b0}} : bira_col_bit_s3;
      bira_word_valid_s4 <= clear ? {SPARE{1'b0}} : bira_word_valid_d;
      bira_word_addr_s4  <= clear ? {(SPARE * AW) {1'b0}} : bira_word_addr_d;
    end
  end

  assign feasible   = bira_feasible_s4;
  assign col_valid  = bira_col_valid_s4;
  assign col_bit    = bira_col_bit_s4;
  assign word_valid = bira_word_valid_s4;
  assign word_addr  = bira_word_addr_s4;

endmodule
