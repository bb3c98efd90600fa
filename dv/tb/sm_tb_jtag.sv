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

  class sm_jtag_driver;
    virtual sm_jtag_if vif;

    // The driver walks the state machine from Run-Test/Idle. After trst_n or
    // por_n the TAP sits in Test-Logic-Reset, which forget() records.
    bit       in_reset = 1'b1;
    bit [3:0] ir = IR_IDCODE;
    bit       ir_known = 1'b1;
    int       idle_max;               // random Run-Test/Idle cycles before a scan
    realtime  last_update;            // time of the rising edge that left Update-DR
    event     shift_end;              // last bit shifted, Update-xR two edges on

    function new(virtual sm_jtag_if vif);
      this.vif = vif;
    endfunction

    // TAP reset by trst_n or por_n: Test-Logic-Reset, IDCODE selected
    function void forget();
      in_reset = 1'b1;
      ir       = IR_IDCODE;
      ir_known = 1'b1;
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
    endtask

    task automatic move(bit tms_bit);
      bit unused;
      step(tms_bit, 1'($urandom), 1'b0, unused);
    endtask

    task automatic idle(int cycles);
      if (in_reset) begin
        move(1'b0);
        in_reset = 1'b0;
      end
      repeat (cycles) move(1'b0);
    endtask

    task automatic reset_tlr();
      repeat (5) move(1'b1);
      forget();
      idle(1);
    endtask

    // Shift len bits from Shift-xR, leaving to Exit1 on the last, and go on
    // through Update to Run-Test/Idle
    task automatic shift_bits(bit [63:0] data, int len, output bit [63:0] captured);
      bit tdo_bit;
      captured = '0;
      for (int i = 0; i < len; i++) begin
        step(i == len - 1, data[i], 1'b1, tdo_bit);
        captured[i] = tdo_bit;
      end
      ->shift_end;
      move(1'b1);                   // Update-xR
      move(1'b0);                   // Run-Test/Idle, the update takes effect
      last_update = $realtime;
    endtask

    task automatic enter_scan();
      idle(idle_max > 0 ? $urandom_range(idle_max, 0) : 0);
    endtask

    task automatic scan_ir(bit [3:0] code, output bit [3:0] captured);
      bit [63:0] out;
      enter_scan();
      move(1'b1);                   // Select-DR
      move(1'b1);                   // Select-IR
      move(1'b0);                   // Capture-IR
      move(1'b0);                   // Shift-IR
      shift_bits(64'(code), 4, out);
      captured = out[3:0];
      ir       = code;
      ir_known = 1'b1;
    endtask

    task automatic scan_dr(bit [63:0] data, int len, output bit [63:0] captured);
      enter_scan();
      move(1'b1);                   // Select-DR
      move(1'b0);                   // Capture-DR
      move(1'b0);                   // Shift-DR
      shift_bits(data, len, captured);
    endtask

    // ------------------------------------------------------------------------
    // Instructions
    // ------------------------------------------------------------------------
    task automatic select(bit [3:0] code);
      bit [3:0] captured;
      if (ir_known && ir == code && !in_reset) return;
      scan_ir(code, captured);
      if (captured !== IR_CAPTURE)
        tb_error($sformatf("JTAG Capture-IR gave %b, expected %b", captured, IR_CAPTURE));
    endtask

    task automatic read_idcode(output bit [31:0] id);
      bit [63:0] captured;
      select(IR_IDCODE);
      scan_dr(64'($urandom), IDCODE_W, captured);
      id = captured[31:0];
    endtask

    // Posts an access; the capture returned is the state before the post
    task automatic post(bit write, bit [11:0] addr, bit [31:0] wdata,
                        output access_capture_t prior);
      bit [63:0] captured;
      select(IR_ACCESS);
      scan_dr(64'({wdata, addr, write, 1'b1}), ACCESS_W, captured);
      prior = decode(captured[45:0]);
    endtask

    task automatic read_access(output access_capture_t now);
      bit [63:0] captured;
      select(IR_ACCESS);
      scan_dr(64'({32'($urandom), 12'($urandom), 1'($urandom), 1'b0}), ACCESS_W, captured);
      now = decode(captured[45:0]);
    endtask

    // One-bit scan of ACCESS: DONE alone. The bit shifted in never reaches GO,
    // because GO takes the captured WRITE bit.
    task automatic peek_done(output bit done);
      bit [63:0] captured;
      select(IR_ACCESS);
      scan_dr(64'($urandom), 1, captured);
      done = captured[0];
    endtask

    // Polls DONE with short scans, then reads the result
    task automatic wait_done(int max_polls, output access_capture_t now);
      bit done;
      int polls;
      polls = 0;
      do begin
        peek_done(done);
        polls++;
      end while (!done && polls < max_polls);
      if (!done) tb_error($sformatf("JTAG access not done after %0d polls", max_polls));
      read_access(now);
    endtask

    task automatic read_status(output bit core_reset, output bit pending);
      bit [63:0] captured;
      select(IR_STATUS);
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
      post(write, addr, wdata, prior);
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
