// ============================================================================
// sm_addr_gen.v : session address sweep with element prefetch
// ============================================================================
module sm_addr_gen (
    clk,
    rst_n,
    addr_lo,
    addr_hi,
    sess_load,
    sess_words,
    sess_fold,
    prep,
    prep_sweep,
    prep_down,
    prep_empty,
    start,
    step,
    addr,
    mirror,
    last
);

  `include "sm_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [SM_ADDR_W-1:0] addr_lo;
  input wire [SM_ADDR_W-1:0] addr_hi;
  input wire sess_load;
  input wire [SM_WORDS_W-1:0] sess_words;
  input wire [SM_FOLD_W-1:0] sess_fold;
  input wire prep;
  input wire [1:0] prep_sweep;
  input wire prep_down;
  output reg prep_empty;
  input wire start;
  input wire step;
  output wire [SM_ADDR_W-1:0] addr;
  output wire mirror;
  output wire last;

  localparam COL_W = 4;  // column index, fold up to 16

  // ==========================================================================
  // Session constants
  // ==========================================================================
  // The word count and fold are taken at session start. Everything derived
  // from them settles one cycle later, before the first element is prepared.
  reg  [SM_ADDR_W-1:0] seq_last_word_q;
  reg  [SM_FOLD_W-1:0] seq_fold_q;
  reg  [SM_ADDR_W-1:0] seq_col_high_q;
  reg  [SM_ADDR_W-1:0] seq_row_top_q;
  reg  [SM_ADDR_W-1:0] seq_row_top_less_q;
  reg  [    COL_W-1:0] seq_col_partial_q;
  reg  [    COL_W-1:0] seq_col_max_q;

  wire [    COL_W-1:0] seq_fold_mask = ~({COL_W{1'b1}} << seq_fold_q);
  wire [SM_ADDR_W-1:0] seq_row_top_d = seq_last_word_q >> seq_fold_q;
  wire [SM_ADDR_W-1:0] seq_step_mid = seq_last_word_q >> 1;
  wire                 seq_words_odd = !seq_last_word_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_last_word_q <= {SM_ADDR_W{1'b0}};
      seq_fold_q      <= {SM_FOLD_W{1'b0}};
    end else if (sess_load) begin
      seq_last_word_q <= sess_words[SM_ADDR_W] ? {SM_ADDR_W{1'b1}} : sess_words[SM_ADDR_W-1:0] - 1'b1;
      seq_fold_q <= sess_fold;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_col_high_q     <= {SM_ADDR_W{1'b0}};
      seq_row_top_q      <= {SM_ADDR_W{1'b0}};
      seq_row_top_less_q <= {SM_ADDR_W{1'b0}};
      seq_col_partial_q  <= {COL_W{1'b0}};
      seq_col_max_q      <= {COL_W{1'b0}};
    end else begin
      seq_col_high_q <= (addr_hi < seq_last_word_q) ? addr_hi : seq_last_word_q;
      seq_row_top_q <= seq_row_top_d;
      seq_row_top_less_q <= seq_row_top_d - 1'b1;
      seq_col_partial_q <= seq_last_word_q[COL_W-1:0] & seq_fold_mask;
      seq_col_max_q      <= (seq_row_top_d == {SM_ADDR_W{1'b0}}) ? seq_last_word_q[COL_W-1:0] : seq_fold_mask;
    end
  end

  // Rows of a fast-row column: the columns past the last partial row are one
  // row shorter.
  function [SM_ADDR_W-1:0] row_end;
    input [COL_W-1:0] column;
    begin
      row_end = (column <= seq_col_partial_q) ? seq_row_top_q : seq_row_top_less_q;
    end
  endfunction

  // ==========================================================================
  // Prepared element
  // ==========================================================================
  reg [          1:0] seq_next_sweep_q;
  reg                 seq_next_down_q;
  reg [SM_ADDR_W-1:0] seq_next_pos_q;
  reg [SM_ADDR_W-1:0] seq_next_pos_end_q;
  reg [    COL_W-1:0] seq_next_col_q;
  reg [    COL_W-1:0] seq_next_col_end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next_sweep_q   <= SM_SWEEP_COL;
      seq_next_down_q    <= 1'b0;
      seq_next_pos_q     <= {SM_ADDR_W{1'b0}};
      seq_next_pos_end_q <= {SM_ADDR_W{1'b0}};
      seq_next_col_q     <= {COL_W{1'b0}};
      seq_next_col_end_q <= {COL_W{1'b0}};
      prep_empty         <= 1'b0;
    end else if (prep) begin
      seq_next_sweep_q   <= prep_sweep;
      seq_next_down_q    <= prep_down;
      seq_next_col_q     <= {COL_W{1'b0}};
      seq_next_col_end_q <= {COL_W{1'b0}};
      prep_empty         <= 1'b0;
      case (prep_sweep)
        SM_SWEEP_ROW: begin
          if (prep_down) begin
            seq_next_pos_q     <= row_end(seq_col_max_q);
            seq_next_pos_end_q <= {SM_ADDR_W{1'b0}};
            seq_next_col_q     <= seq_col_max_q;
          end else begin
            seq_next_pos_q     <= {SM_ADDR_W{1'b0}};
            seq_next_pos_end_q <= seq_row_top_q;
            seq_next_col_end_q <= seq_col_max_q;
          end
        end
        SM_SWEEP_CPL: begin
          seq_next_pos_q     <= prep_down ? seq_step_mid : {SM_ADDR_W{1'b0}};
          seq_next_pos_end_q <= prep_down ? {SM_ADDR_W{1'b0}} : seq_step_mid;
        end
        default: begin
          seq_next_pos_q     <= prep_down ? seq_col_high_q : addr_lo;
          seq_next_pos_end_q <= prep_down ? addr_lo : seq_col_high_q;
          prep_empty         <= (addr_lo > seq_col_high_q);
        end
      endcase
    end
  end

  // ==========================================================================
  // Running sweep
  // ==========================================================================
  reg  [          1:0] seq_sweep_q;
  reg                  seq_down_q;
  reg  [SM_ADDR_W-1:0] seq_pos_q;
  reg  [SM_ADDR_W-1:0] seq_pos_end_q;
  reg  [    COL_W-1:0] seq_col_q;
  reg  [    COL_W-1:0] seq_col_end_q;
  reg                  seq_pair_half_q;

  wire                 seq_pos_at_end = (seq_pos_q == seq_pos_end_q);
  wire                 seq_no_pair = seq_words_odd && (seq_pos_q == seq_step_mid);
  wire [SM_ADDR_W-1:0] seq_pos_next = seq_down_q ? seq_pos_q - 1'b1 : seq_pos_q + 1'b1;
  wire [    COL_W-1:0] seq_col_next = seq_down_q ? seq_col_q - 1'b1 : seq_col_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_sweep_q     <= SM_SWEEP_COL;
      seq_down_q      <= 1'b0;
      seq_pos_q       <= {SM_ADDR_W{1'b0}};
      seq_pos_end_q   <= {SM_ADDR_W{1'b0}};
      seq_col_q       <= {COL_W{1'b0}};
      seq_col_end_q   <= {COL_W{1'b0}};
      seq_pair_half_q <= 1'b0;
    end else if (start) begin
      seq_sweep_q     <= seq_next_sweep_q;
      seq_down_q      <= seq_next_down_q;
      seq_pos_q       <= seq_next_pos_q;
      seq_pos_end_q   <= seq_next_pos_end_q;
      seq_col_q       <= seq_next_col_q;
      seq_col_end_q   <= seq_next_col_end_q;
      seq_pair_half_q <= 1'b0;
    end else if (step) begin
      case (seq_sweep_q)
        SM_SWEEP_ROW: begin
          if (seq_pos_at_end) begin
            seq_col_q <= seq_col_next;
            if (seq_down_q) begin
              seq_pos_q <= row_end(seq_col_next);
            end else begin
              seq_pos_q     <= {SM_ADDR_W{1'b0}};
              seq_pos_end_q <= row_end(seq_col_next);
            end
          end else begin
            seq_pos_q <= seq_pos_next;
          end
        end
        SM_SWEEP_CPL: begin
          if (!seq_pair_half_q && !seq_no_pair) begin
            seq_pair_half_q <= 1'b1;
          end else begin
            seq_pair_half_q <= 1'b0;
            seq_pos_q       <= seq_pos_next;
          end
        end
        default: begin
          seq_pos_q <= seq_pos_next;
        end
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  wire [SM_ADDR_W-1:0] seq_row_addr = (seq_pos_q << seq_fold_q) | {{(SM_ADDR_W - COL_W) {1'b0}}, seq_col_q};

  assign addr = (seq_sweep_q == SM_SWEEP_ROW) ? seq_row_addr : seq_pos_q;
  assign mirror = seq_pair_half_q;
  assign last   = (seq_sweep_q == SM_SWEEP_ROW) ? (seq_pos_at_end && (seq_col_q == seq_col_end_q)) :
                  (seq_sweep_q == SM_SWEEP_CPL) ? (seq_pos_at_end && (seq_pair_half_q || seq_no_pair)) :
                  seq_pos_at_end;

endmodule
