// ============================================================================
// sm_ref_ecc_pkg.sv : reference SECDED code of ECC slots
// ============================================================================
`timescale 1ns/1ps
package sm_ref_ecc_pkg;

  localparam int ECC_WORD_W    = 72;
  localparam int ECC_CHECK_MAX = 8;

  typedef bit [ECC_WORD_W-1:0]    ecc_word_t;
  typedef bit [ECC_CHECK_MAX-1:0] ecc_check_t;

  typedef struct {
    ecc_word_t  data;         // data bits 0 .. k-1, zeros above
    bit         corrected;
    bit         uncorrectable;
    ecc_check_t syndrome;
    int         fixed_bit;    // data bit inverted, -1 for none
  } ecc_result_t;

  // ==========================================================================
  // Column tables
  // ==========================================================================
  // Typed from the column table of the interface specification, data bit 0
  // first, for every width it lists. Those are the ECC widths of the
  // delivered and four-slot tables.
  localparam int ECC_WIDTHS [3] = '{72, 64, 40};

  localparam bit [7:0] ECC_COLS_72 [64] = '{
      8'h07, 8'h0B, 8'h0D, 8'h0E, 8'h13, 8'h15, 8'h16, 8'h19,
      8'h1A, 8'h1C, 8'h23, 8'h25, 8'h26, 8'h29, 8'h2A, 8'h2C,
      8'h31, 8'h32, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h49,
      8'h4A, 8'h4C, 8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62,
      8'h64, 8'h68, 8'h70, 8'h83, 8'h85, 8'h86, 8'h89, 8'h8A,
      8'h8C, 8'h91, 8'h92, 8'h94, 8'h98, 8'hA1, 8'hA2, 8'hA4,
      8'hA8, 8'hB0, 8'hC1, 8'hC2, 8'hC4, 8'hC8, 8'hD0, 8'hE0,
      8'h1F, 8'h3E, 8'h7C, 8'h8F, 8'hC7, 8'hE3, 8'hF1, 8'hF8
  };

  localparam bit [7:0] ECC_COLS_64 [57] = '{
      8'h07, 8'h0B, 8'h0D, 8'h0E, 8'h13, 8'h15, 8'h16, 8'h19,
      8'h1A, 8'h1C, 8'h23, 8'h25, 8'h26, 8'h29, 8'h2A, 8'h2C,
      8'h31, 8'h32, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h49,
      8'h4A, 8'h4C, 8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62,
      8'h64, 8'h68, 8'h70, 8'h1F, 8'h2F, 8'h37, 8'h3B, 8'h3D,
      8'h3E, 8'h4F, 8'h57, 8'h5B, 8'h5D, 8'h5E, 8'h67, 8'h6B,
      8'h6D, 8'h6E, 8'h73, 8'h75, 8'h76, 8'h79, 8'h7A, 8'h7C,
      8'h7F
  };

  localparam bit [7:0] ECC_COLS_40 [33] = '{
      8'h07, 8'h0B, 8'h0D, 8'h0E, 8'h13, 8'h15, 8'h16, 8'h19,
      8'h1A, 8'h1C, 8'h23, 8'h25, 8'h26, 8'h29, 8'h2A, 8'h2C,
      8'h31, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h4A, 8'h4C,
      8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62, 8'h64, 8'h68,
      8'h70
  };

  // ==========================================================================
  // Code size
  // ==========================================================================
  // Smallest c with width <= 2**(c-1)
  function automatic int ecc_check_bits(int width);
    for (int count = 1; count <= ECC_CHECK_MAX; count++)
      if (width <= (1 << (count - 1))) return count;
    return ECC_CHECK_MAX;
  endfunction

  function automatic int ecc_data_bits(int width);
    return width - ecc_check_bits(width);
  endfunction

  function automatic bit ecc_has_table(int width);
    foreach (ECC_WIDTHS[n]) if (ECC_WIDTHS[n] == width) return 1'b1;
    return 1'b0;
  endfunction

  // Column H_j of data bit j
  function automatic ecc_check_t ecc_column(int width, int j);
    case (width)
      72:      return (j >= 0 && j < 64) ? ECC_COLS_72[j] : '0;
      64:      return (j >= 0 && j < 57) ? ECC_COLS_64[j] : '0;
      40:      return (j >= 0 && j < 33) ? ECC_COLS_40[j] : '0;
      default: begin
        $error("sm_ref_ecc_pkg: no column table for width %0d", width);
        return '0;
      end
    endcase
  endfunction

  function automatic ecc_word_t ecc_data_mask(int width);
    ecc_word_t mask = '0;
    for (int i = 0; i < ecc_data_bits(width); i++) mask[i] = 1'b1;
    return mask;
  endfunction

  function automatic ecc_word_t ecc_word_mask(int width);
    ecc_word_t mask = '0;
    for (int i = 0; i < width && i < ECC_WORD_W; i++) mask[i] = 1'b1;
    return mask;
  endfunction

  // ==========================================================================
  // Encode
  // ==========================================================================
  // Check bit i is the XOR of the data bits whose column has bit i set
  function automatic ecc_check_t ecc_check_of(int width, ecc_word_t data);
    ecc_check_t check = '0;
    int         k     = ecc_data_bits(width);
    for (int j = 0; j < k; j++)
      if (data[j]) check ^= ecc_column(width, j);
    return check;
  endfunction

  // Codeword: data bits 0 .. k-1, check bit i at logical bit k+i
  function automatic ecc_word_t ecc_encode(int width, ecc_word_t data);
    ecc_word_t  word;
    ecc_check_t check;
    int         k = ecc_data_bits(width);
    int         c = ecc_check_bits(width);
    word  = data & ecc_data_mask(width);
    check = ecc_check_of(width, word);
    for (int i = 0; i < c; i++) word[k+i] = check[i];
    return word;
  endfunction

  function automatic ecc_check_t ecc_stored_check(int width, ecc_word_t codeword);
    ecc_check_t check = '0;
    int         k     = ecc_data_bits(width);
    int         c     = ecc_check_bits(width);
    for (int i = 0; i < c; i++) check[i] = codeword[k+i];
    return check;
  endfunction

  // ==========================================================================
  // Decode
  // ==========================================================================
  function automatic ecc_check_t ecc_syndrome(int width, ecc_word_t codeword);
    return ecc_stored_check(width, codeword) ^
           ecc_check_of(width, codeword & ecc_data_mask(width));
  endfunction

  function automatic ecc_result_t ecc_decode(int width, ecc_word_t codeword);
    ecc_result_t result;
    int          k = ecc_data_bits(width);
    result.data          = codeword & ecc_data_mask(width);
    result.corrected     = 1'b0;
    result.uncorrectable = 1'b0;
    result.fixed_bit     = -1;
    result.syndrome      = ecc_syndrome(width, codeword);
    if (result.syndrome == '0) return result;

    for (int j = 0; j < k; j++)
      if (ecc_column(width, j) == result.syndrome) begin
        result.data[j]   = ~result.data[j];
        result.corrected = 1'b1;
        result.fixed_bit = j;
        return result;
      end

    // a single check bit in error leaves the data as read
    if ($countones(result.syndrome) == 1) result.corrected = 1'b1;
    else result.uncorrectable = 1'b1;
    return result;
  endfunction

  // ==========================================================================
  // Table self-check
  // ==========================================================================
  // Every column of odd weight 3 or more, inside c bits, and distinct within
  // its width. Run once at time 0 by the initializer below.
  function automatic int ecc_table_errors_of(int width);
    int errors = 0;
    int k      = ecc_data_bits(width);
    int c      = ecc_check_bits(width);
    for (int j = 0; j < k; j++) begin
      ecc_check_t column = ecc_column(width, j);
      int         weight = $countones(column);
      if (weight < 3 || weight % 2 == 0) begin
        $error("sm_ref_ecc_pkg: width %0d column %0d = %02h has weight %0d", width, j, column,
               weight);
        errors++;
      end
      if ((column >> c) != '0) begin
        $error("sm_ref_ecc_pkg: width %0d column %0d = %02h exceeds %0d check bits", width, j,
               column, c);
        errors++;
      end
      for (int other = 0; other < j; other++)
        if (ecc_column(width, other) == column) begin
          $error("sm_ref_ecc_pkg: width %0d columns %0d and %0d are both %02h", width, other, j,
                 column);
          errors++;
        end
    end
    return errors;
  endfunction

  function automatic int ecc_table_check();
    int errors = 0;
    if (ecc_check_bits(72) != 8 || ecc_data_bits(72) != 64) errors++;
    if (ecc_check_bits(64) != 7 || ecc_data_bits(64) != 57) errors++;
    if (ecc_check_bits(40) != 7 || ecc_data_bits(40) != 33) errors++;
    if (errors != 0) $error("sm_ref_ecc_pkg: code sizes of widths 72, 64 and 40 wrong");
    foreach (ECC_WIDTHS[n]) errors += ecc_table_errors_of(ECC_WIDTHS[n]);
    return errors;
  endfunction

  int ecc_table_errors = ecc_table_check();

endpackage
