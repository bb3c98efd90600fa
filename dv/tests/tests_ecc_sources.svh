// ============================================================================
// tests_ecc_sources.svh : ECC slots, read source switched every cycle
// ============================================================================

// ============================================================================
// Words, sources and error classes
// ============================================================================
// Words 0 to 39 are the ones the engine takes in flight, 44 to 59 are read
// from the macro only, and 61 to 63 are spare words. The fourth spare word
// lies among the words the engine takes. Each word holds a codeword of one
// error class, and the macro word under a spare word holds another
// codeword, which no read may return.
localparam int ESRC_FLIGHT_WORDS = 40;
localparam int ESRC_RUN_WORDS    = 32;     // words tested before ABORT
localparam int ESRC_MACRO_LO     = 44;
localparam int ESRC_MACRO_WORDS  = 16;
localparam int ESRC_SPARE_LO     = 61;
localparam int ESRC_SPARES       = 4;
localparam int ESRC_WORDS        = 64;

localparam int ESRC_CLEAN        = 0;
localparam int ESRC_DATA         = 1;      // one data bit flipped
localparam int ESRC_CHECK        = 2;      // one check bit flipped
localparam int ESRC_DOUBLE       = 3;      // two bits flipped
localparam int ESRC_KINDS        = 4;
localparam int ESRC_ALL_KINDS    = 4'b1111;

localparam int ESRC_MACRO        = 0;
localparam int ESRC_SPARE        = 1;
localparam int ESRC_FLIGHT       = 2;      // the word in flight
localparam int ESRC_IDLE         = 3;      // a flight word read outside its flight
localparam int ESRC_SPARE_FLIGHT = 4;      // the spare word in flight
localparam int ESRC_SOURCES      = 5;

// flag outcome of a read: none, corrected, uncorrectable
localparam int ESRC_FLAGS        = 3;

// Sources of the read stream of port A, in order. Port B runs the same
// pattern ahead by esrc_rotate reads.
localparam int ESRC_PATTERN[4]   = '{ESRC_MACRO, ESRC_SPARE, ESRC_MACRO, ESRC_FLIGHT};

typedef struct {
  bit [SM_DATA_W-1:0] codeword;       // logical bits 0 to D-1
  int                 kind;
  bit [SM_DATA_W-1:0] data;           // decoded data bits 0 to k-1
  bit                 corrected;
  bit                 uncorrectable;
} esrc_word_t;

typedef struct {
  longint     due;
  int         addr;
  int         source;
  esrc_word_t word;
} esrc_read_t;

esrc_word_t         esrc_words[S][int];       // what a read of each address decodes
bit [SM_PHYS_W-1:0] esrc_cells[S][int];       // physical macro word of each address
int                 esrc_spares[S][ESRC_SPARES];
esrc_read_t         esrc_pending[S][2][$];
bit [15:0]          esrc_feed;
bit [15:0]          esrc_check;
bit [15:0]          esrc_in_run;
int                 esrc_kinds;
int                 esrc_rotate;
int                 esrc_position[S][2];
longint             esrc_cycle;
int                 esrc_errors;
int                 esrc_taken;
bit [15:0]          esrc_corr_seen;
bit [15:0]          esrc_uncorr_seen;

// coverage
int                 esrc_reads[S][2][ESRC_SOURCES][ESRC_KINDS];
int                 esrc_switch[S][2][ESRC_FLAGS][ESRC_FLAGS];
int                 esrc_pair[S][ESRC_SOURCES][ESRC_SOURCES];
int                 esrc_spare_late[S][2];    // spare word in flight read after its CPL
longint             esrc_last_t[S][2];
int                 esrc_last_source[S][2];
int                 esrc_last_flag[S][2];

function automatic string esrc_kind_name(int kind);
  case (kind)
    ESRC_CLEAN: return "clean";
    ESRC_DATA:  return "data bit";
    ESRC_CHECK: return "check bit";
    default:    return "double";
  endcase
endfunction

function automatic string esrc_source_name(int source);
  case (source)
    ESRC_MACRO:  return "macro";
    ESRC_SPARE:  return "spare";
    ESRC_FLIGHT: return "in flight";
    ESRC_IDLE:   return "flight word, idle";
    default:     return "spare in flight";
  endcase
endfunction

