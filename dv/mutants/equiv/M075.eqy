# ============================================================================
# M075.eqy : ROM signature result reset value
# ============================================================================
# The result register reaches the collar's sig_result port, which carries a
# value only with sig_done, and sm_rom_regs takes it only then. Every
# sig_done follows a compare that loads the result, so its reset value is
# never read. The proof compares the signature unit with its result seen
# through done, and leaves result and done unmatched so that the induction
# relates them.

[gold]
read_verilog -sv -I gold/rtl/include gold/rtl/sm_rom_sig.v
read_verilog -sv -I gold/rtl/include <<EOT
module sm_rom_sig_seen (clk, rst_n, init, step, word, cmp, expected, sig, fail, result);
`include "sm_defs.vh"
  input  wire                 clk;
  input  wire                 rst_n;
  input  wire                 init;
  input  wire                 step;
  input  wire [SM_DATA_W-1:0] word;
  input  wire                 cmp;
  input  wire [SM_SIG_W-1:0]  expected;
  output wire [SM_SIG_W-1:0]  sig;
  wire                        done;
  output wire                 fail;
  output wire [SM_SIG_W-1:0]  result;
  wire        [SM_SIG_W-1:0]  held;
  sm_rom_sig u_sig (.clk(clk), .rst_n(rst_n), .init(init), .step(step), .word(word), .cmp(cmp),
                    .expected(expected), .sig(sig), .done(done), .fail(fail), .result(held));
  assign result = done ? held : {SM_SIG_W{1'b0}};
endmodule
EOT
prep -top sm_rom_sig_seen
flatten

[gate]
read_verilog -sv -I gate/rtl/include gate/rtl/sm_rom_sig.v
read_verilog -sv -I gate/rtl/include <<EOT
module sm_rom_sig_seen (clk, rst_n, init, step, word, cmp, expected, sig, fail, result);
`include "sm_defs.vh"
  input  wire                 clk;
  input  wire                 rst_n;
  input  wire                 init;
  input  wire                 step;
  input  wire [SM_DATA_W-1:0] word;
  input  wire                 cmp;
  input  wire [SM_SIG_W-1:0]  expected;
  output wire [SM_SIG_W-1:0]  sig;
  wire                        done;
  output wire                 fail;
  output wire [SM_SIG_W-1:0]  result;
  wire        [SM_SIG_W-1:0]  held;
  sm_rom_sig u_sig (.clk(clk), .rst_n(rst_n), .init(init), .step(step), .word(word), .cmp(cmp),
                    .expected(expected), .sig(sig), .done(done), .fail(fail), .result(held));
  assign result = done ? held : {SM_SIG_W{1'b0}};
endmodule
EOT
prep -top sm_rom_sig_seen
flatten

[match sm_rom_sig_seen]
gold-nomatch u_sig.result
gold-nomatch u_sig.done
gold-nomatch held
gold-nomatch done

[strategy induction]
use sat
depth 2
