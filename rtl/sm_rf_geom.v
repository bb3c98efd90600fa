// ============================================================================
// sm_rf_geom.v : GEOM register table of the slot geometry
// ============================================================================
module sm_rf_geom (
    geom_table
);

  `include "sm_defs.vh"
  `include "sm_config.vh"

  localparam S = SM_SLOTS;

  output wire [S*32-1:0] geom_table;

  genvar n;
  generate
    for (n = 0; n < S; n = n + 1) begin : g_entry
      localparam integer WORDS = sm_cfg_words(n);
      localparam integer WIDTH = sm_cfg_width(n);
      localparam integer TWO_PORT = sm_cfg_two_port(n);
      localparam integer RD_LAT = sm_cfg_rd_lat(n);
      localparam integer FOLD = sm_cfg_fold_log2(n);
      localparam integer MIRROR = sm_cfg_mirror(n);
      localparam integer ECC = sm_cfg_ecc(n);
      localparam [31:0] WORD = (ECC << SM_GEOM_ECC) | (MIRROR << SM_GEOM_MIRROR) |
          (FOLD << SM_GEOM_FOLD_LSB) | (RD_LAT << SM_GEOM_LAT_LSB) | (TWO_PORT << SM_GEOM_TWO_PORT) |
          (WIDTH << SM_GEOM_WIDTH_LSB) | (WORDS << SM_GEOM_WORDS_LSB);

      assign geom_table[n*32+:32] = WORD;
    end
  endgenerate

endmodule
