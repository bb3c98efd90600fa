// ============================================================================
// sm_collar_spare.v : spare-word registers of one slot
// ============================================================================
module sm_collar_spare (
    clk,
    por_n,
    word_valid,
    word_addr,
    a_en,
    a_we,
    a_addr,
    a_wdata,
    a_wmask,
    a_steer,
    a_hit,
    a_rd_hit,
    a_rd_data,
    b_en,
    b_we,
    b_addr,
    b_wdata,
    b_wmask,
    b_steer,
    b_hit,
    b_rd_hit,
    b_rd_data
);

  parameter SLOT = 0;

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"
`include "sm_config.vh"

  // ==========================================================================
  // Slot geometry
  // ==========================================================================
  localparam WIDTH  = sm_cfg_width(SLOT);
  localparam RD_LAT = sm_cfg_rd_lat(SLOT);
  localparam USED_W = WIDTH + 1;

  localparam WORDS_ADDR_W = SM_SPARE_WORDS * SM_ADDR_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                    clk;
  input  wire                    por_n;

  // repair entries
  input  wire [SM_SPARE_WORDS-1:0] word_valid;
  input  wire [WORDS_ADDR_W-1:0] word_addr;

  // port A access
  // Physical bits above the spare column are not stored.
  input  wire                    a_en;
  input  wire                    a_we;
  input  wire [SM_ADDR_W-1:0]    a_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_PHYS_W-1:0]    a_wdata;
  input  wire [SM_PHYS_W-1:0]    a_wmask;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire                    a_steer;
  output wire                    a_hit;
  output wire                    a_rd_hit;
  output wire [SM_PHYS_W-1:0]    a_rd_data;

  // port B access
  input  wire                    b_en;
  input  wire                    b_we;
  input  wire [SM_ADDR_W-1:0]    b_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_PHYS_W-1:0]    b_wdata;
  input  wire [SM_PHYS_W-1:0]    b_wmask;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire                    b_steer;
  output wire                    b_hit;
  output wire                    b_rd_hit;
  output wire [SM_PHYS_W-1:0]    b_rd_data;
  // verilog_format: on

  // ==========================================================================
  // Build checks
  // ==========================================================================
  generate
    if (RD_LAT < 1 || RD_LAT > 2) begin : g_bad_rd_lat
      sm_collar_spare_read_latency_unsupported u_bad ();
    end
  endgenerate

  // ==========================================================================
  // Entry match
  // ==========================================================================
  wire [SM_SPARE_WORDS-1:0] col_a_match;
  wire [SM_SPARE_WORDS-1:0] col_b_match;

  genvar k;
  generate
    for (k = 0; k < SM_SPARE_WORDS; k = k + 1) begin : g_match
      wire [SM_ADDR_W-1:0] entry_addr = word_addr[k*SM_ADDR_W+:SM_ADDR_W];

      assign col_a_match[k] = a_en && a_steer && word_valid[k] && (a_addr == entry_addr);
      assign col_b_match[k] = b_en && b_steer && word_valid[k] && (b_addr == entry_addr);
    end
  endgenerate

  assign a_hit = |col_a_match;
  assign b_hit = |col_b_match;

  // ==========================================================================
  // Spare registers
  // ==========================================================================
  // When both ports write one register in the same cycle port A is kept and
  // port B is dropped, as the macro gives no defined result for that case.
  reg  [USED_W-1:0] col_spare_q     [0:SM_SPARE_WORDS-1];
  wire [USED_W-1:0] col_a_wdata = a_wdata[USED_W-1:0];
  wire [USED_W-1:0] col_a_wmask = a_wmask[USED_W-1:0];
  wire [USED_W-1:0] col_b_wdata = b_wdata[USED_W-1:0];
  wire [USED_W-1:0] col_b_wmask = b_wmask[USED_W-1:0];

  generate
    for (k = 0; k < SM_SPARE_WORDS; k = k + 1) begin : g_spare
      wire a_write = col_a_match[k] && a_we;
      wire b_write = col_b_match[k] && b_we;

      always @(posedge clk or negedge por_n) begin
        if (!por_n) begin
          col_spare_q[k] <= {USED_W{1'b0}};
        end else if (a_write) begin
          col_spare_q[k] <= (col_spare_q[k] & ~col_a_wmask) | (col_a_wdata & col_a_wmask);
        end else if (b_write) begin
          col_spare_q[k] <= (col_spare_q[k] & ~col_b_wmask) | (col_b_wdata & col_b_wmask);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Read value at the take
  // ==========================================================================
  reg [USED_W-1:0] col_a_value;
  reg [USED_W-1:0] col_b_value;
  integer entry;

  always @(*) begin
    col_a_value = {USED_W{1'b0}};
    col_b_value = {USED_W{1'b0}};
    for (entry = 0; entry < SM_SPARE_WORDS; entry = entry + 1) begin
      col_a_value = col_a_value | (col_spare_q[entry] & {USED_W{col_a_match[entry]}});
      col_b_value = col_b_value | (col_spare_q[entry] & {USED_W{col_b_match[entry]}});
    end
  end

  wire col_a_rd_take = a_hit && !a_we;
  wire col_b_rd_take = b_hit && !b_we;

  // ==========================================================================
  // Read return, delayed by the macro latency
  // ==========================================================================
  // The value is sampled before any write of the same cycle lands, so a
  // write in the read's cycle or after it never reaches that read.
  reg              col_a_hit_s1;
  reg              col_b_hit_s1;
  reg [USED_W-1:0] col_a_data_s1;
  reg [USED_W-1:0] col_b_data_s1;

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      col_a_hit_s1 <= 1'b0;
      col_b_hit_s1 <= 1'b0;
    end else begin
      col_a_hit_s1 <= col_a_rd_take;
      col_b_hit_s1 <= col_b_rd_take;
    end
  end

  always @(posedge clk) begin
    if (col_a_rd_take) begin
      col_a_data_s1 <= col_a_value;
    end
    if (col_b_rd_take) begin
      col_b_data_s1 <= col_b_value;
    end
  end

  wire              col_a_hit_out;
  wire              col_b_hit_out;
  wire [USED_W-1:0] col_a_data_out;
  wire [USED_W-1:0] col_b_data_out;

  generate
    if (RD_LAT == 2) begin : g_lat2
      reg              col_a_hit_s2;
      reg              col_b_hit_s2;
      reg [USED_W-1:0] col_a_data_s2;
      reg [USED_W-1:0] col_b_data_s2;

      always @(posedge clk or negedge por_n) begin
        if (!por_n) begin
          col_a_hit_s2 <= 1'b0;
          col_b_hit_s2 <= 1'b0;
        end else begin
          col_a_hit_s2 <= col_a_hit_s1;
          col_b_hit_s2 <= col_b_hit_s1;
        end
      end

      always @(posedge clk) begin
        if (col_a_hit_s1) begin
          col_a_data_s2 <= col_a_data_s1;
        end
        if (col_b_hit_s1) begin
          col_b_data_s2 <= col_b_data_s1;
        end
      end

      assign col_a_hit_out  = col_a_hit_s2;
      assign col_b_hit_out  = col_b_hit_s2;
      assign col_a_data_out = col_a_data_s2;
      assign col_b_data_out = col_b_data_s2;
    end else begin : g_lat1
      assign col_a_hit_out  = col_a_hit_s1;
      assign col_b_hit_out  = col_b_hit_s1;
      assign col_a_data_out = col_a_data_s1;
      assign col_b_data_out = col_b_data_s1;
    end
  endgenerate

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign a_rd_hit = col_a_hit_out;
  assign b_rd_hit = col_b_hit_out;

  generate
    if (USED_W < SM_PHYS_W) begin : g_narrow
      assign a_rd_data = {{(SM_PHYS_W - USED_W) {1'b0}}, col_a_data_out & {USED_W{col_a_hit_out}}};
      assign b_rd_data = {{(SM_PHYS_W - USED_W) {1'b0}}, col_b_data_out & {USED_W{col_b_hit_out}}};
    end else begin : g_full
      assign a_rd_data = col_a_data_out & {USED_W{col_a_hit_out}};
      assign b_rd_data = col_b_data_out & {USED_W{col_b_hit_out}};
    end
  endgenerate

endmodule
