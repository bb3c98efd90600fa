// ============================================================================
// sm_collar_flight.v : record of the transparent word in flight
// ============================================================================
module sm_collar_flight (
    clk,
    por_n,
    core_block,
    eng_valid,
    eng_op,
    eng_port,
    eng_addr,
    a_take,
    a_we,
    a_addr,
    a_wdata,
    a_mask,
    b_take,
    b_we,
    b_addr,
    b_wdata,
    b_mask,
    rdata_a,
    rdata_b,
    pending,
    serving,
    fix,
    fix_now,
    addr,
    wdata,
    a_merge,
    b_merge,
    a_serve,
    a_serve_data,
    b_serve,
    b_serve_data
);

  parameter SLOT = 0;

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"
`include "sm_config.vh"

  // ==========================================================================
  // Slot geometry
  // ==========================================================================
  localparam RD_LAT = sm_cfg_rd_lat(SLOT);

  localparam [1:0] LAT = RD_LAT[1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                 clk;
  input  wire                 por_n;
  input  wire                 core_block;

  // engine operation at the macro pins
  input  wire                 eng_valid;
  input  wire [SM_DOP_W-1:0]  eng_op;
  input  wire                 eng_port;
  input  wire [SM_ADDR_W-1:0] eng_addr;

  // functional requests taken in this cycle, logical words and bit masks
  input  wire                 a_take;
  input  wire                 a_we;
  input  wire [SM_ADDR_W-1:0] a_addr;
  input  wire [SM_DATA_W-1:0] a_wdata;
  input  wire [SM_DATA_W-1:0] a_mask;
  input  wire                 b_take;
  input  wire                 b_we;
  input  wire [SM_ADDR_W-1:0] b_addr;
  input  wire [SM_DATA_W-1:0] b_wdata;
  input  wire [SM_DATA_W-1:0] b_mask;

  // logical read data of both ports, as the macro returns it
  input  wire [SM_DATA_W-1:0] rdata_a;
  input  wire [SM_DATA_W-1:0] rdata_b;

  // record state
  output wire                 pending;
  output wire                 serving;
  output wire                 fix;
  output wire                 fix_now;
  output wire [SM_ADDR_W-1:0] addr;
  output wire [SM_DATA_W-1:0] wdata;

  // functional accesses served by the record
  output wire                 a_merge;
  output wire                 b_merge;
  output wire                 a_serve;
  output wire [SM_DATA_W-1:0] a_serve_data;
  output wire                 b_serve;
  output wire [SM_DATA_W-1:0] b_serve_data;
  // verilog_format: on

  // ==========================================================================
  // Engine events
  // ==========================================================================
  wire col_arm = eng_valid && (eng_op == SM_DOP_ARM);
  wire col_restore = eng_valid && (eng_op == SM_DOP_RESTORE);

  // ==========================================================================
  // Record
  // ==========================================================================
  // Every register is on por_n, so a core reset alone keeps the record.
  reg                  col_pend_q;
  reg                  col_have_q;
  reg                  col_fix_q;
  reg                  col_port_q;
  reg  [          1:0] col_age_q;
  reg  [SM_ADDR_W-1:0] col_addr_q;
  reg  [SM_DATA_W-1:0] col_data_q;
  reg  [SM_DATA_W-1:0] col_mask_q;

  // Until v returns the record only collects the bytes written to the word.
  // From the cycle v returns to the restore it stands for the word.
  wire                 col_window = col_pend_q && !col_have_q && (col_age_q < LAT);
  wire                 col_arrive = col_pend_q && !col_have_q && (col_age_q == LAT);
  wire                 col_serve = col_pend_q && !col_fix_q && (col_have_q || col_arrive);

  wire [SM_DATA_W-1:0] col_v = col_port_q ? rdata_b : rdata_a;
  wire [SM_DATA_W-1:0] col_saved = col_have_q ? col_data_q :
                                   ((col_v & ~col_mask_q) | (col_data_q & col_mask_q));

  // functional writes and reads of the word
  wire [SM_ADDR_W-1:0] col_word = col_arm ? eng_addr : col_addr_q;
  wire                 col_a_hit = a_take && (a_addr == col_word);
  wire                 col_b_hit = b_take && (b_addr == col_word);
  wire                 col_a_keep = col_a_hit && a_we && (col_arm || col_window);
  wire                 col_b_keep = col_b_hit && b_we && (col_arm || col_window);

  assign a_merge = col_serve && col_a_hit && a_we;
  assign b_merge = col_serve && col_b_hit && b_we;

  // window bytes, laid over in order
  wire [SM_DATA_W-1:0] col_win_base = col_arm ? {SM_DATA_W{1'b0}} : col_data_q;
  wire [SM_DATA_W-1:0] col_win_mask = col_arm ? {SM_DATA_W{1'b0}} : col_mask_q;
  wire [SM_DATA_W-1:0] col_win_a = col_a_keep ? ((col_win_base & ~a_mask) | (a_wdata & a_mask)) :
                                                col_win_base;
  wire [SM_DATA_W-1:0] col_win_data = col_b_keep ? ((col_win_a & ~b_mask) | (b_wdata & b_mask)) :
                                                   col_win_a;
  wire [SM_DATA_W-1:0] col_win_mask_next = col_win_mask | (a_mask & {SM_DATA_W{col_a_keep}}) |
                                           (b_mask & {SM_DATA_W{col_b_keep}});

  // saved value after this cycle's merged writes
  wire [SM_DATA_W-1:0] col_merge_a = a_merge ? ((col_saved & ~a_mask) | (a_wdata & a_mask)) :
                                               col_saved;
  wire [SM_DATA_W-1:0] col_saved_next = b_merge ? ((col_merge_a & ~b_mask) | (b_wdata & b_mask)) :
                                                  col_merge_a;

  // The collar writes the saved value itself in the first unblocked cycle
  // after a core reset that caught a returned value in the record. The macro
  // block covers the whole core reset, so it stands for the reset here and
  // the core reset itself is kept out of the record.
  assign fix_now = col_fix_q && !core_block;

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      col_pend_q <= 1'b0;
      col_have_q <= 1'b0;
      col_fix_q  <= 1'b0;
      col_port_q <= 1'b0;
      col_age_q  <= 2'd0;
      col_addr_q <= {SM_ADDR_W{1'b0}};
      col_data_q <= {SM_DATA_W{1'b0}};
      col_mask_q <= {SM_DATA_W{1'b0}};
    end else if (core_block) begin
      // A record whose value has not returned is dropped, as the array still
      // holds the mission value. Once it has returned, writes merged into it
      // never reached the array, so it is kept and written back.
      if (!col_have_q) begin
        col_pend_q <= 1'b0;
      end
      col_fix_q <= col_pend_q && col_have_q;
    end else if (fix_now) begin
      col_pend_q <= 1'b0;
      col_have_q <= 1'b0;
      col_fix_q  <= 1'b0;
    end else if (col_arm) begin
      col_pend_q <= 1'b1;
      col_have_q <= 1'b0;
      col_port_q <= eng_port;
      col_age_q  <= 2'd1;
      col_addr_q <= eng_addr;
      col_data_q <= col_win_data;
      col_mask_q <= col_win_mask_next;
    end else if (col_restore && col_pend_q) begin
      col_pend_q <= 1'b0;
      col_have_q <= 1'b0;
    end else if (col_window) begin
      col_age_q  <= col_age_q + 2'd1;
      col_data_q <= col_win_data;
      col_mask_q <= col_win_mask_next;
    end else if (col_serve) begin
      col_have_q <= 1'b1;
      col_data_q <= col_saved_next;
    end
  end

  assign pending = col_pend_q;
  assign serving = col_serve;
  assign fix     = col_fix_q;
  assign addr    = col_addr_q;
  assign wdata   = fix_now ? col_data_q : col_saved_next;

  // ==========================================================================
  // Served reads, at the macro latency
  // ==========================================================================
  // A read sees the saved value of its own cycle, before a write of the
  // other port in the same cycle. The flags are on por_n, like the read
  // valid they go with, so a served read taken just before a core reset
  // still returns the saved value.
  wire col_a_read = col_serve && col_a_hit && !a_we;
  wire col_b_read = col_serve && col_b_hit && !b_we;

  reg  [          1:0] col_a_serve_q;
  reg  [          1:0] col_b_serve_q;
  reg  [SM_DATA_W-1:0] col_a_serve_data_q [0:1];
  reg  [SM_DATA_W-1:0] col_b_serve_data_q [0:1];

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      col_a_serve_q <= 2'b00;
      col_b_serve_q <= 2'b00;
    end else begin
      col_a_serve_q <= {col_a_serve_q[0], col_a_read};
      col_b_serve_q <= {col_b_serve_q[0], col_b_read};
    end
  end

  // The data registers load only with their flag, to save power.
  always @(posedge clk) begin
    if (col_a_read) begin
      col_a_serve_data_q[0] <= col_saved;
    end
    if (col_a_serve_q[0]) begin
      col_a_serve_data_q[1] <= col_a_serve_data_q[0];
    end
    if (col_b_read) begin
      col_b_serve_data_q[0] <= col_saved;
    end
    if (col_b_serve_q[0]) begin
      col_b_serve_data_q[1] <= col_b_serve_data_q[0];
    end
  end

  assign a_serve      = col_a_serve_q[RD_LAT-1];
  assign a_serve_data = col_a_serve_data_q[RD_LAT-1];
  assign b_serve      = col_b_serve_q[RD_LAT-1];
  assign b_serve_data = col_b_serve_data_q[RD_LAT-1];

endmodule
