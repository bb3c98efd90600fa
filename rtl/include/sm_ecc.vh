// ============================================================================
// sm_ecc.vh : SECDED code of ECC slots
// ============================================================================
// Included inside module bodies after sm_defs.vh and sm_config.vh.

// verilog_format: off (constant table)
`include "sm_ecc_table.vh"

localparam SM_ECC_CHECK_MAX = 8;    // check bits of a 72-bit codeword
localparam SM_ECC_COL_W     = 8;    // column slot in sm_ecc_columns
localparam SM_ECC_TABLE_W   = 512;  // width of sm_ecc_columns, 64 columns

// ----------------------------------------------------------------------------
// Code size
// ----------------------------------------------------------------------------
// Smallest c with width <= 2**(c-1)
function integer sm_ecc_check_bits;
  input integer width;
  integer count;
  begin
    sm_ecc_check_bits = SM_ECC_CHECK_MAX;
    for (count = SM_ECC_CHECK_MAX; count >= 1; count = count - 1) begin
      if (width <= (1 << (count - 1))) begin
        sm_ecc_check_bits = count;
      end
    end
  end
endfunction

// Check bits of a slot, 0 without ECC
function integer sm_cfg_check_bits;
  input integer slot;
  begin
    if (sm_cfg_ecc(slot) != 0) begin
      sm_cfg_check_bits = sm_ecc_check_bits(sm_cfg_width(slot));
    end else begin
      sm_cfg_check_bits = 0;
    end
  end
endfunction

// Data bits of a slot's functional ports
function integer sm_cfg_data_bits;
  input integer slot;
  begin
    sm_cfg_data_bits = sm_cfg_width(slot) - sm_cfg_check_bits(slot);
  end
endfunction

// ----------------------------------------------------------------------------
// Check matrix
// ----------------------------------------------------------------------------
// Column of one data bit
function [SM_ECC_CHECK_MAX-1:0] sm_ecc_column;
  input integer width;
  input integer data_bit;
  reg [SM_ECC_TABLE_W-1:0] columns;
  begin
    columns       = sm_ecc_columns(width);
    sm_ecc_column = columns[SM_ECC_COL_W*data_bit+:SM_ECC_CHECK_MAX];
  end
endfunction

// Data bits that feed one check bit
function [SM_DATA_W-1:0] sm_ecc_row;
  input integer width;
  input integer check_bit;
  reg [SM_ECC_TABLE_W-1:0] columns;
  integer data_bit;
  begin
    columns    = sm_ecc_columns(width);
    sm_ecc_row = {SM_DATA_W{1'b0}};
    for (data_bit = 0; data_bit < width - sm_ecc_check_bits(width); data_bit = data_bit + 1) begin
      sm_ecc_row[data_bit] = columns[SM_ECC_COL_W*data_bit+check_bit];
    end
  end
endfunction

// Syndromes that the decoder corrects: every data column and every single
// check bit
function [(1<<SM_ECC_CHECK_MAX)-1:0] sm_ecc_corr_set;
  input integer width;
  reg [SM_ECC_TABLE_W-1:0] columns;
  integer data_bit;
  integer check_bit;
  begin
    columns         = sm_ecc_columns(width);
    sm_ecc_corr_set = {(1 << SM_ECC_CHECK_MAX) {1'b0}};
    for (data_bit = 0; data_bit < width - sm_ecc_check_bits(width); data_bit = data_bit + 1) begin
      sm_ecc_corr_set[columns[SM_ECC_COL_W*data_bit+:SM_ECC_CHECK_MAX]] = 1'b1;
    end
    for (check_bit = 0; check_bit < sm_ecc_check_bits(width); check_bit = check_bit + 1) begin
      sm_ecc_corr_set[1<<check_bit] = 1'b1;
    end
  end
endfunction

// Corrected set of the odd-weight syndromes, indexed by the syndrome without
// its top bit. Every Hsiao column has odd weight, so the top bit of a 72-bit
// codeword's syndrome follows from its parity and the others.
function [(1<<(SM_ECC_CHECK_MAX-1))-1:0] sm_ecc_odd_corr_set;
  input integer width;
  reg [(1<<SM_ECC_CHECK_MAX)-1:0] corr_set;
  reg [SM_ECC_CHECK_MAX-1:0] syndrome;
  integer low;
  begin
    corr_set            = sm_ecc_corr_set(width);
    sm_ecc_odd_corr_set = {(1 << (SM_ECC_CHECK_MAX - 1)) {1'b0}};
    for (low = 0; low < (1 << (SM_ECC_CHECK_MAX - 1)); low = low + 1) begin
      syndrome = low[SM_ECC_CHECK_MAX-1:0];
      if (sm_ecc_check_bits(width) == SM_ECC_CHECK_MAX) begin
        syndrome[SM_ECC_CHECK_MAX-1] = ~^syndrome[SM_ECC_CHECK_MAX-2:0];
      end
      sm_ecc_odd_corr_set[low] = corr_set[syndrome];
    end
  end
endfunction

// ----------------------------------------------------------------------------
// Raw codeword
// ----------------------------------------------------------------------------
// Codeword on the logical bits, spare column from its raw background bit
function [SM_PHYS_W-1:0] sm_ecc_raw_word;
  input [SM_DATA_W-1:0] codeword;
  input [SM_PHYS_W-1:0] background;
  input integer width;
  begin
    sm_ecc_raw_word = {1'b0, codeword} | (background & ({{(SM_PHYS_W - 1) {1'b0}}, 1'b1} << width));
  end
endfunction

// ----------------------------------------------------------------------------
// Slot sets
// ----------------------------------------------------------------------------
localparam SM_SET_ECC      = 0;
localparam SM_SET_TWO_PORT = 1;

// One bit per slot number, set where the slot is of the kind named
function [(1<<SM_SLOT_W)-1:0] sm_cfg_slot_set;
  input integer set_kind;
  integer slot;
  begin
    sm_cfg_slot_set = {(1 << SM_SLOT_W) {1'b0}};
    for (slot = 0; slot < SM_SLOTS; slot = slot + 1) begin
      if (set_kind == SM_SET_TWO_PORT) begin
        sm_cfg_slot_set[slot] = (sm_cfg_two_port(slot) != 0);
      end else begin
        sm_cfg_slot_set[slot] = (sm_cfg_ecc(slot) != 0);
      end
    end
  end
endfunction
// verilog_format: on
