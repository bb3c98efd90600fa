// ============================================================================
// sm_tb_jtag.sv : JTAG pins and TAP driver
// ============================================================================
`timescale 1ns/1ps

// ============================================================================
// Pins
// ============================================================================
interface sm_jtag_if (
    input logic tck
);
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;

  initial begin
    tms = 1'b1;
    tdi = 1'b0;
  end
endinterface

// ============================================================================
// Driver
// ============================================================================
package sm_tb_jtag_pkg;
  import sm_tb_pkg::*;

  // ACCESS register layout and status codes
  localparam int ACCESS_W = 46;
  localparam int STATUS_W = 8;
  localparam int IDCODE_W = 32;

  localparam bit [3:0] IR_IDCODE = 4'h1;
  localparam bit [3:0] IR_ACCESS = 4'h8;
  localparam bit [3:0] IR_STATUS = 4'h9;
  localparam bit [3:0] IR_BYPASS = 4'hF;
  localparam bit [3:0] IR_CAPTURE = 4'b0101;

  localparam bit [1:0] ST_OK    = 2'd0;
  localparam bit [1:0] ST_ERROR = 2'd1;
  localparam bit [1:0] ST_BUSY  = 2'd2;
  localparam bit [1:0] ST_RESET = 2'd3;

  function automatic string status_name(bit [1:0] status);
    case (status)
      ST_OK:    return "OK";
      ST_ERROR: return "ERROR";
      ST_BUSY:  return "BUSY";
      default:  return "RESET";
    endcase
  endfunction

  // One capture of the ACCESS register
  typedef struct {
    bit        done;
    bit [1:0]  status;
    bit [31:0] rdata;
    bit [45:0] raw;
  } access_capture_t;

  // ==========================================================================
  // ACCESS scans decoded from the pins
  // ==========================================================================
  typedef enum int {
    TAP_TLR, TAP_RTI, TAP_SEL_DR, TAP_CAP_DR, TAP_SH_DR, TAP_EX1_DR, TAP_PAU_DR,
    TAP_EX2_DR, TAP_UPD_DR, TAP_SEL_IR, TAP_CAP_IR, TAP_SH_IR, TAP_EX1_IR, TAP_PAU_IR,
    TAP_EX2_IR, TAP_UPD_IR
  } tap_state_e;

  // An ACCESS scan that reached Update-DR. Bits not shifted out stay in the
  // register, so GO of a short scan is a captured bit: 0 for the lengths
  // that leave WRITE or a zero field there, unknown for the others (lost).
  typedef struct {
    int        length;
    bit [45:0] captured;  // tdo from the first shifted bit on
    bit        post;
    bit        write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit        lost;
  } access_scan_t;

  // Follows the TAP state from tms, one call of step per rising tck edge
  class sm_tap_watch;
    tap_state_e state = TAP_TLR;
    bit [3:0]   ir    = IR_IDCODE;
    bit [3:0]   ir_shift;
    bit [45:0]  dr_shift;
    bit [45:0]  dr_seen;
    int         dr_len;

    function void reset();
      state = TAP_TLR;
      ir    = IR_IDCODE;
    endfunction

    static function tap_state_e next(tap_state_e st, bit tms);
      case (st)
        TAP_TLR:    return tms ? TAP_TLR : TAP_RTI;
        TAP_RTI:    return tms ? TAP_SEL_DR : TAP_RTI;
        TAP_SEL_DR: return tms ? TAP_SEL_IR : TAP_CAP_DR;
        TAP_CAP_DR: return tms ? TAP_EX1_DR : TAP_SH_DR;
        TAP_SH_DR:  return tms ? TAP_EX1_DR : TAP_SH_DR;
        TAP_EX1_DR: return tms ? TAP_UPD_DR : TAP_PAU_DR;
        TAP_PAU_DR: return tms ? TAP_EX2_DR : TAP_PAU_DR;
        TAP_EX2_DR: return tms ? TAP_UPD_DR : TAP_SH_DR;
        TAP_UPD_DR: return tms ? TAP_SEL_DR : TAP_RTI;
        TAP_SEL_IR: return tms ? TAP_TLR : TAP_CAP_IR;
        TAP_CAP_IR: return tms ? TAP_EX1_IR : TAP_SH_IR;
        TAP_SH_IR:  return tms ? TAP_EX1_IR : TAP_SH_IR;
        TAP_EX1_IR: return tms ? TAP_UPD_IR : TAP_PAU_IR;
        TAP_PAU_IR: return tms ? TAP_EX2_IR : TAP_PAU_IR;
        TAP_EX2_IR: return tms ? TAP_UPD_IR : TAP_SH_IR;
        default:    return tms ? TAP_SEL_DR : TAP_RTI;
      endcase
    endfunction

    // Returns 1 with scan set when an ACCESS scan enters Update-DR
    function bit step(bit tms, bit tdi, bit tdo, output access_scan_t scan);
      bit done;
      done = 1'b0;
      scan = '{default: '0};
      case (state)
        TAP_TLR: ir = IR_IDCODE;
        TAP_CAP_DR: begin
          dr_len  = 0;
          dr_seen = '0;
        end
        TAP_SH_DR: begin
          if (dr_len < ACCESS_W) dr_seen[dr_len] = tdo;
          dr_len++;
          dr_shift = {tdi, dr_shift[45:1]};
        end
        TAP_SH_IR:  ir_shift = {tdi, ir_shift[3:1]};
        TAP_UPD_IR: ir = ir_shift;
        default: ;
      endcase

      if ((state == TAP_EX1_DR || state == TAP_EX2_DR) && tms && ir == IR_ACCESS) begin
        done          = 1'b1;
        scan.length   = dr_len;
        scan.captured = dr_seen;
        scan.post     = dr_len >= ACCESS_W && dr_shift[0];
        scan.write    = dr_shift[1];
        scan.addr     = dr_shift[13:2];
        scan.wdata    = dr_shift[45:14];
        scan.lost     = dr_len < ACCESS_W && !(dr_len == 1 || (dr_len >= 4 && dr_len <= 13));
      end
      state = next(state, tms);
      return done;
    endfunction
  endclass

  class sm_jtag_driver;
    virtual sm_jtag_if vif;

    // The driver walks the state machine from Run-Test/Idle. After trst_n or
    // por_n the TAP sits in Test-Logic-Reset, which forget() records.
    bit       in_reset = 1'b1;
    bit [3:0] ir = IR_IDCODE;
    bit       ir_known = 1'b1;
    int       idle_max;               // random Run-Test/Idle cycles before a scan
    realtime  last_update;            // time of the rising edge that left Update-xR
    event     shift_end;              // Update-xR is entered at the next rising edge

    // Detours drawn from the run's seed. At 0 every scan takes the shortest
    // path and the detours draw no random number, so a test keeps its stream.
    int unsigned detour_pct;          // chance of each detour in percent
    int unsigned pause_max = 4;       // most cycles spent in Pause-xR on one detour
    int unsigned detour_count[string];
    bit          at_select;           // in Select-DR, straight from Update-xR

    // Held pause: the next scan that reaches bit pause_at pauses before it
    // (0 leaves Capture-xR for Exit1-xR) and stays in Pause-xR while
    // pause_hold is set. With pause_abandon set it then returns at once and
    // leaves tms low, so the TAP waits in Pause-xR for a reset.
    int          pause_at = -1;
    bit          pause_hold;
    bit          pause_abandon;
    bit          abandoned;
    event        pause_entered;

    // Forced path of the next scan: after the last bit through Pause-xR and
    // Exit2-xR to Update-xR, with this many further cycles in Pause-xR. At
    // -1 the path is left to the detours. last_shift comes at the rising
    // edge that enters Exit1-xR after the last bit, on every path.
    int          exit2_pause = -1;
    event        last_shift;

    function new(virtual sm_jtag_if vif);
      this.vif = vif;
      if (!$value$plusargs("TAP_DETOUR=%d", detour_pct)) detour_pct = 0;
      if (detour_pct > 100) detour_pct = 100;
    endfunction

    // TAP reset by trst_n or por_n: Test-Logic-Reset, IDCODE selected
    function void forget();
      in_reset  = 1'b1;
      ir        = IR_IDCODE;
      ir_known  = 1'b1;
      at_select = 1'b0;
    endfunction

    function automatic bit chance();
      return detour_pct > 0 && $urandom_range(99, 0) < detour_pct;
    endfunction

    function automatic bit detour(string kind);
      if (!chance()) return 1'b0;
      detour_count[kind]++;
      return 1'b1;
    endfunction

    function automatic int unsigned detours_taken(string kind);
      return detour_count.exists(kind) ? detour_count[kind] : 0;
    endfunction

    function automatic string detour_summary();
      string text;
      text = "";
      foreach (detour_count[kind]) text = {text, $sformatf(" %s=%0d", kind, detour_count[kind])};
      return text == "" ? " none" : text;
    endfunction

    // ------------------------------------------------------------------------
    // One tck cycle: tms and tdi change on the falling edge, and tdo and
    // tdo_en are sampled on the next rising edge
    // ------------------------------------------------------------------------
    task automatic step(bit tms_bit, bit tdi_bit, bit shifting, output bit tdo_bit);
      @(negedge vif.tck);
      vif.tms <= tms_bit;
      vif.tdi <= tdi_bit;
      @(posedge vif.tck);
      tdo_bit = vif.tdo;
      if (vif.tdo_en !== shifting)
        tb_error($sformatf("JTAG tdo_en=%b, expected %b", vif.tdo_en, shifting));
      if (shifting && $isunknown(vif.tdo)) tb_error("JTAG tdo unknown while shifting");
      if (!shifting && vif.tdo !== 1'b0)
        tb_error($sformatf("JTAG tdo=%b while tdo_en is low", vif.tdo));
    endtask

    task automatic move(bit tms_bit);
      bit unused;
      step(tms_bit, 1'($urandom), 1'b0, unused);
    endtask

    task automatic idle(int cycles);
      if (at_select) tb_error("JTAG driver asked to idle from Select-DR");
      if (in_reset) begin
        move(1'b0);
        in_reset = 1'b0;
      end
      repeat (cycles) move(1'b0);
    endtask

    task automatic reset_tlr();
      if (at_select) begin
        // Select-DR, Select-IR, then three edges in Test-Logic-Reset
        repeat (4) move(1'b1);
        at_select = 1'b0;
      end else repeat (5) move(1'b1);
      forget();
      idle(1);
    endtask

    // ------------------------------------------------------------------------
    // Shift
    // ------------------------------------------------------------------------
    // From Exit1-xR through Pause-xR to Exit2-xR, held or for a drawn number
    // of cycles. An abandoned hold stops in Pause-xR and sets abandoned.
    task automatic pause(bit held);
      move(1'b0);                   // Pause-xR
      if (held) begin
        ->pause_entered;
        while (pause_hold) move(1'b0);
        if (pause_abandon) begin
          pause_abandon = 1'b0;
          abandoned     = 1'b1;
          return;
        end
      end else repeat ($urandom_range(pause_max - 1, 0)) move(1'b0);
      move(1'b1);                   // Exit2-xR
    endtask

    task automatic pause_for(int unsigned cycles);
      move(1'b0);                   // Pause-xR
      repeat (cycles) move(1'b0);
      move(1'b1);                   // Exit2-xR
    endtask

    // Shift len bits from Capture-xR and go on through Update-xR. Bit 0 comes
    // out first. Any bit may be preceded by a trip through Pause-xR, and the
    // last may be followed by one. With chain set the scan ends in Select-DR,
    // ready for the next scan, and Run-Test/Idle otherwise.
    task automatic shift_bits(bit [63:0] data, int len, bit chain, string reg_kind,
                              output bit [63:0] captured);
      bit tdo_bit;
      bit held;
      bit last;
      captured  = '0;
      abandoned = 1'b0;

      // Capture-xR to Shift-xR, or through Exit1, Pause and Exit2
      held = (pause_at == 0);
      if (held || detour({"capture_exit1_", reg_kind})) begin
        if (held) pause_at = -1;
        move(1'b1);                 // Exit1-xR
        pause(held);
        if (abandoned) return;
        detour_count[{"exit2_shift_", reg_kind}]++;
      end
      move(1'b0);                   // Shift-xR

      for (int i = 0; i < len; i++) begin
        last = (i == len - 1);
        held = !last && (pause_at == i + 1);
        if (held || (!last && detour({"pause_", reg_kind}))) begin
          if (held) pause_at = -1;
          step(1'b1, data[i], 1'b1, tdo_bit);   // Exit1-xR
          captured[i] = tdo_bit;
          pause(held);
          if (abandoned) return;
          detour_count[{"exit2_shift_", reg_kind}]++;
          move(1'b0);               // Shift-xR
        end else begin
          step(last, data[i], 1'b1, tdo_bit);
          captured[i] = tdo_bit;
        end
      end

      ->last_shift;

      // Exit1-xR to Update-xR, or through Pause and Exit2
      if (exit2_pause >= 0) begin
        pause_for(exit2_pause);
        exit2_pause = -1;
      end else if (detour({"exit2_update_", reg_kind})) pause(1'b0);
      ->shift_end;
      move(1'b1);                   // Update-xR
      move(chain);                  // Run-Test/Idle or Select-DR; the update takes effect
      last_update = $realtime;
      at_select   = chain;
      if (chain) detour_count[{"update_select_", reg_kind}]++;
    endtask

    // Leaves Run-Test/Idle for Select-DR, unless already there
    task automatic enter_scan();
      if (at_select) begin
        at_select = 1'b0;
        return;
      end
      idle(idle_max > 0 ? $urandom_range(idle_max, 0) : 0);
      move(1'b1);                   // Select-DR
    endtask

    task automatic scan_ir(bit [3:0] code, output bit [3:0] captured, input bit chain = 1'b0);
      bit [63:0] out;
      enter_scan();
      move(1'b1);                   // Select-IR
      move(1'b0);                   // Capture-IR
      shift_bits(64'(code), 4, chain, "ir", out);
      captured = out[3:0];
      if (abandoned) return;
      ir       = code;
      ir_known = 1'b1;
    endtask

    task automatic scan_dr(bit [63:0] data, int len, output bit [63:0] captured,
                           input bit chain = 1'b0);
      enter_scan();
      move(1'b0);                   // Capture-DR
      shift_bits(data, len, chain, "dr", captured);
    endtask

    // ------------------------------------------------------------------------
    // Instructions
    // ------------------------------------------------------------------------
    // With chain set the instruction scan goes straight on to the data scan
    // that follows
    task automatic select(bit [3:0] code, bit chain = 1'b0);
      bit [3:0] captured;
      if (ir_known && ir == code && !in_reset) return;
      scan_ir(code, captured, chain);
      if (captured !== IR_CAPTURE)
        tb_error($sformatf("JTAG Capture-IR gave %b, expected %b", captured, IR_CAPTURE));
    endtask

    task automatic read_idcode(output bit [31:0] id);
      bit [63:0] captured;
      select(IR_IDCODE, chance());
      scan_dr(64'($urandom), IDCODE_W, captured);
      id = captured[31:0];
    endtask

    // Posts an access; the capture returned is the state before the post.
    // With chain set the scan of the post goes straight on to the next one.
    task automatic post(bit write, bit [11:0] addr, bit [31:0] wdata,
                        output access_capture_t prior, input bit chain = 1'b0);
      bit [63:0] captured;
      select(IR_ACCESS, chance());
      scan_dr(64'({wdata, addr, write, 1'b1}), ACCESS_W, captured, chain);
      prior = decode(captured[45:0]);
    endtask

    task automatic read_access(output access_capture_t now);
      bit [63:0] captured;
      select(IR_ACCESS, chance());
      scan_dr(64'({32'($urandom), 12'($urandom), 1'($urandom), 1'b0}), ACCESS_W, captured);
      now = decode(captured[45:0]);
    endtask

    // One-bit scan of ACCESS: DONE alone. The bit shifted in never reaches GO,
    // because GO takes the captured WRITE bit.
    task automatic peek_done(output bit done, input bit chain = 1'b0);
      bit [63:0] captured;
      select(IR_ACCESS, chance());
      scan_dr(64'($urandom), 1, captured, chain);
      done = captured[0];
    endtask

    // Polls DONE with short scans, then reads the result. Every poll is
    // followed by a scan, so each may go straight on to it.
    task automatic wait_done(int max_polls, output access_capture_t now);
      bit done;
      int polls;
      polls = 0;
      do begin
        peek_done(done, chance());
        polls++;
      end while (!done && polls < max_polls);
      if (!done) tb_error($sformatf("JTAG access not done after %0d polls", max_polls));
      read_access(now);
    endtask

    task automatic read_status(output bit core_reset, output bit pending);
      bit [63:0] captured;
      select(IR_STATUS, chance());
      scan_dr(64'($urandom), STATUS_W, captured);
      core_reset = captured[0];
      pending    = captured[1];
      if (captured[7:2] !== '0)
        tb_error($sformatf("JTAG STATUS upper bits %b, expected 0", captured[7:2]));
    endtask

    // Capture STATUS until CORE_RESET reads 0
    task automatic clear_core_reset(int max_scans = 20);
      bit core_reset;
      bit pending;
      int scans;
      scans = 0;
      do begin
        read_status(core_reset, pending);
        scans++;
      end while (core_reset && scans < max_scans);
      if (core_reset) tb_error($sformatf("CORE_RESET still set after %0d captures", max_scans));
    endtask

    // A full access: post, wait for DONE, return status and read data
    task automatic access(bit write, bit [11:0] addr, bit [31:0] wdata,
                          output bit [1:0] status, output bit [31:0] rdata);
      access_capture_t prior;
      access_capture_t after;
      post(write, addr, wdata, prior, chance());
      wait_done(400, after);
      status = after.status;
      rdata  = after.rdata;
    endtask

    function automatic access_capture_t decode(bit [45:0] raw);
      access_capture_t c;
      c.raw    = raw;
      c.done   = raw[0];
      c.status = raw[3:2];
      c.rdata  = raw[45:14];
      if (raw[1] !== 1'b0 || raw[13:4] !== '0)
        tb_error($sformatf("JTAG ACCESS capture has bits set outside its fields: %h", raw));
      return c;
    endfunction

  endclass

endpackage
