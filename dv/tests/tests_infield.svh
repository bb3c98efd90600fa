// ============================================================================
// tests_infield.svh : transparent in-field engine under mission traffic
// ============================================================================

typedef sm_ref_te_pkg::sm_ref_te_model te_model_t;
typedef sm_ref_te_pkg::sm_ref_te_cfg   te_cfg_t;
typedef sm_ref_te_pkg::te_op_t         te_op_t;

// ============================================================================
// Engine operations at the macro pins
// ============================================================================
// An engine operation is a macro access that no functional request of the
// same port caused. The ports never take a functional request in a cycle
// the engine owns, so the rule needs no knowledge of the engine's timing.
typedef struct {
  longint      t;
  bit          port;
  bit          we;
  int          addr;
  march_word_t data;
  march_word_t mask;
} te_pin_op_t;

typedef struct {
  longint             t;
  bit                 port;
  bit                 we;
  bit [SM_DATA_W-1:0] data;
  bit [SM_BE_W-1:0]   be;
  bit                 pin_en;     // macro port enabled in the same cycle
  bit                 pin_we;
  bit                 pin_wr;     // and some bit written
} te_func_acc_t;

// Phases of a functional access to the word in flight
localparam int TE_PH_ARM      = 0;   // cycle of ARM
localparam int TE_PH_LAT1     = 1;   // first cycle after ARM
localparam int TE_PH_LAT2     = 2;   // second cycle after ARM, latency 2
localparam int TE_PH_PRE_CPL  = 3;   // later, before CPL
localparam int TE_PH_CPL      = 4;
localparam int TE_PH_PRE_CHK  = 5;
localparam int TE_PH_CHECK    = 6;
localparam int TE_PH_PRE_RST  = 7;
localparam int TE_PH_BEFORE   = 8;   // cycle before RESTORE
localparam int TE_PH_RESTORE  = 9;
localparam int TE_PHASES      = 10;

bit            te_mon_en;
te_pin_op_t    te_seen[S][$];
sm_ref_te_pkg::sm_te_window te_win;
int            te_back_to_back;
longint        te_last_op[S][2];
int            te_wait_now[S][2];
int            te_wait_max[S][2];
int            te_wait_long;
longint        te_quiet_until;          // waits around a reset are not counted

// word in flight, from the engine's operations
int            te_step[S];
int            te_word_addr[S];
bit            te_word_port[S];
longint        te_word_t[S][4];
te_func_acc_t  te_word_acc[S][$];
bit            te_follow[S];
int            te_cover[2][TE_PHASES][2][2][2];   // latency, phase, write, port, engine's port
int            te_gaps[2][TE_PHASES];             // words whose phase window was open
int            te_words_seen[S];

// core reset with a word in flight
bit            te_rst_low;
longint        te_fall_cycle;           // first edge that saw rst_n low
bit            te_reset_seen[S];
int            te_step_at_reset[S];
int            te_post_restores[S];

// records drained and START of the current run
int            te_recs_seen;
longint        te_start_t;

// word in flight against the record model, and the macro port of each
// functional access to it
bit            te_flight_check;
int            te_flight_words;
int            te_flight_merged;
int            te_flight_refused;
int            te_flight_errors;
int            te_cover_partial[2][TE_PHASES][2][2];   // latency, phase, port, engine's port

// words of ECC slots written whole since the snapshot
bit            te_ecc_written[S][int];

