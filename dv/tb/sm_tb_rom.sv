// ============================================================================
// sm_tb_rom.sv : fault-injecting ROM macro model
// ============================================================================
`timescale 1ns/1ps

// ============================================================================
// Image and faults
// ============================================================================
// A read selects word lines through the decoder, each selected word shows its
// cells with the cell and word-line faults applied, several selected words
// combine as the decoder fault says, and stuck bit lines act last.
//
// - RF_FLIP       cell (addr, bit_idx) reads inverted
// - RF_BITLINE    bit bit_idx of every word reads value
// - RF_WORDLINE   every bit of word addr reads value
// - RF_AF_OTHER   a read of addr selects word other instead
// - RF_AF_AND     a read of addr selects addr and other, wired AND
// - RF_AF_OR      a read of addr selects addr and other, wired OR
// - RF_AF_NONE    a read of addr selects no word and reads 0
// - RF_READ       read number `count` of word addr since the session start
//                 reads bit bit_idx inverted
// - RF_PASS       cell (addr, bit_idx) reads inverted in session pass
//                 `count` only, passes counted from the last clear_faults
//
// The last two count every read at the pins, so tests that use them keep
// the mission owner of that ROM idle.
package sm_tb_rom_pkg;
  import sm_tb_pkg::tb_error;
  import sm_ref_rom_pkg::*;

  typedef enum int {
    RF_FLIP     = 0,
    RF_BITLINE  = 1,
    RF_WORDLINE = 2,
    RF_AF_OTHER = 3,
    RF_AF_AND   = 4,
    RF_AF_OR    = 5,
    RF_AF_NONE  = 6,
    RF_READ     = 7,
    RF_PASS     = 8
  } rom_fault_kind_e;

  // Classes that act on every read, and all classes
  localparam int RF_KINDS     = 7;
  localparam int RF_ALL_KINDS = 9;

  typedef struct {
    rom_fault_kind_e kind;
    int              addr;
    int              bit_idx;
    int              other;
    bit              value;
    int              count;
  } rom_fault_t;

  function automatic string rom_fault_name(rom_fault_t f);
    return $sformatf("%s a%0d b%0d other%0d v%0d k%0d", f.kind.name(), f.addr, f.bit_idx, f.other,
                     f.value, f.count);
  endfunction

  class sm_rom_store;
    int          rom;
    int          words;
    int          width;
    int          rd_lat;
    rom_word_t   image[];
    rom_fault_t  faults[$];
    int unsigned reads;
    bit          must_idle;          // set while no read may reach the macro
    int unsigned idle_violations;

    // Read and pass counts of the indexed classes
    int          pass_index;         // sessions since the last clear_faults
    int          read_count[int];    // reads of each word since the session start

    function new(int rom);
      this.rom    = rom;
      this.words  = rom_words(rom);
      this.width  = rom_width(rom);
      this.rd_lat = rom_rd_lat(rom);
      image       = new[words];
      fill_random($urandom);
    endfunction

    // ------------------------------------------------------------------------
    // Image
    // ------------------------------------------------------------------------
    function void fill_random(int unsigned seed);
      rom_word_t   mask = rom_data_mask(rom);
      int unsigned state = seed;
      foreach (image[i]) begin
        rom_word_t   word = '0;
        int unsigned mixed;
        for (int k = 0; k < SM_DATA_W; k += 32) begin
          state = state * 1664525 + 1013904223;
          mixed = state ^ (state >> 11);
          word  = (word << 32) | rom_word_t'(mixed);
        end
        image[i] = word & mask;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Faults
    // ------------------------------------------------------------------------
    function void clear_faults();
      faults.delete();
      pass_index = 0;
      read_count.delete();
    endfunction

    // Counts from the start of a run
    function void restart();
      pass_index = 0;
      read_count.delete();
    endfunction

    // A session or an in-field pass of this ROM begins
    function void session_start();
      pass_index++;
      read_count.delete();
    endfunction

    function void add_fault(rom_fault_t f);
      if (f.addr < 0 || f.addr >= words || f.other < 0 || f.other >= words ||
          f.bit_idx < 0 || f.bit_idx >= width) begin
        tb_error($sformatf("rom%0d fault outside the array: %s", rom, rom_fault_name(f)));
        return;
      end
      faults.push_back(f);
    endfunction

    // A fault of the kind at a random place, another word than addr
    function rom_fault_t draw_fault(rom_fault_kind_e kind);
      rom_fault_t f;
      f.kind    = kind;
      f.addr    = $urandom_range(words - 1);
      f.bit_idx = $urandom_range(width - 1);
      f.value   = 1'($urandom);
      f.other   = f.addr;
      f.count   = (kind == RF_READ) ? $urandom_range(2, 1) : 1;
      if (words > 1)
        while (f.other == f.addr) f.other = $urandom_range(words - 1);
      return f;
    endfunction

    // ------------------------------------------------------------------------
    // Reads
    // ------------------------------------------------------------------------
    function rom_word_t cell_word(int addr);
      rom_word_t value = image[addr];
      foreach (faults[i]) begin
        if (faults[i].kind == RF_FLIP && faults[i].addr == addr)
          value[faults[i].bit_idx] = ~value[faults[i].bit_idx];
        if (faults[i].kind == RF_WORDLINE && faults[i].addr == addr)
          value = faults[i].value ? '1 : '0;
      end
      return value;
    endfunction

    // What read number k of addr in session pass p returns
    function rom_word_t indexed_value(int addr, int k, int p);
      rom_word_t result = value(addr);
      foreach (faults[i])
        if (faults[i].addr == addr &&
            ((faults[i].kind == RF_READ && faults[i].count == k) ||
             (faults[i].kind == RF_PASS && faults[i].count == p)))
          result[faults[i].bit_idx] = ~result[faults[i].bit_idx];
      return result & rom_data_mask(rom);
    endfunction

    // What a read of addr returns, without counting it. The indexed classes
    // are left out.
    function rom_word_t value(int addr);
      rom_word_t result;
      int        selected[$];
      bit        wired_or = 1'b0;
      selected.push_back(addr);
      foreach (faults[i]) if (faults[i].addr == addr)
        case (faults[i].kind)
          RF_AF_OTHER: selected = '{faults[i].other};
          RF_AF_AND:   selected.push_back(faults[i].other);
          RF_AF_OR: begin
            selected.push_back(faults[i].other);
            wired_or = 1'b1;
          end
          RF_AF_NONE:  selected.delete();
          default: ;
        endcase
      if (selected.size() == 0) result = '0;
      else begin
        result = cell_word(selected[0]);
        for (int k = 1; k < selected.size(); k++)
          result = wired_or ? (result | cell_word(selected[k])) : (result & cell_word(selected[k]));
      end
      foreach (faults[i])
        if (faults[i].kind == RF_BITLINE) result[faults[i].bit_idx] = faults[i].value;
      return result & rom_data_mask(rom);
    endfunction

    function rom_word_t read(int addr);
      int k;
      reads++;
      k = read_count.exists(addr) ? read_count[addr] + 1 : 1;
      read_count[addr] = k;
      return indexed_value(addr, k, pass_index);
    endfunction

    // Words that a read stream returns in session pass p, from the start of
    // that session, for the reference signature
    function void stream_words(const ref int stream[$], input int p, ref rom_word_t seen[$]);
      int counts[int];
      seen.delete();
      foreach (stream[i]) begin
        int addr = stream[i];
        counts[addr] = counts.exists(addr) ? counts[addr] + 1 : 1;
        seen.push_back(indexed_value(addr, counts[addr], p));
      end
    endfunction

    // Signature of a session pass over a sweep, faults included
    function rom_sig_t session_signature(int sweep, int p);
      int        stream[$];
      rom_word_t seen[$];
      rom_sig_t  sig = ROM_SIG_INIT;
      session_stream(words, sweep, stream);
      stream_words(stream, p, seen);
      foreach (seen[i]) sig = crc_word(sig, seen[i], width);
      return sig;
    endfunction

    // Signature of the fault-free image, as software computes ROM_EXP
    function rom_sig_t good_signature();
      return image_signature(image, width);
    endfunction

    // Every word as the reads see it, for the reference signature
    function void read_image(ref rom_word_t seen[]);
      seen = new[words];
      foreach (seen[i]) seen[i] = value(i);
    endfunction

  endclass

  sm_rom_store rom_store[SM_ROM_MAX];

endpackage

// ============================================================================
// Pin model
// ============================================================================
// Bits from the width up, and the whole bus in cycles without read data,
// carry random values that the collar must ignore.
module sm_tb_rom
  import sm_tb_pkg::tb_error;
  import sm_tb_pkg::armed;
  import sm_ref_rom_pkg::*;
  import sm_tb_rom_pkg::*;
#(
    parameter int ROM = 0
) (
    input  logic                 clk,
    input  logic                 mem_en,
    input  logic [SM_ADDR_W-1:0] mem_addr,
    output logic [SM_DATA_W-1:0] mem_rdata
);
  localparam int WORDS  = rom_words(ROM);
  localparam int RD_LAT = rom_rd_lat(ROM);

  sm_rom_store store;

  rom_word_t   stage_data;
  bit          stage_valid;
  realtime     edge_time = -1.0;

  initial begin
    store          = new(ROM);
    rom_store[ROM] = store;
    mem_rdata      = noise();
  end

  function automatic rom_word_t noise();
    return rom_word_t'({$urandom, $urandom, $urandom});
  endfunction

  // --------------------------------------------------------------------------
  // Read at the edge
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    bit        read_now;
    rom_word_t read_data;

    read_now  = 1'b0;
    read_data = '0;
    edge_time = $realtime;
    if (armed && $isunknown(mem_en)) tb_error($sformatf("rom%0d enable unknown", ROM));
    else if (mem_en === 1'b1) begin
      if (store.must_idle) begin
        store.idle_violations++;
        tb_error($sformatf("rom%0d read of word %0d while the ROM must be idle", ROM, mem_addr));
      end
      if ($isunknown(mem_addr)) tb_error($sformatf("rom%0d read with unknown address", ROM));
      else if (int'(mem_addr) >= WORDS)
        tb_error($sformatf("rom%0d read beyond the word count: %0d >= %0d", ROM, mem_addr, WORDS));
      else begin
        read_data = store.read(int'(mem_addr));
        read_now  = 1'b1;
      end
    end

    if (RD_LAT == 1) begin
      mem_rdata <= read_now ? (read_data | (noise() & ~rom_data_mask(ROM))) : noise();
    end else begin
      mem_rdata   <= stage_valid ? (stage_data | (noise() & ~rom_data_mask(ROM))) : noise();
      stage_valid <= read_now;
      stage_data  <= read_data;
    end
  end

  // --------------------------------------------------------------------------
  // Macro pins change only at clock edges
  // --------------------------------------------------------------------------
  always @(mem_en or mem_addr) begin
    if (armed && $realtime != edge_time && mem_en === 1'b1)
      tb_error($sformatf("rom%0d pins changed between clock edges: en=%b addr=%0d", ROM, mem_en,
                         mem_addr));
  end

endmodule
