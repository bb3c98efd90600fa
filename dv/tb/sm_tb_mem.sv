// ============================================================================
// sm_tb_mem.sv : fault-injecting SRAM macro model
// ============================================================================
`timescale 1ns/1ps

// ============================================================================
// Array contents and faults
// ============================================================================
package sm_tb_mem_pkg;
  import sm_tb_pkg::*;
  import sm_fault_pkg::*;

  typedef bit [SM_PHYS_W-1:0] phys_word_t;

  class sm_mem_store;
    int         slot;
    int         words;
    int         width;
    int         two_port;
    int         rd_lat;
    phys_word_t cells[];

    // faults, indexed by the addresses they concern
    fault_t     faults[$];
    longint     drf_written[$];       // last write cycle of each DRF victim
    int         af_target[int];       // address decoder remap
    int         b_af_target[int];     // port B's own decoder remap
    fault_t     b_read[$];            // port B sense path, stuck bits
    fault_t     b_write[$];           // port B write drivers, stuck bits
    int         by_victim[int][$];    // fault indices with this victim address
    int         by_aggressor[int][$]; // coupling indices with this aggressor address

    // access counters
    int unsigned writes;              // both ports
    int unsigned reads;               // port A reads
    int unsigned reads_b;             // port B reads of two-port macros
    longint      last_access_cycle;
    longint      last_write_cycle;
    int unsigned bad_accesses;        // X enables or out-of-range addresses

    // read data pins above the spare column, which have no cells
    phys_word_t  above_width;

    function new(int slot);
      this.slot     = slot;
      this.words    = slot_words(slot);
      this.width    = slot_width(slot);
      this.two_port = slot_two_port(slot);
      this.rd_lat   = slot_rd_lat(slot);
      cells         = new[words];
      fill_random($urandom);
      last_access_cycle = -1;
      last_write_cycle  = -1;
    endfunction

    // ------------------------------------------------------------------------
    // Contents
    // ------------------------------------------------------------------------
    function void fill(phys_word_t value);
      phys_word_t mask = slot_phys_mask(slot);
      foreach (cells[i]) cells[i] = value & mask;
    endfunction

    function void fill_random(int unsigned seed);
      phys_word_t  mask = slot_phys_mask(slot);
      int unsigned state = seed;
      foreach (cells[i]) begin
        phys_word_t  word;
        int unsigned mixed;
        for (int k = 0; k < SM_PHYS_W; k += 32) begin
          state = state * 1664525 + 1013904223;
          mixed = state ^ (state >> 11);
          word  = (word << 32) | phys_word_t'(mixed);
        end
        cells[i] = word & mask;
      end
    endfunction

    // Raw cell contents, as a read without address remap would see them
    function phys_word_t peek(int addr);
      if (addr < 0 || addr >= words) begin
        tb_error($sformatf("mem%0d peek beyond the array: %0d", slot, addr));
        return '0;
      end
      decay(addr);
      return stuck(addr, cells[addr]);
    endfunction

    // Raw store, no fault triggered
    function void poke(int addr, phys_word_t value);
      if (addr < 0 || addr >= words) begin
        tb_error($sformatf("mem%0d poke beyond the array: %0d", slot, addr));
        return;
      end
      cells[addr] = value & slot_phys_mask(slot);
      foreach (faults[i])
        if (faults[i].kind == FK_DRF && faults[i].addr == addr) drf_written[i] = cycle;
    endfunction

    function void reset_counters();
      writes       = 0;
      reads        = 0;
      reads_b      = 0;
      bad_accesses = 0;
    endfunction

    // ------------------------------------------------------------------------
    // Faults
    // ------------------------------------------------------------------------
    function void clear_faults();
      faults.delete();
      drf_written.delete();
      af_target.delete();
      b_af_target.delete();
      b_read.delete();
      b_write.delete();
      by_victim.delete();
      by_aggressor.delete();
    endfunction

    function void add_fault(fault_t f);
      int index;
      if (f.slot != slot) begin
        tb_error($sformatf("mem%0d given a fault of slot %0d", slot, f.slot));
        return;
      end
      if (f.addr < 0 || f.addr >= words || f.bit_idx < 0 || f.bit_idx > width) begin
        tb_error($sformatf("mem%0d fault outside the array: %s", slot, fault_name(f)));
        return;
      end
      if (f.kind inside {FK_B_AF, FK_B_RD, FK_B_WD} && two_port == 0) begin
        tb_error($sformatf("mem%0d port-B fault on a single-port macro: %s", slot, fault_name(f)));
        return;
      end
      case (f.kind)
        FK_B_AF: begin
          if (f.aggr_addr < 0 || f.aggr_addr >= words) begin
            tb_error($sformatf("mem%0d fault outside the array: %s", slot, fault_name(f)));
            return;
          end
          b_af_target[f.addr] = f.aggr_addr;
          return;
        end
        FK_B_RD: begin
          b_read.push_back(f);
          return;
        end
        FK_B_WD: begin
          b_write.push_back(f);
          return;
        end
        default: ;
      endcase
      index = faults.size();
      faults.push_back(f);
      drf_written.push_back(cycle);
      case (f.kind)
        FK_AF: af_target[f.addr] = f.aggr_addr;
        FK_CFIN, FK_CFID: begin
          by_aggressor[f.aggr_addr].push_back(index);
          by_victim[f.addr].push_back(index);
        end
        default: by_victim[f.addr].push_back(index);
      endcase
    endfunction

    // port B's decoder first, then the array's own
    function int map_address(int addr, bit port_b = 1'b0);
      if (port_b && b_af_target.exists(addr)) addr = b_af_target[addr];
      else if (af_target.exists(addr)) return af_target[addr];
      return addr;
    endfunction

    // Stuck-at cells override whatever is stored
    function phys_word_t stuck(int addr, phys_word_t value);
      if (by_victim.exists(addr)) begin
        int list[$] = by_victim[addr];
        foreach (list[k]) if (faults[list[k]].kind == FK_SAF)
          value[faults[list[k]].bit_idx] = faults[list[k]].value;
      end
      return value;
    endfunction

    // Retention loss is applied when the word is next touched
    function void decay(int addr);
      int list[$];
      if (!by_victim.exists(addr)) return;
      list = by_victim[addr];
      foreach (list[k]) begin
        int     index = list[k];
        fault_t f     = faults[index];
        if (f.kind == FK_DRF && cells[addr][f.bit_idx] == f.value &&
            longint'(cycle) - drf_written[index] >= longint'(f.delay))
          cells[addr][f.bit_idx] = ~f.value;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Macro accesses
    // ------------------------------------------------------------------------
    function phys_word_t read(int addr, bit port_b = 1'b0);
      int         target = map_address(addr, port_b);
      phys_word_t value;
      last_access_cycle = cycle;
      decay(target);
      value = stuck(target, cells[target]);
      if (port_b) foreach (b_read[i]) value[b_read[i].bit_idx] = b_read[i].value;
      return value | (above_width & ~slot_phys_mask(slot));
    endfunction

    function void write(int addr, phys_word_t data, phys_word_t mask, bit port_b = 1'b0);
      int         target = map_address(addr, port_b);
      phys_word_t old_word;
      phys_word_t new_word;
      int         list[$];

      if (port_b)
        foreach (b_write[i]) if (mask[b_write[i].bit_idx]) data[b_write[i].bit_idx] = b_write[i].value;

      last_access_cycle = cycle;
      last_write_cycle  = cycle;
      mask &= slot_phys_mask(slot);
      decay(target);
      old_word = stuck(target, cells[target]);
      new_word = (old_word & ~mask) | (data & mask);

      // stuck-at and transition faults of this word
      if (by_victim.exists(target)) list = by_victim[target];
      foreach (list[k]) begin
        int     index = list[k];
        fault_t f     = faults[index];
        case (f.kind)
          FK_SAF: new_word[f.bit_idx] = f.value;
          FK_TF:
            if (mask[f.bit_idx] && old_word[f.bit_idx] == ~f.value && new_word[f.bit_idx] == f.value)
              new_word[f.bit_idx] = old_word[f.bit_idx];
          FK_DRF:
            if (mask[f.bit_idx]) drf_written[index] = cycle;
          default: ;
        endcase
      end
      cells[target] = new_word;

      // coupling from the bits that changed, in list order
      list.delete();
      if (by_aggressor.exists(target)) list = by_aggressor[target];
      foreach (list[k]) begin
        fault_t f = faults[list[k]];
        if (old_word[f.aggr_bit] != new_word[f.aggr_bit] && new_word[f.aggr_bit] == f.value) begin
          decay(f.addr);
          if (f.kind == FK_CFIN) cells[f.addr][f.bit_idx] = ~cells[f.addr][f.bit_idx];
          else                   cells[f.addr][f.bit_idx] = f.value2;
          cells[f.addr] = stuck(f.addr, cells[f.addr]);
        end
      end
    endfunction

  endclass

  sm_mem_store mem[SM_SLOTS];

endpackage

// ============================================================================
// Pin model
// ============================================================================
module sm_tb_mem
  import sm_tb_pkg::*;
  import sm_tb_mem_pkg::*;
#(
    parameter int SLOT = 0
) (
    input  logic                 clk,
    input  logic                 por_n,
    input  logic                 mem_en,
    input  logic                 mem_we,
    input  logic [SM_ADDR_W-1:0] mem_addr,
    input  logic [SM_PHYS_W-1:0] mem_wdata,
    input  logic [SM_PHYS_W-1:0] mem_wmask,
    output logic [SM_PHYS_W-1:0] mem_rdata,
    input  logic                 mem_b_en,
    input  logic                 mem_b_we,
    input  logic [SM_ADDR_W-1:0] mem_b_addr,
    input  logic [SM_PHYS_W-1:0] mem_b_wdata,
    input  logic [SM_PHYS_W-1:0] mem_b_wmask,
    output logic [SM_PHYS_W-1:0] mem_b_rdata
);
  localparam int WORDS    = sm_cfg_words(SLOT);
  localparam bit TWO_PORT = (sm_cfg_two_port(SLOT) != 0);
  localparam int RD_LAT   = sm_cfg_rd_lat(SLOT);

  sm_mem_store store;

  bit         glitch_check = 1'b1;
  bit         rdata_x_when_idle;
  phys_word_t stage_data   [2];
  bit         stage_valid  [2];
  realtime    edge_time     = -1.0;
  realtime    por_fall_time = -1.0;

  initial begin
    store     = new(SLOT);
    mem[SLOT] = store;
    if ($test$plusargs("MEM_RDATA_X")) rdata_x_when_idle = 1'b1;
    if ($test$plusargs("NO_GLITCH_CHECK")) glitch_check = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Pin checks
  // --------------------------------------------------------------------------
  function automatic bit enables_known();
    if (mem_en === 1'bx || mem_en === 1'bz) return 1'b0;
    if (mem_en === 1'b1 && (mem_we === 1'bx || mem_we === 1'bz)) return 1'b0;
    if (mem_b_en === 1'bx || mem_b_en === 1'bz) return 1'b0;
    if (mem_b_en === 1'b1 && (mem_b_we === 1'bx || mem_b_we === 1'bz)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit address_ok(logic [SM_ADDR_W-1:0] addr, string port);
    if ($isunknown(addr)) begin
      tb_error($sformatf("mem%0d %s access with unknown address", SLOT, port));
      return 1'b0;
    end
    if (int'(addr) >= WORDS) begin
      tb_error($sformatf("mem%0d %s access beyond the word count: %0d >= %0d", SLOT, port,
                         addr, WORDS));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit write_ok(logic [SM_ADDR_W-1:0] addr, logic [SM_PHYS_W-1:0] wdata,
                                  logic [SM_PHYS_W-1:0] wmask, string port);
    if ($isunknown(wmask)) begin
      tb_error($sformatf("mem%0d %s write with unknown bit mask", SLOT, port));
      return 1'b0;
    end
    if ($isunknown(wdata & wmask)) begin
      tb_error($sformatf("mem%0d %s write with unknown data under the mask at %0d", SLOT, port,
                         addr));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Access at the edge
  // --------------------------------------------------------------------------
  // Both ports read before either writes, so a read and a write of one
  // address in one cycle return the old data.
  always @(posedge clk) begin
    phys_word_t read_data[2];
    bit         read_now [2];
    bit         write_a;
    bit         write_b;

    edge_time = $realtime;
    read_now  = '{1'b0, 1'b0};
    read_data = '{'0, '0};
    write_a   = 1'b0;
    write_b   = 1'b0;

    if (armed && !enables_known()) begin
      tb_error($sformatf("mem%0d enable unknown: en=%b we=%b b_en=%b b_we=%b", SLOT, mem_en,
                         mem_we, mem_b_en, mem_b_we));
      store.bad_accesses++;
    end else if (store != null && armed) begin
      if (!TWO_PORT && (mem_b_en === 1'b1 || mem_b_we === 1'b1)) begin
        tb_error($sformatf("mem%0d port B driven on a single-port macro", SLOT));
        store.bad_accesses++;
      end

      if (mem_en === 1'b1) begin
        if (!address_ok(mem_addr, "port A")) store.bad_accesses++;
        else if (mem_we === 1'b1) write_a = write_ok(mem_addr, mem_wdata, mem_wmask, "port A");
        else begin
          read_data[0] = store.read(int'(mem_addr));
          read_now[0]  = 1'b1;
          store.reads++;
        end
      end

      if (TWO_PORT && mem_b_en === 1'b1) begin
        if (!address_ok(mem_b_addr, "port B")) store.bad_accesses++;
        else if (mem_b_we === 1'b1)
          write_b = write_ok(mem_b_addr, mem_b_wdata, mem_b_wmask, "port B");
        else begin
          read_data[1] = store.read(int'(mem_b_addr), 1'b1);
          read_now[1]  = 1'b1;
          store.reads_b++;
        end
      end

      if (write_a && write_b && mem_addr == mem_b_addr) begin
        tb_error($sformatf("mem%0d both ports write word %0d in one cycle", SLOT, mem_addr));
        store.bad_accesses++;
      end
      if (write_a) begin
        store.write(int'(mem_addr), phys_word_t'(mem_wdata), phys_word_t'(mem_wmask));
        store.writes++;
      end
      if (write_b) begin
        store.write(int'(mem_b_addr), phys_word_t'(mem_b_wdata), phys_word_t'(mem_b_wmask), 1'b1);
        store.writes++;
      end
    end

    // read data after the macro latency
    if (RD_LAT == 1) begin
      if (read_now[0]) mem_rdata <= read_data[0];
      else if (rdata_x_when_idle) mem_rdata <= 'x;
      if (read_now[1]) mem_b_rdata <= read_data[1];
      else if (rdata_x_when_idle || !TWO_PORT) mem_b_rdata <= 'x;
    end else begin
      if (stage_valid[0]) mem_rdata <= stage_data[0];
      else if (rdata_x_when_idle) mem_rdata <= 'x;
      if (stage_valid[1]) mem_b_rdata <= stage_data[1];
      else if (rdata_x_when_idle || !TWO_PORT) mem_b_rdata <= 'x;
      stage_valid <= read_now;
      stage_data  <= read_data;
    end
  end

  // --------------------------------------------------------------------------
  // Macro pins change only at clock edges
  // --------------------------------------------------------------------------
  // A reset that reaches the macro pins between edges could corrupt a word
  // inside its setup window, so any change away from an edge is an error.
  // The asynchronous assertion of por_n is the one exception.
  always @(negedge por_n) por_fall_time = $realtime;

  always @(mem_en or mem_we or mem_addr or mem_b_en or mem_b_we or mem_b_addr) begin
    if (armed && glitch_check && por_n === 1'b1 && $realtime != edge_time &&
        $realtime != por_fall_time)
      tb_error($sformatf(
               "mem%0d pins changed between clock edges: en=%b we=%b addr=%0d b_en=%b b_we=%b b_addr=%0d",
               SLOT, mem_en, mem_we, mem_addr, mem_b_en, mem_b_we, mem_b_addr));
  end

  always @(mem_wdata or mem_wmask or mem_b_wdata or mem_b_wmask) begin
    if (armed && glitch_check && por_n === 1'b1 && (mem_en === 1'b1 || mem_b_en === 1'b1) &&
        $realtime != edge_time && $realtime != por_fall_time)
      tb_error($sformatf("mem%0d write data changed between clock edges", SLOT));
  end

endmodule
