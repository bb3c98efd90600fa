// ============================================================================
// sm_ecc.vh : SECDED code of ECC slots
// ============================================================================
// Included inside module bodies after sm_defs.vh and sm_config.vh.

// verilog_format: off (constant table)
`include "sm_ecc_table.vh"

localparam SM_ECC_CHECK_MAX = 8;    // check bits of a 72-bit codeword
localparam SM_ECC_COL_W     = 8;    // column slot in sm_ecc_columns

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
// verilog_format: on
