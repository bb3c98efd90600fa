// ============================================================================
// sm_seq.v : nested test-control sequencer and broadcast bus
// ============================================================================
module sm_seq (
    clk,
    rst_n,
    cmd_start,
    cmd_abort,
    bg_sel,
    loops,
    addr_lo,
    addr_hi,
    pause_len,
    port_mode,
    prog_idx,
    prog_elem,
    prog_count,
    loop_begin,
    sess_valid,
    sess_mask,
    sess_rom,
    sess_words,
    sess_width,
    sess_fold,
    sess_two_port,
    sess_ack,
    sess_done,
    loop_done,
    issue_ok,
    hold,
    idle,
    work,
    bus_valid,
    bus_op,
    bus_addr,
    bus_mirror,
    bus_complement,
    bus_bg_kind,
    bus_bg_idx,
    bus_pol,
    bus_port,
    bus_tag,
    issue_tag,
    ring_tag,
    ring_data,
    busy,
    run_end,
    aborted,
    sess_active,
    sess_cycles,
    run_cycles,
    sess_count,
    rom_sig_init,
    rom_sig_cmp
);

  `include "sm_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // configuration and commands
  input wire cmd_start;
  input wire cmd_abort;
  input wire [SM_BG_KINDS-1:0] bg_sel;
  input wire [15:0] loops;
  input wire [SM_ADDR_W-1:0] addr_lo;
  input wire [SM_ADDR_W-1:0] addr_hi;
  input wire [23:0] pause_len;
  input wire [1:0] port_mode;

  // program store
  output wire [SM_ELEM_W-1:0] prog_idx;
  input wire [31:0] prog_elem;
  input wire [SM_ELEM_W:0] prog_count;

  // scheduler
  output reg loop_begin;
  input wire sess_valid;
  // The session mask steers the collars directly. Only its ROM members are
  // needed here, for their signature pulses.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SM_CANDS-1:0] sess_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sess_rom;
  input wire [SM_WORDS_W-1:0] sess_words;
  input wire [SM_BIT_W-1:0] sess_width;
  input wire [SM_FOLD_W-1:0] sess_fold;
  input wire sess_two_port;
  output reg sess_ack;
  output reg sess_done;
  input wire loop_done;
  input wire issue_ok;
  input wire hold;
  output wire idle;
  output wire work;

  // broadcast bus
  output reg bus_valid;
  output reg [1:0] bus_op;
  output reg [SM_ADDR_W-1:0] bus_addr;
  output reg bus_mirror;
  output reg bus_complement;
  output reg [SM_BGK_W-1:0] bus_bg_kind;
  output reg [SM_BGIDX_W-1:0] bus_bg_idx;
  output reg bus_pol;
  output reg bus_port;
  output reg [SM_TAG_W-1:0] bus_tag;
  output wire [SM_TAG_W-1:0] issue_tag;

  // tag history ring
  input wire [SM_TAG_W-1:0] ring_tag;
  output wire [SM_RING_W-1:0] ring_data;

  // status
  output reg busy;
  output reg run_end;
  output reg aborted;
  output reg sess_active;
  output reg [31:0] sess_cycles;
  output reg [31:0] run_cycles;
  output reg [15:0] sess_count;

  // ROM signatures
  output wire [SM_ROM_LANES-1:0] rom_sig_init;
  output wire [SM_ROM_LANES-1:0] rom_sig_cmp;

  // ==========================================================================
  // Run states
  // ==========================================================================
  localparam RUN_W = 3;
  localparam [RUN_W-1:0] RUN_IDLE = 3'd0;
  localparam [RUN_W-1:0] RUN_WAIT = 3'd1;  // session or loop done from the scheduler
  localparam [RUN_W-1:0] RUN_SESS = 3'd2;  // session issuing
  localparam [RUN_W-1:0] RUN_DRAIN = 3'd3;  // operations in flight
  localparam [RUN_W-1:0] RUN_END = 3'd4;

  localparam QUIET_W = $clog2(SM_INFLIGHT + 1);
  localparam [QUIET_W-1:0] QUIET_FULL = SM_INFLIGHT;

  reg [RUN_W-1:0] seq_run_state_q;
  reg [15:0] seq_loops_left_q;
  reg seq_loop_done_seen_q;
  reg seq_abort_seen_q;

  wire seq_abort_now = busy && cmd_abort && (seq_run_state_q != RUN_END);
  wire seq_sess_take = (seq_run_state_q == RUN_WAIT) && sess_valid && !cmd_abort;
  wire seq_issuing = (seq_run_state_q == RUN_SESS) && !cmd_abort;
  wire seq_issue_done;

  // ==========================================================================
  // Element prefetch: fetch pointer, program read, prepared element
  // ==========================================================================
  // The fetch pointer walks background, port and element. Its element is read
  // from the program into the fetch stage, then decoded and given its start
  // address in the prepared stage. All three stages refill in the cycle the
  // running element takes the prepared one, so elements follow back to back.
  reg seq_fetch_valid_q;
  reg [SM_ELEM_W-1:0] seq_fetch_elem_q;
  reg seq_fetch_pass_q;

  reg seq_read_valid_q;
  reg [31:0] seq_read_word_q;
  reg [SM_ELEM_W-1:0] seq_read_elem_q;
  reg [SM_BGK_W-1:0] seq_read_bg_kind_q;
  reg [SM_BGIDX_W-1:0] seq_read_bg_idx_q;
  reg seq_read_pass_q;

  reg seq_prep_valid_q;
  reg [23:0] seq_prep_ops_q;
  reg [SM_PHASE_W-1:0] seq_prep_op_last_q;
  reg seq_prep_pause_q;
  reg seq_prep_cpl_q;
  reg [SM_ELEM_W-1:0] seq_prep_elem_q;
  reg [SM_BGK_W-1:0] seq_prep_bg_kind_q;
  reg [SM_BGIDX_W-1:0] seq_prep_bg_idx_q;
  reg seq_prep_port_q;
  reg [SM_BIT_W-1:0] seq_sess_width_q;
  reg seq_sess_two_port_q;
  reg seq_pause_zero_q;

  wire seq_addr_empty;
  wire [SM_BGK_W-1:0] seq_walk_kind;
  wire [SM_BGIDX_W-1:0] seq_walk_idx;
  wire seq_walk_last;

  // ROM sessions run the signature program with a fixed configuration
  wire [SM_BG_KINDS-1:0] seq_bg_sel;
  wire [SM_ADDR_W-1:0] seq_addr_lo;
  wire [SM_ADDR_W-1:0] seq_addr_hi;
  wire [31:0] seq_prog_elem;
  wire [SM_ELEM_W:0] seq_prog_count;
  wire seq_two_port;
  wire seq_rom_sess;
  wire seq_rom_compared;
  wire seq_rom_cmp_busy;

  sm_seq_rom u_seq_rom (
      .clk           (clk),
      .rst_n         (rst_n),
      .sess_take     (seq_sess_take),
      .sess_run      (!seq_abort_seen_q),
      .sess_rom      (sess_rom),
      .sess_members  (sess_mask[SM_CANDS-1:SM_SLOTS]),
      .stream_end    ((seq_run_state_q == RUN_SESS) && seq_issue_done),
      .bg_sel        (bg_sel),
      .addr_lo       (addr_lo),
      .addr_hi       (addr_hi),
      .prog_idx      (seq_fetch_elem_q),
      .prog_elem     (prog_elem),
      .prog_count    (prog_count),
      .sess_two_port (sess_two_port),
      .run_bg_sel    (seq_bg_sel),
      .run_addr_lo   (seq_addr_lo),
      .run_addr_hi   (seq_addr_hi),
      .run_prog_elem (seq_prog_elem),
      .run_prog_count(seq_prog_count),
      .run_two_port  (seq_two_port),
      .rom_sess      (seq_rom_sess),
      .compared      (seq_rom_compared),
      .cmp_busy      (seq_rom_cmp_busy),
      .rom_sig_init  (rom_sig_init),
      .rom_sig_cmp   (rom_sig_cmp)
  );

  wire [SM_ELEM_W:0] seq_fetch_next = {1'b0, seq_fetch_elem_q} + 1'b1;
  wire seq_fetch_elem_last = (seq_fetch_next >= seq_prog_count);
  wire seq_two_passes = (port_mode == SM_PORTM_A_B) && seq_sess_two_port_q;
  wire seq_fetch_pass_last = seq_fetch_pass_q || !seq_two_passes;
  wire seq_fetch_bg_next = seq_fetch_elem_last && seq_fetch_pass_last;
  wire seq_fetch_last = seq_fetch_bg_next && seq_walk_last;
  wire seq_sess_has_work = (seq_bg_sel != {SM_BG_KINDS{1'b0}}) && (seq_prog_count != {(SM_ELEM_W + 1) {1'b0}});

  wire seq_prep_skip = seq_prep_pause_q ? seq_pause_zero_q : seq_addr_empty;

  wire seq_take;
  wire seq_prep_load = seq_read_valid_q && (!seq_prep_valid_q || seq_take);
  wire seq_read_load = seq_fetch_valid_q && (!seq_read_valid_q || seq_prep_load);
  wire seq_fetch_step = seq_read_load;

  assign prog_idx = seq_fetch_elem_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_fetch_valid_q <= 1'b0;
      seq_fetch_elem_q  <= {SM_ELEM_W{1'b0}};
      seq_fetch_pass_q  <= 1'b0;
    end else if (seq_sess_take) begin
      seq_fetch_valid_q <= seq_sess_has_work;
      seq_fetch_elem_q  <= {SM_ELEM_W{1'b0}};
      seq_fetch_pass_q  <= 1'b0;
    end else if (!seq_issuing) begin
      seq_fetch_valid_q <= 1'b0;
    end else if (seq_fetch_step) begin
      seq_fetch_valid_q <= !seq_fetch_last;
      seq_fetch_elem_q  <= seq_fetch_elem_last ? {SM_ELEM_W{1'b0}} : seq_fetch_next[SM_ELEM_W-1:0];
      if (seq_fetch_elem_last) begin
        seq_fetch_pass_q <= !seq_fetch_pass_last;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_sess_width_q <= {SM_BIT_W{1'b0}};
      seq_sess_two_port_q <= 1'b0;
      seq_pause_zero_q <= 1'b0;
    end else begin
      if (seq_sess_take) begin
        seq_sess_width_q <= sess_width;
        seq_sess_two_port_q <= seq_two_port;
      end
      seq_pause_zero_q <= (pause_len == 24'd0);
    end
  end

  sm_data_gen u_data_gen (
      .clk   (clk),
      .rst_n (rst_n),
      .bg_sel(seq_bg_sel),
      .width (seq_sess_width_q),
      .first (seq_sess_take),
      .next  (seq_issuing && seq_fetch_step && seq_fetch_bg_next),
      .kind  (seq_walk_kind),
      .index (seq_walk_idx),
      .last  (seq_walk_last)
  );

  // program read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_read_valid_q   <= 1'b0;
      seq_read_word_q    <= 32'd0;
      seq_read_elem_q    <= {SM_ELEM_W{1'b0}};
      seq_read_bg_kind_q <= SM_BG_SOLID;
      seq_read_bg_idx_q  <= {SM_BGIDX_W{1'b0}};
      seq_read_pass_q    <= 1'b0;
    end else if (!seq_issuing) begin
      seq_read_valid_q <= 1'b0;
    end else begin
      if (seq_read_load) begin
        seq_read_word_q    <= seq_prog_elem;
        seq_read_elem_q    <= seq_fetch_elem_q;
        seq_read_bg_kind_q <= seq_walk_kind;
        seq_read_bg_idx_q  <= (seq_walk_kind == SM_BG_WALK) ? seq_walk_idx : {SM_BGIDX_W{1'b0}};
        seq_read_pass_q    <= seq_fetch_pass_q;
      end
      seq_read_valid_q <= seq_read_load || (seq_read_valid_q && !seq_prep_load);
    end
  end

  // decode
  wire [SM_PHASE_W-1:0] seq_read_op_last = seq_read_word_q[SM_UC_OPCNT_LSB+:SM_PHASE_W];
  wire [1:0] seq_read_sweep = seq_read_word_q[SM_UC_SWEEP_LSB+:2];
  wire seq_read_down = seq_read_word_q[SM_UC_DOWN_BIT];
  wire seq_read_pause = (seq_read_op_last == {SM_PHASE_W{1'b0}}) && (seq_read_word_q[2:1] == SM_OPK_PAUSE);

  // port of the element, always A in a session without two-port memories
  reg seq_read_port;

  always @* begin
    case (port_mode)
      SM_PORTM_ELEM: seq_read_port = seq_read_word_q[SM_UC_PORT_BIT];
      SM_PORTM_A:    seq_read_port = SM_PORT_A;
      SM_PORTM_B:    seq_read_port = SM_PORT_B;
      default:       seq_read_port = seq_read_pass_q;
    endcase
    if (!seq_sess_two_port_q) seq_read_port = SM_PORT_A;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_prep_valid_q   <= 1'b0;
      seq_prep_ops_q     <= 24'd0;
      seq_prep_op_last_q <= {SM_PHASE_W{1'b0}};
      seq_prep_pause_q   <= 1'b0;
      seq_prep_cpl_q     <= 1'b0;
      seq_prep_elem_q    <= {SM_ELEM_W{1'b0}};
      seq_prep_bg_kind_q <= SM_BG_SOLID;
      seq_prep_bg_idx_q  <= {SM_BGIDX_W{1'b0}};
      seq_prep_port_q    <= SM_PORT_A;
    end else if (!seq_issuing) begin
      seq_prep_valid_q <= 1'b0;
    end else begin
      if (seq_prep_load) begin
        seq_prep_ops_q     <= seq_read_word_q[23:0];
        seq_prep_op_last_q <= seq_read_op_last;
        seq_prep_pause_q   <= seq_read_pause;
        seq_prep_cpl_q     <= (seq_read_sweep == SM_SWEEP_CPL);
        seq_prep_elem_q    <= seq_read_elem_q;
        seq_prep_bg_kind_q <= seq_read_bg_kind_q;
        seq_prep_bg_idx_q  <= seq_read_bg_idx_q;
        seq_prep_port_q    <= seq_read_port;
      end
      seq_prep_valid_q <= seq_prep_load || (seq_prep_valid_q && !seq_take);
    end
  end

  // ==========================================================================
  // Running element: phase and pause count
  // ==========================================================================
  reg seq_elem_active_q;
  reg seq_elem_pause_q;
  reg seq_elem_cpl_q;
  reg [23:0] seq_elem_ops_q;
  reg [SM_PHASE_W-1:0] seq_elem_op_last_q;
  reg [SM_ELEM_W-1:0] seq_elem_idx_q;
  reg [SM_BGK_W-1:0] seq_elem_bg_kind_q;
  reg [SM_BGIDX_W-1:0] seq_elem_bg_idx_q;
  reg seq_elem_port_q;
  reg [SM_PHASE_W-1:0] seq_phase_q;
  reg [23:0] seq_pause_left_q;

  wire [SM_ADDR_W-1:0] seq_step_addr;
  wire seq_step_mirror;
  wire seq_step_last;

  wire [SM_OPCODE_W-1:0] seq_op_code = seq_elem_ops_q[seq_phase_q*SM_OPCODE_W+:SM_OPCODE_W];
  wire [1:0] seq_op_kind = seq_op_code[2:1];
  wire seq_op_last = (seq_phase_q == seq_elem_op_last_q);

  // hold and issue_ok act in the same cycle
  wire seq_elem_run = seq_issuing && seq_elem_active_q && issue_ok && !hold;
  wire seq_fire = seq_elem_run && !seq_elem_pause_q && (seq_op_kind != SM_OPK_PAUSE);
  wire seq_addr_step = seq_elem_run && !seq_elem_pause_q && seq_op_last;
  wire seq_elem_end = seq_elem_run && (seq_elem_pause_q ? (seq_pause_left_q == 24'd1) : (seq_op_last && seq_step_last));

  assign seq_take = seq_issuing && seq_prep_valid_q && (!seq_elem_active_q || seq_elem_end);
  assign seq_issue_done = !seq_fetch_valid_q && !seq_read_valid_q && !seq_prep_valid_q && !seq_elem_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_elem_active_q  <= 1'b0;
      seq_elem_pause_q   <= 1'b0;
      seq_elem_cpl_q     <= 1'b0;
      seq_elem_ops_q     <= 24'd0;
      seq_elem_op_last_q <= {SM_PHASE_W{1'b0}};
      seq_elem_idx_q     <= {SM_ELEM_W{1'b0}};
      seq_elem_bg_kind_q <= SM_BG_SOLID;
      seq_elem_bg_idx_q  <= {SM_BGIDX_W{1'b0}};
      seq_elem_port_q    <= SM_PORT_A;
      seq_phase_q        <= {SM_PHASE_W{1'b0}};
      seq_pause_left_q   <= 24'd0;
    end else if (!seq_issuing) begin
      seq_elem_active_q <= 1'b0;
    end else if (seq_take) begin
      seq_elem_active_q  <= !seq_prep_skip;
      seq_elem_pause_q   <= seq_prep_pause_q;
      seq_elem_cpl_q     <= seq_prep_cpl_q;
      seq_elem_ops_q     <= seq_prep_ops_q;
      seq_elem_op_last_q <= seq_prep_op_last_q;
      seq_elem_idx_q     <= seq_prep_elem_q;
      seq_elem_bg_kind_q <= seq_prep_bg_kind_q;
      seq_elem_bg_idx_q  <= seq_prep_bg_idx_q;
      seq_elem_port_q    <= seq_prep_port_q;
      seq_phase_q        <= {SM_PHASE_W{1'b0}};
      seq_pause_left_q   <= pause_len;
    end else if (seq_elem_end) begin
      seq_elem_active_q <= 1'b0;
    end else if (seq_elem_run) begin
      // A pause counts only cycles in which issue is allowed, so a stop or a
      // token pause can lengthen the retention time but never shorten it.
      seq_phase_q      <= seq_op_last ? {SM_PHASE_W{1'b0}} : seq_phase_q + 1'b1;
      seq_pause_left_q <= seq_pause_left_q - 1'b1;
    end
  end

  sm_addr_gen u_addr_gen (
      .clk       (clk),
      .rst_n     (rst_n),
      .addr_lo   (seq_addr_lo),
      .addr_hi   (seq_addr_hi),
      .sess_load (seq_sess_take),
      .sess_words(sess_words),
      .sess_fold (sess_fold),
      .prep      (seq_prep_load),
      .prep_sweep(seq_read_sweep),
      .prep_down (seq_read_down),
      .prep_empty(seq_addr_empty),
      .start     (seq_take),
      .step      (seq_addr_step),
      .addr      (seq_step_addr),
      .mirror    (seq_step_mirror),
      .last      (seq_step_last)
  );

  // ==========================================================================
  // Broadcast bus and tag ring
  // ==========================================================================
  reg [SM_TAG_W-1:0] seq_tag_q;
  wire [SM_RING_W-1:0] seq_ring_entry = {
    seq_phase_q,
    seq_elem_port_q,
    seq_elem_bg_idx_q,
    seq_elem_bg_kind_q,
    seq_elem_idx_q,
    seq_step_mirror,
    seq_step_addr
  };

  assign issue_tag = seq_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_valid      <= 1'b0;
      bus_op         <= SM_BOP_WRITE;
      bus_addr       <= {SM_ADDR_W{1'b0}};
      bus_mirror     <= 1'b0;
      bus_complement <= 1'b0;
      bus_bg_kind    <= SM_BG_SOLID;
      bus_bg_idx     <= {SM_BGIDX_W{1'b0}};
      bus_pol        <= 1'b0;
      bus_port       <= 1'b0;
      bus_tag        <= {SM_TAG_W{1'b0}};
      seq_tag_q      <= {SM_TAG_W{1'b0}};
    end else begin
      bus_valid <= seq_fire;
      if (seq_fire) begin
        bus_op         <= seq_op_kind;
        bus_addr       <= seq_step_addr;
        bus_mirror     <= seq_step_mirror;
        bus_complement <= seq_elem_cpl_q;
        bus_bg_kind    <= seq_elem_bg_kind_q;
        bus_bg_idx     <= seq_elem_bg_idx_q;
        bus_pol        <= seq_op_code[0];
        bus_port       <= seq_elem_port_q;
        bus_tag        <= seq_tag_q;
        seq_tag_q      <= seq_tag_q + 1'b1;
      end
    end
  end

  sm_ram_2p #(
      .WIDTH(SM_RING_W),
      .DEPTH(SM_RING_DEPTH)
  ) u_ring (
      .clk    (clk),
      .wr_en  (seq_fire),
      .wr_addr(seq_tag_q),
      .wr_data(seq_ring_entry),
      .rd_en  (1'b1),
      .rd_addr(ring_tag),
      .rd_data(ring_data)
  );

  // idle once the last issued operation has left every collar pipeline
  reg [QUIET_W-1:0] seq_quiet_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_quiet_q <= QUIET_FULL;
    end else if (seq_fire) begin
      seq_quiet_q <= {QUIET_W{1'b0}};
    end else if (seq_quiet_q != QUIET_FULL) begin
      seq_quiet_q <= seq_quiet_q + 1'b1;
    end
  end

  assign idle = (seq_quiet_q == QUIET_FULL);

  // Work is left while an element runs or one may still follow. An element
  // of no cycles (a pause of length 0 or an empty sweep) is not work, so a
  // session whose stream ends in such elements has none left once its last
  // operation has run, and the scheduler asks for no tokens for it.
  assign work = (seq_run_state_q == RUN_SESS) &&
                (seq_elem_active_q || (!seq_issue_done && !(seq_prep_valid_q && seq_prep_skip)));

  // a ROM session also waits for its signature verdict
  wire seq_drain_end = (seq_run_state_q == RUN_DRAIN) && idle && !seq_rom_cmp_busy;

  // ==========================================================================
  // Run, loop and session control
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_run_state_q      <= RUN_IDLE;
      seq_loops_left_q     <= 16'd0;
      seq_loop_done_seen_q <= 1'b0;
      seq_abort_seen_q     <= 1'b0;
      busy                 <= 1'b0;
      aborted              <= 1'b0;
      loop_begin           <= 1'b0;
      sess_ack             <= 1'b0;
      sess_done            <= 1'b0;
      sess_active          <= 1'b0;
      run_end              <= 1'b0;
    end else begin
      loop_begin <= 1'b0;
      sess_ack   <= 1'b0;
      sess_done  <= 1'b0;
      run_end    <= 1'b0;

      if (sess_done) begin
        sess_active <= 1'b0;
      end

      if (seq_abort_now) begin
        seq_abort_seen_q <= 1'b1;
        aborted    <= 1'b1;
      end

      if (busy && loop_done) begin
        seq_loop_done_seen_q <= 1'b1;
      end

      case (seq_run_state_q)
        RUN_IDLE: begin
          if (cmd_start) begin
            seq_run_state_q      <= RUN_WAIT;
            busy                 <= 1'b1;
            aborted              <= 1'b0;
            seq_abort_seen_q     <= 1'b0;
            seq_loop_done_seen_q <= 1'b0;
            seq_loops_left_q     <= (loops == 16'd0) ? 16'd1 : loops;
            loop_begin           <= 1'b1;
          end
        end

        // A session offered after an abort is still taken and ended at once,
        // so the scheduler's handshake always completes.
        RUN_WAIT: begin
          if (seq_sess_take) begin
            seq_run_state_q   <= seq_abort_seen_q ? RUN_DRAIN : RUN_SESS;
            sess_ack    <= 1'b1;
            sess_active <= 1'b1;
          end else if (seq_abort_seen_q) begin
            seq_run_state_q <= RUN_END;
            run_end <= 1'b1;
          end else if (seq_loop_done_seen_q && !cmd_abort) begin
            seq_loop_done_seen_q <= 1'b0;
            if (seq_loops_left_q == 16'd1) begin
              seq_run_state_q <= RUN_END;
              run_end <= 1'b1;
            end else begin
              seq_loops_left_q <= seq_loops_left_q - 1'b1;
              loop_begin <= 1'b1;
            end
          end
        end

        RUN_SESS: begin
          if (cmd_abort || seq_issue_done) begin
            seq_run_state_q <= RUN_DRAIN;
          end
        end

        RUN_DRAIN: begin
          if (seq_drain_end) begin
            seq_run_state_q <= RUN_WAIT;
            sess_done <= 1'b1;
          end
        end

        RUN_END: begin
          seq_run_state_q <= RUN_IDLE;
          busy            <= 1'b0;
        end

        default: begin
          seq_run_state_q <= RUN_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Cycle and session counters
  // ==========================================================================
  // Both cycle counts include the cycle of the closing pulse, so the values
  // are final while sess_done or run_end is high.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sess_cycles <= 32'd0;
      run_cycles  <= 32'd0;
      sess_count  <= 16'd0;
    end else begin
      if (seq_run_state_q == RUN_IDLE && cmd_start) begin
        sess_cycles <= 32'd0;
        run_cycles  <= 32'd1;
        sess_count  <= 16'd0;
      end else begin
        if (busy && !run_end && (run_cycles != 32'hFFFF_FFFF)) begin
          run_cycles <= run_cycles + 1'b1;
        end
        if (seq_sess_take) begin
          sess_cycles <= 32'd1;
        end else if (sess_active && !sess_done && (sess_cycles != 32'hFFFF_FFFF)) begin
          sess_cycles <= sess_cycles + 1'b1;
        end
        if (seq_drain_end && (seq_rom_sess ? seq_rom_compared : !seq_abort_seen_q) && (sess_count != 16'hFFFF)) begin
          sess_count <= sess_count + 1'b1;
        end
      end
    end
  end

endmodule
