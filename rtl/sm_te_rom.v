// ============================================================================
// sm_te_rom.v : in-field ROM pass reads and signature compare
// ============================================================================
module sm_te_rom (
    clk,
    rst_n,
    clear,
    pass_begin,
    pass_rom,
    read_allow,
    share_allow,
    dir_ready,
    sig_done,
    sig_fail,
    dir_req,
    dir_addr,
    take,
    sig_init,
    sig_cmp,
    word_idle,
    all_taken,
    compared,
    mismatch
);

  `include "sm_defs.vh"
  `include "sm_config.vh"

  // ==========================================================================
  // Sizes and ports
  // ==========================================================================
  // verilog_format: off (constants and ports)
  localparam R = SM_ROM_LANES;

  input  wire                 clk;
  input  wire                 rst_n;
  input  wire                 clear;
  input  wire                 pass_begin;
  input  wire [SM_ROM_W-1:0]  pass_rom;
  input  wire                 read_allow;
  input  wire                 share_allow;
  input  wire [R-1:0]         dir_ready;
  input  wire [R-1:0]         sig_done;
  input  wire [R-1:0]         sig_fail;

  output wire [R-1:0]         dir_req;
  output wire [SM_ADDR_W-1:0] dir_addr;
  output wire                 take;
  output wire [R-1:0]         sig_init;
  output wire [R-1:0]         sig_cmp;
  output wire                 word_idle;
  output wire                 all_taken;
  output wire                 compared;
  output wire                 mismatch;
  // verilog_format: on

  genvar rom_index;

  // ==========================================================================
  // ROM geometry and select
  // ==========================================================================
  wire [SM_ADDR_W-1:0] te_last_addr [0:R-1];
  wire [R-1:0]         te_rom_sel;

  generate
    for (rom_index = 0; rom_index < R; rom_index = rom_index + 1) begin : g_rom
      localparam integer LAST = sm_cfg_rom_words(rom_index) - 1;

      assign te_last_addr[rom_index] = LAST[SM_ADDR_W-1:0];
      assign te_rom_sel[rom_index]   = (pass_rom == rom_index);
    end
  endgenerate

  // AND-OR select, which needs no index of the width of a one-ROM table
  reg     [SM_ADDR_W-1:0] te_last;
  integer                 rom_scan;

  always @(*) begin
    te_last = {SM_ADDR_W{1'b0}};
    for (rom_scan = 0; rom_scan < R; rom_scan = rom_scan + 1) begin
      te_last = te_last | (te_last_addr[rom_scan] & {SM_ADDR_W{te_rom_sel[rom_scan]}});
    end
  end

  // ==========================================================================
  // Read stream
  // ==========================================================================
  // Words 0 to N-1 going up, then N-1 down to 0. The address and direction
  // are kept across a hold, so the stream goes on where it stopped.
  reg  [SM_ADDR_W-1:0] te_addr_q;
  reg                  te_down_q;
  reg                  te_all_taken_q;
  reg  [SM_DIR_LAT-1:0] te_read_pipe_q;

  wire te_request = read_allow & share_allow & ~te_all_taken_q;
  wire te_take    = te_request & |(dir_ready & te_rom_sel);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_addr_q      <= {SM_ADDR_W{1'b0}};
      te_down_q      <= 1'b0;
      te_all_taken_q <= 1'b0;
    end else if (clear || pass_begin) begin
      te_addr_q      <= {SM_ADDR_W{1'b0}};
      te_down_q      <= 1'b0;
      te_all_taken_q <= 1'b0;
    end else if (te_take) begin
      if (!te_down_q) begin
        if (te_addr_q == te_last) begin
          te_down_q <= 1'b1;
        end else begin
          te_addr_q <= te_addr_q + 1'b1;
        end
      end else if (te_addr_q == {SM_ADDR_W{1'b0}}) begin
        te_all_taken_q <= 1'b1;
      end else begin
        te_addr_q <= te_addr_q - 1'b1;
      end
    end
  end

  // Read data enters S in its dir_rvalid cycle, SM_DIR_LAT cycles after the
  // take, so a delay line of the takes marks the reads still short of S.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_read_pipe_q <= {SM_DIR_LAT{1'b0}};
    end else begin
      te_read_pipe_q <= {te_read_pipe_q[SM_DIR_LAT-2:0], te_take};
    end
  end

  wire te_reads_out = |te_read_pipe_q;

  // ==========================================================================
  // Signature compare
  // ==========================================================================
  // The compare goes out in the cycle after the last read's data has entered
  // S, and the pass may end once its result has been registered here.
  reg te_cmp_sent_q;
  reg te_cmp_wait_q;
  reg te_compared_q;
  reg te_mismatch_q;

  wire te_cmp_go  = te_all_taken_q & ~te_reads_out & ~te_cmp_sent_q;
  wire te_cmp_end = te_cmp_wait_q & |(sig_done & te_rom_sel);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_cmp_sent_q <= 1'b0;
      te_cmp_wait_q <= 1'b0;
      te_compared_q <= 1'b0;
      te_mismatch_q <= 1'b0;
    end else if (clear || pass_begin) begin
      te_cmp_sent_q <= 1'b0;
      te_cmp_wait_q <= 1'b0;
      te_compared_q <= 1'b0;
      te_mismatch_q <= 1'b0;
    end else begin
      te_mismatch_q <= te_cmp_end & |(sig_fail & te_rom_sel);
      if (te_cmp_go) begin
        te_cmp_sent_q <= 1'b1;
        te_cmp_wait_q <= 1'b1;
      end else if (te_cmp_end) begin
        te_cmp_wait_q <= 1'b0;
        te_compared_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign dir_req   = te_rom_sel & {R{te_request}};
  assign dir_addr  = te_addr_q;
  assign take      = te_take;
  assign sig_init  = te_rom_sel & {R{pass_begin}};
  assign sig_cmp   = te_rom_sel & {R{te_cmp_go}};
  assign word_idle = ~te_take & ~te_reads_out;
  assign all_taken = te_all_taken_q;
  assign compared  = te_compared_q;
  assign mismatch  = te_mismatch_q;

endmodule
