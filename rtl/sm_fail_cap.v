// ============================================================================
// sm_fail_cap.v : fail queue drain, fail FIFO and stop control
// ============================================================================
module sm_fail_cap (
    clk,
    rst_n,
    log_en,
    stop_n,
    cmd_start,
    cmd_resume,
    cmd_fifo_clr,
    fail_valid,
    fq_valid,
    fq_data,
    fq_pop,
    fq_flush,
    fq_hiwater,
    issue_tag,
    issue_idle,
    ring_tag,
    ring_data,
    hold,
    stopped,
    fifo_pop,
    fifo_rdata,
    fifo_level,
    fifo_overflow,
    slot_fail,
    fail_count,
    infield_valid,
    infield_data,
    infield_ready
);

  `include "sm_defs.vh"
  `include "sm_config.vh"

  // ==========================================================================
  // Sizes and fields
  // ==========================================================================
  // verilog_format: off (constants and ports)
  localparam S          = SM_SLOTS;
  localparam FQ_W       = SM_TAG_W + SM_BIT_W + 1;
  localparam CNT_W      = 16;
  localparam SUM_W      = SM_SLOT_W + 1;
  localparam PTR_W      = SM_FIFO_LVL_W - 1;
  localparam STORE_W    = SM_REC_W - 1;

  localparam [CNT_W-1:0]         CNT_MAX    = {CNT_W{1'b1}};
  localparam [SM_FIFO_LVL_W-1:0] FIFO_FULL  = SM_FIFO_DEPTH;
  localparam integer             LEAD_INT   = SM_RING_DEPTH - SM_INFLIGHT - 2;
  localparam [SM_TAG_W-1:0]      LEAD_LIMIT = LEAD_INT[SM_TAG_W-1:0];

  // queue entry {tag, bit, multi}
  localparam FQ_MULTI   = 0;
  localparam FQ_BIT_LSB = 1;
  localparam FQ_TAG_LSB = SM_BIT_W + 1;

  // ring entry
  localparam RG_ADDR_LSB  = 0;
  localparam RG_MIRROR    = 14;
  localparam RG_ELEM_LSB  = 15;
  localparam RG_BGK_LSB   = 19;
  localparam RG_BGIDX_LSB = 22;
  localparam RG_PORT      = 29;
  localparam RG_PHASE_LSB = 30;

  // record word 0 is fifo_rdata[31:0], word 1 is fifo_rdata[45:32]
  localparam REC_VALID    = 31;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                     clk;
  input  wire                     rst_n;
  input  wire                     log_en;
  input  wire [CNT_W-1:0]         stop_n;
  input  wire                     cmd_start;
  input  wire                     cmd_resume;
  input  wire                     cmd_fifo_clr;
  input  wire [S-1:0]             fail_valid;
  input  wire [S-1:0]             fq_valid;
  input  wire [S*FQ_W-1:0]        fq_data;
  output wire [S-1:0]             fq_pop;
  output wire                     fq_flush;
  input  wire [S-1:0]             fq_hiwater;
  input  wire [SM_TAG_W-1:0]      issue_tag;
  input  wire                     issue_idle;
  output wire [SM_TAG_W-1:0]      ring_tag;
  input  wire [SM_RING_W-1:0]     ring_data;
  output wire                     hold;
  output wire                     stopped;
  input  wire                     fifo_pop;
  output wire [SM_REC_W-1:0]      fifo_rdata;
  output wire [SM_FIFO_LVL_W-1:0] fifo_level;
  output wire                     fifo_overflow;
  output wire [S-1:0]             slot_fail;
  output wire [S*CNT_W-1:0]       fail_count;
  input  wire                     infield_valid;
  // bit 31 of a record is rebuilt at the read side
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_REC_W-1:0]      infield_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire                     infield_ready;
  // verilog_format: on

  genvar slot_index;
  genvar first;
  genvar second;

  // ==========================================================================
  // Clear commands
  // ==========================================================================
  wire fc_clear = cmd_start | cmd_fifo_clr;

  assign fq_flush = fc_clear;

  // ==========================================================================
  // Oldest queue head
  // ==========================================================================
  // Ages are counted back from issue_tag. Every tag still outstanding lies in
  // the 64 tags before issue_tag, so this gives the same order as counting
  // from the oldest outstanding tag. Every pair of heads is compared at once,
  // and the head that beats all others is taken, the lower slot winning a
  // tie. The choice stays combinational from the queue heads to fq_pop,
  // because a popped queue shows its next head only in the following cycle,
  // and one compare level keeps that path short.
  wire [SM_TAG_W-1:0]  fc_head_tag   [0:S-1];
  wire [SM_BIT_W-1:0]  fc_head_bit   [0:S-1];
  wire                 fc_head_multi [0:S-1];
  wire [SM_TAG_W-1:0]  fc_lead       [0:S-1];
  wire [S*S-1:0]       fc_beats;
  wire [S-1:0]         fc_sel_onehot;
  wire [S-1:0]         fc_lead_far;

  generate
    for (slot_index = 0; slot_index < S; slot_index = slot_index + 1) begin : g_head
      assign fc_head_tag[slot_index]   = fq_data[slot_index*FQ_W+FQ_TAG_LSB+:SM_TAG_W];
      assign fc_head_bit[slot_index]   = fq_data[slot_index*FQ_W+FQ_BIT_LSB+:SM_BIT_W];
      assign fc_head_multi[slot_index] = fq_data[slot_index*FQ_W+FQ_MULTI];

      assign fc_lead[slot_index] = issue_tag - fc_head_tag[slot_index];
      assign fc_lead_far[slot_index] = fq_valid[slot_index] & (fc_lead[slot_index] >= LEAD_LIMIT - 1'b1);
      assign fc_beats[slot_index*S+slot_index] = 1'b1;
    end

    for (first = 0; first < S; first = first + 1) begin : g_row
      for (second = first + 1; second < S; second = second + 1) begin : g_col
        wire fc_first_older = (fc_lead[first] >= fc_lead[second]);

        assign fc_beats[first*S+second] = ~fq_valid[second] | fc_first_older;
        assign fc_beats[second*S+first] = ~fq_valid[first] | ~fc_first_older;
      end

      assign fc_sel_onehot[first] = fq_valid[first] & (&fc_beats[first*S+:S]);
    end
  endgenerate

  wire                 fc_sel_valid = |fq_valid;
  reg  [SM_SLOT_W-1:0] fc_sel_slot;
  integer              slot_scan;

  always @(*) begin
    fc_sel_slot = {SM_SLOT_W{1'b0}};
    for (slot_scan = 0; slot_scan < S; slot_scan = slot_scan + 1) begin
      if (fc_sel_onehot[slot_scan]) fc_sel_slot = fc_sel_slot | slot_scan[SM_SLOT_W-1:0];
    end
  end

  // ==========================================================================
  // Queue pop
  // ==========================================================================
  // A record leaves its queue only once a FIFO entry is reserved for it, so
  // nothing downstream of the pop can stall.
  reg  fc_fifo_full_q;
  wire fc_pop_take = fc_sel_valid & ~fc_fifo_full_q & ~fc_clear;

  generate
    for (slot_index = 0; slot_index < S; slot_index = slot_index + 1) begin : g_pop
      assign fq_pop[slot_index] = fc_pop_take & fc_sel_onehot[slot_index];
    end
  endgenerate

  // ==========================================================================
  // Stage 1: ring lookup
  // ==========================================================================
  reg                 fc_rec_valid_s1;
  reg [SM_SLOT_W-1:0] fc_rec_slot_s1;
  reg [SM_TAG_W-1:0]  fc_rec_tag_s1;
  reg [SM_BIT_W-1:0]  fc_rec_bit_s1;
  reg                 fc_rec_multi_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_rec_valid_s1 <= 1'b0;
      fc_rec_slot_s1  <= {SM_SLOT_W{1'b0}};
      fc_rec_tag_s1   <= {SM_TAG_W{1'b0}};
      fc_rec_bit_s1   <= {SM_BIT_W{1'b0}};
      fc_rec_multi_s1 <= 1'b0;
    end else begin
      fc_rec_valid_s1 <= fc_pop_take;
      if (fc_pop_take) begin
        fc_rec_slot_s1  <= fc_sel_slot;
        fc_rec_tag_s1   <= fc_head_tag[fc_sel_slot];
        fc_rec_bit_s1   <= fc_head_bit[fc_sel_slot];
        fc_rec_multi_s1 <= fc_head_multi[fc_sel_slot];
      end
    end
  end

  assign ring_tag = fc_rec_tag_s1;

  // ==========================================================================
  // Stage 2: record assembly
  // ==========================================================================
  reg                 fc_rec_valid_s2;
  reg [SM_SLOT_W-1:0] fc_rec_slot_s2;
  reg [SM_BIT_W-1:0]  fc_rec_bit_s2;
  reg                 fc_rec_multi_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_rec_valid_s2 <= 1'b0;
      fc_rec_slot_s2  <= {SM_SLOT_W{1'b0}};
      fc_rec_bit_s2   <= {SM_BIT_W{1'b0}};
      fc_rec_multi_s2 <= 1'b0;
    end else begin
      fc_rec_valid_s2 <= fc_rec_valid_s1 & ~fc_clear;
      if (fc_rec_valid_s1) begin
        fc_rec_slot_s2  <= fc_rec_slot_s1;
        fc_rec_bit_s2   <= fc_rec_bit_s1;
        fc_rec_multi_s2 <= fc_rec_multi_s1;
      end
    end
  end

  // last word address per slot, for pair halves
  wire [SM_ADDR_W-1:0] fc_last_addr[0:S-1];
  wire [S-1:0]         fc_two_port;

  generate
    for (slot_index = 0; slot_index < S; slot_index = slot_index + 1) begin : g_last
      localparam integer LAST = sm_cfg_words(slot_index) - 1;
      localparam integer TWO_PORT = sm_cfg_two_port(slot_index);
      assign fc_last_addr[slot_index] = LAST[SM_ADDR_W-1:0];
      assign fc_two_port[slot_index]  = (TWO_PORT != 0);
    end
  endgenerate

  wire [SM_ADDR_W-1:0]  fc_ring_step_s2   = ring_data[RG_ADDR_LSB+:SM_ADDR_W];
  wire                  fc_ring_mirror_s2 = ring_data[RG_MIRROR];
  wire [SM_ELEM_W-1:0]  fc_ring_elem_s2   = ring_data[RG_ELEM_LSB+:SM_ELEM_W];
  wire [SM_BGK_W-1:0]   fc_ring_bgk_s2    = ring_data[RG_BGK_LSB+:SM_BGK_W];
  wire [SM_BGIDX_W-1:0] fc_ring_bgidx_s2  = ring_data[RG_BGIDX_LSB+:SM_BGIDX_W];
  wire                  fc_ring_port_s2   = ring_data[RG_PORT];
  wire [SM_PHASE_W-1:0] fc_ring_phase_s2  = ring_data[RG_PHASE_LSB+:SM_PHASE_W];

  wire [SM_ADDR_W-1:0]  fc_rec_addr_s2  = fc_ring_mirror_s2 ? (fc_last_addr[fc_rec_slot_s2] - fc_ring_step_s2)
                                                          : fc_ring_step_s2;
  wire [SM_BGIDX_W-1:0] fc_rec_bgidx_s2 = (fc_ring_bgk_s2 == SM_BG_WALK) ? fc_ring_bgidx_s2
                                                                         : {SM_BGIDX_W{1'b0}};
  wire                  fc_rec_port_s2  = fc_ring_port_s2 & fc_two_port[fc_rec_slot_s2];

  // stored without the valid bit, which is rebuilt at the read side
  wire [STORE_W-1:0] fc_rec_store_s2 = {
    fc_ring_mirror_s2,
    fc_rec_bgidx_s2,
    fc_ring_bgk_s2,
    fc_ring_phase_s2,
    fc_rec_port_s2,
    fc_ring_elem_s2,
    fc_rec_slot_s2,
    fc_rec_multi_s2,
    fc_rec_bit_s2,
    fc_rec_addr_s2
  };

  // ==========================================================================
  // In-field record
  // ==========================================================================
  // The in-field engine runs only while no March run is busy, so a plain
  // priority is enough: its record is taken in a cycle without a March
  // record at the queue heads, when the FIFO has room. One in-field record is
  // carried at a time, so its data register stays put until stage 2 writes it.
  reg                fc_te_valid_s1;
  reg                fc_te_valid_s2;
  reg  [STORE_W-1:0] fc_te_store_s1;

  wire fc_te_take = infield_valid & ~fc_sel_valid & ~fc_fifo_full_q & ~fc_clear & ~fc_te_valid_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_te_valid_s1 <= 1'b0;
      fc_te_valid_s2 <= 1'b0;
      fc_te_store_s1 <= {STORE_W{1'b0}};
    end else begin
      fc_te_valid_s1 <= fc_te_take;
      fc_te_valid_s2 <= fc_te_valid_s1 & ~fc_clear;
      if (fc_te_take) begin
        fc_te_store_s1 <= {infield_data[SM_REC_W-1:REC_VALID+1], infield_data[REC_VALID-1:0]};
      end
    end
  end

  assign infield_ready = fc_te_take;

  wire               fc_wr_valid_s2 = fc_rec_valid_s2 | fc_te_valid_s2;
  wire [STORE_W-1:0] fc_wr_data_s2  = fc_te_valid_s2 ? fc_te_store_s1 : fc_rec_store_s2;

  // ==========================================================================
  // Fail FIFO
  // ==========================================================================
  // A written record becomes visible one cycle after its write (commit), when
  // the registered RAM read can already return it.
  reg  [PTR_W-1:0]         fc_wr_ptr_q;
  reg  [PTR_W-1:0]         fc_rd_ptr_q;
  reg                      fc_commit_q;
  reg  [SM_FIFO_LVL_W-1:0] fc_level_q;
  reg  [SM_FIFO_LVL_W-1:0] fc_used_q;
  reg                      fc_overflow_q;

  wire [STORE_W-1:0]       fc_ram_rd_data;

  wire                     fc_fifo_nonempty = (fc_level_q != {SM_FIFO_LVL_W{1'b0}});
  wire                     fc_pop_accept    = fifo_pop & fc_fifo_nonempty & ~fc_clear;
  wire                     fc_stored_full   = ((fc_level_q + {{(SM_FIFO_LVL_W - 1) {1'b0}}, fc_commit_q}) == FIFO_FULL);
  wire                     fc_wr_accept     = fc_wr_valid_s2 & ~fc_clear & ~fc_stored_full;
  wire                     fc_wr_lost       = fc_wr_valid_s2 & ~fc_clear & fc_stored_full;
  wire [PTR_W-1:0]         fc_ram_rd_addr   = fc_rd_ptr_q + {{(PTR_W - 1) {1'b0}}, fc_pop_accept};
  wire                     fc_ram_rd_en     = fc_fifo_nonempty | fc_commit_q;

  // occupancy counts reserved records in stages 1 and 2 as well
  wire [SM_FIFO_LVL_W-1:0] fc_used_d = fc_used_q
      + {{(SM_FIFO_LVL_W - 1) {1'b0}}, fc_pop_take | fc_te_take}
      - {{(SM_FIFO_LVL_W - 1) {1'b0}}, fc_pop_accept};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_wr_ptr_q    <= {PTR_W{1'b0}};
      fc_rd_ptr_q    <= {PTR_W{1'b0}};
      fc_commit_q    <= 1'b0;
      fc_level_q     <= {SM_FIFO_LVL_W{1'b0}};
      fc_used_q      <= {SM_FIFO_LVL_W{1'b0}};
      fc_fifo_full_q <= 1'b0;
      fc_overflow_q  <= 1'b0;
    end else if (fc_clear) begin
      fc_wr_ptr_q    <= {PTR_W{1'b0}};
      fc_rd_ptr_q    <= {PTR_W{1'b0}};
      fc_commit_q    <= 1'b0;
      fc_level_q     <= {SM_FIFO_LVL_W{1'b0}};
      fc_used_q      <= {SM_FIFO_LVL_W{1'b0}};
      fc_fifo_full_q <= 1'b0;
      fc_overflow_q  <= 1'b0;
    end else begin
      if (fc_wr_accept) begin
        fc_wr_ptr_q <= fc_wr_ptr_q + 1'b1;
      end
      fc_rd_ptr_q    <= fc_ram_rd_addr;
      fc_commit_q    <= fc_wr_accept;
      fc_level_q     <= fc_level_q + {{(SM_FIFO_LVL_W - 1) {1'b0}}, fc_commit_q}
                      - {{(SM_FIFO_LVL_W - 1) {1'b0}}, fc_pop_accept};
      fc_used_q      <= fc_used_d - {{(SM_FIFO_LVL_W - 1) {1'b0}}, fc_wr_lost};
      fc_fifo_full_q <= (fc_used_d >= FIFO_FULL);
      if (fc_wr_lost) begin
        fc_overflow_q <= 1'b1;
      end
    end
  end

  sm_ram_2p #(
      .WIDTH(STORE_W),
      .DEPTH(SM_FIFO_DEPTH)
  ) u_fifo_ram (
      .clk    (clk),
      .wr_en  (fc_wr_accept),
      .wr_addr(fc_wr_ptr_q),
      .wr_data(fc_wr_data_s2),
      .rd_en  (fc_ram_rd_en),
      .rd_addr(fc_ram_rd_addr),
      .rd_data(fc_ram_rd_data)
  );

  assign fifo_rdata = fc_fifo_nonempty
      ? {fc_ram_rd_data[STORE_W-1:REC_VALID], 1'b1, fc_ram_rd_data[REC_VALID-1:0]}
      : {SM_REC_W{1'b0}};
  assign fifo_level    = fc_level_q;
  assign fifo_overflow = fc_overflow_q;

  // ==========================================================================
  // Tag lead limit
  // ==========================================================================
  // The flag is registered, so it is raised one tag early: an issue in the
  // current cycle can add one to the lead before the flag is seen.
  reg  fc_lead_hold_q;

  wire [SM_TAG_W-1:0] fc_lead_s1 = issue_tag - fc_rec_tag_s1;
  wire fc_lead_near = (|fc_lead_far)
                    | (fc_rec_valid_s1 & (fc_lead_s1 >= LEAD_LIMIT - 1'b1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_lead_hold_q <= 1'b0;
    end else begin
      fc_lead_hold_q <= fc_lead_near & ~fc_clear;
    end
  end

  // ==========================================================================
  // Stop on the Nth fail
  // ==========================================================================
  // The hold rises with the Nth fail, but stopped waits until the sequencer
  // is idle, so the fails of operations issued before the hold are counted
  // and queued first and belong to this stop.
  reg  [SUM_W-1:0] fc_fail_sum_q;
  reg  [CNT_W-1:0] fc_stop_count_q;
  reg              fc_stop_hold_q;
  reg              fc_stopped_q;

  reg  [SUM_W-1:0] fc_fail_sum_d;
  integer          bit_index;

  always @(*) begin
    fc_fail_sum_d = {SUM_W{1'b0}};
    for (bit_index = 0; bit_index < S; bit_index = bit_index + 1) begin
      fc_fail_sum_d = fc_fail_sum_d + {{(SUM_W - 1) {1'b0}}, fail_valid[bit_index]};
    end
  end

  wire             fc_stop_clear = cmd_start | (cmd_resume & fc_stopped_q);
  wire [CNT_W:0]   fc_stop_total = {1'b0, fc_stop_count_q}
                                 + {{(CNT_W + 1 - SUM_W) {1'b0}}, fc_fail_sum_q};
  // The stop is taken only when new fails reach the limit, so a smaller
  // stop_n written between runs never sets stopped on its own.
  wire             fc_stop_hit   = (stop_n != {CNT_W{1'b0}})
                                 & (fc_fail_sum_q != {SUM_W{1'b0}})
                                 & (fc_stop_total >= {1'b0, stop_n});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_fail_sum_q   <= {SUM_W{1'b0}};
      fc_stop_count_q <= {CNT_W{1'b0}};
      fc_stop_hold_q  <= 1'b0;
      fc_stopped_q    <= 1'b0;
    end else if (fc_stop_clear) begin
      fc_fail_sum_q   <= {SUM_W{1'b0}};
      fc_stop_count_q <= {CNT_W{1'b0}};
      fc_stop_hold_q  <= 1'b0;
      fc_stopped_q    <= 1'b0;
    end else begin
      fc_fail_sum_q   <= fc_fail_sum_d;
      fc_stop_count_q <= fc_stop_total[CNT_W] ? CNT_MAX : fc_stop_total[CNT_W-1:0];
      if (fc_stop_hit) begin
        fc_stop_hold_q <= 1'b1;
      end
      if (fc_stop_hold_q && issue_idle) begin
        fc_stopped_q <= 1'b1;
      end
    end
  end

  assign stopped = fc_stopped_q;

  // ==========================================================================
  // Per-slot fail flags and counters
  // ==========================================================================
  reg [S-1:0]       fc_slot_fail_q;
  reg [CNT_W-1:0]   fc_fail_count_q[0:S-1];

  generate
    for (slot_index = 0; slot_index < S; slot_index = slot_index + 1) begin : g_count
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fc_slot_fail_q[slot_index]  <= 1'b0;
          fc_fail_count_q[slot_index] <= {CNT_W{1'b0}};
        end else if (cmd_start) begin
          fc_slot_fail_q[slot_index]  <= 1'b0;
          fc_fail_count_q[slot_index] <= {CNT_W{1'b0}};
        end else if (fail_valid[slot_index]) begin
          fc_slot_fail_q[slot_index] <= 1'b1;
          if (fc_fail_count_q[slot_index] != CNT_MAX) begin
            fc_fail_count_q[slot_index] <= fc_fail_count_q[slot_index] + 1'b1;
          end
        end
      end

      assign fail_count[slot_index*CNT_W+:CNT_W] = fc_fail_count_q[slot_index];
    end
  endgenerate

  assign slot_fail = fc_slot_fail_q;

  // ==========================================================================
  // Issue hold
  // ==========================================================================
  assign hold = (|fq_hiwater) | (log_en & fc_fifo_full_q) | fc_lead_hold_q | fc_stop_hold_q;

endmodule
