// ============================================================================
// sm_crc.vh : ROM signature update matrix
// ============================================================================
// Included inside module bodies after sm_defs.vh.

// verilog_format: off (constant table)
localparam SM_CRC_IN_W = SM_SIG_W + SM_DATA_W;  // S in the low bits, the word above

// ----------------------------------------------------------------------------
// Bit-serial update
// ----------------------------------------------------------------------------
// Feeds data bits 0 to width-1, bit 0 first, into the top of the
// left-shifting register.
function [SM_SIG_W-1:0] sm_crc_serial;
  input [SM_SIG_W-1:0] start;
  input [SM_DATA_W-1:0] data;
  input integer width;
  reg [SM_SIG_W-1:0] state;
  reg feedback;
  integer i;
  begin
    state = start;
    for (i = 0; i < width; i = i + 1) begin
      feedback = state[SM_SIG_W-1] ^ data[i];
      state    = {state[SM_SIG_W-2:0], 1'b0};
      if (feedback) begin
        state = state ^ SM_CRC_POLY;
      end
    end
    sm_crc_serial = state;
  end
endfunction

// ----------------------------------------------------------------------------
// Update matrix
// ----------------------------------------------------------------------------
// Row j, at [j*SM_CRC_IN_W +: SM_CRC_IN_W], marks the inputs whose XOR is
// bit j of the next register. Each column is the serial update of one unit
// input, which holds because the update is linear.
function [SM_SIG_W*SM_CRC_IN_W-1:0] sm_crc_matrix;
  input integer width;
  reg [SM_CRC_IN_W-1:0] unit;
  reg [SM_SIG_W-1:0] column;
  integer in_bit;
  integer sig_bit;
  begin
    sm_crc_matrix = {(SM_SIG_W * SM_CRC_IN_W) {1'b0}};
    for (in_bit = 0; in_bit < SM_CRC_IN_W; in_bit = in_bit + 1) begin
      unit   = {{(SM_CRC_IN_W - 1) {1'b0}}, 1'b1} << in_bit;
      column = sm_crc_serial(unit[SM_SIG_W-1:0], unit[SM_CRC_IN_W-1:SM_SIG_W], width);
      for (sig_bit = 0; sig_bit < SM_SIG_W; sig_bit = sig_bit + 1) begin
        sm_crc_matrix[sig_bit*SM_CRC_IN_W+in_bit] = column[sig_bit];
      end
    end
  end
endfunction
// verilog_format: on
