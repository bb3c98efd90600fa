// ============================================================================
// sm_collar_chk.sv : bound assertions for the memory collar
// ============================================================================
module sm_collar_chk (
    clk,
    rst_n,
    core_block,
    sel,
    test_mode,
    bus_valid,
    func_req,
    func_we,
    func_addr,
    func_ready,
    func_rvalid,
    func_b_req,
    func_b_we,
    func_b_addr,
    func_b_ready,
    func_b_rvalid,
    mem_en,
    mem_we,
    mem_addr,
    mem_wmask,
    mem_b_en,
    mem_b_we,
    mem_b_addr,
    mem_b_wmask,
    dir_req,
    dir_we,
    dir_addr,
    dir_wdata,
    dir_be,
    dir_ready,
    dir_rvalid,
    fail_valid,
    bira_valid,
    fq_valid,
    fq_pop,
    fq_flush,
    fq_hiwater,
    fq_push,
    fq_level,
    rep_col_valid,
    rep_col_bit
);

  parameter SLOT = 0;

  // verilog_format: off
`include "sm_defs.vh"
`include "sm_config.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input logic                     clk;
  input logic                     rst_n;
  input logic                     core_block;
  input logic                     sel;
  input logic                     test_mode;
  input logic                     bus_valid;
  input logic                     func_req;
  input logic                     func_we;
  input logic [SM_ADDR_W-1:0]     func_addr;
  input logic                     func_ready;
  input logic                     func_rvalid;
  input logic                     func_b_req;
  input logic                     func_b_we;
  input logic [SM_ADDR_W-1:0]     func_b_addr;
  input logic                     func_b_ready;
  input logic                     func_b_rvalid;
  input logic                     mem_en;
  input logic                     mem_we;
  input logic [SM_ADDR_W-1:0]     mem_addr;
  input logic [SM_PHYS_W-1:0]     mem_wmask;
  input logic                     mem_b_en;
  input logic                     mem_b_we;
  input logic [SM_ADDR_W-1:0]     mem_b_addr;
  input logic [SM_PHYS_W-1:0]     mem_b_wmask;
  input logic                     dir_req;
  input logic                     dir_we;
  input logic [SM_ADDR_W-1:0]     dir_addr;
  input logic [SM_DATA_W-1:0]     dir_wdata;
  input logic [SM_BE_W-1:0]       dir_be;
  input logic                     dir_ready;
  input logic                     dir_rvalid;
  input logic                     fail_valid;
  input logic                     bira_valid;
  input logic                     fq_valid;
  input logic                     fq_pop;
  input logic                     fq_flush;
  input logic                     fq_hiwater;
  input logic                     fq_push;
  input logic [SM_FQ_LVL_W-1:0]   fq_level;
  input logic                     rep_col_valid;
  input logic [SM_BIT_W-1:0]      rep_col_bit;
  // verilog_format: on

  localparam WIDTH = sm_cfg_width(SLOT);
  localparam TWO_PORT = sm_cfg_two_port(SLOT);
  localparam RD_LAT = sm_cfg_rd_lat(SLOT);

  // ==========================================================================
  // Mode isolation
  // ==========================================================================
  // Written as one expression with no reset term, so that the same property
  // can be proved formally.
  property p_no_test_write_in_mission;
    @(posedge clk) !(mem_en && mem_we && !test_mode &&
                     !(func_req && func_ready && func_we && (mem_addr == func_addr)));
  endproperty
  a_no_test_write_in_mission :
  assert property (p_no_test_write_in_mission);

  property p_no_test_write_in_mission_b;
    @(posedge clk) !(mem_b_en && mem_b_we && !test_mode &&
                     !(func_b_req && func_b_ready && func_b_we && (mem_b_addr == func_b_addr)));
  endproperty
  a_no_test_write_in_mission_b :
  assert property (p_no_test_write_in_mission_b);

  // The physical bit left out by the steering is the repaired column, or
  // the spare column without one. A functional write never sets it.
  wire [SM_BIT_W-1:0] cut = rep_col_valid ? rep_col_bit : SM_BIT_W'(WIDTH);

  a_mission_cut_untouched :
  assert property (@(posedge clk) !(mem_en && mem_we && !test_mode && mem_wmask[cut]));

  a_mission_cut_untouched_b :
  assert property (@(posedge clk) !(mem_b_en && mem_b_we && !test_mode && mem_b_wmask[cut]));

  a_block_pins :
  assert property (@(posedge clk) core_block |-> !mem_en && !mem_we && !mem_b_en && !mem_b_we);

  a_func_ready_mode :
  assert property (@(posedge clk) func_ready |-> !test_mode && !core_block && rst_n);

  a_func_b_ready_mode :
  assert property (
    @(posedge clk) func_b_ready |-> (TWO_PORT != 0) && !test_mode && !core_block && rst_n);

  a_dir_ready_mode :
  assert property (@(posedge clk) dir_ready |-> test_mode && !sel && !core_block && rst_n);

  // ==========================================================================
  // Direct-access handshake
  // ==========================================================================
  a_dir_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) dir_req && !dir_ready |=> dir_req && $stable(
      dir_we
  ) && $stable(
      dir_addr
  ) && $stable(
      dir_wdata
  ) && $stable(
      dir_be
  ));

  a_dir_rvalid_latency :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    dir_req && dir_ready |-> ##SM_DIR_LAT dir_rvalid);

  a_dir_rvalid_cause :
  assert property (@(posedge clk) disable iff (!rst_n) dir_rvalid |-> $past(
      dir_req && dir_ready, SM_DIR_LAT
  ));

  // ==========================================================================
  // Functional read latency
  // ==========================================================================
  a_func_rvalid_latency :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    func_req && func_ready && !func_we |-> ##RD_LAT func_rvalid);

  a_func_rvalid_cause :
  assert property (@(posedge clk) disable iff (!rst_n) func_rvalid |-> $past(
      func_req && func_ready && !func_we, RD_LAT
  ));

  generate
    if (TWO_PORT != 0) begin : g_two_port
      a_func_b_rvalid_latency :
      assert property (
        @(posedge clk) disable iff (!rst_n)
        func_b_req && func_b_ready && !func_b_we |-> ##RD_LAT func_b_rvalid);
      a_func_b_rvalid_cause :
      assert property (@(posedge clk) disable iff (!rst_n) func_b_rvalid |-> $past(
          func_b_req && func_b_ready && !func_b_we, RD_LAT
      ));
    end else begin : g_single_port
      a_no_port_b :
      assert property (
        @(posedge clk) !func_b_ready && !func_b_rvalid && !mem_b_en && !mem_b_we);
    end
  endgenerate

  // ==========================================================================
  // Compare latency
  // ==========================================================================
  a_fail_cause :
  assert property (@(posedge clk) disable iff (!rst_n) fail_valid |-> $past(
      bus_valid && sel && test_mode, SM_CMP_LAT
  ));

  a_bira_with_fail :
  assert property (@(posedge clk) disable iff (!rst_n) bira_valid == fail_valid);

  // ==========================================================================
  // Fail queue
  // ==========================================================================
  a_fq_no_overflow :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    !(fq_push && !fq_flush && !fq_pop && (fq_level == SM_FQ_DEPTH)));

  a_fq_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fq_pop |-> fq_valid);

  a_fq_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fq_level <= SM_FQ_DEPTH);

  a_fq_valid_level :
  assert property (@(posedge clk) disable iff (!rst_n) fq_valid == (fq_level != 0));

  a_fq_hiwater_level :
  assert property (@(posedge clk) disable iff (!rst_n) fq_hiwater == (fq_level >= SM_FQ_HIWATER));

