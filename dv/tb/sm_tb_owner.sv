// ============================================================================
// sm_tb_owner.sv : mission owner of one memory slot
// ============================================================================
`timescale 1ns/1ps

// ============================================================================
// Owner state, shadow image and settings
// ============================================================================
package sm_tb_owner_pkg;
  import sm_tb_pkg::*;

  typedef bit [SM_DATA_W-1:0] data_word_t;

  typedef struct {
    bit           port_b;     // port B of a two-port slot
    bit           we;
    int           addr;
    data_word_t   data;
    bit [8:0]     be;
    bit           anytime;    // also while the slot is quiesced (probe)
  } owner_req_t;

  // Decode that the bench predicts for a read of an ECC slot
  typedef struct {
    bit           valid;
    data_word_t   data;
    bit           corrected;
    bit           uncorrectable;
  } ecc_predict_t;

  typedef struct {
    longint       due;
    int           addr;
    data_word_t   data;
    data_word_t   known;
    ecc_predict_t predict;
  } owner_read_t;

  typedef struct {
    int           addr;
    data_word_t   data;
  } owner_rdata_t;

  typedef enum int {
    Q_IDLE,
    Q_STOPPING,
    Q_DELAY,
    Q_ACKED,
    Q_IGNORE
  } qstate_e;

  class sm_owner;
    int         slot;
    int         words;
    int         width;
    int         two_port;
    int         func_lat;
    bit         ecc;
    data_word_t func_mask;         // data bits of the functional ports
    bit [8:0]   data_lanes;

    // traffic settings
    bit         traffic_en;
    int         rate_pct  = 40;
    int         write_pct = 50;
    int         addr_lo;
    int         addr_hi;
    int         partial_pct;       // ECC slots: writes with some data lanes
    int         no_lane_pct;       // ECC slots: writes with no data lane

    // quiesce settings
    int         ack_delay    = 3;
    int         ack_hold     = 0;       // cycles ack stays high after the request falls
    bit         never_ack;
    bit         expect_mode;       // 0 destructive, 1 transparent
    bit         check_ready  = 1'b1;
    bit         fuse_loading;      // set by the bench while the fuse load runs

    // shadow image of the words this owner wrote
    data_word_t shadow[int];
    data_word_t known[int];

    owner_req_t   directed[$];
    owner_rdata_t read_log[$];
    bit           log_reads;

    // SECDED checks, fed by the bench at the falling clk edge: the decode
    // predicted for the read presented on each port, and the flags of the
    // read valid in the cycle that is ending
    bit           ecc_hooked;
    ecc_predict_t predict_now[2];
    bit [1:0]     flags_now[2];    // {uncorrectable, corrected}

    // counters
    int unsigned writes;
    int unsigned reads;
    int unsigned reads_checked;
    int unsigned reads_compared;      // reads with at least one known bit
    int unsigned mismatches;
    int unsigned partial_writes;      // ECC slots, refused
    int unsigned no_lane_writes;      // ECC slots, nothing stored
    int unsigned corrected_reads;
    int unsigned uncorrectable_reads;
    int unsigned corrected_on[2];     // by port, A and B
    int unsigned uncorrectable_on[2];
    int unsigned predicted_reads;
    int unsigned quiesce_reqs;
    int unsigned acks;
    int unsigned accepted_in_test;
    int unsigned max_wait;
    int unsigned outstanding;
    qstate_e     qstate;
    bit          in_test;          // acknowledged a destructive request

    function new(int slot);
      this.slot     = slot;
      this.words    = slot_words(slot);
      this.width    = slot_width(slot);
      this.two_port = slot_two_port(slot);
      this.func_lat = slot_func_lat(slot);
      ecc           = slot_ecc(slot);
      func_mask     = slot_func_mask(slot);
      data_lanes    = ecc ? slot_data_lanes(slot) : '1;
      addr_lo       = 0;
      addr_hi       = (words < 64 ? words : 64) - 1;
    endfunction

    function void forget();
      shadow.delete();
      known.delete();
    endfunction

    function void reset_counters();
      writes              = 0;
      reads               = 0;
      reads_checked       = 0;
      reads_compared      = 0;
      mismatches          = 0;
      partial_writes      = 0;
      no_lane_writes      = 0;
      corrected_reads     = 0;
      uncorrectable_reads = 0;
      predicted_reads     = 0;
      corrected_on        = '{0, 0};
      uncorrectable_on    = '{0, 0};
      quiesce_reqs        = 0;
      acks                = 0;
      accepted_in_test    = 0;
      max_wait            = 0;
    endfunction

    function void push_write(int addr, data_word_t data, bit [8:0] be);
      owner_req_t r;
      r.port_b  = 1'b0;
      r.we      = 1'b1;
      r.addr    = addr;
      r.data    = data;
      r.be      = be;
      r.anytime = 1'b0;
      directed.push_back(r);
    endfunction

    function void push_read(int addr);
      owner_req_t r;
      r.port_b  = (two_port != 0);
      r.we      = 1'b0;
      r.addr    = addr;
      r.data    = '0;
      r.be      = '0;
      r.anytime = 1'b0;
      directed.push_back(r);
    endfunction

    function bit idle();
      return directed.size() == 0 && outstanding == 0;
    endfunction

    // Shadow update of an accepted write. An ECC slot stores whole words
    // only: a write with some data lanes is refused, one with none is empty.
    function void note_write(int addr, data_word_t data, bit [8:0] be);
      data_word_t mask = '0;
      if (ecc) begin
        case (ecc_write_kind(slot, be))
          ECC_WRITE_PARTIAL: begin
            partial_writes++;
            return;
          end
          ECC_WRITE_NONE: begin
            no_lane_writes++;
            return;
          end
          default: mask = func_mask;
        endcase
      end else
        for (int i = 0; i < width; i++) mask[i] = be[i/8];
      if (!shadow.exists(addr)) begin
        shadow[addr] = '0;
        known[addr]  = '0;
      end
      shadow[addr] = (shadow[addr] & ~mask) | (data & mask);
      known[addr] |= mask;
      writes++;
    endfunction

    function owner_read_t expect_read(int addr, longint due, bit port_b);
      owner_read_t r;
      r.due      = due;
      r.addr     = addr;
      r.data     = shadow.exists(addr) ? shadow[addr] : '0;
      r.known    = known.exists(addr) ? known[addr] : '0;
      r.predict  = '{default: '0};
      if (ecc && ecc_hooked) r.predict = predict_now[port_b];
      reads++;
      return r;
    endfunction

    // ECC slot: the data and flags of the predicted decode. A word that
    // decodes without an uncorrectable flag must also decode to what the
    // owner wrote, which checks the stored codeword.
    function void check_ecc_read(owner_read_t r, logic [SM_DATA_W-1:0] rdata, bit [1:0] flags,
                                 string port);
      bit [1:0] expected = {r.predict.uncorrectable, r.predict.corrected};
      predicted_reads++;
      if (((rdata ^ r.predict.data) & func_mask) != '0) begin
        mismatches++;
        tb_error($sformatf("owner%0d port %s read of %0d: seen %h, decode of the stored word %h",
                           slot, port, r.addr, rdata & func_mask, r.predict.data));
      end
      if (flags !== expected) begin
        mismatches++;
        tb_error($sformatf("owner%0d port %s read of %0d: flags uncorr/corr %b, expected %b",
                           slot, port, r.addr, flags, expected));
      end
      if (!r.predict.uncorrectable && ((r.predict.data ^ r.data) & r.known) != '0) begin
        mismatches++;
        tb_error($sformatf("owner%0d word %0d decodes to %h, owner wrote %h", slot, r.addr,
                           r.predict.data, r.data));
      end
    endfunction

    function void check_read(owner_read_t r, logic [SM_DATA_W-1:0] rdata, bit [1:0] flags,
                             string port);
      data_word_t above = ~func_mask;
      reads_checked++;
      if (ecc && ecc_hooked) begin
        if (flags[0]) corrected_reads++;
        if (flags[1]) uncorrectable_reads++;
        if (flags[0]) corrected_on[port == "B"]++;
        if (flags[1]) uncorrectable_on[port == "B"]++;
      end
      if ((r.known & func_mask) != '0 || r.predict.valid) reads_compared++;
      if ($isunknown(rdata & func_mask & (r.predict.valid ? func_mask : r.known))) begin
        mismatches++;
        tb_error($sformatf("owner%0d read of %0d returned unknown bits: %h", slot, r.addr, rdata));
      end else if (r.predict.valid) begin
        check_ecc_read(r, rdata, flags, port);
      end else if (((rdata ^ r.data) & r.known & func_mask) != '0) begin
        mismatches++;
        tb_error($sformatf("owner%0d read of %0d: seen %h, expected %h under %h", slot, r.addr,
                           rdata, r.data, r.known));
      end else if ((rdata & above) !== '0) begin
        mismatches++;
        tb_error($sformatf("owner%0d read of %0d: bits above data bit %0d not zero: %h", slot,
                           r.addr, slot_data_bits(slot) - 1, rdata));
      end
      if (log_reads) begin
        owner_rdata_t entry;
        entry.addr = r.addr;
        entry.data = data_word_t'(rdata);
        read_log.push_back(entry);
      end
    endfunction

    function owner_req_t random_request(bit port_b);
      owner_req_t r;
      r.port_b  = port_b;
      r.we      = ($urandom_range(99) < write_pct);
      r.addr    = $urandom_range(addr_hi, addr_lo);
      r.be      = 9'($urandom);
      r.anytime = 1'b0;
      for (int k = 0; k < SM_DATA_W; k += 32) r.data = (r.data << 32) | data_word_t'($urandom);
      if (ecc) r.be = ecc_enables(r.be);
      return r;
    endfunction

    // Whole words unless a test asks for partial or empty writes. The
    // enables above the data lanes keep their random values.
    function bit [8:0] ecc_enables(bit [8:0] be);
      int       pick  = $urandom_range(99);
      bit [8:0] upper = be & ~data_lanes;
      bit [8:0] part;
      if (pick < partial_pct) begin
        do part = 9'($urandom) & data_lanes; while (part == '0 || part == data_lanes);
        return upper | part;
      end
      if (pick < partial_pct + no_lane_pct) return upper;
      return upper | data_lanes;
    endfunction

  endclass

  sm_owner owner[SM_SLOTS];

endpackage

// ============================================================================
// Pin model
// ============================================================================
module sm_tb_owner
  import sm_tb_pkg::*;
  import sm_tb_owner_pkg::*;
#(
    parameter int SLOT = 0
) (
    input  logic                 clk,
    input  logic                 por_n,
    input  logic                 rst_n,
    output logic                 func_req,
    output logic                 func_we,
    output logic [SM_ADDR_W-1:0] func_addr,
    output logic [SM_DATA_W-1:0] func_wdata,
    output logic [SM_BE_W-1:0]   func_be,
    input  logic                 func_ready,
    input  logic                 func_rvalid,
    input  logic [SM_DATA_W-1:0] func_rdata,
    output logic                 func_b_req,
    output logic                 func_b_we,
    output logic [SM_ADDR_W-1:0] func_b_addr,
    output logic [SM_DATA_W-1:0] func_b_wdata,
    output logic [SM_BE_W-1:0]   func_b_be,
    input  logic                 func_b_ready,
    input  logic                 func_b_rvalid,
    input  logic [SM_DATA_W-1:0] func_b_rdata,
    input  logic                 quiesce_req,
    input  logic                 quiesce_mode,
    output logic                 quiesce_ack
);
  localparam bit TWO_PORT = (sm_cfg_two_port(SLOT) != 0);
  localparam int FUNC_LAT = slot_func_lat(SLOT);

  sm_owner     h;
  owner_read_t pending_a[$];
  owner_read_t pending_b[$];

  logic        req_a;
  logic        we_a;
  logic [13:0] addr_a;
  logic [71:0] wdata_a;
  logic [8:0]  be_a;
  logic        req_b;
  logic        we_b;
  logic [13:0] addr_b;
  logic [71:0] wdata_b;
  logic [8:0]  be_b;
  logic        ack;
  bit          dir_a;           // current port A request came from the directed queue
  bit          dir_b;
  int unsigned wait_a;
  int unsigned wait_b;

  longint      edge_index;
  int unsigned quiet;
  longint      ack_edge;
  longint      qfall_edge;
  int          delay_count;
  int          hold_count;
  bit          qreq_prev;
  bit          req_mode;

  assign func_req     = req_a;
  assign func_we      = we_a;
  assign func_addr    = addr_a;
  assign func_wdata   = wdata_a;
  assign func_be      = be_a;
  assign func_b_req   = req_b;
  assign func_b_we    = we_b;
  assign func_b_addr  = addr_b;
  assign func_b_wdata = wdata_b;
  assign func_b_be    = be_b;
  assign quiesce_ack  = ack;

  initial begin
    h           = new(SLOT);
    owner[SLOT] = h;
    req_a       = 1'b0;
    we_a        = 1'b0;
    addr_a      = '0;
    wdata_a     = '0;
    be_a        = '0;
    req_b       = 1'b0;
    we_b        = 1'b0;
    addr_b      = '0;
    wdata_b     = '0;
    be_b        = '0;
    ack         = 1'b0;
    hold_count  = 0;
    edge_index  = 0;
    qfall_edge  = -100;
  end

  function automatic bit may_issue(bit anytime);
    if (anytime) return 1'b1;
    case (h.qstate)
      Q_IDLE, Q_IGNORE: return 1'b1;
      Q_DELAY, Q_ACKED: return req_mode;   // transparent sessions keep traffic
      default:          return 1'b0;
    endcase
  endfunction

  function automatic int directed_index(bit port_b);
    foreach (h.directed[i]) if (h.directed[i].port_b == port_b) return i;
    return -1;
  endfunction

  // Read data of one port against the oldest read due
  task automatic read_return(ref owner_read_t pending[$], input bit valid,
                             input logic [SM_DATA_W-1:0] data, input bit [1:0] flags,
                             input string port);
    owner_read_t entry;
    while (pending.size() > 0 && pending[0].due < edge_index) begin
      tb_error($sformatf("owner%0d port %s read of %0d lost", SLOT, port, pending[0].addr));
      void'(pending.pop_front());
    end
    if (pending.size() > 0 && pending[0].due == edge_index) begin
      entry = pending.pop_front();
      if (valid) h.check_read(entry, data, flags, port);
      else
        tb_error($sformatf("owner%0d port %s rvalid missing %0d cycles after the read of %0d",
                           SLOT, port, FUNC_LAT, entry.addr));
    end else if (valid)
      tb_error($sformatf("owner%0d port %s rvalid without a read", SLOT, port));
  endtask

  // Next request of one port. A write never meets a write of the other port
  // to the same word in one cycle, which is a mission-side error.
  task automatic next_request(input bit port_b, input bit other_we, input logic [13:0] other_addr,
                              output bit go, output owner_req_t r, output bit directed);
    int index;
    go       = 1'b0;
    directed = 1'b0;
    index    = directed_index(port_b);
    if (index >= 0 && may_issue(h.directed[index].anytime)) begin
      r = h.directed[index];
      if (!(r.we && other_we && r.addr == int'(other_addr))) begin
        go       = 1'b1;
        directed = 1'b1;
      end
    end else if (index < 0 && h.traffic_en && may_issue(1'b0) &&
                 $urandom_range(99) < h.rate_pct) begin
      r  = h.random_request(port_b);
      go = 1'b1;
      if (r.we && other_we && r.addr == int'(other_addr)) r.we = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    bit          in_reset;
    bit          acc_a;
    bit          acc_b;
    int          index;
    bit          hold_a;
    bit          hold_b;
    bit          next_we_a;
    logic [13:0] next_addr_a;

    edge_index++;
    in_reset = (por_n !== 1'b1) || (rst_n !== 1'b1) || h.fuse_loading;

    // reset tracking
    // Only por_n drops the reads in flight, and a dropped read gets no
    // valid. A core reset or a fuse load lowers ready, and a read taken
    // before it still returns on time.
    if (por_n !== 1'b1) begin
      pending_a.delete();
      pending_b.delete();
    end
    if (in_reset) quiet = 0;
    else if (quiet < 1000) quiet++;

    // read data returns
    if (armed && (func_rvalid === 1'bx || (TWO_PORT && func_b_rvalid === 1'bx)))
      tb_error($sformatf("owner%0d rvalid unknown", SLOT));
    if (armed && !TWO_PORT && func_b_rvalid === 1'b1)
      tb_error($sformatf("owner%0d port B rvalid on a single-port slot", SLOT));
    read_return(pending_a, func_rvalid === 1'b1, func_rdata, h.flags_now[0], "A");
    if (TWO_PORT) read_return(pending_b, func_b_rvalid === 1'b1, func_b_rdata, h.flags_now[1], "B");

    // acceptance of the requests driven in the cycle that ended, reads of
    // both ports ahead of the writes
    acc_a = (req_a === 1'b1) && (func_ready === 1'b1);
    acc_b = TWO_PORT && (req_b === 1'b1) && (func_b_ready === 1'b1);
    if (armed && func_ready === 1'bx) tb_error($sformatf("owner%0d func_ready unknown", SLOT));
    if (armed && !TWO_PORT && func_b_ready === 1'b1)
      tb_error($sformatf("owner%0d func_b_ready high on a single-port slot", SLOT));
    if (acc_a && !we_a)
      pending_a.push_back(h.expect_read(int'(addr_a), edge_index + longint'(FUNC_LAT), 1'b0));
    if (acc_b && !we_b)
      pending_b.push_back(h.expect_read(int'(addr_b), edge_index + longint'(FUNC_LAT), 1'b1));
    if (acc_a && we_a) h.note_write(int'(addr_a), wdata_a, be_a);
    if (acc_b && we_b) h.note_write(int'(addr_b), wdata_b, be_b);
    if (acc_a) begin
      if (wait_a > h.max_wait) h.max_wait = wait_a;
      if (dir_a) begin
        index = directed_index(1'b0);
        if (index >= 0) h.directed.delete(index);
      end
    end
    if (acc_b) begin
      if (wait_b > h.max_wait) h.max_wait = wait_b;
      if (dir_b) begin
        index = directed_index(1'b1);
        if (index >= 0) h.directed.delete(index);
      end
    end
    if ((acc_a || acc_b) && h.in_test && quiesce_req === 1'b1) begin
      h.accepted_in_test++;
      tb_error($sformatf("owner%0d request accepted while the slot is in test mode", SLOT));
    end
    if (req_a === 1'b1 && !acc_a) wait_a++;
    if (req_b === 1'b1 && !acc_b) wait_b++;
    h.outstanding = pending_a.size() + pending_b.size();

    // quiesce handshake
    if (armed && (quiesce_req === 1'bx || (quiesce_req === 1'b1 && quiesce_mode === 1'bx)))
      tb_error($sformatf("owner%0d quiesce request or mode unknown", SLOT));
    if (quiesce_req === 1'b1 && !qreq_prev) begin
      h.quiesce_reqs++;
      req_mode = quiesce_mode;
      if (ack === 1'b1)
        tb_error($sformatf("owner%0d quiesce request raised while ack is high", SLOT));
      if (quiesce_mode !== h.expect_mode)
        tb_error($sformatf("owner%0d quiesce mode %b, expected %b", SLOT, quiesce_mode,
                           h.expect_mode));
      h.qstate = h.never_ack ? Q_IGNORE : Q_STOPPING;
    end else if (quiesce_req === 1'b1 && quiesce_mode !== req_mode)
      tb_error($sformatf("owner%0d quiesce mode changed while requested", SLOT));
    if (quiesce_req !== 1'b1 && qreq_prev) begin
      h.qstate   = Q_IDLE;
      h.in_test  = 1'b0;
      qfall_edge = edge_index;
      if (h.ack_hold > 0 && ack === 1'b1) hold_count = h.ack_hold;
      else ack <= 1'b0;
    end else if (hold_count > 0) begin
      hold_count--;
      if (hold_count == 0) ack <= 1'b0;
    end
    qreq_prev = (quiesce_req === 1'b1);

    case (h.qstate)
      Q_STOPPING:
        if (req_mode || (!(req_a === 1'b1 && !acc_a) && !(req_b === 1'b1 && !acc_b) &&
                         h.outstanding == 0)) begin
          delay_count = h.ack_delay;
          h.qstate    = Q_DELAY;
        end
      default: ;
    endcase
    if (h.qstate == Q_DELAY) begin
      if (delay_count <= 0) begin
        ack      <= 1'b1;
        ack_edge  = edge_index;
        h.acks++;
        h.qstate  = Q_ACKED;
        if (!req_mode) begin
          h.in_test = 1'b1;
          h.forget();
        end
      end else delay_count--;
    end

    // ports held in test mode
    if (h.qstate == Q_ACKED && !req_mode && edge_index >= ack_edge + 3) begin
      if (func_ready !== 1'b0)
        tb_error($sformatf("owner%0d func_ready high in test mode", SLOT));
      if (TWO_PORT && func_b_ready !== 1'b0)
        tb_error($sformatf("owner%0d func_b_ready high in test mode", SLOT));
    end

    // ports ready in mission mode
    if (armed && h.check_ready && quiet >= 8 && h.qstate inside {Q_IDLE, Q_IGNORE} &&
        edge_index >= qfall_edge + 4) begin
      if (func_ready !== 1'b1) tb_error($sformatf("owner%0d func_ready low in mission mode", SLOT));
      if (TWO_PORT && func_b_ready !== 1'b1)
        tb_error($sformatf("owner%0d func_b_ready low in mission mode", SLOT));
    end

    // next requests, a held one stays as it is
    hold_a      = (req_a === 1'b1 && !acc_a);
    hold_b      = TWO_PORT && (req_b === 1'b1 && !acc_b);
    next_we_a   = hold_a && we_a;
    next_addr_a = addr_a;
    if (!hold_a) begin
      owner_req_t r;
      bit         go;
      next_request(1'b0, hold_b && we_b, addr_b, go, r, dir_a);
      if (go) begin
        req_a       <= 1'b1;
        we_a        <= r.we;
        addr_a      <= 14'(r.addr);
        wdata_a     <= r.data;
        be_a        <= r.be;
        wait_a       = 0;
        next_we_a    = r.we;
        next_addr_a  = 14'(r.addr);
      end else begin
        req_a   <= 1'b0;
        we_a    <= 1'($urandom);
        addr_a  <= 14'($urandom);
        wdata_a <= 72'({$urandom, $urandom, $urandom});
        be_a    <= 9'($urandom);
      end
    end
    if (TWO_PORT && !hold_b) begin
      owner_req_t r;
      bit         go;
      next_request(1'b1, next_we_a, next_addr_a, go, r, dir_b);
      if (go) begin
        req_b   <= 1'b1;
        we_b    <= r.we;
        addr_b  <= 14'(r.addr);
        wdata_b <= r.data;
        be_b    <= r.be;
        wait_b   = 0;
      end else begin
        req_b   <= 1'b0;
        we_b    <= 1'($urandom);
        addr_b  <= 14'($urandom);
        wdata_b <= 72'({$urandom, $urandom, $urandom});
        be_b    <= 9'($urandom);
      end
    end
  end

endmodule
