// ============================================================================
// sm_rf_prog.v : program store read and microcode checks
// ============================================================================
module sm_rf_prog (
    algo,
    elem_count,
    ucode,
    prog_idx,
    prog_elem,
    prog_count,
    prog_fast_row,
    ucode_ok,
    rom_table
);

  `include "sm_defs.vh"

  localparam E = SM_ELEMS;
  localparam PROG_W = SM_ELEM_W + 1;

  input wire [1:0] algo;
  input wire [PROG_W-1:0] elem_count;
  input wire [E*32-1:0] ucode;
  input wire [SM_ELEM_W-1:0] prog_idx;
  output reg [31:0] prog_elem;
  output reg [PROG_W-1:0] prog_count;
  output reg prog_fast_row;
  output wire ucode_ok;
  output wire [E*32-1:0] rom_table;

  localparam [PROG_W-1:0] MAX_ELEMS = SM_ELEMS;
  localparam [PROG_W-1:0] MATS_COUNT = 5'd3;
  localparam [PROG_W-1:0] MARCHC_COUNT = 5'd6;

  // ==========================================================================
  // ROM and microcode checks
  // ==========================================================================
  wire [E-1:0] rf_rom_fast_row;
  wire [E-1:0] rf_uc_fast_row;
  wire [E-1:0] rf_uc_bad;
  wire [E-1:0] rf_uc_used;

  genvar n;
  genvar k;
  generate
    for (n = 0; n < E; n = n + 1) begin : g_entry
      wire [31:0] rf_uc_elem = ucode[n*32+:32];
      wire [ 2:0] rf_uc_last = rf_uc_elem[SM_UC_OPCNT_LSB+:3];
      wire [ 1:0] rf_uc_sweep = rf_uc_elem[SM_UC_SWEEP_LSB+:2];
      wire [ 7:0] rf_uc_pause;
      wire [31:0] rf_rom_elem;

      for (k = 0; k < SM_OPS; k = k + 1) begin : g_op
        wire rf_is_pause = (rf_uc_elem[k*SM_OPCODE_W+1+:2] == SM_OPK_PAUSE);
        if (k == 0) begin : g_first
          assign rf_uc_pause[k] = rf_is_pause;
        end else begin : g_next
          assign rf_uc_pause[k] = rf_is_pause & (rf_uc_last >= k);
        end
      end

      localparam [SM_ELEM_W:0] INDEX = n;

      sm_rom u_rom (
          .index  (INDEX),
          .element(rf_rom_elem)
      );

      assign rom_table[n*32+:32] = rf_rom_elem;
      assign rf_rom_fast_row[n] = (rf_rom_elem[SM_UC_SWEEP_LSB+:2] == SM_SWEEP_ROW);
      assign rf_uc_fast_row[n] = (rf_uc_sweep == SM_SWEEP_ROW);
      assign rf_uc_bad[n]        = (rf_uc_sweep == SM_SWEEP_RSVD) | (|(rf_uc_elem & SM_UC_RSVD_MASK)) |
                                   ((rf_uc_last != 3'd0) & (|rf_uc_pause));
      assign rf_uc_used[n] = (n < elem_count);
    end
  endgenerate

  assign ucode_ok = (elem_count != {PROG_W{1'b0}}) & (elem_count <= MAX_ELEMS) &
                    ~(|(rf_uc_bad & rf_uc_used));

  // ==========================================================================
  // Program read
  // ==========================================================================
  wire [SM_ELEM_W-1:0] rf_rom_base = (algo == SM_ALGO_MARCHC) ? 4'd8 : 4'd0;
  wire [SM_ELEM_W-1:0] rf_rom_idx = rf_rom_base | {1'b0, prog_idx[SM_ELEM_W-2:0]};
  wire                 rf_rom_in_range = ~prog_idx[SM_ELEM_W-1];

  // ROM entries past each program are zero, so a whole half is scanned.
  always @* begin
    case (algo)
      SM_ALGO_MATS: begin
        prog_elem     = rf_rom_in_range ? rom_table[rf_rom_idx*32+:32] : 32'd0;
        prog_count    = MATS_COUNT;
        prog_fast_row = |rf_rom_fast_row[7:0];
      end
      SM_ALGO_MARCHC: begin
        prog_elem     = rf_rom_in_range ? rom_table[rf_rom_idx*32+:32] : 32'd0;
        prog_count    = MARCHC_COUNT;
        prog_fast_row = |rf_rom_fast_row[15:8];
      end
      SM_ALGO_UCODE: begin
        prog_elem     = ucode[prog_idx*32+:32];
        prog_count    = elem_count;
        prog_fast_row = |(rf_uc_fast_row & rf_uc_used);
      end
      default: begin
        prog_elem     = 32'd0;
        prog_count    = {PROG_W{1'b0}};
        prog_fast_row = 1'b0;
      end
    endcase
  end

endmodule
