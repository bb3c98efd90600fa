// ============================================================================
// sm_seq_rom.v : ROM session program and signature pulses
// ============================================================================
module sm_seq_rom (
    clk,
    rst_n,
    sess_take,
    sess_run,
    sess_rom,
    sess_members,
    stream_end,
    bg_sel,
    addr_lo,
    addr_hi,
    prog_idx,
    prog_elem,
    prog_count,
    sess_two_port,
    run_bg_sel,
    run_addr_lo,
    run_addr_hi,
    run_prog_elem,
    run_prog_count,
    run_two_port,
    rom_sess,
    compared,
    cmp_busy,
    rom_sig_init,
    rom_sig_cmp
);

  `include "sm_defs.vh"

  localparam R = SM_ROM_LANES;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // session handshake and end of issue
  input wire sess_take;
  input wire sess_run;
  input wire sess_rom;
  input wire [R-1:0] sess_members;
  input wire stream_end;

  // run configuration and program store of RAM sessions
  input wire [SM_BG_KINDS-1:0] bg_sel;
  input wire [SM_ADDR_W-1:0] addr_lo;
  input wire [SM_ADDR_W-1:0] addr_hi;
  input wire [SM_ELEM_W-1:0] prog_idx;
  input wire [31:0] prog_elem;
  input wire [SM_ELEM_W:0] prog_count;
  input wire sess_two_port;

  // configuration that the running session sees
  output wire [SM_BG_KINDS-1:0] run_bg_sel;
  output wire [SM_ADDR_W-1:0] run_addr_lo;
  output wire [SM_ADDR_W-1:0] run_addr_hi;
  output wire [31:0] run_prog_elem;
  output wire [SM_ELEM_W:0] run_prog_count;
  output wire run_two_port;

  // session status and signature pulses
  output reg rom_sess;
  output reg compared;
  output wire cmp_busy;
  output reg [R-1:0] rom_sig_init;
  output reg [R-1:0] rom_sig_cmp;

  localparam [SM_BG_KINDS-1:0] SOLID_ONLY = 1 << SM_BG_SOLID;
  localparam [SM_ELEM_W:0] SIG_COUNT = 2;
  localparam WAIT_W = $clog2(SM_CMP_LAT + 1);
  localparam [WAIT_W-1:0] WAIT_CMP = SM_CMP_LAT;

  // ==========================================================================
  // Signature program
  // ==========================================================================
  // The offered kind steers the checks made in the take cycle. The window
  // and the element words are first read two cycles later, so they take the
  // registered kind and keep the offer off their paths.
  wire seq_rom_now = sess_take ? sess_rom : rom_sess;
  wire [31:0] seq_sig_elem;

  sm_rom u_sig_prog (
      .index  ({1'b1, prog_idx}),
      .element(seq_sig_elem)
  );

  assign run_bg_sel     = seq_rom_now ? SOLID_ONLY : bg_sel;
  assign run_addr_lo    = rom_sess ? {SM_ADDR_W{1'b0}} : addr_lo;
  assign run_addr_hi    = rom_sess ? {SM_ADDR_W{1'b1}} : addr_hi;
  assign run_prog_elem  = rom_sess ? seq_sig_elem : prog_elem;
  assign run_prog_count = seq_rom_now ? SIG_COUNT : prog_count;
  assign run_two_port   = !seq_rom_now && sess_two_port;

  // ==========================================================================
  // Members, start and compare
  // ==========================================================================
  // The compare waits until the last read of the stream has entered every
  // member's signature, SM_CMP_LAT + 1 cycles after it left the bus register.
  // stream_end is high in that bus cycle. A stream cut by ABORT before its
  // last read never reaches stream_end, so it is never compared.
  reg [R-1:0] seq_rom_members_q;
  reg seq_rom_wait_q;
  reg [WAIT_W-1:0] seq_rom_count_q;

  wire seq_rom_cmp_due = seq_rom_wait_q && (seq_rom_count_q == WAIT_CMP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rom_sess          <= 1'b0;
      compared          <= 1'b0;
      seq_rom_members_q <= {R{1'b0}};
      seq_rom_wait_q    <= 1'b0;
      seq_rom_count_q   <= {WAIT_W{1'b0}};
      rom_sig_init      <= {R{1'b0}};
      rom_sig_cmp       <= {R{1'b0}};
    end else begin
      rom_sig_init <= {R{1'b0}};
      rom_sig_cmp  <= {R{1'b0}};

      if (sess_take) begin
        rom_sess          <= sess_rom;
        compared          <= 1'b0;
        seq_rom_members_q <= sess_rom ? sess_members : {R{1'b0}};
        if (sess_run && sess_rom) begin
          rom_sig_init <= sess_members;
        end
      end

      if (stream_end && rom_sess) begin
        seq_rom_wait_q  <= 1'b1;
        seq_rom_count_q <= {{(WAIT_W - 1) {1'b0}}, 1'b1};
      end else if (seq_rom_cmp_due) begin
        seq_rom_wait_q <= 1'b0;
        compared       <= 1'b1;
        rom_sig_cmp    <= seq_rom_members_q;
      end else if (seq_rom_wait_q) begin
        seq_rom_count_q <= seq_rom_count_q + 1'b1;
      end
    end
  end

  // The register unit updates the verdict in the cycle after the compare,
  // so the session may not end before the cycle after that.
  assign cmp_busy = seq_rom_wait_q || (|rom_sig_cmp);

endmodule
