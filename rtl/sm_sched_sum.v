// ============================================================================
// sm_sched_sum.v : session weight and geometry sums
// ============================================================================
module sm_sched_sum (
    clk,
    rst_n,
    mask,
    slot_weight,
    load_parts,
    load_total,
    sess_weight,
    sess_words,
    sess_width,
    sess_two_port,
    sess_rom
);

  `include "sm_defs.vh"
  `include "sm_config.vh"

  // verilog_format: off (constants and ports)
  localparam S        = SM_SLOTS;
  localparam C        = SM_CANDS;
  localparam PER_PART = 4;
  localparam PARTS    = (C + PER_PART - 1) / PER_PART;
  localparam SPAN     = PARTS * PER_PART;
  localparam PART_W   = 6;

  input  wire                     clk;
  input  wire                     rst_n;

  input  wire [C-1:0]             mask;
  input  wire [C*SM_WEIGHT_W-1:0] slot_weight;
  input  wire                     load_parts;
  input  wire                     load_total;

  output reg  [SM_TOK_W-1:0]      sess_weight;
  output reg  [SM_WORDS_W-1:0]    sess_words;
  output reg  [SM_BIT_W-1:0]      sess_width;
  output wire                     sess_two_port;
  output wire                     sess_rom;
  // verilog_format: on

  // ==========================================================================
  // Candidate geometry
  // ==========================================================================
  // A ROM candidate gives its word count and nothing else, so a ROM session
  // has width, fold and two-port flag 0. Entries past the list weigh nothing.
  wire [SPAN-1:0]                 sch_mask_pad;
  wire [SPAN*SM_WEIGHT_W-1:0]     sch_weight_pad;
  wire [SPAN*SM_WORDS_W-1:0]      sch_cfg_words;
  wire [SPAN*SM_BIT_W-1:0]        sch_cfg_phys_width;
  wire [C-1:0]                    sch_cfg_two_port;
  wire [C-1:0]                    sch_cfg_rom;

  genvar cfg_cand;
  generate
    for (cfg_cand = 0; cfg_cand < SPAN; cfg_cand = cfg_cand + 1) begin : g_cfg
      if (cfg_cand < S) begin : g_ram
        localparam integer WORDS = sm_cfg_words(cfg_cand);
        localparam integer PHYS = sm_cfg_width(cfg_cand) + 1;
        localparam integer TWO = sm_cfg_two_port(cfg_cand);
        assign sch_cfg_words[cfg_cand*SM_WORDS_W+:SM_WORDS_W]  = WORDS[SM_WORDS_W-1:0];
        assign sch_cfg_phys_width[cfg_cand*SM_BIT_W+:SM_BIT_W] = PHYS[SM_BIT_W-1:0];
        assign sch_cfg_two_port[cfg_cand]                      = (TWO != 0);
        assign sch_cfg_rom[cfg_cand]                           = 1'b0;
      end else if (cfg_cand < C) begin : g_rom
        localparam integer WORDS = sm_cfg_rom_words(cfg_cand - S);
        assign sch_cfg_words[cfg_cand*SM_WORDS_W+:SM_WORDS_W]  = WORDS[SM_WORDS_W-1:0];
        assign sch_cfg_phys_width[cfg_cand*SM_BIT_W+:SM_BIT_W] = {SM_BIT_W{1'b0}};
        assign sch_cfg_two_port[cfg_cand]                      = 1'b0;
        assign sch_cfg_rom[cfg_cand]                           = 1'b1;
      end else begin : g_pad
        assign sch_cfg_words[cfg_cand*SM_WORDS_W+:SM_WORDS_W]  = {SM_WORDS_W{1'b0}};
        assign sch_cfg_phys_width[cfg_cand*SM_BIT_W+:SM_BIT_W] = {SM_BIT_W{1'b0}};
      end

      if (cfg_cand < C) begin : g_cand
        assign sch_mask_pad[cfg_cand] = mask[cfg_cand];
        assign sch_weight_pad[cfg_cand*SM_WEIGHT_W+:SM_WEIGHT_W] =
            slot_weight[cfg_cand*SM_WEIGHT_W+:SM_WEIGHT_W];
      end else begin : g_none
        assign sch_mask_pad[cfg_cand]                            = 1'b0;
        assign sch_weight_pad[cfg_cand*SM_WEIGHT_W+:SM_WEIGHT_W] = {SM_WEIGHT_W{1'b0}};
      end
    end
  endgenerate

  assign sess_two_port = |(mask & sch_cfg_two_port);
  assign sess_rom      = |(mask & sch_cfg_rom);

  // ==========================================================================
  // Sums in two steps
  // ==========================================================================
  reg  [PARTS*PART_W-1:0]         sch_part_weight_q;
  reg  [PARTS*SM_WORDS_W-1:0]     sch_part_words_q;
  reg  [PARTS*SM_BIT_W-1:0]       sch_part_width_q;

  reg  [PARTS*PART_W-1:0]         sch_part_weight_d;
  reg  [PARTS*SM_WORDS_W-1:0]     sch_part_words_d;
  reg  [PARTS*SM_BIT_W-1:0]       sch_part_width_d;
  reg  [SM_TOK_W-1:0]             sch_total_weight;
  reg  [SM_WORDS_W-1:0]           sch_total_words;
  reg  [SM_BIT_W-1:0]             sch_total_width;
  reg  [PART_W-1:0]               sch_acc_weight;
  reg  [SM_WORDS_W-1:0]           sch_acc_words;
  reg  [SM_BIT_W-1:0]             sch_acc_width;
  integer                         g;
  integer                         k;
  integer                         m;

  always @* begin
    for (g = 0; g < PARTS; g = g + 1) begin
      sch_acc_weight = {PART_W{1'b0}};
      sch_acc_words  = {SM_WORDS_W{1'b0}};
      sch_acc_width  = {SM_BIT_W{1'b0}};
      for (k = 0; k < PER_PART; k = k + 1) begin
        m = g * PER_PART + k;
        if (sch_mask_pad[m]) begin
          sch_acc_weight = sch_acc_weight + {2'b00, sch_weight_pad[m*SM_WEIGHT_W+:SM_WEIGHT_W]};
          if (sch_cfg_words[m*SM_WORDS_W+:SM_WORDS_W] > sch_acc_words) begin
            sch_acc_words = sch_cfg_words[m*SM_WORDS_W+:SM_WORDS_W];
          end
          if (sch_cfg_phys_width[m*SM_BIT_W+:SM_BIT_W] > sch_acc_width) begin
            sch_acc_width = sch_cfg_phys_width[m*SM_BIT_W+:SM_BIT_W];
          end
        end
      end
      sch_part_weight_d[g*PART_W+:PART_W]        = sch_acc_weight;
      sch_part_words_d[g*SM_WORDS_W+:SM_WORDS_W] = sch_acc_words;
      sch_part_width_d[g*SM_BIT_W+:SM_BIT_W]     = sch_acc_width;
    end

    sch_total_weight = {SM_TOK_W{1'b0}};
    sch_total_words  = {SM_WORDS_W{1'b0}};
    sch_total_width  = {SM_BIT_W{1'b0}};
    for (g = 0; g < PARTS; g = g + 1) begin
      sch_total_weight = sch_total_weight + {2'b00, sch_part_weight_q[g*PART_W+:PART_W]};
      if (sch_part_words_q[g*SM_WORDS_W+:SM_WORDS_W] > sch_total_words) begin
        sch_total_words = sch_part_words_q[g*SM_WORDS_W+:SM_WORDS_W];
      end
      if (sch_part_width_q[g*SM_BIT_W+:SM_BIT_W] > sch_total_width) begin
        sch_total_width = sch_part_width_q[g*SM_BIT_W+:SM_BIT_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_part_weight_q <= {PARTS*PART_W{1'b0}};
      sch_part_words_q  <= {PARTS*SM_WORDS_W{1'b0}};
      sch_part_width_q  <= {PARTS*SM_BIT_W{1'b0}};
      sess_weight       <= {SM_TOK_W{1'b0}};
      sess_words        <= {SM_WORDS_W{1'b0}};
      sess_width        <= {SM_BIT_W{1'b0}};
    end else begin
      if (load_parts) begin
        sch_part_weight_q <= sch_part_weight_d;
        sch_part_words_q  <= sch_part_words_d;
        sch_part_width_q  <= sch_part_width_d;
      end
      if (load_total) begin
        sess_weight <= sch_total_weight;
        sess_words  <= sch_total_words;
        sess_width  <= sch_total_width;
      end
    end
  end

endmodule
