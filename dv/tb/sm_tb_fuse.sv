// ============================================================================
// sm_tb_fuse.sv : program-once fuse array model
// ============================================================================
`timescale 1ns/1ps

// ============================================================================
// Array contents and settings
// ============================================================================
package sm_tb_fuse_pkg;
  import sm_tb_pkg::*;

  typedef struct {
    int        addr;
    bit [31:0] data;
    longint    start;
    bit        finished;
    bit [31:0] burnt;       // bits this request left programmed
    bit        dropped;     // fell before its done
  } fuse_pgm_t;

  // Bits left programmed by an unplanned request that falls before its done
  typedef enum int {
    FUSE_DROP_PART,         // a random, non-empty part
    FUSE_DROP_NONE,
    FUSE_DROP_ALL
  } fuse_drop_e;

  // Set course of one program request, found by its address and data. In
  // cycle `at` of the request, its first cycle counted as 0, the bits are
  // programmed when `burn` is set, and fuse_pgm_done is high in the same
  // cycle when `done` is set. Without done the request is never answered.
  typedef struct {
    int        addr;
    bit [31:0] data;
    int        at;
    bit        burn;
    bit        done;
  } fuse_plan_t;

  class sm_fuse_store;
    bit [31:0] cells[SM_FUSE_RECORDS];

    // timing, in clk cycles
    int         rd_lat_min = 1;
    int         rd_lat_max = 4;
    int         pgm_min    = 6;
    int         pgm_max    = 20;
    bit         never_ack;
    bit         drop_ok;                    // a dropped request is expected (core reset)
    fuse_drop_e drop_burn  = FUSE_DROP_PART;
    fuse_plan_t plans[$];                   // waiting for their request

    // handshake
    int last_drop_high;   // cycles a dropped program request was high

    // log
    int        reads;
    int        read_addrs[$];
    longint    last_read_cycle;
    fuse_pgm_t programs[$];
    int        partial;

    function new();
      clear();
    endfunction

    function void clear();
      foreach (cells[i]) cells[i] = '0;
      plans.delete();
      reset_log();
    endfunction

    function void reset_log();
      reads = 0;
      read_addrs.delete();
      programs.delete();
      partial         = 0;
      last_read_cycle = -1;
      last_drop_high  = 0;
    endfunction

    function void preload(int addr, bit [31:0] value);
      if (addr < 0 || addr >= SM_FUSE_RECORDS) begin
        tb_error($sformatf("fuse preload beyond the array: %0d", addr));
        return;
      end
      cells[addr] = value;
    endfunction

    // Records from 0 up that are not free
    function int used();
      int n = 0;
      foreach (cells[i]) if (cells[i] != '0) n = i + 1;
      return n;
    endfunction

    function int pick_latency(int lo, int hi);
      if (hi <= lo) return lo < 1 ? 1 : lo;
      return $urandom_range(hi, lo);
    endfunction

    // Course of the next request of this record and data
    function void plan(int addr, bit [31:0] data, int at, bit burn, bit done);
      fuse_plan_t p;
      if (at < 1 || (done && !burn)) begin
        tb_error($sformatf("fuse plan of record %0d: cycle %0d, burn %b, done %b", addr, at, burn,
                           done));
        return;
      end
      p.addr = addr;
      p.data = data;
      p.at   = at;
      p.burn = burn;
      p.done = done;
      plans.push_back(p);
    endfunction

    // Takes the plan of a request, if there is one
    function bit take_plan(int addr, bit [31:0] data, output fuse_plan_t p);
      foreach (plans[i])
        if (plans[i].addr == addr && plans[i].data == data) begin
          p = plans[i];
          plans.delete(i);
          return 1'b1;
        end
      return 1'b0;
    endfunction

    function bit [31:0] drop_bits(bit [31:0] data);
      bit [31:0] burnt;
      case (drop_burn)
        FUSE_DROP_NONE: return '0;
        FUSE_DROP_ALL:  return data;
        default: begin
          burnt = data & 32'($urandom);
          // at least one bit, so the record is never left free
          if (burnt == '0) burnt = data & -data;
          return burnt;
        end
      endcase
    endfunction
  endclass

  sm_fuse_store fuse;

endpackage

// ============================================================================
// Pin model
// ============================================================================
// A read takes a few cycles from the request to the one-cycle valid. A
// program request burns its 1 bits after the program time and answers with a
// one-cycle done. A power-on reset that falls during a program leaves a
// random part of the requested bits burnt, as a real array would. A planned
// request burns its bits in a set cycle, with or without its done, and a
// request that the block withdraws may still have been programmed.
module sm_tb_fuse
  import sm_tb_pkg::*;
  import sm_tb_fuse_pkg::*;
(
    input  logic                      clk,
    input  logic                      por_n,
    input  logic                      rst_n,
    input  logic                      fuse_rd_req,
    input  logic [SM_FUSE_ADDR_W-1:0] fuse_rd_addr,
    output logic [31:0]               fuse_rd_data,
    output logic                      fuse_rd_valid,
    input  logic                      fuse_pgm_req,
    input  logic [SM_FUSE_ADDR_W-1:0] fuse_pgm_addr,
    input  logic [31:0]               fuse_pgm_data,
    output logic                      fuse_pgm_done
);
  sm_fuse_store store;

  bit         rd_busy;
  bit         rd_rest;
  bit         rd_gap;
  bit         pgm_gap;
  int         rd_count;
  int         rd_addr;
  bit         pgm_busy;
  bit         pgm_rest;
  int         pgm_count;
  int         pgm_addr;
  bit [31:0]  pgm_data;
  int         pgm_index;
  int         pgm_age;
  bit         pgm_planned;
  fuse_plan_t pgm_plan;
  int         commit_due;
  bit         core_reset_seen;

  initial begin
    store         = new();
    if (fuse == null) fuse = store;
    fuse_rd_data  = '0;
    fuse_rd_valid = 1'b0;
    fuse_pgm_done = 1'b0;
    commit_due    = -1;
  end

  // --------------------------------------------------------------------------
  // Power-on reset
  // --------------------------------------------------------------------------
  always @(negedge por_n) begin
    if (pgm_busy) begin
      bit [31:0] burnt;
      burnt = pgm_data & 32'($urandom);
      // at least one bit, so the record is never left free
      if (burnt == '0) burnt = pgm_data & -pgm_data;
      store.cells[pgm_addr] |= burnt;
      store.partial++;
      tb_note($sformatf("fuse record %0d cut short by por_n: %08h of %08h burnt", pgm_addr, burnt,
                        pgm_data));
    end
    rd_busy       = 1'b0;
    rd_rest       = 1'b0;
    rd_gap        = 1'b0;
    pgm_busy      = 1'b0;
    pgm_rest      = 1'b0;
    pgm_gap       = 1'b0;
    pgm_planned   = 1'b0;
    commit_due    = -1;
    fuse_rd_valid = 1'b0;
    fuse_pgm_done = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    fuse_rd_valid <= 1'b0;
    if (por_n !== 1'b1) begin
      rd_busy = 1'b0;
      rd_rest = 1'b0;
    end else if (rd_rest) begin
      rd_rest = 1'b0;
      rd_gap  = 1'b1;
    end else if (rd_gap && fuse_rd_req === 1'b1) begin
      rd_gap = 1'b0;
      tb_error($sformatf("fuse read request did not fall after the data of record %0d", rd_addr));
    end else if (rd_busy) begin
      if (fuse_rd_req !== 1'b1)
        tb_error($sformatf("fuse read request of record %0d dropped before valid", rd_addr));
      else if (int'(fuse_rd_addr) != rd_addr)
        tb_error($sformatf("fuse read address moved from %0d to %0d before valid", rd_addr,
                           fuse_rd_addr));
      rd_count--;
      if (rd_count <= 0) begin
        fuse_rd_valid <= 1'b1;
        fuse_rd_data  <= store.cells[rd_addr];
        rd_busy = 1'b0;
        rd_rest = 1'b1;
      end
    end else if (rd_gap) rd_gap = 1'b0;
    else if (fuse_rd_req === 1'b1) begin
      if ($isunknown(fuse_rd_addr)) tb_error("fuse read with unknown address");
      else begin
        rd_addr  = int'(fuse_rd_addr);
        rd_count = store.pick_latency(store.rd_lat_min, store.rd_lat_max);
        rd_busy  = 1'b1;
        store.reads++;
        store.read_addrs.push_back(rd_addr);
        store.last_read_cycle = longint'(cycle);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Program port
  // --------------------------------------------------------------------------
  // Each request is checked against the two-step rule: all bits but COMMIT
  // into a free record, then COMMIT alone into the same record.
  function automatic void check_program(int addr, bit [31:0] data);
    if (data[SM_FR_COMMIT]) begin
      if (data != (32'h1 << SM_FR_COMMIT))
        tb_error($sformatf("fuse program of record %0d sets COMMIT with other bits: %08h", addr,
                           data));
      else if (commit_due != addr)
        tb_error($sformatf("fuse COMMIT of record %0d without its first request", addr));
      commit_due = -1;
    end else begin
      if (commit_due >= 0 && !core_reset_seen)
        tb_error($sformatf("fuse record %0d left without COMMIT before record %0d", commit_due,
                           addr));
      core_reset_seen = 1'b0;
      if (store.cells[addr] != '0)
        tb_error($sformatf("fuse program into record %0d, which is not free (%08h)", addr,
                           store.cells[addr]));
      commit_due = addr;
    end
  endfunction

  // The planned burn of cycle `at` happens at the edge that ends cycle at-1,
  // so the bits and the done are seen from cycle `at` on.
  // Returns 1 when the done is to be given
  function automatic bit plan_step();
    if (!pgm_planned || !pgm_plan.burn || pgm_age != pgm_plan.at - 1) return 1'b0;
    store.cells[pgm_addr] |= pgm_data;
    store.programs[pgm_index].burnt = pgm_data;
    tb_note($sformatf("fuse record %0d: %08h programmed in cycle %0d of its request%s", pgm_addr,
                      pgm_data, pgm_plan.at, pgm_plan.done ? ", with done" : ", no done"));
    if (!pgm_plan.done) return 1'b0;
    store.programs[pgm_index].finished = 1'b1;
    pgm_busy    = 1'b0;
    pgm_planned = 1'b0;
    pgm_rest    = 1'b1;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    fuse_pgm_done <= 1'b0;

    // a core reset ends the program, so its record may stay without COMMIT
    if (rst_n !== 1'b1) core_reset_seen = 1'b1;

    if (por_n !== 1'b1) begin
      pgm_busy    = 1'b0;
      pgm_rest    = 1'b0;
      pgm_planned = 1'b0;
    end else if (pgm_rest) begin
      pgm_rest = 1'b0;
      pgm_gap  = 1'b1;
    end else if (pgm_gap && fuse_pgm_req === 1'b1) begin
      pgm_gap = 1'b0;
      tb_error($sformatf("fuse program request did not fall after done of record %0d", pgm_addr));
    end else if (pgm_busy) begin
      if (fuse_pgm_req !== 1'b1) begin
        store.last_drop_high = int'(longint'(cycle) - store.programs[pgm_index].start);
        store.programs[pgm_index].dropped = 1'b1;
        if (pgm_planned) begin
          // the plan has decided the bits, so only the drop is checked
          if (!store.drop_ok && store.last_drop_high != SM_FUSE_PGM_TIMEOUT)
            tb_error($sformatf("fuse program request of record %0d dropped before done after %0d cycles",
                               pgm_addr, store.last_drop_high));
        end else if (!store.never_ack) begin
          // a dropped request leaves part of its bits burnt
          bit [31:0] burnt;
          if (!store.drop_ok)
            tb_error($sformatf("fuse program request of record %0d dropped before done", pgm_addr));
          burnt = store.drop_bits(pgm_data);
          store.cells[pgm_addr] |= burnt;
          store.programs[pgm_index].burnt = burnt;
          if (burnt != '0) store.partial++;
        end
        pgm_busy    = 1'b0;
        pgm_planned = 1'b0;
        commit_due  = -1;
      end else begin
        if (int'(fuse_pgm_addr) != pgm_addr || fuse_pgm_data !== pgm_data)
          tb_error($sformatf("fuse program request changed before done: %0d %08h to %0d %08h",
                             pgm_addr, pgm_data, fuse_pgm_addr, fuse_pgm_data));
        pgm_age++;
        if (pgm_planned) begin
          if (plan_step()) fuse_pgm_done <= 1'b1;
        end else if (!store.never_ack) begin
          pgm_count--;
          if (pgm_count <= 0) begin
            store.cells[pgm_addr] |= pgm_data;
            store.programs[pgm_index].burnt    = pgm_data;
            store.programs[pgm_index].finished = 1'b1;
            fuse_pgm_done <= 1'b1;
            pgm_busy = 1'b0;
            pgm_rest = 1'b1;
          end
        end
      end
    end else if (pgm_gap) pgm_gap = 1'b0;
    else if (fuse_pgm_req === 1'b1) begin
      fuse_pgm_t p;
      if ($isunknown({fuse_pgm_addr, fuse_pgm_data})) tb_error("fuse program with unknown address or data");
      else begin
        pgm_addr    = int'(fuse_pgm_addr);
        pgm_data    = fuse_pgm_data;
        pgm_count   = store.pick_latency(store.pgm_min, store.pgm_max);
        pgm_age     = 0;
        pgm_busy    = 1'b1;
        pgm_planned = store.take_plan(pgm_addr, pgm_data, pgm_plan);
        check_program(pgm_addr, pgm_data);
        p.addr     = pgm_addr;
        p.data     = pgm_data;
        p.start    = longint'(cycle);
        p.finished = 1'b0;
        p.burnt    = '0;
        p.dropped  = 1'b0;
        pgm_index  = store.programs.size();
        store.programs.push_back(p);

        // a plan for cycle 1 programs at this very edge
        if (plan_step()) fuse_pgm_done <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs known
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (armed && por_n === 1'b1) begin
      if ($isunknown(fuse_rd_req)) tb_error("fuse read request unknown");
      if ($isunknown(fuse_pgm_req)) tb_error("fuse program request unknown");
    end
  end

endmodule
