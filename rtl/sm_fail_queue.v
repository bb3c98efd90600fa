// ============================================================================
// sm_fail_queue.v : per-slot fail summary queue
// ============================================================================
module sm_fail_queue (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    flush,
    valid,
    head,
    level,
    hiwater
);

  parameter WIDTH = 14;

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"

  localparam DEPTH = SM_FQ_DEPTH;
  localparam PTR_W = $clog2(DEPTH);
  localparam [SM_FQ_LVL_W-1:0] FULL_LEVEL    = DEPTH;
  localparam [SM_FQ_LVL_W-1:0] HIWATER_LEVEL = SM_FQ_HIWATER;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                   clk;
  input  wire                   rst_n;
  input  wire                   push;
  input  wire [WIDTH-1:0]       push_data;
  input  wire                   pop;
  input  wire                   flush;
  output wire                   valid;
  output wire [WIDTH-1:0]       head;
  output reg  [SM_FQ_LVL_W-1:0] level;
  output wire                   hiwater;
  // verilog_format: on

  // ==========================================================================
  // Pointers and level
  // ==========================================================================
  // A push into a full queue is dropped, even when the head leaves in the
  // same cycle, so that the pop of the failure capture stays off the RAM
  // write enable, its slowest path. The high-water hold keeps a push from
  // ever meeting a full queue. A push in a flush cycle is dropped with the
  // rest of the queue.
  reg  [PTR_W-1:0] fc_wr_ptr;
  reg  [PTR_W-1:0] fc_rd_ptr;

  wire             fc_empty = (level == {SM_FQ_LVL_W{1'b0}});
  wire             fc_full = (level == FULL_LEVEL);
  wire             fc_pop_ok = pop && !fc_empty && !flush;
  wire             fc_push_ok = push && !fc_full && !flush;
  wire [PTR_W-1:0] fc_rd_ptr_nx = fc_rd_ptr + {{(PTR_W - 1) {1'b0}}, fc_pop_ok};
  wire [      1:0] fc_level_step = {fc_push_ok, fc_pop_ok};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_wr_ptr <= {PTR_W{1'b0}};
      fc_rd_ptr <= {PTR_W{1'b0}};
      level  <= {SM_FQ_LVL_W{1'b0}};
    end else if (flush) begin
      fc_wr_ptr <= {PTR_W{1'b0}};
      fc_rd_ptr <= {PTR_W{1'b0}};
      level  <= {SM_FQ_LVL_W{1'b0}};
    end else begin
      if (fc_push_ok) begin
        fc_wr_ptr <= fc_wr_ptr + 1'b1;
      end
      fc_rd_ptr <= fc_rd_ptr_nx;
      case (fc_level_step)
        2'b10:   level <= level + 1'b1;
        2'b01:   level <= level - 1'b1;
        default: level <= level;
      endcase
    end
  end

  assign valid   = !fc_empty;
  assign hiwater = (level >= HIWATER_LEVEL);

  // ==========================================================================
  // Storage
  // ==========================================================================
  // The RAM reads the next head every cycle. A word written to the slot that
  // becomes the head is not yet readable, so it is served from a bypass
  // register for one cycle.
  wire [WIDTH-1:0] fc_ram_head;
  reg              fc_bypass_sel;
  reg  [WIDTH-1:0] fc_bypass_data;

  sm_ram_2p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (fc_push_ok),
      .wr_addr(fc_wr_ptr),
      .wr_data(push_data),
      .rd_en  (1'b1),
      .rd_addr(fc_rd_ptr_nx),
      .rd_data(fc_ram_head)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_bypass_sel <= 1'b0;
    end else begin
      fc_bypass_sel <= fc_push_ok && (fc_wr_ptr == fc_rd_ptr_nx);
    end
  end

  always @(posedge clk) begin
    if (fc_push_ok) begin
      fc_bypass_data <= push_data;
    end
  end

  assign head = valid ? (fc_bypass_sel ? fc_bypass_data : fc_ram_head) : {WIDTH{1'b0}};

endmodule