function automatic string esrc_flag_name(int flag);
  case (flag)
    0:       return "no flag";
    1:       return "corrected";
    default: return "uncorrectable";
  endcase
endfunction

function automatic void esrc_error(string msg);
  esrc_errors++;
  if (esrc_errors <= 12) tb_error(msg);
endfunction

// ============================================================================
// Codewords
// ============================================================================
// The expected decode follows from the flips made: a single flip returns
// the data written with the corrected flag, two flips return the data bits
// as stored with the uncorrectable flag. The reference decoder must agree.
function automatic esrc_word_t esrc_make(int s, int kind);
  esrc_word_t  w;
  ecc_result_t r;
  int          k;
  int          c;
  int          width;
  int          first;
  int          second;
  width = slot_width(s);
  k     = slot_data_bits(s);
  c     = slot_check_bits(s);
  w.kind          = kind;
  w.data          = random_data() & slot_func_mask(s);
  w.codeword      = SM_DATA_W'(mission_codeword(s, w.data));
  w.corrected     = 1'b0;
  w.uncorrectable = 1'b0;
  case (kind)
    ESRC_DATA: begin
      first              = $urandom_range(k - 1);
      w.codeword[first] ^= 1'b1;
      w.corrected        = 1'b1;
    end
    ESRC_CHECK: begin
      first              = k + $urandom_range(c - 1);
      w.codeword[first] ^= 1'b1;
      w.corrected        = 1'b1;
    end
    ESRC_DOUBLE: begin
      // two data bits, a data and a check bit, or two check bits
      case ($urandom_range(2))
        0: begin
          first = $urandom_range(k - 1);
          do second = $urandom_range(k - 1); while (second == first);
        end
        1: begin
          first  = $urandom_range(k - 1);
          second = k + $urandom_range(c - 1);
        end
        default: begin
          first = k + $urandom_range(c - 1);
          do second = k + $urandom_range(c - 1); while (second == first);
        end
      endcase
      w.codeword[first]  ^= 1'b1;
      w.codeword[second] ^= 1'b1;
      w.data          = w.codeword & slot_func_mask(s);
      w.uncorrectable = 1'b1;
    end
    default: ;
  endcase

  r = ecc_decode(width, ecc_word_t'(w.codeword));
  if (SM_DATA_W'(r.data) != w.data || r.corrected != w.corrected ||
      r.uncorrectable != w.uncorrectable)
    tb_error($sformatf("mem%0d %s codeword %h: reference decodes %h flags %b%b, expected %h flags %b%b",
                       s, esrc_kind_name(kind), w.codeword, r.data, r.uncorrectable,
                       r.corrected, w.data, w.uncorrectable, w.corrected));
  return w;
endfunction

// Physical word of a codeword, with a random value in the bit that no
// logical access uses: the repaired column, or the spare column
function automatic bit [SM_PHYS_W-1:0] esrc_cell(int s, bit [SM_DATA_W-1:0] codeword);
  bit [SM_PHYS_W-1:0] physical;
  physical = mission_steer(s, SM_PHYS_W'(codeword));
  physical[(mission_col[s] >= 0) ? mission_col[s] : slot_width(s)] = 1'($urandom);
  return physical;
endfunction

function automatic void esrc_plant(int s, int addr, int kind);
  esrc_words[s][addr] = esrc_make(s, kind);
  esrc_cells[s][addr] = esrc_cell(s, esrc_words[s][addr].codeword);
  mem[s].poke(addr, esrc_cells[s][addr]);
endfunction

// ============================================================================
// Read stream
// ============================================================================
// Two requests stay queued on each driven port, so that the owner presents
// a read in every cycle its port is ready. The word in flight is picked as
// late as that allows.
function automatic int esrc_queued(int s, bit port_b);
  int count;
  count = 0;
  foreach (owner[s].directed[i]) if (owner[s].directed[i].port_b == port_b) count++;
  return count;
endfunction

function automatic int esrc_pick(int s, int lo, int count);
  int choices[$];
  for (int a = lo; a < lo + count; a++)
    if (esrc_kinds[esrc_words[s][a].kind]) choices.push_back(a);
  if (choices.size() == 0) return lo;
  return choices[$urandom_range(choices.size() - 1)];
endfunction

// The spare word among the flight words is read half of the time while it
// is in flight
function automatic int esrc_pick_spare(int s);
  int choices[$];
  if (esrc_in_run[s] && te_step[s] != 0 && te_word_addr[s] == esrc_spares[s][0] &&
      $urandom_range(1))
    return esrc_spares[s][0];
  foreach (esrc_spares[s][n])
    if (esrc_kinds[esrc_words[s][esrc_spares[s][n]].kind]) choices.push_back(esrc_spares[s][n]);
  if (choices.size() == 0) return esrc_spares[s][0];
  return choices[$urandom_range(choices.size() - 1)];
endfunction

function automatic bit esrc_is_spare(int s, int addr);
  foreach (esrc_spares[s][n]) if (esrc_spares[s][n] == addr) return 1'b1;
  return 1'b0;
endfunction

// A read held by an engine take is picked three cycles ahead of its take.
// Once CHECK is past, the RESTORE may reach the macro first, so the word
// after is picked half of the time, which also reads it in its ARM + 1.
function automatic int esrc_flight_word(int s);
  int addr;
  if (esrc_in_run[s]) begin
    if (te_step[s] == 3 && $urandom_range(1)) addr = te_word_addr[s] + 1;
    else if (te_step[s] != 0) addr = te_word_addr[s];
    else addr = (te_words_seen[s] > 0) ? te_word_addr[s] + 1 : 0;
    if (addr < ESRC_FLIGHT_WORDS) return addr;
  end
  return esrc_pick(s, 0, ESRC_FLIGHT_WORDS);
endfunction

function automatic void esrc_push(int s, bit port_b);
  owner_req_t r;
  int         source;
  source = ESRC_PATTERN[(esrc_position[s][port_b] + (port_b ? esrc_rotate : 0)) % 4];
  esrc_position[s][port_b]++;
  r.port_b  = port_b;
  r.we      = 1'b0;
  r.data    = '0;
  r.be      = '0;
  r.anytime = 1'b0;
  case (source)
    ESRC_MACRO: r.addr = esrc_pick(s, ESRC_MACRO_LO, ESRC_MACRO_WORDS);
    ESRC_SPARE: r.addr = esrc_pick_spare(s);
    default:    r.addr = esrc_flight_word(s);
  endcase
  owner[s].directed.push_back(r);
endfunction

// ============================================================================
// Read checks at the pins
// ============================================================================
// Sampled at the falling edge, where requests, ready and read data of the
// cycle are stable. A read taken in cycle t is due in cycle t+L with the
// decode of its address, and flags appear in no other cycle.
function automatic int esrc_source_of(int s, int addr);
  bit flight;
  flight = te_mon_en && te_step[s] != 0 && addr == te_word_addr[s];
  if (esrc_is_spare(s, addr)) return flight ? ESRC_SPARE_FLIGHT : ESRC_SPARE;
  if (addr >= ESRC_MACRO_LO) return ESRC_MACRO;
  return flight ? ESRC_FLIGHT : ESRC_IDLE;
endfunction

// A flight word read outside its flight is a macro read
function automatic int esrc_group(int source);
  case (source)
    ESRC_IDLE:         return ESRC_MACRO;
    ESRC_SPARE_FLIGHT: return ESRC_FLIGHT;
    default:           return source;
  endcase
endfunction

function automatic int esrc_flag(esrc_word_t w);
  return w.uncorrectable ? 2 : (w.corrected ? 1 : 0);
endfunction

// Returns the source of a read taken in this cycle, or -1
function automatic int esrc_port(int s, bit port_b);
  logic               valid;
  logic [SM_DATA_W-1:0] rdata;
  logic               corr;
  logic               uncorr;
  logic               req;
  logic               ready;
  logic               we;
  int                 addr;
  string              port;
  esrc_read_t         r;
  port = port_b ? "B" : "A";
  if (port_b) begin
    valid  = func_b_rvalid[s];
    rdata  = func_b_rdata[s*SM_DATA_W +: SM_DATA_W];
    corr   = func_b_corr[s];
    uncorr = func_b_uncorr[s];
    req    = func_b_req[s];
    ready  = func_b_ready[s];
    we     = func_b_we[s];
    addr   = int'(func_b_addr[s*SM_ADDR_W +: SM_ADDR_W]);
  end else begin
    valid  = func_rvalid[s];
    rdata  = func_rdata[s*SM_DATA_W +: SM_DATA_W];
    corr   = func_corr[s];
    uncorr = func_uncorr[s];
    req    = func_req[s];
    ready  = func_ready[s];
    we     = func_we[s];
    addr   = int'(func_addr[s*SM_ADDR_W +: SM_ADDR_W]);
  end

  // read data due
  while (esrc_pending[s][port_b].size() > 0 && esrc_pending[s][port_b][0].due < esrc_cycle) begin
    r = esrc_pending[s][port_b].pop_front();
    esrc_error($sformatf("mem%0d port %s read of %0d lost", s, port, r.addr));
  end
  if (esrc_pending[s][port_b].size() > 0 && esrc_pending[s][port_b][0].due == esrc_cycle) begin
    r = esrc_pending[s][port_b].pop_front();
    if (valid !== 1'b1)
      esrc_error($sformatf("mem%0d port %s no read valid %0d cycles after the read of %0d", s,
                           port, slot_func_lat(s), r.addr));
    else if ((rdata & slot_func_mask(s)) !== r.word.data || (rdata & ~slot_func_mask(s)) !== '0 ||
             corr !== r.word.corrected || uncorr !== r.word.uncorrectable)
      esrc_error($sformatf("mem%0d port %s read of %0d (%s, %s): data %h flags %b%b, expected %h flags %b%b",
                           s, port, r.addr, esrc_source_name(r.source),
                           esrc_kind_name(r.word.kind), rdata, uncorr, corr, r.word.data,
                           r.word.uncorrectable, r.word.corrected));
  end else if (valid !== 1'b0 || corr !== 1'b0 || uncorr !== 1'b0)
    esrc_error($sformatf("mem%0d port %s valid %b flags %b%b with no read due", s, port, valid,
                         uncorr, corr));

  // read taken
  if (req !== 1'b1 || ready !== 1'b1) return -1;
  if (we !== 1'b0) begin
    esrc_error($sformatf("mem%0d port %s write taken in a read stream", s, port));
    return -1;
  end
  if (!esrc_words[s].exists(addr)) begin
    esrc_error($sformatf("mem%0d port %s read of %0d, a word the test did not place", s, port,
                         addr));
    return -1;
  end
  r.due    = esrc_cycle + longint'(slot_func_lat(s));
  r.addr   = addr;
  r.source = esrc_source_of(s, addr);
  r.word   = esrc_words[s][addr];
  esrc_pending[s][port_b].push_back(r);
  esrc_taken++;
  if (r.word.corrected) esrc_corr_seen[s] = 1'b1;
  if (r.word.uncorrectable) esrc_uncorr_seen[s] = 1'b1;

  // coverage: source and class, flag change across a switch of source
  esrc_reads[s][port_b][r.source][r.word.kind]++;
  if (r.source == ESRC_SPARE_FLIGHT && te_step[s] >= 2) esrc_spare_late[s][port_b]++;
  if (esrc_last_t[s][port_b] == esrc_cycle - 1 &&
      esrc_group(esrc_last_source[s][port_b]) != esrc_group(r.source))
    esrc_switch[s][port_b][esrc_last_flag[s][port_b]][esrc_flag(r.word)]++;
  esrc_last_t[s][port_b]      = esrc_cycle;
  esrc_last_source[s][port_b] = r.source;
  esrc_last_flag[s][port_b]   = esrc_flag(r.word);
  return r.source;
endfunction

always @(negedge clk) begin
  esrc_cycle++;
  for (int s = 0; s < S; s++) begin
    int taken[2];
    if (!esrc_check[s]) continue;
    taken[0] = esrc_port(s, 1'b0);
    taken[1] = slot_two_port(s) ? esrc_port(s, 1'b1) : -1;
    if (taken[0] >= 0 && taken[1] >= 0) esrc_pair[s][taken[0]][taken[1]]++;
  end
  for (int s = 0; s < S; s++) begin
    if (!esrc_feed[s]) continue;
    for (int p = 0; p <= slot_two_port(s); p++)
      while (esrc_queued(s, 1'(p)) < 2) esrc_push(s, 1'(p));
  end
end

// ============================================================================
// Steps
// ============================================================================
function automatic void esrc_cover_clear();
  foreach (esrc_reads[s, p, x, k]) esrc_reads[s][p][x][k] = 0;
  foreach (esrc_switch[s, p, a, b]) esrc_switch[s][p][a][b] = 0;
  foreach (esrc_pair[s, a, b]) esrc_pair[s][a][b] = 0;
  foreach (esrc_spare_late[s, p]) esrc_spare_late[s][p] = 0;
  foreach (esrc_last_t[s, p]) begin
    esrc_last_t[s][p]      = -10;
    esrc_last_source[s][p] = ESRC_MACRO;
    esrc_last_flag[s][p]   = 0;
  end
endfunction

// Spare words and a repaired column on every other ECC slot from the
// fuses, then every word placed. A spare register gets its codeword from a
// raw backdoor write at its address in test mode, which writes the macro
// word under it too, and that macro word is then replaced.
task automatic esrc_setup(ref int slots[$]);
  int record;
  int column_first;
  record       = 0;
  column_first = $urandom_range(1);
  fuse.clear();
  foreach (slots[i]) begin
    int s = slots[i];
    mission_col[s] = ((i + column_first) % 2 == 0) ? $urandom_range(slot_width(s) - 1) : -1;
    if (mission_col[s] >= 0) begin
      fuse.preload(record, fuse_record(s, 1'b1, mission_col[s]));
      record++;
    end
    esrc_spares[s][0] = 4 + $urandom_range(ESRC_RUN_WORDS - 8);
    for (int n = 1; n < ESRC_SPARES; n++) esrc_spares[s][n] = ESRC_SPARE_LO + n - 1;
    for (int n = 0; n < ESRC_SPARES; n++) begin
      fuse.preload(record, fuse_record(s, 1'b0, esrc_spares[s][n]));
      record++;
    end
  end
  rp_por_reload("ECC sources: spare words and columns");
  mission_spare_clear();

  foreach (slots[i]) begin
    int        s = slots[i];
    int        shift;
    bit [71:0] seen;
    esrc_words[s].delete();
    esrc_cells[s].delete();
    mem[s].clear_faults();
    shift = $urandom_range(ESRC_KINDS - 1);
    for (int a = 0; a < ESRC_FLIGHT_WORDS; a++) esrc_plant(s, a, (a + shift) % ESRC_KINDS);
    shift = $urandom_range(ESRC_KINDS - 1);
    for (int a = ESRC_MACRO_LO; a < ESRC_MACRO_LO + ESRC_MACRO_WORDS; a++)
      esrc_plant(s, a, (a + shift) % ESRC_KINDS);

    shift = $urandom_range(ESRC_KINDS - 1);
    enter_test_mode(s);
    for (int n = 0; n < ESRC_SPARES; n++) begin
      int         a = esrc_spares[s][n];
      esrc_word_t under;
      esrc_words[s][a] = esrc_make(s, (n + shift) % ESRC_KINDS);
      backdoor_write(s, a, 72'(esrc_words[s][a].codeword), 9'h1FF, 1'b0,
                     $sformatf("mem%0d raw write of spare word %0d", s, a));
      tb_check((mission_unsteer(s, mem[s].peek(a)) & slot_data_mask(s)) ==
               SM_PHYS_W'(esrc_words[s][a].codeword),
               $sformatf("mem%0d macro word under spare word %0d not written with it", s, a));
      under = esrc_make(s, (n + shift + 1) % ESRC_KINDS);
      esrc_cells[s][a] = esrc_cell(s, under.codeword);
      mem[s].poke(a, esrc_cells[s][a]);
      backdoor_read(s, a, seen, 1'b0, $sformatf("mem%0d raw read of spare word %0d", s, a));
      tb_check(seen == 72'(esrc_words[s][a].codeword),
               $sformatf("mem%0d spare word %0d reads %h raw, written %h", s, a, seen,
                         esrc_words[s][a].codeword));
      mission_spare_load(s, a, SM_PHYS_W'(esrc_words[s][a].codeword));
    end
    reg_write(SM_REG_TESTMODE, 32'd0);
    wait_status_bit(8, 1'b0, 200, $sformatf("mem%0d test mode off", s));
    owner[s].forget();
    owner[s].reset_counters();
    $display("ECC sources: mem%0d column %0d, spare words %0d and %0d to %0d", s,
             mission_col[s], esrc_spares[s][0], ESRC_SPARE_LO, ESRC_SPARE_LO + ESRC_SPARES - 2);
  end
endtask

// Stream stopped, every read returned, nothing due
task automatic esrc_stop(bit [15:0] slots, string what);
  esrc_feed = '0;
  owners_drain();
  wait_clk(4);
  for (int s = 0; s < S; s++) begin
    if (!slots[s]) continue;
    for (int p = 0; p < 2; p++)
      if (esrc_pending[s][p].size() != 0)
        esrc_error($sformatf("%s: mem%0d port %s %0d reads never returned", what, s,
                             p ? "B" : "A", esrc_pending[s][p].size()));
  end
  esrc_check = '0;
  esrc_in_run = '0;
endtask

task automatic esrc_start(bit [15:0] slots, int kinds, int rotate);
  ecc_clear_sticky();
  esrc_corr_seen   = '0;
  esrc_uncorr_seen = '0;
  esrc_kinds       = kinds;
  esrc_rotate      = rotate;
  for (int s = 0; s < S; s++) begin
    esrc_pending[s][0].delete();
    esrc_pending[s][1].delete();
  end
  @(negedge clk);
  esrc_check = slots;
  esrc_feed  = slots;
endtask

// Sticky bits from the flags of the reads taken, against the registers and
// the bench's model
task automatic esrc_sticky(bit [15:0] corr, bit [15:0] uncorr, string what);
  tb_check(esrc_corr_seen == corr && esrc_uncorr_seen == uncorr,
           $sformatf("%s: reads flagged corrected on %04h and uncorrectable on %04h, planned %04h and %04h",
                     what, esrc_corr_seen, esrc_uncorr_seen, corr, uncorr));
  check_ecc_status(what);
  tei_check_sticky(esrc_corr_seen, esrc_uncorr_seen, '0, what);
endtask

// ============================================================================
// Mission mode
// ============================================================================
// Every ECC slot at once, clean words only, then single errors, then every
// class, so that each sticky bit is seen clear and set
task automatic esrc_mission(ref int slots[$]);
  bit [15:0] mask;
  int        kinds[3];
  string     names[3];
  mask     = '0;
  foreach (slots[i]) mask[slots[i]] = 1'b1;
  kinds[0] = 1 << ESRC_CLEAN;
  kinds[1] = (1 << ESRC_CLEAN) | (1 << ESRC_DATA) | (1 << ESRC_CHECK);
  kinds[2] = ESRC_ALL_KINDS;
  names[0] = "clean words";
  names[1] = "single errors";
  names[2] = "every class";
  for (int n = 0; n < 3; n++) begin
    string what;
    what = {"ECC sources, mission mode, ", names[n]};
    esrc_start(mask, kinds[n], n + 1);
    wait_clk(160);
    esrc_stop(mask, what);
    esrc_sticky((n > 0) ? mask : '0, (n > 1) ? mask : '0, what);
  end
endtask

// ============================================================================
// In-field runs
// ============================================================================
// The engine runs over the flight words while both ports read the stream,
// and is aborted after ESRC_RUN_WORDS words. The words restored are checked
// against the record model by the in-field monitor.
task automatic esrc_run(int s, int port, int n, int w, int rotate);
  bit [15:0] slots;
  bit [31:0] status;
  bit [31:0] data;
  bit        ok;
  int        count;
  string     what;
  slots = 16'h1 << s;
  what  = $sformatf("ECC sources, mem%0d engine port %0d at %0d in %0d", s, port, n, w);
  te_owners_default('1);
  owner[s].forget();
  te_mon_clear();
  te_flight_clear();
  te_program(slots, port, n, w, 1'b0);
  esrc_start(slots, ESRC_ALL_KINDS, rotate);
  esrc_in_run     = slots;
  te_flight_check = 1'b1;
  te_mon_en       = 1'b1;
  te_win          = new(n, w);
  te_start(port, 1'b0, {what, ": in-field START"});
  count = 0;
  while (te_words_seen[s] < ESRC_RUN_WORDS && count < 20000) begin
    wait_clk(8);
    count += 8;
  end
  reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, port));
  te_wait_done(4000, ok, status);
  esrc_stop(slots, what);
  wait_clk(4);
  te_mon_en       = 1'b0;
  te_flight_check = 1'b0;

  tb_check(te_words_seen[s] >= ESRC_RUN_WORDS && te_words_seen[s] < ESRC_FLIGHT_WORDS,
           $sformatf("%s: %0d words tested before ABORT", what, te_words_seen[s]));
  tb_check((status & 32'h0F1F) == ((32'(s) << 8) | 32'hA),
           $sformatf("%s: TE_STATUS %08h after ABORT", what, status));
  reg_read(SM_REG_TE_FAIL, data);
  tb_check_eq(data, 0, {what, ": TE_FAIL"});
  tb_check(quiesce_req === '0, $sformatf("%s: quiesce request left high", what));
  te_check_issue(n, w, te_grants == 1, what);
  tb_check(te_flight_words == te_words_seen[s],
           $sformatf("%s: %0d restores checked against the record model, %0d words", what,
                     te_flight_words, te_words_seen[s]));
  esrc_sticky(slots, slots, what);

  // CPL and RESTORE of the spare word also write the macro word under it
  if (te_words_seen[s] > esrc_spares[s][0]) begin
    bit [SM_PHYS_W-1:0] full;
    int                 a;
    a    = esrc_spares[s][0];
    full = mission_steer(s, SM_PHYS_W'(slot_data_mask(s)));
    esrc_cells[s][a] = (mission_steer(s, SM_PHYS_W'(esrc_words[s][a].codeword)) & full) |
                       (esrc_cells[s][a] & ~full);
  end
  tb_note($sformatf("%s: %0d words, %0d reads checked so far", what, te_words_seen[s],
                    esrc_taken));
  te_owners_default('1);
endtask

// Reads of the word in flight in every phase: on the engine's own port
// outside the cycles of its takes, and on the other port in every cycle
task automatic esrc_phases(int s);
  int lat;
  lat = slot_rd_lat(s);
  for (int p = 0; p < TE_PHASES; p++) begin
    string line;
    if (p == TE_PH_LAT2 && lat == 1) continue;
    line = $sformatf("mem%0d %s reads", s, march_pad(te_phase_name(p), 20));
    for (int port = 0; port <= slot_two_port(s); port++)
      line = {line, $sformatf("  %s other %4d own %4d", port ? "B" : "A",
                              te_cover[lat-1][p][0][port][0], te_cover[lat-1][p][0][port][1])};
    $display("%s", line);
  end
  for (int p = 0; p < TE_PHASES; p++)
    for (int port = 0; port <= slot_two_port(s); port++) begin
      bit own_possible;
      if (p == TE_PH_LAT2 && lat == 1) continue;
      own_possible = !(p inside {TE_PH_ARM, TE_PH_CPL, TE_PH_CHECK, TE_PH_RESTORE, TE_PH_BEFORE});
      if (own_possible && te_cover[lat-1][p][0][port][1] == 0)
        tb_error($sformatf("mem%0d: no read of the word in flight on port %s in phase %s on the engine's port",
                           s, port ? "B" : "A", te_phase_name(p)));
      if (slot_two_port(s) && te_cover[lat-1][p][0][port][0] == 0)
        tb_error($sformatf("mem%0d: no read of the word in flight on port %s in phase %s while the other port ran the word",
                           s, port ? "B" : "A", te_phase_name(p)));
    end
endtask

// Each source with each class on every port, a flag change across every
// switch of source, and on two ports every pair of different sources in
// one cycle
task automatic esrc_cover_check(int s);
  for (int p = 0; p <= slot_two_port(s); p++) begin
    string port;
    port = p ? "B" : "A";
    for (int x = ESRC_MACRO; x <= ESRC_FLIGHT; x++)
      for (int k = 0; k < ESRC_KINDS; k++)
        if (esrc_reads[s][p][x][k] == 0)
          tb_error($sformatf("mem%0d port %s: no %s read of a %s word", s, port,
                             esrc_source_name(x), esrc_kind_name(k)));
    tb_check(esrc_spare_late[s][p] > 0,
             $sformatf("mem%0d port %s: no read of the spare word in flight after its CPL", s,
                       port));
    for (int a = 0; a < ESRC_FLAGS; a++)
      for (int b = 0; b < ESRC_FLAGS; b++)
        if (a != b && esrc_switch[s][p][a][b] == 0)
          tb_error($sformatf("mem%0d port %s: no switch of source from a read %s to one %s in the next cycle",
                             s, port, esrc_flag_name(a), esrc_flag_name(b)));
    $display("mem%0d port %s spare word in flight read %0d times after its CPL", s, port,
             esrc_spare_late[s][p]);
    for (int x = 0; x < ESRC_SOURCES; x++)
      $display("mem%0d port %s %s reads by class: %5d %5d %5d %5d", s, port,
               march_pad(esrc_source_name(x), 18), esrc_reads[s][p][x][0],
               esrc_reads[s][p][x][1], esrc_reads[s][p][x][2], esrc_reads[s][p][x][3]);
  end
  if (!slot_two_port(s)) return;
  for (int a = ESRC_MACRO; a <= ESRC_FLIGHT; a++)
    for (int b = ESRC_MACRO; b <= ESRC_FLIGHT; b++)
      if (a != b && esrc_pair[s][a][b] == 0)
        tb_error($sformatf("mem%0d: port A never read %s while port B read %s", s,
                           esrc_source_name(a), esrc_source_name(b)));
endtask

// Every placed word as placed: the engine restores each raw codeword, no
// read corrects the array, and the unused bit keeps its value
task automatic esrc_contents(ref int slots[$]);
  foreach (slots[i]) begin
    int        s = slots[i];
    int        bad;
    bit [71:0] seen;
    bad = 0;
    foreach (esrc_cells[s][a])
      if (mem[s].peek(a) !== esrc_cells[s][a]) begin
        bad++;
        if (bad <= 4)
          tb_error($sformatf("mem%0d word %0d holds %h, placed %h", s, a, mem[s].peek(a),
                             esrc_cells[s][a]));
      end
    enter_test_mode(s);
    foreach (esrc_spares[s][n]) begin
      int a = esrc_spares[s][n];
      backdoor_read(s, a, seen, 1'b0, $sformatf("mem%0d raw read of spare word %0d", s, a));
      tb_check(seen == 72'(esrc_words[s][a].codeword),
               $sformatf("mem%0d spare word %0d reads %h raw after the runs, written %h", s, a,
                         seen, esrc_words[s][a].codeword));
    end
    reg_write(SM_REG_TESTMODE, 32'd0);
    wait_status_bit(8, 1'b0, 200, $sformatf("mem%0d test mode off", s));
  end
endtask

// ============================================================================
// Test
// ============================================================================
// Single-port slots run on port A at the peak and at 3 in 64. Two-port
// slots run on port A and port B at the peak and alternating at 3 in 64,
// each with port B's stream another step ahead of port A's.
task automatic ecc_source_switch();
  int slots[$];
  ecc_slot_list(slots);
  tb_check(slots.size() > 0, "no ECC slot in this table");
  foreach (slots[i])
    if (slot_words(slots[i]) < ESRC_WORDS) begin
      tb_error($sformatf("mem%0d has fewer than %0d words", slots[i], ESRC_WORDS));
      return;
    end
  esrc_errors = 0;
  esrc_taken  = 0;
  esrc_cover_clear();
  te_owners_default('1);
  esrc_setup(slots);
  esrc_mission(slots);

  foreach (slots[i]) begin
    int s = slots[i];
    te_cover_clear();
    if (slot_two_port(s)) begin
      esrc_run(s, SM_TE_PORT_A, 16, 16, 1);
      esrc_run(s, SM_TE_PORT_B, 16, 16, 2);
      esrc_run(s, SM_TE_PORT_ALT, 3, 64, 3);
    end else begin
      esrc_run(s, SM_TE_PORT_A, 16, 16, 0);
      esrc_run(s, SM_TE_PORT_A, 3, 64, 0);
    end
    esrc_phases(s);
    esrc_cover_check(s);
  end

  esrc_contents(slots);
  if (esrc_errors > 12) tb_error($sformatf("%0d read errors in all", esrc_errors));
  $display("ECC sources: %0d reads checked, %0d wrong, %0d cycles", esrc_taken, esrc_errors,
           cycle);
  foreach (slots[i]) mission_col[slots[i]] = -1;
  mission_spare_clear();
  te_owners_default('1);
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_ecc_sources_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ecc_source_switch": ecc_source_switch();
    default:             found = 1'b0;
  endcase
endtask
