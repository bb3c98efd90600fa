// ============================================================================
// te_rom_model.sv : ROM collar direct port and signature model
// ============================================================================
`timescale 1ns / 1ps

// The model keeps its own state with blocking assignments inside the clocked
// block, as a cycle model.
/* verilator lint_off BLKSEQ */
module te_rom_model #(
    parameter int ROMS = 3
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [ROMS-1:0]      dir_req,
    input  logic [2:0]           dir_op,
    input  logic [13:0]          dir_addr,
    output wire  [ROMS-1:0]      dir_ready,
    output logic [ROMS-1:0]      dir_rvalid,
    output logic [ROMS*72-1:0]   dir_rdata,
    input  logic [ROMS-1:0]      transparent,
    input  logic [ROMS-1:0]      sig_init,
    input  logic [ROMS-1:0]      sig_cmp,
    output wire  [ROMS-1:0]      sig_done,
    output wire  [ROMS-1:0]      sig_fail,
    input  logic                 any_take,
    input  logic                 run_start,
    input  logic                 grant,
    input  logic                 hold
);

`include "sm_defs.vh"
`include "sm_config.vh"

  localparam int R = ROMS;

  typedef struct {
    int addr;
    int bit_index;
  } rom_fault_t;

  // ==========================================================================
  // Settings from the testbench
  // ==========================================================================
  int          ready_pct;
  int          share_n;
  int          share_w;
  bit          exact_check;     // every allowed read is taken at once
  bit          stopped;         // ABORT accepted, no read may be expected
  int          stray_pct;       // chance per cycle of a stray result of another ROM
  bit          stray_window;    // stray results around the pass's own compare
  int          errors;

  // ==========================================================================
  // Images, streams and signatures
  // ==========================================================================
  logic [71:0] image      [R][];
  rom_fault_t  faults     [R][$];
  logic [31:0] expected   [R];      // signature of the fault-free image
  logic [31:0] sig        [R];
  int          reads      [R];      // reads of the current pass
  int          entered    [R];      // words that have entered S
  int          compares   [R];
  int          fails      [R];
  int          inits      [R];
  logic [31:0] last_sig   [R];

  longint      cycle;
  longint      take_hist  [$];      // every take of the engine, RAM and ROM
  longint      run_base;
  longint      pending_due [R][$];
  int          pending_addr[R][$];
  int          own_rom;           // ROM of the last signature start
  int          own_tail;          // -1 until the own compare, then cycles left
  int          strays     [R];    // stray results driven on each ROM

  function automatic void error(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0t ROM model: %s", $time, msg);
  endfunction

  function automatic logic [71:0] width_mask(input int rom);
    return {72{1'b1}} >> (72 - sm_cfg_rom_width(rom));
  endfunction

  // stream address of read k of a pass: up, then down
  function automatic int stream_addr(input int rom, input int k);
    int words;
    words = sm_cfg_rom_words(rom);
    return (k < words) ? k : (2 * words - 1 - k);
  endfunction

  function automatic logic [71:0] visible(input int rom, input int addr);
    logic [71:0] value;
    value = image[rom][addr];
    for (int k = 0; k < faults[rom].size(); k++)
      if (faults[rom][k].addr == addr) value[faults[rom][k].bit_index] ^= 1'b1;
    return value & width_mask(rom);
  endfunction

  function automatic logic [31:0] image_signature(input int rom);
    logic [31:0] s;
    s = 32'hFFFF_FFFF;
    for (int k = 0; k < 2 * sm_cfg_rom_words(rom); k++)
      s = sm_ref_rom_pkg::crc_word(s, image[rom][stream_addr(rom, k)], sm_cfg_rom_width(rom));
    return s;
  endfunction

  // ==========================================================================
  // Testbench calls
  // ==========================================================================
  function automatic void fill(input int rom);
    int words;
    words      = sm_cfg_rom_words(rom);
    image[rom] = new[words];
    for (int a = 0; a < words; a++) image[rom][a] = {$urandom, $urandom, $urandom} & width_mask(rom);
    expected[rom] = image_signature(rom);
  endfunction

  function automatic void add_fault(input int rom, input int addr, input int bit_index);
    rom_fault_t f;
    f.addr      = addr;
    f.bit_index = bit_index;
    faults[rom].push_back(f);
  endfunction

  function automatic void new_run();
    for (int r = 0; r < R; r++) begin
      compares[r] = 0;
      fails[r]    = 0;
      inits[r]    = 0;
      reads[r]    = 0;
      strays[r]   = 0;
    end
    stopped  = 0;
    own_rom  = -1;
    own_tail = 0;
  endfunction

  // ==========================================================================
  // Share as seen at the port
  // ==========================================================================
  function automatic bit share_allows();
    int in_window;
    in_window = 0;
    foreach (take_hist[k]) if (take_hist[k] > cycle - share_w) in_window++;
    if (take_hist.size() > 0 && take_hist[take_hist.size() - 1] == cycle - 1) return 0;
    if (cycle - run_base < 1) return 0;
    return in_window < share_n;
  endfunction

  // ==========================================================================
  // Port behaviour
  // ==========================================================================
  logic            grant_q;
  logic [ROMS-1:0] ready_draw;
  logic [ROMS-1:0] took_q;
  logic [ROMS-1:0] cmp_done_q;
  logic [ROMS-1:0] cmp_fail_q;
  logic [ROMS-1:0] stray_done_q;
  logic [ROMS-1:0] stray_fail_q;

  // Ready follows transparent mode in the same cycle, as in the collar
  assign dir_ready = transparent & ready_draw & ~took_q;

  // A stray result stands for another ROM's compare, which the engine did
  // not ask for and must ignore.
  assign sig_done  = cmp_done_q | stray_done_q;
  assign sig_fail  = cmp_fail_q | stray_fail_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_draw   <= '0;
      took_q       <= '0;
      dir_rvalid   <= '0;
      dir_rdata    <= '0;
      cmp_done_q   <= '0;
      cmp_fail_q   <= '0;
      stray_done_q <= '0;
      stray_fail_q <= '0;
      grant_q      <= 1'b0;
      for (int r = 0; r < R; r++) begin
        sig[r] = 32'hFFFF_FFFF;
        pending_due[r].delete();
        pending_addr[r].delete();
      end
    end else begin
      int taken;
      taken = -1;
      if (run_start) run_base = cycle;
      for (int r = 0; r < R; r++) if (dir_req[r] && dir_ready[r]) taken = r;
      if ($countones(dir_req) > 1) error("requests to several ROMs");

      // a read that the share and the port allowed is taken at once
      if (exact_check && !stopped) begin
        for (int r = 0; r < R; r++) begin
          if (transparent[r] && grant && grant_q && !hold && dir_ready[r]
              && reads[r] > 0 && reads[r] < 2 * sm_cfg_rom_words(r) && share_allows() && taken != r)
            error($sformatf("ROM %0d: read %0d not taken in an allowed cycle %0d", r, reads[r],
                            cycle));
        end
      end

      if (taken >= 0) begin
        automatic int r    = taken;
        automatic int addr = int'(dir_addr);
        if (!transparent[r]) error($sformatf("read of ROM %0d outside its session", r));
        if (dir_op !== SM_DOP_SREAD) error($sformatf("ROM %0d: op %0d, expected SREAD", r, dir_op));
        if (reads[r] >= 2 * sm_cfg_rom_words(r)) begin
          error($sformatf("ROM %0d: read beyond the stream, word %0d", r, addr));
        end else if (addr != stream_addr(r, reads[r])) begin
          error($sformatf("ROM %0d read %0d: word %0d, expected %0d", r, reads[r], addr,
                          stream_addr(r, reads[r])));
        end
        reads[r]++;
        pending_due[r].push_back(cycle + SM_DIR_LAT);
        pending_addr[r].push_back(addr);
      end

      if (any_take) begin
        take_hist.push_back(cycle);
        while (take_hist.size() > 0 && take_hist[0] <= cycle - 1100) void'(take_hist.pop_front());
      end

      // signature start, compare and read data entering S
      cmp_done_q <= '0;
      cmp_fail_q <= '0;
      dir_rvalid <= '0;
      dir_rdata  <= '0;
      for (int r = 0; r < R; r++) begin
        if (sig_init[r]) begin
          if (pending_due[r].size() > 0) error($sformatf("ROM %0d: signature start with a read out", r));
          inits[r]++;
          own_rom    = r;
          own_tail   = -1;
          reads[r]   = 0;
          entered[r] = 0;
          sig[r]     = 32'hFFFF_FFFF;
        end
        if (sig_cmp[r]) begin
          if (pending_due[r].size() > 0 || dir_rvalid[r])
            error($sformatf("ROM %0d: compare with a read not yet in S", r));
          if (entered[r] != 2 * sm_cfg_rom_words(r))
            error($sformatf("ROM %0d: compare after %0d of %0d reads", r, entered[r],
                            2 * sm_cfg_rom_words(r)));
          compares[r]++;
          last_sig[r] = sig[r];
          if (sig[r] != expected[r]) fails[r]++;
          if (r == own_rom) own_tail = 2;
          cmp_done_q[r] <= 1'b1;
          cmp_fail_q[r] <= (sig[r] != expected[r]);
        end
        if (pending_due[r].size() > 0 && pending_due[r][0] == cycle + 1) begin
          automatic int          addr = pending_addr[r].pop_front();
          automatic logic [71:0] word = (addr < sm_cfg_rom_words(r)) ? visible(r, addr) : '0;
          void'(pending_due[r].pop_front());
          dir_rvalid[r]         <= 1'b1;
          dir_rdata[r*72+:72]   <= word;
        end
        if (pending_due[r].size() > 0 && pending_due[r][0] == cycle) begin
          error($sformatf("ROM %0d: stale read", r));
        end
      end

      // data enters S at the end of its valid cycle
      for (int r = 0; r < R; r++) begin
        if (dir_rvalid[r]) begin
          sig[r] = sm_ref_rom_pkg::crc_word(sig[r], dir_rdata[r*72+:72], sm_cfg_rom_width(r));
          entered[r]++;
        end
      end

      // stray results of the other ROMs
      stray_done_q <= '0;
      stray_fail_q <= '0;
      if (own_rom >= 0) begin
        bit near;
        near = stray_window
            && ((own_tail < 0 && entered[own_rom] == 2 * sm_cfg_rom_words(own_rom)) || own_tail > 0);
        if (own_tail > 0) own_tail--;
        for (int r = 0; r < R; r++) begin
          if (r == own_rom) continue;
          if (near) begin
            stray_done_q[r] <= 1'b1;
            stray_fail_q[r] <= 1'b1;
            strays[r]++;
          end else if ($urandom_range(0, 99) < stray_pct) begin
            automatic int kind = $urandom_range(0, 3);
            stray_done_q[r] <= (kind != 2);
            stray_fail_q[r] <= (kind != 3);
            strays[r]++;
          end
        end
      end

      // not ready in the macro cycle of a take
      for (int r = 0; r < R; r++) begin
        took_q[r]     <= (taken == r);
        ready_draw[r] <= ($urandom_range(0, 99) < ready_pct);
      end
      grant_q <= grant;
      cycle++;
    end
  end

  initial begin
    ready_pct     = 100;
    share_n       = 8;
    share_w       = 64;
    exact_check   = 0;
    stopped       = 0;
    stray_pct     = 0;
    stray_window  = 0;
    errors        = 0;
    cycle         = 0;
    run_base      = 0;
    for (int r = 0; r < R; r++) begin
      fill(r);
      sig[r]     = 32'hFFFF_FFFF;
      entered[r] = 0;
    end
    new_run();
  end

endmodule
