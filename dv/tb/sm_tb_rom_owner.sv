// ============================================================================
// sm_tb_rom_owner.sv : mission owner of one ROM slot
// ============================================================================
`timescale 1ns/1ps

// ============================================================================
// Owner settings and counters
// ============================================================================
package sm_tb_rom_owner_pkg;
  import sm_tb_pkg::tb_error;
  import sm_ref_rom_pkg::*;

  typedef enum int {
    RQ_IDLE,
    RQ_STOPPING,
    RQ_DELAY,
    RQ_ACKED,
    RQ_IGNORE
  } rom_qstate_e;

  class sm_rom_owner;
    int          rom;
    int          words;

    // traffic settings
    bit          traffic_en;
    int          rate_pct = 100;     // 100 holds a request in every cycle
    int          addr_lo;
    int          addr_hi;

    // quiesce settings
    int          ack_delay = 3;
    bit          never_ack;
    bit          expect_mode;        // 0 destructive, 1 transparent
    bit          check_ready = 1'b1;
    bit          hold_in_test;       // requests held through test mode, never taken

    // counters
    int unsigned reads;
    int unsigned reads_checked;
    int unsigned mismatches;
    int unsigned quiesce_reqs;
    int unsigned acks;
    int unsigned max_wait;
    int unsigned waits;              // requests that waited at least one cycle
    int unsigned outstanding;
    int unsigned ready_low_in_mission;
    rom_qstate_e qstate;
    bit          req_mode;
    bit          in_test;

    function new(int rom);
      this.rom   = rom;
      this.words = rom_words(rom);
      addr_lo    = 0;
      addr_hi    = words - 1;
    endfunction

    function void reset_counters();
      reads                = 0;
      reads_checked        = 0;
      mismatches           = 0;
      quiesce_reqs         = 0;
      acks                 = 0;
      max_wait             = 0;
      waits                = 0;
      ready_low_in_mission = 0;
    endfunction

    function bit idle();
      return outstanding == 0;
    endfunction
  endclass

  sm_rom_owner rom_owner[SM_ROM_MAX];

endpackage

// ============================================================================
// Pin model
// ============================================================================
module sm_tb_rom_owner
  import sm_tb_pkg::*;
  import sm_ref_rom_pkg::rom_word_t;
  import sm_ref_rom_pkg::rom_rd_lat;
  import sm_tb_rom_pkg::sm_rom_store;
  import sm_tb_rom_pkg::rom_store;
  import sm_tb_rom_owner_pkg::*;
#(
    parameter int ROM = 0
) (
    input  logic                 clk,
    input  logic                 por_n,
    input  logic                 rst_n,
    output logic                 rom_req,
    output logic [SM_ADDR_W-1:0] rom_addr,
    input  logic                 rom_ready,
    input  logic                 rom_rvalid,
    input  logic [SM_DATA_W-1:0] rom_rdata,
    input  logic                 rom_quiesce_req,
    input  logic                 rom_quiesce_mode,
    output logic                 rom_quiesce_ack
);
  localparam int RD_LAT = rom_rd_lat(ROM);

  typedef struct {
    longint    due;
    int        addr;
    rom_word_t data;
  } rom_read_t;

  sm_rom_owner h;
  sm_rom_store store;
  rom_read_t   pending[$];

  logic        req;
  logic [13:0] addr;
  logic        ack;
  int unsigned wait_count;
  longint      edge_index;
  int unsigned quiet;
  longint      ack_edge;
  longint      qfall_edge;
  int          delay_count;
  bit          qreq_prev;

  assign rom_req         = req;
  assign rom_addr        = addr;
  assign rom_quiesce_ack = ack;

  initial begin
    h              = new(ROM);
    rom_owner[ROM] = h;
    req            = 1'b0;
    addr           = '0;
    ack            = 1'b0;
    edge_index     = 0;
    ack_edge       = -100;
    qfall_edge     = -100;
  end

  function automatic bit may_issue();
    case (h.qstate)
      RQ_IDLE, RQ_IGNORE: return 1'b1;
      RQ_DELAY, RQ_ACKED: return h.req_mode;
      default:            return 1'b0;
    endcase
  endfunction

  always @(posedge clk) begin
    bit        in_reset;
    bit        taken;
    rom_read_t entry;

    edge_index++;
    if (store == null) store = rom_store[ROM];
    in_reset = (por_n !== 1'b1) || (rst_n !== 1'b1);

    // Only por_n drops the reads in flight
    if (por_n !== 1'b1) pending.delete();
    if (in_reset) quiet = 0;
    else if (quiet < 1000) quiet++;

    // read data at exactly the read latency
    if (armed && rom_rvalid === 1'bx) tb_error($sformatf("rom owner%0d rvalid unknown", ROM));
    while (pending.size() > 0 && pending[0].due < edge_index) begin
      tb_error($sformatf("rom owner%0d read of %0d lost", ROM, pending[0].addr));
      void'(pending.pop_front());
    end
    if (pending.size() > 0 && pending[0].due == edge_index) begin
      entry = pending.pop_front();
      if (rom_rvalid !== 1'b1)
        tb_error($sformatf("rom owner%0d rvalid missing %0d cycles after the read of %0d", ROM,
                           RD_LAT, entry.addr));
      else begin
        h.reads_checked++;
        if (rom_rdata !== SM_DATA_W'(entry.data)) begin
          h.mismatches++;
          tb_error($sformatf("rom owner%0d read of %0d gave %h, image holds %h", ROM, entry.addr,
                             rom_rdata, entry.data));
        end
      end
    end else if (rom_rvalid === 1'b1) tb_error($sformatf("rom owner%0d rvalid without a read", ROM));

    // take of the request driven in the cycle that ended
    if (armed && rom_ready === 1'bx) tb_error($sformatf("rom owner%0d rom_ready unknown", ROM));
    taken = (req === 1'b1) && (rom_ready === 1'b1);
    if (taken) begin
      h.reads++;
      entry.due  = edge_index + longint'(RD_LAT);
      entry.addr = int'(addr);
      entry.data = (store != null) ? store.value(int'(addr)) : '0;
      pending.push_back(entry);
      if (wait_count > h.max_wait) h.max_wait = wait_count;
      if (wait_count > 0) h.waits++;
      if (h.in_test && rom_quiesce_req === 1'b1 && edge_index >= ack_edge + 2)
        tb_error($sformatf("rom owner%0d request taken while the ROM is in test mode", ROM));
      if (h.req_mode && h.qstate inside {RQ_DELAY, RQ_ACKED} && wait_count > 1)
        tb_error($sformatf("rom owner%0d request waited %0d cycles in transparent mode", ROM,
                           wait_count));
    end else if (req === 1'b1) begin
      wait_count++;
      if (h.req_mode && h.qstate inside {RQ_DELAY, RQ_ACKED} && wait_count == 2)
        tb_error($sformatf("rom owner%0d request waits beyond one cycle in transparent mode",
                           ROM));
    end
    h.outstanding = pending.size() + ((req === 1'b1 && !taken) ? 1 : 0);

    // quiesce handshake
    if (armed && (rom_quiesce_req === 1'bx ||
                  (rom_quiesce_req === 1'b1 && rom_quiesce_mode === 1'bx)))
      tb_error($sformatf("rom owner%0d quiesce request or mode unknown", ROM));
    if (rom_quiesce_req === 1'b1 && !qreq_prev) begin
      h.quiesce_reqs++;
      h.req_mode = rom_quiesce_mode;
      if (ack === 1'b1)
        tb_error($sformatf("rom owner%0d quiesce request raised while ack is high", ROM));
      if (rom_quiesce_mode !== h.expect_mode)
        tb_error($sformatf("rom owner%0d quiesce mode %b, expected %b", ROM, rom_quiesce_mode,
                           h.expect_mode));
      h.qstate = h.never_ack ? RQ_IGNORE : RQ_STOPPING;
    end else if (rom_quiesce_req === 1'b1 && rom_quiesce_mode !== h.req_mode)
      tb_error($sformatf("rom owner%0d quiesce mode changed while requested", ROM));
    if (rom_quiesce_req !== 1'b1 && qreq_prev) begin
      h.qstate   = RQ_IDLE;
      h.in_test  = 1'b0;
      qfall_edge = edge_index;
      ack <= 1'b0;
    end
    qreq_prev = (rom_quiesce_req === 1'b1);

    if (h.qstate == RQ_STOPPING && (h.req_mode || (h.outstanding == 0 && req !== 1'b1))) begin
      delay_count = h.ack_delay;
      h.qstate    = RQ_DELAY;
    end
    if (h.qstate == RQ_DELAY) begin
      if (delay_count <= 0) begin
        ack     <= 1'b1;
        ack_edge = edge_index;
        h.acks++;
        h.qstate = RQ_ACKED;
        if (!h.req_mode) h.in_test = 1'b1;
      end else delay_count--;
    end

    // port held in test mode, ready in mission mode
    if (h.in_test && edge_index >= ack_edge + 2 && rom_ready === 1'b1)
      tb_error($sformatf("rom owner%0d rom_ready high in test mode", ROM));
    if (armed && h.check_ready && quiet >= 8 && h.qstate inside {RQ_IDLE, RQ_IGNORE} &&
        edge_index >= qfall_edge + 4 && rom_ready !== 1'b1) begin
      h.ready_low_in_mission++;
      tb_error($sformatf("rom owner%0d rom_ready low in mission mode", ROM));
    end

    // next request, a waiting one stays as it is
    if (!(req === 1'b1 && !taken)) begin
      // A request driven with the acknowledgement could still be taken,
      // because rom_ready follows state, so a held one starts an edge later
      if (h.hold_in_test && h.in_test && edge_index > ack_edge) begin
        req        <= 1'b1;
        addr       <= 14'($urandom_range(h.addr_hi, h.addr_lo));
        wait_count  = 0;
      end else if (h.traffic_en && may_issue() && !in_reset &&
                   $urandom_range(99) < h.rate_pct) begin
        req        <= 1'b1;
        addr       <= 14'($urandom_range(h.addr_hi, h.addr_lo));
        wait_count  = 0;
      end else begin
        req  <= 1'b0;
        addr <= 14'($urandom);
      end
    end
  end

endmodule