`include "tests_infield_pipe.svh"

function automatic string te_phase_name(int phase);
  case (phase)
    TE_PH_ARM:     return "ARM cycle";
    TE_PH_LAT1:    return "ARM + 1";
    TE_PH_LAT2:    return "ARM + 2";
    TE_PH_PRE_CPL: return "before CPL";
    TE_PH_CPL:     return "CPL cycle";
    TE_PH_PRE_CHK: return "before CHECK";
    TE_PH_CHECK:   return "CHECK cycle";
    TE_PH_PRE_RST: return "before RESTORE";
    TE_PH_BEFORE:  return "cycle before RESTORE";
    default:       return "RESTORE cycle";
  endcase
endfunction

task automatic te_mon_clear();
  te_win          = new(8, 64);
  te_back_to_back = 0;
  te_grants       = 0;
  te_wait_long    = 0;
  te_quiet_until  = 0;
  te_rst_low      = 1'b0;
  for (int s = 0; s < S; s++) begin
    te_seen[s].delete();
    te_word_acc[s].delete();
    te_step[s]          = 0;
    te_words_seen[s]    = 0;
    te_reset_seen[s]    = 1'b0;
    te_restore_due[s]   = 1'b0;
    te_post_restores[s] = 0;
    tp_next_acc[s].delete();
    tp_last_restore[s]  = -100;
    for (int p = 0; p < 2; p++) begin
      te_last_op[s][p]  = -10;
      te_wait_now[s][p] = 0;
      te_wait_max[s][p] = 0;
    end
  end
endtask

task automatic te_flight_clear();
  te_flight_words   = 0;
  te_flight_merged  = 0;
  te_flight_refused = 0;
endtask

task automatic te_cover_clear();
  foreach (te_cover[l, a, b, c, d]) te_cover[l][a][b][c][d] = 0;
  foreach (te_cover_partial[l, a, b, c]) te_cover_partial[l][a][b][c] = 0;
  foreach (te_gaps[l, a]) te_gaps[l][a] = 0;
  te_flight_clear();
  te_flight_errors = 0;
endtask

// Classify the functional accesses to a finished word
function automatic void te_classify(int s);
  longint a;
  longint c;
  longint k;
  longint r;
  int     lat;
  a   = te_word_t[s][0];
  c   = te_word_t[s][1];
  k   = te_word_t[s][2];
  r   = te_word_t[s][3];
  lat = slot_rd_lat(s);
  if (c > a + lat + 1) te_gaps[lat-1][TE_PH_PRE_CPL]++;
  if (k > c + 1) te_gaps[lat-1][TE_PH_PRE_CHK]++;
  if (r > k + 2) te_gaps[lat-1][TE_PH_PRE_RST]++;
  for (int i = 0; i < te_word_acc[s].size(); i++) begin
    te_func_acc_t x;
    bit           same;
    bit           hit[TE_PHASES];
    x    = te_word_acc[s][i];
    same = (x.port == te_word_port[s]);
    foreach (hit[p]) hit[p] = 1'b0;
    hit[TE_PH_ARM]     = x.t == a;
    hit[TE_PH_LAT1]    = x.t == a + 1;
    hit[TE_PH_LAT2]    = x.t == a + 2 && lat == 2;
    hit[TE_PH_PRE_CPL] = x.t > a + lat && x.t < c;
    hit[TE_PH_CPL]     = x.t == c;
    hit[TE_PH_PRE_CHK] = x.t > c && x.t < k;
    hit[TE_PH_CHECK]   = x.t == k;
    hit[TE_PH_PRE_RST] = x.t > k && x.t < r - 1;
    hit[TE_PH_BEFORE]  = x.t == r - 1;
    hit[TE_PH_RESTORE] = x.t == r;
    foreach (hit[p]) if (hit[p]) te_cover[lat-1][p][x.we][x.port][same]++;
    if (same && (hit[TE_PH_ARM] || hit[TE_PH_CPL] || hit[TE_PH_CHECK] || hit[TE_PH_RESTORE]))
      tb_error($sformatf("mem%0d functional %s on the engine's port in the cycle of an engine operation",
                         s, x.we ? "write" : "read"));
    if (x.we && slot_ecc(s) && ecc_write_kind(s, x.be) == ECC_WRITE_PARTIAL)
      foreach (hit[p]) if (hit[p]) te_cover_partial[lat-1][p][x.port][same]++;
    if (te_flight_check) te_flight_pins(s, x, a, lat);
  end
  te_word_acc[s].delete();
endfunction

function automatic void te_flight_error(string msg);
  te_flight_errors++;
  if (te_flight_errors <= 8) tb_error(msg);
endfunction

// The macro port of a functional access to the word in flight. Reads, and
// writes up to the cycle before v is at the macro's read data, reach the
// array. A write the record takes after that, or one it refuses, writes
// nothing there.
function automatic void te_flight_pins(int s, te_func_acc_t x, longint a, int lat);
  bit    stored;
  string what;
  what = $sformatf("mem%0d functional %s of word %0d on port %s, %0d cycles after ARM", s,
                   x.we ? "write" : "read", te_word_addr[s], x.port ? "B" : "A", x.t - a);
  if (!x.we) begin
    if (!x.pin_en || x.pin_we) te_flight_error({what, ": not issued to the macro as a read"});
    return;
  end
  stored = slot_ecc(s) ? ecc_write_kind(s, x.be) == ECC_WRITE_WHOLE : be_to_mask(s, x.be) != '0;
  if (!stored) begin
    if (x.pin_wr) te_flight_error({what, ": refused write reached the macro"});
  end else if (x.t < a + lat) begin
    if (!x.pin_wr) te_flight_error({what, ": write of the read window did not reach the array"});
  end else if (x.pin_en)
    te_flight_error({what, ": merged write enabled the macro port"});
endfunction

// RESTORE data against the record model: v, the complement of what CPL
// wrote, with the word's functional writes laid over
function automatic void te_flight_restore(int s, te_pin_op_t o);
  sm_ref_te_pkg::sm_te_record rec;
  te_pin_op_t  cpl;
  march_word_t full;
  march_word_t seen;
  int          size;
  size = te_seen[s].size();
  if (size < 4 || te_seen[s][size-3].addr != o.addr) return;
  cpl  = te_seen[s][size-3];
  full = mission_steer(s, slot_data_mask(s));
  rec  = new(s, ~mission_unsteer(s, cpl.data));
  for (int i = 0; i < te_word_acc[s].size(); i++) begin
    te_func_acc_t x;
    x = te_word_acc[s][i];
    if (!x.we || x.t > o.t) continue;
    if (!slot_ecc(s)) rec.write(march_word_t'(x.data), be_to_mask(s, x.be));
    else if (ecc_write_kind(s, x.be) == ECC_WRITE_WHOLE)
      rec.write(mission_codeword(s, x.data), slot_data_mask(s));
    else if (ecc_write_kind(s, x.be) == ECC_WRITE_PARTIAL) rec.refuse();
  end
  seen = mission_unsteer(s, o.data) & slot_data_mask(s);
  te_flight_words++;
  te_flight_merged  += rec.merged;
  te_flight_refused += rec.refused;
  if ((cpl.mask & slot_phys_mask(s)) != full || (o.mask & slot_phys_mask(s)) != full)
    te_flight_error($sformatf("mem%0d word %0d: CPL mask %h, RESTORE mask %h, the whole word is %h",
                              s, o.addr, cpl.mask & slot_phys_mask(s), o.mask & slot_phys_mask(s),
                              full));
  else if (seen != rec.saved)
    te_flight_error($sformatf("mem%0d word %0d restored as %h, record model %h (%0d writes merged, %0d refused)",
                              s, o.addr, seen, rec.saved, rec.merged, rec.refused));
endfunction

function automatic void te_engine_op(int s, bit port, bit we, int addr, march_word_t data,
                                     march_word_t mask);
  te_pin_op_t o;
  o.t    = longint'(cycle);
  o.port = port;
  o.we   = we;
  o.addr = addr;
  o.data = data;
  o.mask = mask;
  te_seen[s].push_back(o);

  // after a core reset only the collar's own restore of a word whose
  // record was kept may appear, on port A with every data bit enabled (the
  // tests that reset the core use no column repair)
  if (te_reset_seen[s]) begin
    if (we && addr == te_word_addr[s]) begin
      te_post_restores[s]++;
      if (port != 1'b0 || (mask & slot_phys_mask(s)) != be_to_mask(s, 9'h1FF))
        tb_error($sformatf("mem%0d restore after a core reset on port %s with mask %h", s,
                           port ? "B" : "A", mask & slot_phys_mask(s)));
    end else tb_error($sformatf("mem%0d %s of %0d at port %s after a core reset (word %0d at step %0d)",
                            s, we ? "write" : "read", addr, port ? "B" : "A", te_word_addr[s],
                            te_step[s]));
    te_step[s]       = 0;
    te_reset_seen[s] = 1'b0;
    return;
  end

  if (te_last_op[s][port] == o.t - 1) begin
    te_back_to_back++;
    if (te_back_to_back <= 4)
      tb_error($sformatf("mem%0d engine took port %s in two consecutive cycles", s,
                         port ? "B" : "A"));
  end
  te_last_op[s][port] = o.t;

  // word in flight: ARM read, CPL write, CHECK read, RESTORE write
  if (te_step[s] == 0) begin
    if (we) tb_error($sformatf("mem%0d engine word starts with a write at %0d", s, addr));
    if (te_words_seen[s] > 0 && addr == te_word_addr[s] + 1) tp_classify_next(s, addr, o.t, port);
    tp_armed_now[s] = 1'b1;
    te_word_addr[s] = addr;
    te_word_port[s] = port;
    te_word_acc[s].delete();
    // the next word too, so that accesses also land in its ARM cycle
    if (te_follow[s]) begin
      owner[s].addr_lo = addr;
      owner[s].addr_hi = (addr + 1 < slot_words(s)) ? addr + 1 : addr;
    end
  end else if (addr != te_word_addr[s] || we != te_step[s][0] || port != te_word_port[s]) begin
    tb_error($sformatf("mem%0d engine operation %0d of word %0d seen as %s of %0d on port %s", s,
                       te_step[s], te_word_addr[s], we ? "write" : "read", addr,
                       port ? "B" : "A"));
  end
  te_word_t[s][te_step[s]] = o.t;
  if (te_step[s] == 3) begin
    tp_last_restore[s] = o.t;
    if (te_flight_check) te_flight_restore(s, o);
    te_classify(s);
    te_words_seen[s]++;
    te_step[s] = 0;
  end else te_step[s]++;
endfunction

function automatic te_func_acc_t te_access(int s, bit port);
  te_func_acc_t x;
  x.t  = longint'(cycle);
  x.port = port;
  if (port) begin
    x.we     = func_b_we[s] === 1'b1;
    x.data   = func_b_wdata[s*SM_DATA_W+:SM_DATA_W];
    x.be     = func_b_be[s*SM_BE_W+:SM_BE_W];
    x.pin_en = mem_b_en[s] === 1'b1;
    x.pin_we = mem_b_we[s] === 1'b1;
    x.pin_wr = x.pin_en && x.pin_we && (mem_b_wmask[s*SM_PHYS_W+:SM_PHYS_W] & slot_phys_mask(s)) != '0;
  end else begin
    x.we     = func_we[s] === 1'b1;
    x.data   = func_wdata[s*SM_DATA_W+:SM_DATA_W];
    x.be     = func_be[s*SM_BE_W+:SM_BE_W];
    x.pin_en = mem_en[s] === 1'b1;
    x.pin_we = mem_we[s] === 1'b1;
    x.pin_wr = x.pin_en && x.pin_we && (mem_wmask[s*SM_PHYS_W+:SM_PHYS_W] & slot_phys_mask(s)) != '0;
  end
  return x;
endfunction

function automatic void te_note_access(int s, bit take[2]);
  if (take[0] && int'(func_addr[s*SM_ADDR_W+:SM_ADDR_W]) == te_word_addr[s])
    te_word_acc[s].push_back(te_access(s, 1'b0));
  if (take[1] && int'(func_b_addr[s*SM_ADDR_W+:SM_ADDR_W]) == te_word_addr[s])
    te_word_acc[s].push_back(te_access(s, 1'b1));
endfunction

// Whole-word writes of ECC slots, which the contents check lays over the
// snapshot as codewords
always @(posedge clk) begin
  for (int s = 0; s < S; s++) begin
    if (!slot_ecc(s)) continue;
    if (func_req[s] === 1'b1 && func_ready[s] === 1'b1 && func_we[s] === 1'b1 &&
        ecc_write_kind(s, func_be[s*SM_BE_W+:SM_BE_W]) == ECC_WRITE_WHOLE)
      te_ecc_written[s][int'(func_addr[s*SM_ADDR_W+:SM_ADDR_W])] = 1'b1;
    if (func_b_req[s] === 1'b1 && func_b_ready[s] === 1'b1 && func_b_we[s] === 1'b1 &&
        ecc_write_kind(s, func_b_be[s*SM_BE_W+:SM_BE_W]) == ECC_WRITE_WHOLE)
      te_ecc_written[s][int'(func_b_addr[s*SM_ADDR_W+:SM_ADDR_W])] = 1'b1;
  end
end

always @(posedge clk) begin
  if (te_mon_en && por_n === 1'b1) begin
    int ops;
    ops = 0;
    tp_sample();
    for (int s = 0; s < S; s++) begin
      bit take[2];
      bit req[2];
      bit en[2];
      bit first_b;

      // Once the core reset is over, a word whose read value had returned
      // before the macro block has its restore pending, and a word armed
      // later is dropped. The block starts after the third edge from the
      // fall of rst_n, that is two edges after the first edge that sees it.
      if (te_rst_low && rst_n === 1'b1) begin
        te_step_at_reset[s] = te_step[s];
        if (te_step[s] == 0 || (te_step[s] == 1 &&
                                te_word_t[s][0] + slot_rd_lat(s) > te_fall_cycle + 2))
          te_step[s] = 0;
        else begin
          te_reset_seen[s]  = 1'b1;
          te_restore_due[s] = 1'b1;
        end
        te_word_acc[s].delete();
      end
      if (te_reset_seen[s] && (func_ready[s] === 1'b1 || func_b_ready[s] === 1'b1))
        tb_error($sformatf("mem%0d port ready after a core reset before the pending restore of word %0d",
                           s, te_word_addr[s]));
      take[0] = func_req[s] === 1'b1 && func_ready[s] === 1'b1;
      take[1] = func_b_req[s] === 1'b1 && func_b_ready[s] === 1'b1;
      req[0]  = func_req[s] === 1'b1;
      req[1]  = func_b_req[s] === 1'b1;
      en[0]   = mem_en[s] === 1'b1;
      en[1]   = mem_b_en[s] === 1'b1;

      // functional accesses to the word in flight, or to a word armed in
      // this very cycle, and to the word after it
      if (te_step[s] != 0) te_note_access(s, take);
      tp_note_next(s, take);
      tp_armed_now[s] = 1'b0;

      // engine operations, the one of the current word first when a
      // restore and the next word's ARM meet on the two ports
      first_b = en[0] && !take[0] && en[1] && !take[1] && te_step[s] != 0 &&
                int'(mem_b_addr[s*SM_ADDR_W+:SM_ADDR_W]) == te_word_addr[s];
      for (int n = 0; n < 2; n++) begin
        bit p;
        p = first_b ? 1'(1 - n) : 1'(n);
        if (!en[p] || take[p]) continue;
        if (p == 1'b0)
          te_engine_op(s, 1'b0, mem_we[s] === 1'b1, int'(mem_addr[s*SM_ADDR_W+:SM_ADDR_W]),
                       mem_wdata[s*SM_PHYS_W+:SM_PHYS_W], mem_wmask[s*SM_PHYS_W+:SM_PHYS_W]);
        else
          te_engine_op(s, 1'b1, mem_b_we[s] === 1'b1, int'(mem_b_addr[s*SM_ADDR_W+:SM_ADDR_W]),
                       mem_b_wdata[s*SM_PHYS_W+:SM_PHYS_W], mem_b_wmask[s*SM_PHYS_W+:SM_PHYS_W]);
        ops++;
      end

      if (tp_armed_now[s] && te_step[s] == 1) te_note_access(s, take);

      // functional wait per request, outside resets and test mode
      for (int p = 0; p < 2; p++) begin
        if (req[p] && !take[p]) te_wait_now[s][p]++;
        else te_wait_now[s][p] = 0;
        if (longint'(cycle) > te_quiet_until && !(quiesce_req[s] === 1'b1 && quiesce_mode[s] === 1'b0)) begin
          if (te_wait_now[s][p] > te_wait_max[s][p]) te_wait_max[s][p] = te_wait_now[s][p];
          if (te_wait_now[s][p] == 2) begin
            te_wait_long++;
            if (te_wait_long <= 4)
              tb_error($sformatf("mem%0d port %s functional request waited a second cycle", s,
                                 p ? "B" : "A"));
          end
        end
      end
    end
    if (!te_rst_low && rst_n !== 1'b1) te_fall_cycle = longint'(cycle);
    te_rst_low = (rst_n !== 1'b1);
    if (te_win.add(longint'(cycle), ops) > te_win.limit && te_win.violations <= 4)
      tb_error($sformatf("%0d engine operations in the last %0d cycles, share is %0d",
                         te_win.times.size(), te_win.width, te_win.limit));
  end
end

// ============================================================================
// Register steps
// ============================================================================
task automatic te_program(bit [15:0] slots, int port, int share_n, int share_w, bit log_en);
  reg_write(SM_REG_TE_SHARE, sm_ref_te_pkg::te_share_word(share_n, share_w));
  reg_write(SM_REG_TE_SLOTS, 32'(slots));
  reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b0, port));
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MARCHC, log_en));
  reg_write(SM_REG_INT_STATUS, 32'hFF);
  for (int s = 0; s < S; s++) if (slots[s]) owner[s].expect_mode = 1'b1;
endtask

task automatic te_start(int port, bit expect_err, string what);
  reg_write_expect(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b1, 1'b0, port), expect_err,
                   what);
endtask

// Wait for TE_STATUS.DONE, polling every few cycles
task automatic te_wait_done(longint max_cycles, output bit ok, output bit [31:0] status);
  longint t0;
  t0 = longint'(cycle);
  ok = 1'b0;
  do begin
    wait_clk(16);
    reg_read(SM_REG_TE_STATUS, status);
    if (status[sm_ref_te_pkg::TE_ST_DONE] && !status[sm_ref_te_pkg::TE_ST_BUSY]) ok = 1'b1;
  end while (!ok && longint'(cycle) - t0 < max_cycles);
  if (!ok) tb_error($sformatf("in-field run not done after %0d cycles, TE_STATUS %08h",
                              max_cycles, status));
endtask

// Cycles an in-field run may take at a share of N in W
function automatic longint te_run_limit(bit [15:0] slots, int share_n, int share_w);
  longint ops;
  ops = 0;
  for (int s = 0; s < S; s++) if (slots[s]) ops += 4 * slot_words(s);
  return 4 * (ops * share_w / share_n) + 4000;
endfunction

// Same random contents in the macro models and the model. An ECC slot gets
// codewords of random data unless raw is set.
task automatic te_load(te_model_t m, bit [15:0] slots, int unsigned seed, bit raw = 1'b0);
  for (int s = 0; s < S; s++) begin
    if (!slots[s]) continue;
    mem[s].clear_faults();
    for (int a = 0; a < slot_words(s); a++) begin
      march_word_t w;
      w = march_content(seed, s, a);
      if (slot_ecc(s) && !raw)
        w = (w & ~slot_data_mask(s)) | march_word_t'(ecc_encode(slot_width(s), ecc_word_t'(w)));
      mem[s].poke(a, w);
      m.mem[s].load(a, w);
    end
  end
endtask

// Contents of a memory before a run, with the owner's writes laid over later
march_word_t te_snapshot[S][$];

// The owner of an ECC slot knows the decoded data of each word that holds
// a codeword, and nothing of a word that does not.
task automatic te_take_snapshot(bit [15:0] slots);
  for (int s = 0; s < S; s++) begin
    te_snapshot[s].delete();
    te_ecc_written[s].delete();
    if (!slots[s]) continue;
    owner[s].forget();
    for (int a = 0; a < slot_words(s); a++) begin
      te_snapshot[s].push_back(mem[s].peek(a));
      if (slot_ecc(s)) begin
        ecc_word_t   raw;
        ecc_result_t r;
        raw = ecc_word_t'(mission_unsteer(s, te_snapshot[s][a]));
        r   = ecc_decode(slot_width(s), raw);
        owner[s].shadow[a] = data_word_t'(r.data);
        owner[s].known[a]  = (r.corrected || r.uncorrectable) ? '0 : slot_func_mask(s);
      end else begin
        owner[s].shadow[a] = te_snapshot[s][a][SM_DATA_W-1:0] & slot_data_mask(s);
        owner[s].known[a]  = slot_data_mask(s);
      end
    end
  end
endtask

// Every word holds its mission value: the snapshot with the owner's writes
task automatic te_check_contents(bit [15:0] slots, string what);
  for (int s = 0; s < S; s++) begin
    int bad;
    if (!slots[s]) continue;
    bad = 0;
    for (int a = 0; a < slot_words(s); a++) begin
      bit [SM_DATA_W-1:0] expected;
      bit [SM_DATA_W-1:0] known;
      bit [SM_DATA_W-1:0] stored;
      expected = te_snapshot[s][a][SM_DATA_W-1:0];
      if (slot_ecc(s)) begin
        if (te_ecc_written[s].exists(a))
          expected = SM_DATA_W'(mission_codeword(s, owner[s].shadow[a]));
        else expected = SM_DATA_W'(mission_unsteer(s, te_snapshot[s][a]));
        stored = SM_DATA_W'(mission_unsteer(s, mem[s].peek(a)));
      end else begin
        if (owner[s].shadow.exists(a)) begin
          known    = owner[s].known[a];
          expected = (expected & ~known) | (owner[s].shadow[a] & known);
        end
        stored = mem[s].peek(a)[SM_DATA_W-1:0];
      end
      if (((stored ^ expected) & slot_data_mask(s)) != '0) begin
        bad++;
        if (bad <= 4)
          tb_error($sformatf("%s: mem%0d word %0d holds %h, mission value %h", what, s, a,
                             stored & slot_data_mask(s), expected & slot_data_mask(s)));
      end
    end
    if (bad > 4) tb_error($sformatf("%s: mem%0d has %0d words off their mission value", what, s, bad));
  end
endtask

// Engine operations against the model, where no mission traffic ran
task automatic te_check_ops(te_model_t m, bit [15:0] slots);
  int next[S];
  foreach (next[s]) next[s] = 0;
  foreach (m.ops[i]) begin
    te_op_t     e;
    te_pin_op_t o;
    bit         ok;
    int         s;
    e = m.ops[i];
    s = e.slot;
    if (next[s] < 0) continue;
    if (next[s] >= te_seen[s].size()) begin
      tb_error($sformatf("mem%0d: %0d engine operations, model expects more (next %s)", s,
                         te_seen[s].size(), m.op_str(i)));
      next[s] = -1;
      continue;
    end
    o  = te_seen[s][next[s]];
    ok = o.we == e.we && o.addr == e.addr && o.port == e.port;
    if (ok && o.we)
      ok = ((o.data ^ e.data) & e.mask) == '0 && (o.mask & slot_phys_mask(s)) == e.mask;
    if (!ok) begin
      tb_error($sformatf("mem%0d engine operation %0d: seen %s a%0d port %s data %h mask %h, model %s",
                         s, next[s], o.we ? "write" : "read", o.addr, o.port ? "B" : "A",
                         o.data & slot_phys_mask(s), o.mask & slot_phys_mask(s), m.op_str(i)));
      next[s] = -1;
      continue;
    end
    next[s]++;
  end
  for (int s = 0; s < S; s++)
    if (next[s] >= 0 && te_seen[s].size() != next[s])
      tb_error($sformatf("mem%0d: %0d engine operations, model has %0d", s, te_seen[s].size(),
                         next[s]));

  // one memory at a time, in increasing order
  for (int n = 1; n < m.order.size(); n++) begin
    int first;
    int second;
    first  = m.order[n-1];
    second = m.order[n];
    if (te_seen[first].size() > 0 && te_seen[second].size() > 0 &&
        te_seen[second][0].t <= te_seen[first][te_seen[first].size()-1].t)
      tb_error($sformatf("mem%0d tested before mem%0d had finished", second, first));
  end
endtask

// Fail records of the in-field run, drained while it runs

task automatic te_drain(te_model_t m);
  bit [31:0] w0;
  bit [31:0] w1;
  forever begin
    reg_read(SM_REG_FIFO_DATA0, w0);
    if (!w0[31]) break;
    reg_read(SM_REG_FIFO_DATA1, w1);
    if (te_recs_seen >= m.recs.size()) begin
      tb_error($sformatf("in-field fail record %0d not expected: %s", te_recs_seen,
                         sm_ref_pkg::rec_fields(w0, w1)));
    end else if (w0 != sm_ref_pkg::rec_word0(m.recs[te_recs_seen]) ||
                 w1[13:0] != sm_ref_pkg::rec_word1(m.recs[te_recs_seen])[13:0]) begin
      tb_error($sformatf("in-field fail record %0d: seen %s (%08h %08h), expected %s",
                         te_recs_seen, sm_ref_pkg::rec_fields(w0, w1), w0, w1,
                         sm_ref_pkg::rec_str(m.recs[te_recs_seen])));
    end
    te_recs_seen++;
  end
endtask

// One in-field run to its end; the model has run already
task automatic te_run(te_model_t m, bit [15:0] slots, int port, int share_n, int share_w,
                      bit drain, output bit [31:0] status);
  longint t0;
  longint limit;
  bit     ok;
  int unsigned errors_before;
  te_recs_seen = 0;
  te_win       = new(share_n, share_w);
  errors_before = errors;
  te_start(port, 1'b0, "in-field START");
  t0         = longint'(cycle);
  te_start_t = t0;
  limit      = te_run_limit(slots, share_n, share_w);
  ok    = 1'b0;

  // a refused start has been reported, nothing to wait for
  if (errors != errors_before) begin
    status = '0;
    return;
  end
  do begin
    wait_clk(16);
    if (drain) te_drain(m);
    reg_read(SM_REG_TE_STATUS, status);
    if (status[sm_ref_te_pkg::TE_ST_DONE] && !status[sm_ref_te_pkg::TE_ST_BUSY]) ok = 1'b1;
  end while (!ok && longint'(cycle) - t0 < limit);
  if (!ok) begin
    bit [31:0] after;
    tb_error($sformatf("in-field run not done after %0d cycles, TE_STATUS %08h", limit, status));

    // end it, so that the next run of the test starts clean
    reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, port));
    for (int n = 0; n < 200; n++) begin
      wait_clk(16);
      reg_read(SM_REG_TE_STATUS, after);
      if (!after[sm_ref_te_pkg::TE_ST_BUSY]) break;
    end
    if (after[sm_ref_te_pkg::TE_ST_BUSY])
      tb_error($sformatf("in-field run still busy after ABORT, TE_STATUS %08h", after));
  end
  if (drain) begin
    wait_clk(64);
    te_drain(m);
    if (te_recs_seen != m.recs.size())
      tb_error($sformatf("%0d in-field fail records, model has %0d", te_recs_seen, m.recs.size()));
  end
  tb_note($sformatf("in-field run over %04h port %0d in %0d cycles: %0d engine operations, largest count in a window %0d of %0d",
                    slots, port, longint'(cycle) - t0, te_win.total, te_win.worst, share_n));
endtask

// TE_STATUS, TE_FAIL, TE_FAIL_ADDR and the alarm after a finished run
task automatic te_check_end(te_model_t m, bit [31:0] status, bit [15:0] qtimed = '0);
  bit [31:0] data;
  bit [31:0] expected;
  expected = m.status_word(1'b0);
  if ((status & 32'h0F1F) != expected)
    tb_error($sformatf("TE_STATUS %08h, expected %08h", status, expected));
  reg_read(SM_REG_TE_FAIL, data);
  tb_check_eq(data, m.te_fail, "TE_FAIL");
  reg_read(SM_REG_TE_FAIL_ADDR, data);
  tb_check_eq(data, m.fail_addr, "TE_FAIL_ADDR");
  reg_read(SM_REG_TE_QTIMED, data);
  tb_check_eq(data, qtimed, "TE_QTIMED");
  reg_read(SM_REG_INT_STATUS, data);
  tb_check(data[SM_INT_TE_DONE], "INT_STATUS.TE_DONE not set after the in-field run");
  tb_check(data[SM_INT_TE_FAIL] == (m.te_fail != 0),
           $sformatf("INT_STATUS.TE_FAIL %0d, model fails %04h", data[SM_INT_TE_FAIL], m.te_fail));
  tb_check(infield_alarm === (m.te_fail != 0),
           $sformatf("infield_alarm %b, model fails %04h", infield_alarm, m.te_fail));
  reg_read(SM_REG_STATUS, data);
  tb_check(!data[SM_ST_BUSY] && !data[SM_ST_TOKENS] && !data[SM_ST_SESSION],
           $sformatf("STATUS %08h after the in-field run", data));
  tb_check(quiesce_req === '0, $sformatf("quiesce requests left high: %04h", quiesce_req));
  if (te_back_to_back != 0)
    tb_error($sformatf("engine took a port in consecutive cycles %0d times", te_back_to_back));

  // issue rules, with every ARM exact where nothing may hold one back: one
  // grant a session, so no hold, and no record to wait for
  te_check_issue(te_win.limit, te_win.width, te_grants == m.order.size() && m.recs.size() == 0,
                 "issue rules");
endtask

// Every word of a finished run had its RESTORE checked against the record
// model, and some of them took functional writes
task automatic te_check_flight(bit [15:0] slots, string what);
  int words;
  words = 0;
  for (int s = 0; s < S; s++) if (slots[s]) words += slot_words(s);
  tb_check(te_flight_words == words && te_flight_merged > 0,
           $sformatf("%s: %0d restores checked against the record model of %0d words, %0d writes merged",
                     what, te_flight_words, words, te_flight_merged));
endtask

// Owners of the tested memories back to their defaults
task automatic te_owners_default(bit [15:0] slots);
  for (int s = 0; s < S; s++) begin
    owner[s].traffic_en  = 1'b0;
    owner[s].expect_mode = 1'b0;
    owner[s].never_ack   = 1'b0;
    owner[s].rate_pct    = 40;
    owner[s].write_pct   = 50;
    owner[s].partial_pct = 0;
    owner[s].no_lane_pct = 0;
    owner[s].addr_lo     = 0;
    owner[s].addr_hi     = (slot_words(s) < 64 ? slot_words(s) : 64) - 1;
    te_follow[s]         = 1'b0;
  end
endtask

// ============================================================================
// Tests
// ============================================================================

// Quiet memories: every engine operation and result against the model
task automatic te_basic();
  bit [15:0] slots = 16'h5200;   // slots 9, 12, 14
  for (int port = 0; port < 3; port++) begin
    te_model_t m;
    te_cfg_t   c;
    bit [31:0] status;
    m = new();
    c = new();
    c.slots  = slots;
    c.port   = port;
    c.log_en = 1'b1;
    te_load(m, slots, $urandom);
    m.run(c);
    te_mon_clear();
    te_take_snapshot(slots);
    te_program(slots, port, 8, 64, 1'b1);
    te_mon_en = 1'b1;
    te_run(m, slots, port, 8, 64, 1'b1, status);
    wait_clk(8);
    te_mon_en = 1'b0;
    te_check_ops(m, slots);
    te_check_end(m, status);
    te_check_contents(slots, $sformatf("port %0d", port));
    if (te_win.worst > 8) tb_error($sformatf("share 8 in 64 exceeded: %0d", te_win.worst));
  end
  te_owners_default(slots);
endtask

// Use case 4: a 1-in-8 share under random mission traffic on both ports
task automatic te_share_traffic();
  bit [15:0] slots = 16'h1A20;   // slots 5, 9, 11, 12: single and two port, latency 1 and 2
  for (int port = 0; port < 3; port++) begin
    te_model_t m;
    te_cfg_t   c;
    bit [31:0] status;
    m = new();
    c = new();
    c.slots = slots;
    c.port  = port;
    te_load(m, slots, $urandom);
    m.run(c);
    te_owners_default('1);
    for (int s = 0; s < S; s++) begin
      owner[s].rate_pct  = 30 + $urandom_range(50);
      owner[s].write_pct = 50;
      owner[s].addr_lo   = 0;
      owner[s].addr_hi   = (slot_words(s) < 128 ? slot_words(s) : 128) - 1;
      owner[s].reset_counters();
    end
    te_mon_clear();
    te_take_snapshot('1);
    te_program(slots, port, 8, 64, 1'b0);
    owners_traffic('1, 1'b1);
    wait_clk(20);
    te_mon_en = 1'b1;
    te_run(m, slots, port, 8, 64, 1'b0, status);
    wait_clk(8);
    te_mon_en = 1'b0;
    owners_traffic('1, 1'b0);
    owners_drain();
    te_check_end(m, status);
    te_check_contents('1, $sformatf("share traffic port %0d", port));
    for (int s = 0; s < S; s++) begin
      if (slots[s] && te_words_seen[s] != slot_words(s))
        tb_error($sformatf("mem%0d: %0d words tested, expected %0d", s, te_words_seen[s],
                           slot_words(s)));
      if (!slots[s] && te_seen[s].size() != 0)
        tb_error($sformatf("mem%0d not in TE_SLOTS but saw %0d engine operations", s,
                           te_seen[s].size()));
      if (owner[s].mismatches != 0) tb_error($sformatf("owner%0d read mismatches", s));
    end
    check_owner_activity('1, 20);
    $display("share 8 in 64, port %0d: largest engine count in a 64-cycle window %0d, longest functional wait %0d",
             port, te_win.worst, te_max_wait(slots));
  end
  te_owners_default('1);
endtask

function automatic int te_max_wait(bit [15:0] slots);
  int worst;
  worst = 0;
  for (int s = 0; s < S; s++)
    if (slots[s])
      for (int p = 0; p < 2; p++) if (te_wait_max[s][p] > worst) worst = te_wait_max[s][p];
  return worst;
endfunction

// Traffic that follows the word in flight, on both ports, every phase
task automatic te_inflight();
  bit [15:0] slots = 16'h4A00;   // slots 9 (latency 1), 11 (latency 2), 14
  int        shares[3][2] = '{'{8, 64}, '{16, 16}, '{3, 64}};
  tp_cover_clear();
  te_cover_clear();

  // 3 in 64 holds each RESTORE back by the window, which opens the stretch
  // between CHECK and RESTORE; it runs alternating only
  for (int run = 0; run < 7; run++) begin
    te_model_t m;
    te_cfg_t   c;
    bit [31:0] status;
    int        port;
    int        share_n;
    int        share_w;
    port    = (run == 6) ? SM_TE_PORT_ALT : run % 3;
    share_n = shares[run / 3][0];
    share_w = shares[run / 3][1];
    m = new();
    c = new();
    c.slots = slots;
    c.port  = port;
    te_load(m, slots, $urandom);
    m.run(c);
    te_owners_default('1);
    for (int s = 0; s < S; s++) begin
      if (!slots[s]) continue;
      owner[s].rate_pct  = 70;
      owner[s].write_pct = 50;
      owner[s].addr_lo   = 0;
      owner[s].addr_hi   = 0;
      owner[s].reset_counters();
      te_follow[s] = 1'b1;
    end
    te_mon_clear();
    te_flight_clear();
    te_take_snapshot(slots);
    te_program(slots, port, share_n, share_w, 1'b0);
    owners_traffic(slots, 1'b1);
    te_mon_en       = 1'b1;
    te_flight_check = 1'b1;
    te_run(m, slots, port, share_n, share_w, 1'b0, status);
    wait_clk(8);
    te_mon_en = 1'b0;
    owners_traffic(slots, 1'b0);
    owners_drain();
    te_flight_check = 1'b0;
    te_check_end(m, status);
    te_check_flight(slots, $sformatf("word in flight, port %0d at %0d in %0d", port, share_n,
                                     share_w));
    te_check_contents(slots, $sformatf("word in flight, port %0d at %0d in %0d", port, share_n,
                                       share_w));
    for (int s = 0; s < S; s++)
      if (slots[s] && owner[s].mismatches != 0) tb_error($sformatf("owner%0d read mismatches", s));
    $display("word in flight, port %0d at %0d in %0d: longest functional wait %0d", port, share_n,
             share_w, te_max_wait(slots));
  end
  te_cover_report();
  tp_cover_report();
  te_owners_default('1);
endtask

// Coverage of the phases, by access kind and port
// The other port must meet every engine cycle, and both ports every window
// that the engine's timing left open.
task automatic te_cover_report();
  for (int lat = 1; lat <= 2; lat++)
    for (int p = 0; p < TE_PHASES; p++) begin
      string line;
      if (p == TE_PH_LAT2 && lat == 1) continue;
      line = $sformatf("latency %0d %s", lat, march_pad(te_phase_name(p), 20));
      for (int we = 0; we < 2; we++)
        for (int port = 0; port < 2; port++)
          line = {line, $sformatf("  %s%s other %4d own %4d", we ? "w" : "r", port ? "B" : "A",
                                  te_cover[lat-1][p][we][port][0], te_cover[lat-1][p][we][port][1])};
      $display("%s", line);
    end

  for (int lat = 1; lat <= 2; lat++)
    for (int p = 0; p < TE_PHASES; p++)
      for (int we = 0; we < 2; we++)
        for (int port = 0; port < 2; port++) begin
          bit own_possible;
          if (p == TE_PH_LAT2 && lat == 1) continue;
          if (p inside {TE_PH_PRE_CPL, TE_PH_PRE_CHK, TE_PH_PRE_RST} && te_gaps[lat-1][p] < 20)
            continue;
          own_possible = !(p inside {TE_PH_ARM, TE_PH_CPL, TE_PH_CHECK, TE_PH_RESTORE, TE_PH_BEFORE});
          if (te_cover[lat-1][p][we][port][0] == 0)
            tb_error($sformatf("latency %0d: no functional %s on port %s in phase %s while the other port ran the word",
                               lat, we ? "write" : "read", port ? "B" : "A", te_phase_name(p)));
          if (own_possible && te_cover[lat-1][p][we][port][1] == 0)
            tb_error($sformatf("latency %0d: no functional %s on port %s in phase %s on the engine's port",
                               lat, we ? "write" : "read", port ? "B" : "A", te_phase_name(p)));
        end
endtask

// The word in flight written every 16 cycles at a 1-in-8 share
task automatic te_write_every_16();
  bit [15:0] slots = 16'h0A00;   // slots 9 and 11
  for (int port = 0; port < 3; port++) begin
    te_model_t m;
    te_cfg_t   c;
    bit [31:0] status;
    // Static, because Verilator gives a forked branch its own copy of the
    // task's automatic variables, so the writer would never see the stop
    static bit stop;
    m = new();
    c = new();
    c.slots = slots;
    c.port  = port;
    te_load(m, slots, $urandom);
    m.run(c);
    te_owners_default('1);
    te_mon_clear();
    te_flight_clear();
    te_take_snapshot(slots);
    te_program(slots, port, 8, 64, 1'b0);
    te_mon_en       = 1'b1;
    te_flight_check = 1'b1;
    stop            = 1'b0;
    fork
      te_run(m, slots, port, 8, 64, 1'b0, status);
      begin
        while (!stop) begin
          wait_clk(16);
          for (int s = 0; s < S; s++)
            if (slots[s] && te_step[s] != 0)
              owner[s].push_write(te_word_addr[s], random_data(), 9'($urandom_range(511, 1)));
        end
      end
    join_any
    stop = 1'b1;
    wait fork;
    owners_drain();
    wait_clk(8);
    te_mon_en       = 1'b0;
    te_flight_check = 1'b0;
    te_check_end(m, status);
    te_check_flight(slots, $sformatf("written every 16 cycles, port %0d", port));
    te_check_contents(slots, $sformatf("written every 16 cycles, port %0d", port));
    for (int s = 0; s < S; s++)
      if (slots[s] && te_words_seen[s] != slot_words(s))
        tb_error($sformatf("mem%0d: %0d words tested, expected %0d", s, te_words_seen[s],
                           slot_words(s)));
  end
  te_owners_default('1);
endtask

// An owner that never acknowledges is timed out; the others finish
task automatic te_qtimeout();
  bit [15:0] slots = 16'h5200;   // slots 9, 12, 14; 12 never acknowledges
  te_model_t m;
  te_cfg_t   c;
  bit [31:0] status;
  bit [31:0] data;
  m = new();
  c = new();
  c.slots = slots;
  c.port  = SM_TE_PORT_B;
  te_load(m, slots, $urandom);
  m.run(c, 16'h1000);
  te_owners_default('1);
  owner[12].never_ack = 1'b1;
  reg_write(SM_REG_QTIMEOUT, 32'd100);
  te_mon_clear();
  te_take_snapshot(slots);
  te_program(slots, SM_TE_PORT_B, 8, 64, 1'b0);
  te_mon_en = 1'b1;
  te_run(m, slots, SM_TE_PORT_B, 8, 64, 1'b0, status);
  wait_clk(8);
  te_mon_en = 1'b0;
  te_check_ops(m, slots);
  te_check_end(m, status, 16'h1000);
  reg_read(SM_REG_QTIMED, data);
  tb_check_eq(data, 0, "QTIMED of the March registers after an in-field timeout");
  tb_check(owner[12].quiesce_reqs == 1, $sformatf("owner12 saw %0d quiesce requests",
                                                  owner[12].quiesce_reqs));
  te_check_contents(slots, "quiesce timeout");
  reg_write(SM_REG_QTIMEOUT, 32'd1024);
  te_owners_default('1);
endtask

// Port-B read path stuck on one bit: caught on port B and alternating only
task automatic te_port_b_fault();
  bit [15:0] slots = 16'h4200;   // slots 9 and 14
  for (int port = 0; port < 3; port++) begin
    te_model_t m;
    te_cfg_t   c;
    bit [31:0] status;
    fault_t    f;
    m = new();
    c = new();
    c.slots  = slots;
    c.port   = port;
    c.log_en = 1'b1;
    te_load(m, slots, $urandom);
    f = make_fault(FK_B_RD, 9, 0, 7, .value(1'($urandom)));
    mem[9].add_fault(f);
    m.mem[9].add_fault(f);
    m.run(c);
    if ((port != 0) != (m.te_fail[9] == 1'b1))
      tb_error($sformatf("model: port %0d run against a port-B read fault gives TE_FAIL %04h",
                         port, m.te_fail));
    te_owners_default('1);
    te_mon_clear();
    reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
    te_program(slots, port, 8, 64, 1'b1);
    te_mon_en = 1'b1;
    te_run(m, slots, port, 8, 64, 1'b1, status);
    wait_clk(8);
    te_mon_en = 1'b0;
    te_check_ops(m, slots);
    te_check_end(m, status);
    $display("port-B read fault, in-field port %0d: %0d mismatches, TE_FAIL_ADDR %08h", port,
             m.mismatches, m.fail_addr);
    mem[9].clear_faults();
  end
  te_owners_default('1);
endtask

// ----------------------------------------------------------------------------
// Core reset alone at each phase of a transparent word
// ----------------------------------------------------------------------------
// The run is started on one memory, rst_n falls a swept number of cycles
// after the ARM of word 3, and port B keeps issuing from the first cycle
// after the reset. The sweep spans the share window, or 40 cycles at the
// full share, so it reaches the ARM of a later word and the hand-over
// between two words. Afterwards every word must hold its mission value.
// With first_reads set, the word in flight is read on every port from the
// first cycle after the reset, and the sticky ECC bits are checked at the end.
task automatic te_core_reset(int slot, int port, int share_n, int share_w,
                             bit first_reads = 1'b0, int partial_pct = 0);
  for (int offset = 0; offset < (share_w > 40 ? share_w : 40); offset++) begin
    bit [15:0] slots;
    bit [31:0] status;
    int        count;
    slots = 16'h1 << slot;
    te_owners_default('1);
    owner[slot].rate_pct    = 60;
    owner[slot].write_pct   = 50;
    owner[slot].partial_pct = partial_pct;
    owner[slot].addr_lo     = 0;
    owner[slot].addr_hi     = 7;
    te_mon_clear();
    te_win = new(share_n, share_w);
    te_take_snapshot(slots);
    te_program(slots, port, share_n, share_w, 1'b0);
    owners_traffic(slots, 1'b1);
    te_mon_en = 1'b1;
    te_start(port, 1'b0, "in-field START");
    count = 0;
    while (te_words_seen[slot] < 3 || te_step[slot] == 0) begin
      wait_clk(1);
      if (++count > 20000) break;
    end
    if (count > 20000) begin
      tb_error("engine never reached word 3");
      break;
    end
    wait_clk(offset);
    te_quiet_until = longint'(cycle) + 64;
    pulse_rst(3);
    if (first_reads) begin
      owner[slot].push_read(te_word_addr[slot]);
      if (slot_two_port(slot)) begin
        owner_req_t r;
        r         = owner[slot].directed[owner[slot].directed.size()-1];
        r.port_b  = 1'b0;
        owner[slot].directed.push_back(r);
      end
    end
    wait_clk(200);
    te_mon_en = 1'b0;
    owners_traffic(slots, 1'b0);
    owners_drain();
    reg_read(SM_REG_TE_STATUS, status);
    tb_check(status == 0, $sformatf("offset %0d: TE_STATUS %08h after a core reset", offset, status));
    tb_note($sformatf("port %0d at %0d in %0d, core reset %0d cycles into word 3: %0d operations of the word at the macro, ARM to CPL %0d cycles, %0d restores by the collar",
                      port, share_n, share_w, offset, te_step_at_reset[slot], te_word_t[slot][1] - te_word_t[slot][0],
                      te_post_restores[slot]));
    te_check_contents(slots, $sformatf("port %0d at %0d in %0d, core reset %0d cycles after ARM of word 3",
                                       port, share_n, share_w, offset));
    if (owner[slot].mismatches != 0) tb_error($sformatf("owner%0d read mismatches", slot));
    if (first_reads)
      check_ecc_status($sformatf("mem%0d port %0d, core reset %0d cycles into word 3", slot,
                                 port, offset));
  end
  te_owners_default('1);
endtask

// ----------------------------------------------------------------------------
// Refused starts, locked registers and ABORT
// ----------------------------------------------------------------------------
task automatic te_errors();
  bit [31:0] data;
  bit [31:0] status;
  bit        ok;
  int        count;

  te_owners_default('1);
  set_slots(16'hFFFF);
  reg_write(SM_REG_BUDGET, 32'd8);
  te_program(16'h0200, SM_TE_PORT_A, 8, 64, 1'b0);

  // share, slot list and port
  reg_write(SM_REG_TE_SHARE, sm_ref_te_pkg::te_share_word(0, 64));
  te_start(SM_TE_PORT_A, 1'b1, "START with N = 0");
  reg_write(SM_REG_TE_SHARE, sm_ref_te_pkg::te_share_word(17, 64));
  te_start(SM_TE_PORT_A, 1'b1, "START with N = 17");
  reg_write(SM_REG_TE_SHARE, sm_ref_te_pkg::te_share_word(8, 7));
  te_start(SM_TE_PORT_A, 1'b1, "START with W below N");
  reg_write(SM_REG_TE_SHARE, sm_ref_te_pkg::te_share_word(8, 64));
  reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b0, SM_TE_PORT_B));
  reg_check(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b0, SM_TE_PORT_B),
            "TE_CTRL holds PORT");
  te_start(3, 1'b1, "START with PORT 3");
  reg_check(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b0, SM_TE_PORT_B),
            "TE_CTRL after a refused START keeps PORT");
  reg_write_expect(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b1, 1'b1, SM_TE_PORT_A), 1'b1,
                   "START with ABORT in one write");
  reg_write(SM_REG_TE_SLOTS, 32'd0);
  te_start(SM_TE_PORT_A, 1'b1, "START with no memory");
  set_slot(9, 1'b0, 1, 0);
  reg_write(SM_REG_TE_SLOTS, 32'h0200);
  te_start(SM_TE_PORT_A, 1'b1, "START naming a disabled memory");
  set_slot(9, 1'b1, 9, 0);
  te_start(SM_TE_PORT_A, 1'b1, "START naming a memory heavier than BUDGET");
  set_slot(9, 1'b1, 1, 0);
  reg_read(SM_REG_TE_STATUS, status);
  tb_check(status[sm_ref_te_pkg::TE_ST_BUSY] == 1'b0, "refused START left TE_STATUS.BUSY set");

  // test mode and a destructive run
  reg_write(SM_REG_TESTMODE, {23'd0, 1'b1, 4'd0, 4'd12});
  te_start(SM_TE_PORT_A, 1'b1, "START with TESTMODE.EN set");
  reg_write(SM_REG_TESTMODE, 32'd0);
  wait_clk(20);
  set_slots(16'h0001);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MARCHC, 1'b0));
  start_run();
  wait_clk(10);
  te_start(SM_TE_PORT_A, 1'b1, "START while a March run is busy");
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_ABORT);
  wait_done(2000, ok);
  set_slots(16'hFFFF);

  // ABORT while idle
  reg_write_expect(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, SM_TE_PORT_A), 1'b0,
                   "TE ABORT while idle");
  reg_read(SM_REG_TE_STATUS, status);
  tb_check(status == 0, $sformatf("TE ABORT while idle changed TE_STATUS to %08h", status));

  // locked registers and refused commands while busy, then ABORT mid word
  te_mon_clear();
  te_take_snapshot(16'h0800);
  te_program(16'h0800, SM_TE_PORT_B, 8, 64, 1'b0);
  owner[11].expect_mode = 1'b1;
  te_mon_en = 1'b1;
  te_start(SM_TE_PORT_B, 1'b0, "in-field START");
  wait_clk(200);
  reg_read(SM_REG_TE_STATUS, status);
  tb_check(status[sm_ref_te_pkg::TE_ST_BUSY], $sformatf("TE_STATUS %08h while running", status));
  te_start(SM_TE_PORT_B, 1'b1, "START while the engine is busy");
  reg_write_expect(SM_REG_TE_SHARE, sm_ref_te_pkg::te_share_word(4, 64), 1'b1, "TE_SHARE while busy");
  reg_write_expect(SM_REG_TE_SLOTS, 32'h0200, 1'b1, "TE_SLOTS while busy");
  begin
    bit err;
    apb.write(SM_REG_CTRL, 32'h1 << SM_CMD_START, 4'hF, PROT_PRIV, err);
    if (!err) begin
      tb_error("March START while the engine is busy: accepted, expected PSLVERR");
      te_mon_en = 1'b0;
      reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_ABORT);
      wait_done(200000, ok);
      te_mon_clear();
      te_mon_en = 1'b1;
    end
  end
  reg_write_expect(SM_REG_REPAIR_CTRL, 32'h4, 1'b1, "REPAIR_CTRL while the engine is busy");

  // ABORT once CPL of a word has reached the array
  count = 0;
  while (te_step[11] != 2 && count < 5000) begin
    wait_clk(1);
    count++;
  end
  tb_check(te_step[11] == 2, $sformatf("no CPL of mem11 reached the array in %0d cycles", count));
  reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, SM_TE_PORT_B));
  te_wait_done(2000, ok, status);
  wait_clk(20);
  te_mon_en = 1'b0;
  tb_check(status[sm_ref_te_pkg::TE_ST_ABORTED] && status[sm_ref_te_pkg::TE_ST_DONE],
           $sformatf("TE_STATUS %08h after ABORT", status));
  tb_check(te_step[11] == 0, $sformatf("word %0d left at step %0d after ABORT", te_word_addr[11],
                                       te_step[11]));
  tb_check(quiesce_req[11] === 1'b0, "quiesce request left high after ABORT");
  te_check_contents(16'h0800, "ABORT mid word");
  reg_write(SM_REG_BUDGET, 32'hFF);
  te_owners_default('1);
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_infield_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "te_basic":          te_basic();
    "te_share_traffic":  te_share_traffic();
    "te_inflight":       te_inflight();
    "te_write_every_16": te_write_every_16();
    "te_qtimeout":       te_qtimeout();
    "te_port_b_fault":   te_port_b_fault();
    "te_core_reset_l1": begin
      te_core_reset(9, SM_TE_PORT_A, 8, 64);
      te_core_reset(9, SM_TE_PORT_ALT, 16, 16);
    end
    "te_core_reset_l2": begin
      te_core_reset(11, SM_TE_PORT_B, 8, 64);
      te_core_reset(11, SM_TE_PORT_ALT, 16, 16);
    end
    "te_errors":         te_errors();
    default:             run_infield_pipe_test(name, found);
  endcase
endtask
