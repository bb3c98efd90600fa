// ============================================================================
// fv_ecc.sv : formal harness, SECDED encoder and decoder
// ============================================================================
module fv_ecc #(
    parameter WIDTH  = 72,
    parameter COLUMN = 1
) (
    input wire        early_sel,
    input wire        col_valid,
    input wire [6:0]  col_bit,
    input wire [7:0]  syndrome,
    input wire [71:0] data,
    input wire [71:0] early_free,
    input wire [72:0] late_free,
    input wire [71:0] code_free
);

  // ==========================================================================
  // Code size
  // ==========================================================================
  function integer fv_check_bits;
    input integer width;
    integer count;
    begin
      fv_check_bits = 0;
      for (count = 8; count >= 1; count = count - 1) begin
        if (width <= (1 << (count - 1))) fv_check_bits = count;
      end
    end
  endfunction

  localparam CHECK     = fv_check_bits(WIDTH);
  localparam DATA_BITS = WIDTH - CHECK;

  // ==========================================================================
  // Check matrix columns, data bit 0 first
  // ==========================================================================
  localparam logic [7:0] FV_COLUMNS_72[0:63] = '{
      8'h07, 8'h0B, 8'h0D, 8'h0E, 8'h13, 8'h15, 8'h16, 8'h19,
      8'h1A, 8'h1C, 8'h23, 8'h25, 8'h26, 8'h29, 8'h2A, 8'h2C,
      8'h31, 8'h32, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h49,
      8'h4A, 8'h4C, 8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62,
      8'h64, 8'h68, 8'h70, 8'h83, 8'h85, 8'h86, 8'h89, 8'h8A,
      8'h8C, 8'h91, 8'h92, 8'h94, 8'h98, 8'hA1, 8'hA2, 8'hA4,
      8'hA8, 8'hB0, 8'hC1, 8'hC2, 8'hC4, 8'hC8, 8'hD0, 8'hE0,
      8'h1F, 8'h3E, 8'h7C, 8'h8F, 8'hC7, 8'hE3, 8'hF1, 8'hF8
  };

  localparam logic [7:0] FV_COLUMNS_64[0:56] = '{
      8'h07, 8'h0B, 8'h0D, 8'h0E, 8'h13, 8'h15, 8'h16, 8'h19,
      8'h1A, 8'h1C, 8'h23, 8'h25, 8'h26, 8'h29, 8'h2A, 8'h2C,
      8'h31, 8'h32, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h49,
      8'h4A, 8'h4C, 8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62,
      8'h64, 8'h68, 8'h70, 8'h1F, 8'h2F, 8'h37, 8'h3B, 8'h3D,
      8'h3E, 8'h4F, 8'h57, 8'h5B, 8'h5D, 8'h5E, 8'h67, 8'h6B,
      8'h6D, 8'h6E, 8'h73, 8'h75, 8'h76, 8'h79, 8'h7A, 8'h7C,
      8'h7F
  };

  localparam logic [7:0] FV_COLUMNS_40[0:32] = '{
      8'h07, 8'h0B, 8'h0D, 8'h0E, 8'h13, 8'h15, 8'h16, 8'h19,
      8'h1A, 8'h1C, 8'h23, 8'h25, 8'h26, 8'h29, 8'h2A, 8'h2C,
      8'h31, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h4A, 8'h4C,
      8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62, 8'h64, 8'h68,
      8'h70
  };

  function logic [7:0] fv_column;
    input integer data_bit;
    begin
      if (WIDTH == 72) fv_column = FV_COLUMNS_72[data_bit];
      else if (WIDTH == 64) fv_column = FV_COLUMNS_64[data_bit];
      else fv_column = FV_COLUMNS_40[data_bit];
    end
  endfunction

  // ==========================================================================
  // Table checks
  // ==========================================================================
  // A slip in the columns above stops the job at elaboration rather than
  // giving a reference of some other code.
  genvar j;
  genvar other;
  generate
    if (WIDTH != 72 && WIDTH != 64 && WIDTH != 40) begin : g_bad_width
      $error("fv_ecc: no column table for width %0d", WIDTH);
    end

    for (j = 0; j < DATA_BITS; j = j + 1) begin : g_table
      localparam logic [7:0] COLUMN = fv_column(j);
      if ((COLUMN >> CHECK) != 0 || $countones(COLUMN) < 3 || $countones(COLUMN) % 2 == 0) begin : g_bad_column
        $error("fv_ecc: column %0d of width %0d is %0h", j, WIDTH, COLUMN);
      end
      for (other = 0; other < j; other = other + 1) begin : g_distinct
        if (fv_column(other) == COLUMN) begin : g_repeat
          $error("fv_ecc: columns %0d and %0d of width %0d are equal", other, j, WIDTH);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Reference check bits
  // ==========================================================================
  // Row i of the check matrix holds the data bits whose column has bit i set.
  function logic [71:0] fv_row;
    input integer check_bit;
    integer data_bit;
    logic [7:0] column;
    begin
      fv_row = 72'd0;
      for (data_bit = 0; data_bit < DATA_BITS; data_bit = data_bit + 1) begin
        column           = fv_column(data_bit);
        fv_row[data_bit] = column[check_bit];
      end
    end
  endfunction

  wire [7:0] fv_check;

  genvar i;
  generate
    for (i = 0; i < 8; i = i + 1) begin : g_check
      if (i < CHECK) begin : g_used
        localparam logic [71:0] ROW = fv_row(i);
        assign fv_check[i] = ^(data & ROW);
      end else begin : g_unused
        assign fv_check[i] = 1'b0;
      end
    end
  endgenerate

  // ==========================================================================
  // Encoder
  // ==========================================================================
  wire [71:0]      fv_enc_code;
  wire [WIDTH-1:0] fv_enc_expected;

  sm_ecc_enc #(
      .WIDTH(WIDTH)
  ) u_enc (
      .data(data),
      .code(fv_enc_code)
  );

  assign fv_enc_expected = {fv_check[CHECK-1:0], data[DATA_BITS-1:0]};

  // ==========================================================================
  // Codeword under test
  // ==========================================================================
  // Every codeword is the codeword of its data bits with its syndrome added
  // to the check bits, so a free data word and a free syndrome reach every
  // codeword exactly once.
  wire [WIDTH-1:0] fv_word;

  assign fv_word = {fv_check[CHECK-1:0] ^ syndrome[CHECK-1:0], data[DATA_BITS-1:0]};

  // Every column has odd weight, so the parity of a codeword is that of its
  // syndrome. The table checks make this an identity, and stating it spares
  // the solver from deriving it over XOR trees.
  always @* begin
    assume (^fv_word == ^syndrome[CHECK-1:0]);
  end

  // ==========================================================================
  // Decoder sources
  // ==========================================================================
  // The word reaches the decoder on the source that early_sel picks. The
  // late source holds it as a physical word under the column repair, with
  // free bits in the repaired column and above the width. The source not
  // picked is free.
  localparam [71:0] UPPER_MASK = ~((72'd1 << WIDTH) - 72'd1);

  wire [72:0]      fv_placed;
  wire [71:0]      fv_word_wide;
  wire [71:0]      fv_early_code;
  wire [72:0]      fv_late_phys;
  wire [WIDTH-1:0] fv_gather;
  wire [71:0]      fv_gather_wide;
  wire [71:0]      fv_code;

  // A valid spare column lies below the codeword width. The fuse load refuses
  // a record at the width or above, and the analyzer never picks the spare
  // column itself, whose candidate costs one more than leaving it free.
  // COLUMN=0 leaves the column repair off the late source, which keeps the
  // proof of the wide codes short.
  always @* begin
    if (col_valid) assume (col_bit < WIDTH);
    if (!COLUMN && !early_sel) assume (!col_valid);
  end

  generate
    for (i = 0; i < 73; i = i + 1) begin : g_place
      if (i == 0) begin : g_first
        assign fv_placed[i] = col_valid && col_bit == 7'd0 ? late_free[i] : fv_word[i];
      end else if (i < WIDTH) begin : g_low
        assign fv_placed[i] = !col_valid || i < col_bit ? fv_word[i]
                            : i == col_bit              ? late_free[i]
                            : fv_word[i-1];
      end else if (i == WIDTH) begin : g_spare
        assign fv_placed[i] = col_valid ? fv_word[i-1] : late_free[i];
      end else begin : g_upper
        assign fv_placed[i] = late_free[i];
      end
    end

    for (i = 0; i < WIDTH; i = i + 1) begin : g_gather
      assign fv_gather[i] = (col_valid && i >= col_bit) ? fv_late_phys[i+1] : fv_late_phys[i];
    end
  endgenerate

  assign fv_word_wide   = fv_word;
  assign fv_gather_wide = fv_gather;
  assign fv_early_code  = early_sel ? (early_free & UPPER_MASK) | fv_word_wide : early_free;
  assign fv_late_phys   = early_sel ? late_free : fv_placed;
  assign fv_code        = early_sel ? fv_early_code : (code_free & UPPER_MASK) | fv_gather_wide;

  // ==========================================================================
  // Decoder
  // ==========================================================================
  wire [71:0] fv_dec_data;
  wire        fv_dec_corr;
  wire        fv_dec_uncorr;

  sm_ecc_dec #(
      .WIDTH(WIDTH)
  ) u_dec (
      .code      (fv_code),
      .col_valid (col_valid),
      .col_bit   (col_bit),
      .late_phys (fv_late_phys),
      .early_code(fv_early_code),
      .early_sel (early_sel),
      .data      (fv_dec_data),
      .corr      (fv_dec_corr),
      .uncorr    (fv_dec_uncorr)
  );

  // ==========================================================================
  // Reference decode
  // ==========================================================================
  wire [7:0]           fv_syndrome;
  wire [DATA_BITS-1:0] fv_hit;
  wire                 fv_single;
  wire [DATA_BITS-1:0] fv_expected_data;
  wire                 fv_expected_corr;
  wire                 fv_expected_uncorr;

  assign fv_syndrome = {{(8 - CHECK) {1'b0}}, syndrome[CHECK-1:0]};

  generate
    for (j = 0; j < DATA_BITS; j = j + 1) begin : g_hit
      assign fv_hit[j] = fv_syndrome == fv_column(j);
    end
  endgenerate

  assign fv_single          = fv_syndrome != 8'h00 && (fv_syndrome & (fv_syndrome - 8'h01)) == 8'h00;
  assign fv_expected_data   = data[DATA_BITS-1:0] ^ fv_hit;
  assign fv_expected_corr   = |fv_hit || fv_single;
  assign fv_expected_uncorr = fv_syndrome != 8'h00 && !fv_expected_corr;

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @* begin
    p5_enc_code : assert (fv_enc_code[WIDTH-1:0] == fv_enc_expected);
    p5_dec_data : assert (fv_dec_data[DATA_BITS-1:0] == fv_expected_data);
    p5_dec_upper : assert ((fv_dec_data >> DATA_BITS) == 72'd0);
    p5_dec_corr : assert (fv_dec_corr == fv_expected_corr);
    p5_dec_uncorr : assert (fv_dec_uncorr == fv_expected_uncorr);
  end

endmodule