endmodule

bind sm_collar sm_collar_chk #(
    .SLOT(SLOT)
) u_collar_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .core_block    (core_block),
    .sel           (sel),
    .test_mode     (test_mode),
    .bus_valid     (bus_valid),
    .func_req      (func_req),
    .func_we       (func_we),
    .func_addr     (func_addr),
    .func_ready    (func_ready),
    .func_rvalid   (func_rvalid),
    .func_b_req    (func_b_req),
    .func_b_we     (func_b_we),
    .func_b_addr   (func_b_addr),
    .func_b_ready  (func_b_ready),
    .func_b_rvalid (func_b_rvalid),
    .mem_en        (mem_en),
    .mem_we        (mem_we),
    .mem_addr      (mem_addr),
    .mem_wmask     (mem_wmask),
    .mem_b_en      (mem_b_en),
    .mem_b_we      (mem_b_we),
    .mem_b_addr    (mem_b_addr),
    .mem_b_wmask   (mem_b_wmask),
    .dir_req       (dir_req),
    .dir_we        (dir_we),
    .dir_addr      (dir_addr),
    .dir_wdata     (dir_wdata),
    .dir_be        (dir_be),
    .dir_ready     (dir_ready),
    .dir_rvalid    (dir_rvalid),
    .fail_valid    (fail_valid),
    .bira_valid    (bira_valid),
    .fq_valid      (fq_valid),
    .fq_pop        (fq_pop),
    .fq_flush      (fq_flush),
    .fq_hiwater    (fq_hiwater),
    .fq_push       (u_test.col_fq_push),
    .fq_level      (u_test.col_fq_level),
    .rep_col_valid (rep_col_valid),
    .rep_col_bit   (rep_col_bit)
);
