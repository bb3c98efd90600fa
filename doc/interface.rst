=======================================
Stewartia-MBIST interface specification
=======================================

1. Block summary
================

Stewartia-MBIST tests and repairs up to 16 SRAM macros (slots) of up to
16,384 words by 72 bits plus one spare bit column. One shared pattern engine
broadcasts March operations to a collar in front of every macro, at one
operation per memory per cycle. Software reaches the block through an APB4
slave. This document specifies everything that can be observed at the ports
and registers of ``sm_top``, which is what the testbench checks.

The geometry of each slot is fixed at build time in ``rtl/include/sm_config.vh``
and can be read back from the GEOM registers. Widths and register offsets are
defined in ``rtl/include/sm_defs.vh`` and ``sw/sm_regs.h``.

Sections 13 to 18 specify the repair and fuse interface, the redundancy
analyzer, the transparent in-field engine, the TAP and the slots protected by
a SECDED code. A unit that the README
lists as not built keeps its outputs at the idle values of section 3 and its
registers return PSLVERR.

2. Clocks and resets
====================

2.1 Clocks
----------

The block has two clocks, which are asynchronous to each other.

======== ========= ==============================================
Clock    Frequency Clocks
======== ========= ==============================================
clk      64 MHz    every unit, the collars and the SRAM macros
tck      16 MHz    the TAP only
======== ========= ==============================================

2.2 Resets
----------

All resets are active low. The table below lists what each one clears.

========= ======== ==========================================================
Reset     Domain   Effect
========= ======== ==========================================================
por_n     clk      Power-on reset. Asserts asynchronously, is released two
                   clk cycles after it rises, and clears every flop including
                   the state kept across a core reset (power-token keeper,
                   repair registers, spare-word data, fuse-load state and the
                   transparent word in flight). Its release starts the fuse
                   load (section 13.3) and then runs the release of a core
                   reset, so the core flops leave reset at the fifth clk edge
                   after por_n rises.
rst_n     clk      Core reset. Clears every register and all test state. It is
                   sampled by clk, so clk must run while it is low, and it must
                   be low across at least two clk edges to be caught surely.
trst_n    tck      TAP reset. Returns the TAP to Test-Logic-Reset with IDCODE
                   selected (section 16).
========= ======== ==========================================================

The core reset is applied in two steps so that a reset edge close to a clock
edge can never disturb a macro or the retained state. From the third clk edge
after rst_n falls the macro enables (``mem_en``, ``mem_we``, ``mem_rd_en``)
are forced low, and at the fourth edge the core flops are reset. A low level
seen by a single edge still runs the whole sequence. On release the core
flops leave reset at the third clk edge after rst_n rises, but never before
the fifth edge after it fell, and the macro block is lifted one edge later.

A core reset alone has these effects:

* a run in progress ends without DONE, and every register returns to its reset
  value;
* quiesce requests fall and the functional ports are not ready until the core
  leaves reset;
* power tokens held at that moment are released with one ``pwr_rel`` pulse
  within 8 cycles after rst_n falls, in the cycle that ends with the fifth
  clk edge after the first edge that sees rst_n low, and the quiesce
  requests fall one cycle earlier;
* a token request that is outstanding stays asserted until it is granted,
  after which the grant is released in the next cycle.

No port accepts a transfer while the logic behind it is in reset. During
por_n or core reset ``pready``, ``func_ready`` and ``func_b_ready`` are low. An
APB transfer started during reset waits and completes after the reset ends.
The functional ports also stay low until the fuse load has finished.

3. Ports
========

3.1 Port list
-------------

Per-slot signals are packed buses with a fixed stride per slot. Slot ``m``
occupies bits ``[m*W +: W]`` of a bus of stride ``W``. The strides are 14 for
addresses, 72 for functional data, 9 for byte enables and 73 for macro data and
masks. Port B signals of a single-port slot are outputs at 0 and ignored
inputs.

================== ===== ======= ==================================================
Port               Dir   Width   Description
================== ===== ======= ==================================================
clk                in    1       core and memory clock
por_n              in    1       power-on reset
rst_n              in    1       core reset
tck                in    1       TAP clock
trst_n             in    1       TAP reset
psel               in    1       APB select
penable            in    1       APB enable
pwrite             in    1       APB write
paddr              in    12      APB byte address
pwdata             in    32      APB write data
pstrb              in    4       APB write strobes
pprot              in    3       APB protection
prdata             out   32      APB read data
pready             out   1       APB ready
pslverr            out   1       APB error
tms                in    1       JTAG mode select
tdi                in    1       JTAG data in
tdo                out   1       JTAG data out, changes on the falling tck edge
tdo_en             out   1       JTAG output enable, high in Shift-IR and Shift-DR
func_req           in    16      functional request, port A
func_we            in    16      functional write, port A
func_addr          in    16x14   functional address, port A
func_wdata         in    16x72   functional write data, port A
func_be            in    16x9    functional byte enables, port A
func_ready         out   16      port A can take a request
func_rvalid        out   16      port A read data valid
func_rdata         out   16x72   port A read data
func_b_req         in    16      functional request, port B (two-port slots)
func_b_we          in    16      functional write, port B
func_b_addr        in    16x14   functional address, port B
func_b_wdata       in    16x72   functional write data, port B
func_b_be          in    16x9    functional byte enables, port B
func_b_ready       out   16      port B can take a request
func_b_rvalid      out   16      port B read data valid
func_b_rdata       out   16x72   port B read data
func_corr          out   16      port A read corrected, with func_rvalid (ECC slots)
func_uncorr        out   16      port A read uncorrectable, with func_rvalid
func_b_corr        out   16      port B read corrected, with func_b_rvalid
func_b_uncorr      out   16      port B read uncorrectable, with func_b_rvalid
mem_en             out   16      macro port A enable
mem_we             out   16      macro port A write enable
mem_addr           out   16x14   macro port A address
mem_wdata          out   16x73   macro port A write data
mem_wmask          out   16x73   macro port A per-bit write mask
mem_rdata          in    16x73   macro port A read data
mem_b_en           out   16      macro port B enable (two-port slots)
mem_b_we           out   16      macro port B write enable
mem_b_addr         out   16x14   macro port B address
mem_b_wdata        out   16x73   macro port B write data
mem_b_wmask        out   16x73   macro port B per-bit write mask
mem_b_rdata        in    16x73   macro port B read data
quiesce_req        out   16      quiesce request to the mission owner
quiesce_mode       out   16      0 destructive, 1 transparent
quiesce_ack        in    16      quiesce acknowledgement from the owner
pwr_req            out   1       power token request
pwr_req_count      out   8       tokens requested
pwr_grant          in    1       grant of the whole request
pwr_rel            out   1       token release
pwr_rel_count      out   8       tokens released
fuse_rd_req        out   1       fuse read request, held until valid
fuse_rd_addr       out   7       fuse record address
fuse_rd_data       in    32      fuse record data
fuse_rd_valid      in    1       fuse read data valid, one cycle
fuse_pgm_req       out   1       fuse program request, held until done
fuse_pgm_addr      out   7       fuse program record address
fuse_pgm_data      out   32      fuse bits to program (1 programs a bit)
fuse_pgm_done      in    1       fuse program done, one cycle
irq                out   1       interrupt
run_done           out   1       STATUS.DONE
run_pass           out   1       STATUS.DONE and STATUS.PASS
infield_alarm      out   1       in-field check mismatch or fuse load error
================== ===== ======= ==================================================

3.2 APB4 slave
--------------

The slave decodes a 12-bit byte address of 32-bit registers and ignores
``paddr[1:0]``. ``pstrb`` selects the byte lanes a write changes. A write with
``pstrb`` zero changes nothing and completes without error at every address,
read-only, unmapped and absent-ROM registers included, unless ``pprot[0]`` is
low. A write with ``pprot[0]`` low (unprivileged) is refused. Reads are
allowed at any privilege.

A write completes in the first access cycle. A read has exactly one wait
state. When a TAP access and an APB access arrive in the same cycle the TAP
access is served first and the APB access gets one more wait state. An access
acts on its register at the clock edge that ends its setup phase, or one cycle
later when a TAP access is served first (section 10). A backdoor command
completes when its memory access is done, which takes at most
``SM_DIR_LAT + 4`` wait states, and a refused backdoor command ends with
PSLVERR after one wait state.

PSLVERR is returned, and a write has no effect, in the cases below. Only the
last applies to a write with ``pstrb`` zero.

* an address that is not mapped;
* a write to a read-only register;
* a write to a locked configuration register (section 4);
* a refused command (section 5.2) or a refused backdoor access (section 9);
* a write with ``pprot[0]`` low.

4. Register map
===============

All registers are 32 bits wide. Unlisted bits read as 0 and ignore writes.
"Locked" registers refuse writes with PSLVERR while STATUS.BUSY is set. The
map is listed below.

====== ============== ====== =========== ===========================================
Offset Name           Access Reset       Fields
====== ============== ====== =========== ===========================================
0x000  ID             RO     0x534D0300  block identifier and version
0x004  CTRL           WO     0           [0] START [1] ABORT [2] RESUME [3] FIFO_CLR
0x008  MODE           RW, L  0           [0] PARALLEL [2:1] ALGO [3] LOG_EN
                                         [5:4] PORT_MODE, see 6.1
                                         [6] ENC_PATH, see 17.5
0x00C  PROG           RW, L  0           [4:0] ELEM_COUNT
0x010  BGSEL          RW, L  0x01        [4:0] background select
0x014  LOOPS          RW, L  1           [15:0] passes, 0 counts as 1
0x018  ADDR_LO        RW, L  0           [13:0] lowest address
0x01C  ADDR_HI        RW, L  0x3FFF      [13:0] highest address
0x020  PAUSE          RW, L  0           [23:0] retention pause in cycles
0x024  STOP_N         RW, L  0           [15:0] stop on the Nth fail, 0 never
0x028  BUDGET         RW, LT 0xFF        [7:0] power budget in tokens
0x030  WAIT_LIMIT     RW, L  0xFFFFFF    [23:0] token wait reported after this
0x034  HOLD_LIMIT     RW, LT 0           [23:0] token hold limit, 0 none
0x038  QTIMEOUT       RW, L  1024        [15:0] quiesce timeout in cycles
0x03C  TESTMODE       RW, L  0           [3:0] SLOT [8] EN
0x040  STATUS         RO     0           see 4.1
0x044  SLOT_FAIL      RO     0           [15:0] memory failed in this run
0x048  SLOT_DONE      RO     0           [15:0] memory completed in this run
0x04C  UNSCHED        RO     0           [15:0] memory heavier than BUDGET
0x050  QTIMED         RO     0           [15:0] memory dropped on quiesce timeout
0x054  INT_EN         RW     0           [8:0] interrupt enables
0x058  INT_STATUS     W1C    0           [8:0] interrupt sources, see 4.2
0x05C  SESS_CYC       RO     0           cycles of the running or last session
0x060  RUN_CYC        RO     0           cycles from START to the end of the run
0x064  WAIT_CYC       RO     0           quiesce and token wait cycles in this run
0x068  SESS_COUNT     RO     0           [15:0] sessions completed in this run
0x06C  FIFO_STAT      RO     0x100       [6:0] LEVEL [8] EMPTY [9] FULL [10] OVERFLOW
0x070  FIFO_DATA0     RO     0           head record word 0, no pop
0x074  FIFO_DATA1     RO     0           head record word 1, the read pops
0x078  BD_ADDR        RW     0           [13:0] ADDR [19:16] SLOT
0x07C  BD_CMD         WO     0           [0] GO [1] WRITE [2] DECODE [3] PORT
                                         [12:4] BE, see 9 and 17.7
0x080  BD_DATA0       RW     0           data bits 31:0
0x084  BD_DATA1       RW     0           data bits 63:32
0x088  BD_DATA2       RW     0           [7:0] data bits 71:64
0x08C  BD_FLAGS       RO     0           [0] CORRECTED [1] UNCORRECTABLE
                                         [8] DECODED, see 17.7
0x0C0  FAIL_CNT[n]    RO     0           [15:0] failing compares of memory n, saturating
0x100  GEOM[n]        RO     config      see 4.3
0x140  SLOT_CFG[n]    RW, LT 0x101       [3:0] WEIGHT [7:4] GROUP [8] ENABLE
0x180  UCODE[n]       RW, L  0           March element n, see 6.2
0x1C0  ROM[n]         RO     constant    n = 0..7 MATS+, n = 8..15 March C-
0x200  REPAIR_CTRL    WO     0           see 13.1
0x204  REPAIR_MODE    RW, L  0           [0] RAW [1] BIRA_EN
0x208  REPAIR_STATUS  RO     0           see 13.1
0x20C  LOAD_ERR       RO     0           [15:0] fuse load or merge error per memory
0x210  REPAIRABLE     RO     0           [15:0] analyzer verdict, see 14
0x214  UNREPAIRABLE   RO     0           [15:0] analyzer verdict, see 14
0x218  FUSE_USED      RO     0           [7:0] records used [8] FULL
0x240  TE_CTRL        RW     0           [0] START [1] ABORT [5:4] PORT, see 15.1
0x244  TE_SHARE       RW, T  0x0040_0008 [4:0] N [25:16] W
0x248  TE_SLOTS       RW, T  0           [15:0] memories to test
0x24C  TE_STATUS      RO     0           see 15.1
0x250  TE_FAIL        RO     0           [15:0] check mismatch per memory
0x254  TE_FAIL_ADDR   RO     0           first mismatch, see 15.1
0x258  TE_QTIMED      RO     0           [15:0] memory dropped on quiesce timeout
0x280  ECC_CORR       W1C    0           [15:0] corrected read, see 17.3
0x284  ECC_UNCORR     W1C    0           [15:0] uncorrectable read
0x288  ECC_PARTIAL    W1C    0           [15:0] partial write refused
0x28C  ECC_ENC_FAIL   W1C    0           [15:0] encoder-path fail
0x2C0  ECC_GEOM[n]    RO     config      [6:0] K [11:8] C [16] ECC, see 17.3
0x300  REPAIR[m][k]   RO     0           per-memory repair, see 13.1
====== ============== ====== =========== ===========================================

Registers with ``[n]`` repeat for n = 0 to 15 at a stride of 4 bytes.
REPAIR[m][k] is word k (0 to 7) of memory m at ``0x300 + 0x20*m + 4*k``. In a
build with fewer than 16 slots, the TE_SLOTS bits of absent slots read 0 and
ignore writes, and the other per-slot registers of absent slots are not
defined. The write-only registers CTRL and BD_CMD read as 0.
"T" registers refuse writes with PSLVERR while TE_STATUS.BUSY is set, and
"LT" registers refuse them while either STATUS.BUSY or TE_STATUS.BUSY is set.
The budget, the hold limit and the weights are locked for in-field runs too,
because their sessions hold tokens against the same budget. Every other offset
is unmapped.

4.1 STATUS
----------

The STATUS bits are listed below.

=== =============== =========================================================
Bit Name            Meaning
=== =============== =========================================================
0   BUSY            a run is in progress
1   DONE            the run has ended (cleared by START)
2   PASS            valid with DONE: not aborted and SLOT_FAIL, UNSCHED and
                    QTIMED all zero
3   STOPPED         issue is stopped on the Nth fail and every operation
                    issued before the stop has completed, waiting for
                    RESUME, or the run ended with such a stop
4   ABORTED         the run ended on ABORT
5   WAIT_OVER       a token request waited longer than WAIT_LIMIT (sticky)
6   TOKENS          power tokens are held
7   SESSION         a session is running
8   TESTMODE_ACTIVE the TESTMODE slot's owner has acknowledged and the slot
                    is in test mode
=== =============== =========================================================

4.2 Interrupts
--------------

``irq`` is high while some INT_STATUS bit is set whose INT_EN bit is set. Each
source sets its INT_STATUS bit on the event below, and writing 1 clears it. An
event in the same cycle as the write that clears its bit leaves the bit set.

=== =========== ===============================================
Bit Source      Event
=== =========== ===============================================
0   DONE        the run ends
1   STOP        STOPPED is set (section 6.6)
2   FIFO_FULL   the fail FIFO becomes full
3   QTIMEOUT    a memory is dropped on quiesce timeout
4   WAIT_OVER   a token request passes WAIT_LIMIT
5   REPAIR      a fuse load, merge or fuse program ends
6   TE_DONE     an in-field run ends
7   TE_FAIL     an in-field check mismatch is found
8   ECC         a functional read of an ECC slot is corrected or
                uncorrectable, or a partial write is refused
=== =========== ===============================================

4.3 GEOM
--------

Each GEOM register reports the build-time geometry of one slot.

======= ======================================
Bits    Field
======= ======================================
[14:0]  word count
[21:15] data width in bits, 8 to 72
[22]    two-port macro
[24:23] read latency, 1 or 2
[27:25] log2 of the column fold, 0 to 4
[28]    data inverted on odd physical rows
[29]    SECDED code (section 17)
======= ======================================

5. Commands
===========

5.1 Command register
--------------------

A CTRL write acts on each command bit that is 1 in an enabled byte lane. A
write with more than one of START, ABORT and RESUME set is refused. FIFO_CLR
may be combined with any of them and acts first.

5.2 Command rules
-----------------

START is refused when any of these holds:

* STATUS.BUSY is set, or TESTMODE.EN is 1;
* TE_STATUS.BUSY is set, or the fuse load, a merge or a fuse program is in
  progress (REPAIR_STATUS.LOADING or REPAIR_STATUS.BUSY);
* BGSEL is 0, ADDR_LO is above ADDR_HI, or no memory has ENABLE set;
* ALGO is 3;
* ALGO is 2 and ELEM_COUNT is 0 or above 16, or one of the first ELEM_COUNT
  elements has sweep 3, the reserved bit 31 set, or a pause operation in an
  element of more than one operation;
* ENC_PATH is set and REPAIR_MODE.BIRA_EN is set, or BGSEL does not select
  the walking background (section 17.5).

An accepted START clears DONE, PASS, ABORTED, STOPPED, WAIT_OVER, SLOT_FAIL,
SLOT_DONE, UNSCHED, QTIMED, every FAIL_CNT, SESS_CYC, RUN_CYC, WAIT_CYC,
SESS_COUNT, ECC_ENC_FAIL and the fail FIFO, and sets BUSY.

ABORT while BUSY stops issue at once. Operations already issued complete and
their fails are counted and recorded. The session ends, tokens and quiesce
requests are released, and the run ends with DONE and ABORTED set and PASS
clear. BUSY is read in the cycle the write is taken, so an ABORT that meets
the last cycles of a run, after its last operation, still ends it with
ABORTED set. The session in progress is counted in SESS_COUNT, and its
memories are set in SLOT_DONE, when the ABORT write completes no earlier than
two cycles before the session's quiesce requests fall, and not when it
completes earlier. ABORT leaves an outstanding token request high until it is
granted, and that grant is released in the next cycle, as after a core
reset. No token request rises after the cycle in which the ABORT write
completes, also where a hold or HOLD_LIMIT has released the tokens. ABORT
leaves STOPPED as it is, and RESUME or the next START clears
it. ABORT while idle has no effect and no error.

RESUME while STOPPED clears STOPPED and the count of fails since the last
resume, and issue continues exactly where it stopped. RESUME at any other time
has no effect and no error.

FIFO_CLR empties the fail FIFO, drops records not yet in it and clears
OVERFLOW. It is accepted at any time.

6. Test operation
=================

6.1 Run structure
-----------------

A run repeats LOOPS times. In each pass every enabled memory that is neither
UNSCHED nor QTIMED becomes pending, and sessions are formed (section 7) until
no memory is pending. A session runs the whole program once per selected
background, in the order solid, checkerboard, row stripe, column stripe and
walking. The walking background runs one pass per physical bit index 0 to
``W-1``, where ``W`` is the largest physical width (data width plus the spare
column) among the session's memories. Within each background the program
runs once per port pass, and within each port pass every element runs in
order.

MODE.PORT_MODE selects the port of every operation, as listed below. A
single-port memory runs every operation on port A, whatever the mode. A
session without a two-port memory runs one port pass. ``N`` (section 6.3),
``W`` and the number of port passes are taken over the members left after
quiesce timeouts.

========= =========== ========================================================
PORT_MODE Name        Port passes and port of each element
========= =========== ========================================================
0         per element one pass, each element on the port of its bit 30
1         A only      one pass, every element on port A
2         B only      one pass, every element on port B
3         A then B    two passes, every element on port A, then every element
                      on port B
========= =========== ========================================================

Mode 3 performs every operation twice, once per port, so its sessions take
about twice the bound of section 6.7 (which counts each port pass as
elements executed but not its 10 cycles per word).

An element with one operation of kind pause waits PAUSE cycles with no memory
access. Any other element sweeps its addresses and, at each address step,
issues its operations in order at one per cycle.

When the last pass ends, DONE is set and BUSY cleared. ``run_done`` follows
DONE and ``run_pass`` is DONE and PASS.

6.2 March elements
------------------

ALGO selects MATS+ or March C- from ROM or the microcode store (UCODE). An
element is one 32-bit word laid out as below.

========= ========================================================
Bits      Field
========= ========================================================
[3k+2:3k] operation k (k = 0 to 7), kind in the upper two bits and
          polarity in the lowest
[26:24]   number of operations minus one
[27]      direction, 1 descending
[29:28]   sweep: 0 fast column, 1 fast row, 2 address complement,
          3 reserved
[30]      port in PORT_MODE 0: 0 port A, 1 port B
[31]      reserved, 0
========= ========================================================

The kinds are 0 write, 1 read and compare, 2 read without compare and 3 pause.
Polarity 0 uses the background and 1 its complement.

The ROM holds the two algorithms below in Van de Goor notation, with every
element in fast-column order ("Configurable Architecture for Memory BIST",
section 2.1). The letter after each element is its port.

========= ===================================================================
Algorithm Elements
========= ===================================================================
MATS+     up(w0) A; up(r0,w1) A; down(r1,w0) A
March C-  up(w0) A; up(r0,w1) A; up(r1,w0) B; down(r0,w1) B; down(r1,w0) A;
          up(r0) B
========= ===================================================================

In the per-element mode March C- therefore gives each port of a two-port
macro both address orders, reads of both values and writes of both values
in one pass of 10 operations per word, and the address-decoder conditions
up(rx,...,w~x) and down(r~x,...,wx) hold on each port.

6.3 Address sweeps
------------------

The session word count ``N`` is the largest word count of the session's
memories. Memory ``m`` has its own word count ``N_m`` and column fold
``F_m``. Every operation costs one cycle whether or not a memory takes it. A
memory skips an operation whose address is at or above ``N_m`` or outside
[ADDR_LO, ADDR_HI].

Fast column
   Addresses ADDR_LO to min(ADDR_HI, N-1) in ascending order, or the same set
   descending. A 1,000-word memory in a descending element of a 16,384-word
   session therefore starts at its address 999 when the sweep reaches it.

Fast row
   The session fold ``F`` is that of the session's first memory, and the
   scheduler only groups memories of equal fold when the program holds a
   fast-row element. The ascending sweep visits columns c = 0 to F-1 and, for
   each, rows r = 0, 1, 2 and so on while r*F + c is at most N-1, at address
   r*F + c. The descending sweep is the exact reverse.

Address complement
   Steps i = 0 to ceil(N/2)-1, ascending, or the reverse. At step i every
   operation of the element goes to address i, and then every operation goes
   to the pair address N_m-1-i of each memory. A memory skips step i when i is
   at least ceil(N_m/2), and skips the pair half when N_m-1-i is not above i.
   When N is odd the pair half of the last step is not issued, so the element
   costs exactly N address steps.

6.4 Data backgrounds
--------------------

The macro pin address is the logical address ``a``. The scramble of slot
``m`` only shapes the data. The physical address is ``p = a XOR X_m`` (the
slot's XOR twist), the physical row is ``r = p >> log2(F_m)`` and the physical
column is ``c = p mod F_m``. Physical bit ``b`` runs from 0 to the data width
``D_m``, and bit ``D_m`` is the spare column. Its bit-line column is
``b*F_m + c``. The background value of bit ``b`` is given below.

============== ==========================
Background     Value of bit b
============== ==========================
solid          0
checkerboard   (r + b*F_m + c) mod 2
row stripe     r mod 2
column stripe  (b*F_m + c) mod 2
walking        1 when b equals the pass index
============== ==========================

The value is inverted by the operation polarity, and again on odd rows of a
slot with row mirroring. Test writes drive all ``D_m + 1`` physical bits with
a full bit mask. Compared reads check all ``D_m + 1`` bits.

The XOR twist of each slot is a constant of the slot table, as listed below.
It is 0 in every slot not listed.

=================================== ====================================
Slot table                          ``X_m``
=================================== ====================================
delivered                           slot 1 0x004, slot 2 0x010, slot 4
                                    0x021, slot 7 0x00F, slot 11 0x002,
                                    slot 13 0x003
four-slot, no-ROM and plain         slot 0 0x004, slot 1 0x002
=================================== ====================================

6.5 Fails and the fail FIFO
---------------------------

A failing compare is a read and compare whose data differs in any bit. Each
failing compare sets SLOT_FAIL for the memory, increments its FAIL_CNT up to
65,535 and adds one to the stop count. With LOG_EN set it also writes a record
to the fail FIFO of 64 records. Records leave in the issue order of their
operations, and the records of one operation in ascending memory order.

A record is read as two words. FIFO_DATA0 shows word 0 of the head without
popping. Reading FIFO_DATA1 returns word 1 and pops the head. Both read 0 when
the FIFO is empty.

====== ======= ================================================
Word   Bits    Field
====== ======= ================================================
0      [13:0]  logical address
0      [20:14] first (lowest) failing physical bit
0      [21]    two or more bits failed
0      [25:22] memory
0      [29:26] element
0      [30]    port that carried the operation (0 for a single-port memory)
0      [31]    1, a record is present
1      [2:0]   phase (operation index in the element)
1      [5:3]   background kind (0 solid to 4 walking)
1      [12:6]  walking pass index, 0 for other backgrounds
1      [13]    pair half of a complement step (address is N_m-1-i)
====== ======= ================================================

No record is ever lost, duplicated or replayed. When the FIFO or an internal
queue could overflow, issue holds, keeping its position, until software reads
records. OVERFLOW stays 0 in correct operation. With LOG_EN clear, or without
fails, issue never holds for logging. With the FIFO full, DONE can rise while
March records still wait in the per-memory queues. They enter the FIFO in
order as software reads it.

6.6 Stop on the Nth fail
------------------------

When STOP_N is not zero and the STOP_N-th failing compare since START or the
last accepted RESUME is detected, issue is held at once. The operations
already issued complete, and their fails are counted in FAIL_CNT, SLOT_FAIL
and the stop count and recorded in the fail FIFO, or in the per-memory queues
while it is full. Only then is STOPPED set and the STOP interrupt raised.
STOPPED is set 7 cycles after the macro cycle of the last operation issued
before the stop, which is 7 to 15 cycles after the macro cycle of the read
whose compare was the STOP_N-th fail, and INT_STATUS.STOP follows in the next
cycle. The fails of the operations issued before the stop belong to that
stop, so the next stop needs STOP_N new fails after the RESUME, and one
RESUME is needed per STOP interrupt. RESUME continues from the next
operation, so the fails and records of a run with stops equal those of the
same run without stops.

A stop that leaves no operation to issue does not hold the end of the run.
STOPPED is set and the STOP interrupt raised as above, DONE is set when the
run ends a few cycles later, and STOPPED is kept. RESUME or the next START
clears STOPPED, and a RESUME written before DONE lets the run end with
STOPPED clear. An ABORT during the drain ends the run as section 5.2 gives,
with STOPPED set when the drain ends.

6.7 Test time
-------------

SESS_CYC counts a session from the second cycle after its ``pwr_grant`` cycle,
or for a session of weight 0 from the fifth cycle after the last
``quiesce_ack`` rises, up to two cycles before its quiesce requests fall, so
the pipeline drain is included. Quiesce and token waits are counted in
WAIT_CYC instead: every cycle from the one before ``quiesce_req`` rises to the
one in which the last member acknowledges or is dropped, and for every token
request, after a hold too, every cycle from the one before ``pwr_req`` rises
up to and including the ``pwr_grant`` cycle. A session of weight 0 adds one
cycle, and so does each HOLD_LIMIT pause of such a session. For March C- in
parallel mode a session takes at most ``10*N*B + 8*E + 32`` cycles, where
``B`` is the number of background passes and ``E`` the number of elements
executed (program elements times background passes times port passes).

7. Scheduling, quiesce and power
================================

7.1 Session forming
-------------------

At START the round-robin pointer ``rr`` is 0. A memory whose WEIGHT exceeds
BUDGET is marked in UNSCHED and skipped.

The first member of a session is the first pending memory at or after ``rr``
in increasing slot order, wrapping. In sequential mode the session ends there.
In parallel mode the other pending memories are scanned once in slot order
from the first member plus one, wrapping. A memory joins when its weight fits
the budget left, its GROUP is 0 or not yet used in the session, and, when the
program holds a fast-row element, its fold equals the first member's. After
forming, ``rr`` moves to the first member plus one.

Starvation is excluded without ages. A loop pass ends only when no memory is
pending, and a memory leaves the pending set only when it has been tested,
dropped on a quiesce timeout or found unschedulable. Every session takes at
least its first member, so every schedulable memory is tested once in each
pass, and no memory waits for more than the other memories of its pass. The
in-field engine tests its memories one at a time in slot order (section 15).

7.2 Quiesce
-----------

The ``quiesce_req`` of every member rises together, once no member's owner
still acknowledges an earlier request, with ``quiesce_mode`` valid and stable
while the request is high (0 destructive, 1 transparent). A member whose
acknowledgement stays high for QTIMEOUT cycles is dropped without a request.
March sessions and the backdoor test mode are destructive. In-field sessions
are transparent: the owner acknowledges and keeps issuing, and the slot is in
transparent mode while the request and the acknowledgement are both high. The
owner raises ``quiesce_ack`` once its traffic has stopped and keeps it high
until the request falls, then drops it. While a slot's owner has acknowledged
a destructive request, the slot is in test mode. Its functional ports are not
ready from the cycle after ``quiesce_ack`` is first high until the cycle in
which ``quiesce_req`` falls.

A request that is not acknowledged in its first QTIMEOUT cycles (one cycle
for QTIMEOUT 0) is dropped, and it falls after exactly that many cycles high.
An acknowledgement in the last of these cycles is taken. This holds for
March, in-field and test-mode requests. A dropped March member gets its
QTIMED bit, the QTIMEOUT interrupt is raised and the memory is not tried
again in this run. The other members go on. A session whose members have
all been dropped is skipped.

7.3 Power tokens
----------------

When every member has acknowledged or been dropped, ``pwr_req`` rises with
``pwr_req_count`` equal to the sum of the members' weights, stable while the
request is high. A session of weight 0 counts as granted from its start,
without a request. The power manager grants the whole request with a one-cycle
``pwr_grant``, and ``pwr_req`` falls in the next cycle. The power manager must
grant in request order, a request that does not fit blocking the later ones.
The block never requests while it holds tokens. ``pwr_rel`` is a one-cycle
pulse with ``pwr_rel_count`` equal to all tokens held.

At session end the tokens are released and the quiesce requests fall in the
same cycle. A hold (FIFO full or a stop) that lasts until every issued
operation has completed also releases the tokens. The hold of a stop releases
them, if the session holds any, with a ``pwr_rel`` pulse in the cycle in which
STOPPED is set. They are requested again when the hold clears, and issue
resumes after the grant. When a hold has
released the tokens after the session's last operation, the session ends
without a new request, and its quiesce requests fall at its end. The cycles
of a pause element count as operations, and a pause element with PAUSE 0 has
none, so after a release the new request also waits while such elements are
passed.

When HOLD_LIMIT is not zero and a session has held its grant for HOLD_LIMIT
cycles, issue pauses, the operations in flight drain, and the tokens are
released and requested again at once, behind any other waiting request. As
after a hold, a session whose last operation has run asks for none. The
release comes at most 16 cycles after the limit is reached. With ``K``
instances on one pool and a power manager that grants ``G`` cycles after a
request can be served, a HOLD_LIMIT of at most ``(T-G)/(K-1) - 16 - G`` keeps
every instance's wait for a grant within an aging bound of ``T`` cycles. A
waiting instance can wait for ``K-1`` other holds, each up to
``HOLD_LIMIT + 16`` cycles and a grant, and then for its own grant. HOLD_LIMIT
pauses and drains a session of weight 0 in the same way, and the session
goes on without a release or a request.

A transparent session (section 15) obeys HOLD_LIMIT in the same way, except
that the engine first completes the word in flight through its restore, so the
release comes at most ``4*W + 16`` cycles after the limit, where ``W`` is the
share window of TE_SHARE. Where transparent sessions share the pool, the
bound above holds with that slack in place of 16, that is with a HOLD_LIMIT of
at most ``(T-G)/(K-1) - (4*W + 16) - G``. The quiesce request of a
transparent session stays high across the release. With the grant in cycle
``g``, no ARM reaches the macro after cycle ``g + HOLD_LIMIT + 2``. The tokens
are released in cycle ``max(g + HOLD_LIMIT + 4, r + 2)``, where ``r`` is the
macro cycle of the last RESTORE (``max(g + HOLD_LIMIT + 4, r + 5)`` in a ROM
pass, with ``r`` the macro cycle of its last read). ``pwr_req`` rises again
in the next cycle, and after the new grant the next ARM reaches the macro no
earlier than the third cycle after it. A ROM pass that has taken its last
read keeps its tokens instead and releases them at its end (section 18.8),
with no new request.

The request of a transparent session waits, like a March member, until the
owner's acknowledgement of an earlier request has fallen, and a timeout of
that wait also drops the memory and sets its TE_QTIMED bit. The quiesce
request rises no earlier than the third cycle after the TE START write
completes, and ``pwr_req`` two cycles after ``quiesce_ack`` is first high. A
transparent session starts only while no March run is busy. A TE ABORT before
the grant drops the quiesce request two cycles after its write completes. A
token request that rose before the write completes stays high until it is
granted, and that grant is released in the next cycle. No token request
rises from the cycle in which the write completes.

A token request that has waited more than WAIT_LIMIT cycles without a grant
sets WAIT_OVER and raises its interrupt, and keeps waiting. This holds for the
requests of transparent sessions too. WAIT_CYC counts only the quiesce and
token waits of March sessions. After por_n the block holds no tokens and has
no request, so the power manager must forget the block's grants on por_n.

7.4 Test mode for the backdoor
------------------------------

Writing TESTMODE.EN = 1 while no run is busy raises a destructive quiesce for
TESTMODE.SLOT. Once the owner acknowledges, the slot is in test mode and
STATUS.TESTMODE_ACTIVE is set. A timeout sets QTIMED for the slot and drops the
request. Writing EN = 0 drops the request, and writing EN = 0 and then EN = 1,
or selecting another slot, retries. While TE_STATUS.BUSY is set no test-mode
request is raised. It rises when the in-field run ends and EN is still 1, so
a slot is never asked for test mode and transparent mode at once.

8. Functional and macro ports
=============================

8.1 Functional ports
--------------------

Port A of every slot and port B of a two-port slot each read and write. A
request is taken in a cycle where its request and ready are both high.
``func_ready`` (``func_b_ready``) is 1 when all of the following hold:

* neither por_n nor the core reset is applied (section 2.2);
* the fuse load has finished (section 13.3);
* the slot is not in test mode (section 7.2);
* no restore is pending after a core reset (section 15.5);
* in transparent mode, the in-field engine does not take this port in this
  cycle (section 15.3).

The macro sees a taken request in the same cycle on the same port: enable 1,
write enable from ``func_we``, the address, and the data and bit mask of the
logical word as placed by the repair steering of section 13.2. Without a
column repair, data bits 0 to ``D_m-1`` are ``func_wdata`` and mask bit i is
``func_be[i/8]`` for i below ``D_m``. The spare column and bits above the
width are then not written. Ready depends only on state, never on the request
in the same cycle.

``func_rvalid`` (``func_b_rvalid``) is high exactly ``R_m`` cycles after the
cycle that took the read, with ``func_rdata`` (``func_b_rdata``) holding the
logical word bits 0 to ``D_m-1`` and zeros above. The functional read latency
``R_m`` equals the macro latency ``L_m`` on a slot without ECC and ``L_m+1``
on an ECC slot, whose decoded data and flags are registered. An ECC slot
encodes its writes and decodes its reads, and section 17.2 gives its data,
byte-enable and flag rules.

A read that has been taken always completes unless por_n intervenes. The ports
stay ready until the macro block begins at the third clk edge after rst_n falls
(section 2.2), and the read taken in that last ready cycle reaches the macro.
With ``R_m`` of 2 its valid falls in the first cycle of the core reset, and
with ``R_m`` of 3 in the second. It is given all the same, with the data of the
read, and a read of the word in flight returns the saved value as in section
15.4. While the macro block lasts no read is taken. The ports are ready again
in the first cycle after the block is lifted, or one cycle later when the
collar first writes a saved value back (section 15.5), and a read taken then is
an ordinary read. por_n drops every read in flight, and such a read gets no
valid.

8.2 Macro contract
------------------

On each port a write stores the write data under the bit mask at the clock
edge that ends the enabled cycle. A read taken at that edge shows its data on
the port's read data in the next cycle for read latency 1, or one cycle later
for read latency 2. On a two-port macro a read and a write of one address in
the same cycle from the two ports return the old data. Two writes of one
address in the same cycle from both ports are a mission-side error, which the
macro model flags. The block itself never issues one.

In mission mode the macro is driven only by the functional ports. In test
mode it is driven only by the test pipeline and the backdoor. In transparent
mode it is driven by the functional ports and the in-field engine, under the
rules of section 15. No test write ever reaches a macro in mission mode.

8.3 Port of a test operation
----------------------------

A March operation of a two-port memory runs on the port given by section 6.1.
The other port is idle during test mode. The backdoor uses port A. The
in-field engine uses the port selected by TE_CTRL.PORT (section 15.1).

9. Backdoor
===========

A write of BD_CMD with GO set performs one access to word BD_ADDR.ADDR of
memory BD_ADDR.SLOT on port A, through the current repair (section 13.2,
whatever REPAIR_MODE.RAW). It is accepted only while STATUS.BUSY,
STATUS.SESSION and TE_STATUS.BUSY are clear and that slot is in test mode
(section 7.4). Otherwise it ends with PSLVERR and no access is made. A read
places the logical word (bits 0 to ``D_m-1``, zeros above) in BD_DATA0 to
BD_DATA2. A write stores BD_DATA bits in the byte lanes selected by BE. Bits
at or above the width and the spare column are not written by the logical
write. The APB write of BD_CMD completes when the access is done. On an ECC
slot these accesses reach the raw codeword, and section 17.7 adds a decoded
read through the decoder of either port.

10. Requests that meet
======================

The table below gives the outcome wherever two requests can meet on one
register or resource.

========================================== =========================================
Meeting                                    Outcome
========================================== =========================================
TAP and APB access in one cycle, any       TAP first, APB one cycle later; both
registers including the same one           take effect in that order
TAP access posted while the previous TAP   refused with the BUSY status, nothing
access is unfinished                       runs (section 16)
Backdoor command while a run is busy       refused with PSLVERR
Backdoor command on a slot not in test     refused with PSLVERR
mode
Configuration write while BUSY             refused with PSLVERR, register unchanged
BUDGET, HOLD_LIMIT or SLOT_CFG write       refused with PSLVERR, register unchanged
while TE_STATUS.BUSY
START while BUSY or TE_STATUS.BUSY         refused with PSLVERR
TE START while BUSY, TESTMODE.EN or        refused with PSLVERR
TE_STATUS.BUSY
REPAIR_CTRL command while BUSY,            refused with PSLVERR
TE_STATUS.BUSY, LOADING or REPAIR BUSY
ABORT or TE ABORT while idle               no effect, no error
RESUME without a stop                      no effect, no error
FIFO_CLR during a run                      records queued so far are dropped;
                                           issue goes on
Reading FIFO_DATA1 while empty             returns 0, nothing popped
Functional request in test mode            not taken (ready low)
Functional request in mission mode         served; test operations never reach
                                           the macro in mission mode
Functional requests of both ports to one   read returns the old data, also at a
address, one read and one write            spare-word address
Functional writes of both ports to one     mission-side error; the stored word
address in one cycle                       is undefined
Functional access on the engine's port     waits one cycle (ready low)
in the cycle the engine takes it
Functional access to the word in flight    served from or merged into the saved
                                           value (section 15.4)
Functional write of the other port in the  merged into the restore data, not
restore cycle of the word in flight        written by that port
Quiesce acknowledgement after timeout      ignored for this run; the request
                                           has already fallen
Core reset with tokens held                tokens released within 8 cycles
Core reset with a token request pending    request kept until granted, then the
                                           grant is released
Core reset during the fuse load            the load goes on undisturbed
por_n during the fuse load                 the load restarts from record 0
Core reset with a word in flight           the collar writes the saved value
                                           before its ports become ready
Partial write to an ECC slot, in any mode, not performed; ECC_PARTIAL and the
the word in flight or a spare word         ECC interrupt set (section 17.2)
included
Whole-word write of one port and read of   the read returns the old codeword,
the other to one ECC word in one cycle     decoded
Sticky ECC event in the cycle of the W1C   the bit stays set
write that clears it
START with ENC_PATH and BIRA_EN, or        refused with PSLVERR
without the walking background
Decoded backdoor read with WRITE, on a     refused with PSLVERR
memory without ECC, or PORT set on a
single-port memory or without DECODE
========================================== =========================================

11. Reset of each domain alone
==============================

The table below gives the state after each reset is released while the other
domain keeps running.

========= ===================================================================
Reset     Result
========= ===================================================================
por_n     everything at reset values; no tokens held or requested; repair
          registers and spare words cleared; the fuse load runs
rst_n     registers at reset values, March and in-field runs ended without
          DONE, quiesce dropped, held tokens released; the power-token keeper,
          repair registers, spare-word data, fuse-load state and word in
          flight kept; a pending restore is written before the ports become
          ready; the TAP sees the core-reset flag (section 16)
trst_n    TAP at Test-Logic-Reset with IDCODE selected; an access already
          posted to the core completes, and its held address and data are
          kept; a scan in Update-DR posts as section 16.2 gives
========= ===================================================================

An access in the first cycle after a reset ends is served normally.

12. Interrupt and status outputs
================================

``irq`` is a level. ``run_done`` and ``run_pass`` follow STATUS and fall at the
next START. ``infield_alarm`` is the OR of the TE_FAIL bits and the LOAD_ERR
bits. TE_FAIL is cleared by the next accepted TE START and LOAD_ERR only by
por_n.

13. Repair and fuse interface
=============================

13.1 Repair registers
---------------------

Every memory has four spare words and one spare column. Its repair is held in
registers on por_n: four spare-word entries (logical address, valid, fused)
and one spare-column entry (physical bit, valid, fused). An entry is fused
when it came from the fuse array or has been programmed into it. The REPAIR
registers of memory m read as listed below.

=== ================ ========================================================
k   Name             Fields
=== ================ ========================================================
0-3 SPARE_WORD[k]    [13:0] logical address [16] VALID [17] FUSED
4   SPARE_COL        [6:0] physical bit [16] VALID [17] FUSED
5   ALLOC_COL        [6:0] physical bit [16] VALID, the analyzer's new column
6   ALLOC_WORD01     [13:0] address 0 [15] VALID 0 [29:16] address 1
                     [31] VALID 1, the analyzer's new words 0 and 1
7   ALLOC_WORD23     the same for new words 2 and 3
=== ================ ========================================================

REPAIR_CTRL takes the commands below. A write with more than one command bit
set, or while STATUS.BUSY, TE_STATUS.BUSY, REPAIR_STATUS.LOADING or
REPAIR_STATUS.BUSY is set, is refused with PSLVERR.

=== ======= ==================================================================
Bit Command Action
=== ======= ==================================================================
0   MERGE   add every repairable memory's new allocation to its repair
            (section 13.4)
1   PROGRAM program every entry that is valid and not fused (section 13.5)
2   CLEAR   clear the analyzers' allocations and verdicts
=== ======= ==================================================================

A write of REPAIR_CTRL with no command bit set, or without byte lane 0, has no
effect and no error. REPAIR_CTRL reads as 0. The repair entries, LOAD_ERR and
FUSE_USED are kept across a core reset. REPAIR_MODE, the REPAIR_STATUS bits 2
to 6 and the verdicts return to 0 on a core reset.

REPAIR_MODE.RAW turns the repair steering off in the March test path, so that
every physical bit, the spare column included, is written and compared.
REPAIR_MODE.BIRA_EN lets the analyzers take the fails of the March runs. An
accepted START with BIRA_EN set clears the analyzers first.

The REPAIR_STATUS bits are listed below. Bits 3 to 6 describe the last merge
or program and are cleared when the next one starts.

=== =========== ==============================================================
Bit Name        Meaning
=== =========== ==============================================================
0   LOADING     the fuse load is in progress
1   LOADED      the fuse load has finished since por_n
2   BUSY        a merge or a program is in progress
3   MERGED      the last merge has finished
4   PGM_DONE    the last program finished with every entry fused
5   PGM_FULL    the last program stopped on a full fuse array
6   PGM_TIMEOUT the last program stopped on an unacknowledged request
7   LOAD_ERR    some LOAD_ERR bit is set
=== =========== ==============================================================

13.2 Repair steering
--------------------

The current repair is applied in the functional paths of both ports, in the
backdoor, in the in-field engine's operations and, unless REPAIR_MODE.RAW is
set, in the March test path.

A logical address equal to a valid spare-word entry is served by that entry's
spare register, which holds a whole physical word (``D_m+1`` bits) and is on
por_n. A write updates the spare register under its bit mask. The macro is
written as well, but its word is no longer read. A read returns the spare
register. The hit and the register value are sampled in the cycle the read is
taken and returned ``R_m`` cycles later, so a write of the same word in a later
cycle, from either port, does not change the data of an earlier read. A write
in the read's own cycle from the other port does not change it either. When
both ports of a two-port memory write the same spare word in one cycle, the
spare register takes port A's write only.

With a valid spare column at physical bit ``c``, logical bit i is stored at
physical bit i for i below ``c`` and at physical bit i+1 from ``c`` up, so the
top logical bit lands in the spare column. Masks shift the same way, and
physical bit ``c`` is neither written by a logical write nor read. Without a
spare column the spare column is not used by logical accesses.

A March test writes and compares physical words. With the repair applied, a
test write at a spare-word address updates the spare register, a test read
there returns it, and the compare ignores physical bit ``c`` of a repaired
column, or the spare column when no column is repaired. In a raw test nothing
is steered and all ``D_m+1`` bits are compared.

13.3 Fuse load
--------------

The fuse array holds 128 records of 32 bits. An unprogrammed bit reads 0 and a
programmed bit reads 1. A record is laid out as below.

======= ======== =================================================================
Bits    Field    Meaning
======= ======== =================================================================
[31]    COMMIT   programmed last, after every other bit of the record
[30:26] CHECK    number of bits at 0 in [25:0]
[25:22] SLOT     memory
[21]    KIND     0 spare word, 1 spare column
[20:14] reserved 0
[13:0]  INDEX    logical word address, or physical bit in [6:0] with [13:7] at 0
======= ======== =================================================================

The check counts zeros, so a bit that failed to program always shows as a
mismatch. At por_n release the records are read in order from 0 to 127, one
at a time. ``fuse_rd_req`` is held with ``fuse_rd_addr`` until
``fuse_rd_valid`` returns the data. Each record is then treated as below.

========================================= ====================================
Record                                    Treatment
========================================= ====================================
every bit 0                               free, skipped
COMMIT 0, some bit 1                      cut short; ignored and counted as
                                          used, no error
COMMIT 1, CHECK wrong, reserved bits set, corrupt; ignored, LOAD_ERR[SLOT]
INDEX at or above the word count, or bit
at or above the data width
same SLOT, KIND and INDEX as an entry     duplicate; ignored and counted as
loaded before                             used, no error
a fifth spare word, or a second column    beyond the spares; ignored,
with another bit                          LOAD_ERR[SLOT]
otherwise                                 loaded into the next free spare-word
                                          entry or the column entry, FUSED set
========================================= ====================================

``fuse_rd_req`` is low while por_n is applied, and falls for at least one
cycle after every ``fuse_rd_valid``.

A column record whose bit is ``D_m`` or above is corrupt, the spare column
included. The duplicate test comes before the room test, so a record that
repeats a loaded word is a duplicate even with all four spare words in use. In
a build with fewer than 16 slots, a record whose SLOT names a slot that the
table does not build is corrupt and ignored, and it sets no LOAD_ERR bit,
because that slot has none.

FUSE_USED is then one more than the index of the highest record that is not
free. REPAIR_STATUS.LOADING is set from por_n release until the last record
has been treated. Meanwhile every functional port is not ready, START and
REPAIR_CTRL are refused, and the REPAIR interrupt is raised at the end. A por_n
during the load restarts it from record 0. The load state is on por_n, so a
core reset alone neither disturbs a load in progress nor repeats a finished
one. When the load ends while the core is in reset, its REPAIR interrupt is
raised once the core has left reset. INT_STATUS.REPAIR is then set at the
sixth clk edge after rst_n rises, which is the third after the core flops
leave reset, and reads as 1 from the next access on.

13.4 Merge
----------

MERGE adds, for every memory whose REPAIRABLE bit is set, the analyzer's new
spare words to the free spare-word entries in increasing entry order and its
new column to the column entry, all with FUSED clear. Other memories keep
their repair. The merge takes the analyzers' outputs three cycles after the
command and ends within 8 cycles with MERGED set and the REPAIR interrupt, and it clears the analyzers' allocations and verdicts, so a second
MERGE adds nothing. The spare registers of new entries keep their contents
until written.

New word p of a memory goes to its free spare-word entry of rank p, counted
from entry 0. An allocation with a new word at or above the number of free
entries, or with a new column while the column entry is valid, does not fit.
The merge then adds none of that memory's allocation, sets its LOAD_ERR bit
as for a fuse record beyond the spares, and sets its UNREPAIRABLE bit. That
bit is cleared with the verdicts, and LOAD_ERR only by por_n. The analyzer
counts the valid entries as used, so such an allocation points to a fault in
the block rather than in the memory.

13.5 Fuse program
-----------------

PROGRAM writes one record for every valid entry that is not fused, in memory
order and, within a memory, spare words 0 to 3 and then the column. For each
record, FUSE_USED is first raised by one, so the record counts as used before
any of its bits is programmed. Two program requests follow. The first programs
every bit of the record except COMMIT, and the second programs COMMIT alone.
``fuse_pgm_req`` is held with address and data stable until
``fuse_pgm_done``. The entry is marked FUSED after the second request. FUSE_USED is raised
at least one cycle before the first request rises, and the request falls for
at least one cycle after every ``fuse_pgm_done``. Entries that need no record
are passed over at one cycle each, so a program with nothing to write ends
within 90 cycles.

A program stops with PGM_FULL when a record is needed and FUSE_USED is 128,
and with PGM_TIMEOUT when a request is not acknowledged within 4,096 cycles,
in which case the request falls after exactly 4,096 cycles high. Otherwise it
ends with PGM_DONE. Each end raises the REPAIR interrupt.

A core reset during a program ends it without a status bit or interrupt. The
request falls, the record counts as used, and its entry stays not fused. The
macro may still have programmed the bits of the withdrawn request, which the
block cannot observe, and a request that timed out may have been programmed
late in the same way. A following PROGRAM writes the entry again in a new
record. At the next load the first record reads as cut short when its COMMIT
bit was not programmed, and as a duplicate of the entry's second record when
it was, so neither sets LOAD_ERR.

por_n during a program clears it with every other flop. ``fuse_pgm_req`` is
low while por_n is low and stays low after its release until the next
PROGRAM, and the fuse load that follows the release reads the records as the
array holds them (section 13.3), so a record whose COMMIT bit was not
programmed reads as cut short. trst_n resets the TAP alone, so a program in
progress goes on to its end, including one started from the TAP.

14. Redundancy analysis
=======================

14.1 Fail input
---------------

With REPAIR_MODE.BIRA_EN set, each memory's analyzer takes every failing
compare of the March runs, one per cycle, without holding the test. A fail
carries the logical address and the physical bits that differ under the
compare mask. Fails at an address held by a valid spare-word entry are
ignored, because that word is already replaced.

14.2 Allocation
---------------

The analyzer finds the cheapest repair of the memory's fails that uses at most
``k`` new spare words, where ``k`` is 4 less the valid spare-word entries, and
the spare column if it is free. The cost of a repair is its number of new
spare words plus one for a new column. The candidate repairs are listed
below.

=========================== =======================================================
Candidate                   Words that need a new spare word
=========================== =======================================================
existing column at bit c0   every word failing at a physical bit other than c0
no column (column free)     every word failing at a data bit 0 to ``D_m-1``; a fail
                            of the spare column alone is ignored, as the spare
                            column stays unused
new column at bit c (raw    every word failing at a physical bit other than c, the
test only)                  spare column included, because it becomes live
=========================== =======================================================

A candidate is feasible when it needs at most ``k`` words. Among the feasible
candidates the analyzer takes the one of lowest cost, then no column before a
new column, then the lowest c. A new column is considered only for fails taken
while REPAIR_MODE.RAW was set, because a repaired test does not test the spare
column. A memory is repairable when some candidate is feasible. No fail map is
ever called repairable when it is not.

A fail whose vector has no bit set is ignored. A new column is ruled out for
the rest of the analysis once a fail is taken with REPAIR_MODE.RAW clear, so a
run that is only partly raw gets no new column. The new words are packed from
word 0 in no defined order, and an unused word reads 0.

14.3 Verdict
------------

REPAIRABLE[m] is set when memory m was tested (SLOT_DONE) in the last run
with BIRA_EN and a candidate is feasible. A memory without fails is repairable
with an empty allocation. UNREPAIRABLE[m] is set when it was tested and no
candidate is feasible, or when the last merge found that its allocation did
not fit (section 13.4). Both are 0 otherwise. ALLOC_COL and ALLOC_WORD show the
chosen candidate's new column and new words while REPAIRABLE[m] is set, and 0
otherwise. The verdicts and allocations are cleared by START with BIRA_EN, by
CLEAR, by MERGE and by the core reset. A run started without BIRA_EN keeps the
verdicts of the last run with BIRA_EN, because the analyzers take no fails in
it.

15. Transparent in-field test
=============================

15.1 Registers
--------------

TE_CTRL takes START and ABORT (write 1, read 0) and holds PORT, the engine's
port: 0 port A, 1 port B, 2 alternating (port A for even word addresses, port
B for odd ones), 3 reserved. A single-port memory is tested on port A. A write
with START set is refused with PSLVERR, and nothing starts, when any of these
holds:

* TE_STATUS.BUSY, STATUS.BUSY or TESTMODE.EN is set, or REPAIR_STATUS.LOADING
  or REPAIR_STATUS.BUSY;
* TE_SLOTS is 0, or names a memory whose ENABLE is clear or whose WEIGHT
  exceeds BUDGET;
* TE_SHARE.N is 0 or above 16, or TE_SHARE.W is below N;
* PORT is 3;
* ABORT is set in the same write.

START and ABORT act only when byte lane 0 is enabled. The PORT value of the
write that carries START applies to the whole run, and a later PORT write
applies to the next run. A refused write leaves PORT unchanged. An accepted
START clears TE_STATUS, TE_FAIL, TE_FAIL_ADDR and TE_QTIMED. ABORT
while busy lets the word in flight finish through its restore, then ends the
session, and ends the run with DONE and ABORTED once the last compare and
record have finished (section 15.2.4). A session that has not been
granted yet ends at once. The March registers (STATUS, QTIMED, SLOT_FAIL,
FAIL_CNT) are never changed by an in-field run, except STATUS.WAIT_OVER and
STATUS.TOKENS, which follow the token request and the tokens of a
transparent session as in section 7.3. A core reset returns every
TE register to 0 except TE_SHARE, which returns to its reset value.

TE_SHARE holds the share: at most N test operations (1 to 16) in any W
consecutive cycles (W from N to 1,023). Its reset value is 8 in 64. A share
above the engine's peak rate is accepted and runs at the peak (section 15.3).

The TE_STATUS bits are listed below.

======= ========= ===========================================================
Bits    Name      Meaning
======= ========= ===========================================================
0       BUSY      an in-field run is in progress
1       DONE      the last run has ended
2       FAIL      a check mismatch was found in the last run
3       ABORTED   the last run ended on ABORT
4       SESSION   a transparent session is live (requested and granted)
[11:8]  SLOT      memory of the current or last session request, which may
                  be a memory dropped on a quiesce timeout
======= ========= ===========================================================

TE_FAIL_ADDR records the first mismatch of a run: [13:0] address, [20:14]
lowest failing logical bit, [24:21] memory, [25] port and [31] valid.

15.2 Run
--------

The memories of TE_SLOTS are tested one at a time in increasing order, each in
its own transparent session (sections 7.2 and 7.3). A memory whose owner does
not acknowledge within QTIMEOUT is set in TE_QTIMED and skipped, and the
others go on. Such a timeout raises no interrupt of its own. In a session the
words 0 to ``N_m-1`` are taken in increasing order, and each word gets four
operations on the engine's port:

#. ARM reads the current value v and arms the record of the word in flight.
#. CPL writes the complement of v to the logical word, with every data bit
   0 to ``D_m-1`` enabled and nothing else written, like a functional write
   with every byte enabled.
#. CHECK reads the word and compares its data bits with the complement of v.
#. RESTORE writes the saved value (section 15.4).

The engine takes these operations strictly in this order, word after word and
across the sessions of a run, so at most one word is between its ARM and its
RESTORE. An operation taken in cycle t is at the macro pins in cycle t+1, on
the port that the word uses. Operations of a memory therefore reach its macro
in the order taken, one per cycle at most, whatever the port. The RESTORE of
word k reaches the macro before the ARM of word k+1, also when the two use
different ports in the alternating mode. The value v of an ARM taken in cycle
a returns to the engine in cycle a+4 (``SM_DIR_LAT``) at either read latency.

15.2.1 Issue rules
^^^^^^^^^^^^^^^^^^

Each operation is taken in the first cycle in which the share of section 15.3
allows a take, the collar's direct port is ready, and the rule of its row in
the table below holds. Nothing else delays it. In particular mission traffic
never delays the engine, because the engine's take has priority over the
functional request of its port. In the table, t is the cycle of the take and
a the cycle the word's ARM was taken.

========= ===================================================================
Operation Rule
========= ===================================================================
ARM       The session holds its tokens and no HOLD_LIMIT pause has
          begun (section 7.3), no ABORT has been accepted before this
          cycle, and words of the memory are left. The record rule below
          holds.
CPL       t >= a+5. The engine registers v before it forms the complement.
CHECK     none beyond the share
RESTORE   none beyond the share
========= ===================================================================

The first ARM of a session is taken no earlier than the third cycle after the
``pwr_grant`` cycle, so it reaches the macro in the fourth cycle or later as
the share requires. The first operation of a run also keeps the gap to the
previous run (section 15.3).

Record rule (two record registers). Let k be the word whose ARM was taken
last, so that the ARM of word k+1 is the next. The compare of a CHECK taken in
cycle c is pending from cycle c+1 up to and including cycle c+5, in which it
finishes. A mismatch logged under MODE.LOG_EN gives a fail record, which
waits for the fail FIFO from cycle c+6. ARM of word k+1 is not taken in a
cycle in which an in-field record waits and either the compare of word k is
still pending or the waiting record is word k's own. Word k+1 thus starts
before word k's compare is known only while no record waits, so both words'
records can be kept and no record is lost or overwritten while the FIFO is
full. At most two records wait at any time.

15.2.2 Word idle
^^^^^^^^^^^^^^^^

A word is in flight from the cycle its ARM is taken up to and including the
macro cycle of its RESTORE (the cycle after the RESTORE is taken). The
session end, the release of tokens on a hold (section 7.3) and the end of a
session on ABORT all wait until no word is in flight. At the end of a
session its quiesce request falls with the ``pwr_rel`` pulse in the third
cycle after the macro cycle of its last RESTORE. When HOLD_LIMIT is reached
between the session's last ARM and its last RESTORE, the hold releases the
tokens one cycle earlier (section 7.3), and the quiesce request falls alone.
A TE ABORT whose write completes in cycle ``c`` lets the ARM that reaches the macro in cycle ``c`` run through its RESTORE,
and no ARM reaches the macro after cycle ``c``. The quiesce request then
falls with the ``pwr_rel`` pulse in cycle ``max(c + 2, r + 3)``, where ``r`` is
the macro cycle of the last RESTORE. If a hold (section 7.3) has released the
tokens before cycle ``c`` and they are not held again when the write acts,
the quiesce request falls in cycle ``c + 2`` with no ``pwr_rel`` pulse of its
own. No token request rises from cycle ``c`` on, and a request still
outstanding is granted and released in the next cycle (section 5.2).

15.2.3 Fails and records
^^^^^^^^^^^^^^^^^^^^^^^^

A compare that differs in a data bit sets the memory's TE_FAIL bit and FAIL
and TE_FAIL_ADDR in TE_STATUS, raises the TE_FAIL interrupt and
``infield_alarm``, and with MODE.LOG_EN gives a fail record. These follow in
the cycle after the compare finishes, and may come after the word's RESTORE
has been taken. Word 0 of the record holds the address, the lowest failing
logical bit (the bit of TE_FAIL_ADDR), the multi-bit flag, the memory,
element 15 and the port, and word 1 has phase 2 and every other field
0. The word is restored all the same.

A record is offered to the fail FIFO from the cycle after the later of two
events, its compare finishing and its word's RESTORE being taken. Records are
offered in word order and enter the FIFO in a cycle in which no March record
is taken. A record still waits in the cycle in which it enters the FIFO.
With the FIFO full, a FIFO_DATA1 read frees its place for a waiting in-field
record in the cycle after its setup phase. FIFO_CLR drops every in-field
record that waits when its write completes, and a record whose compare
finishes in that cycle.

15.2.4 Sessions and run end
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A session ends once its last word's RESTORE has been taken and no word is in
flight, or on ABORT once no word is in flight. Its quiesce request and tokens
are then released (sections 7.3 and 15.2.2). The last word's compare
and record need not have finished by then.

The run ends when the last session has ended, no compare is pending and no
in-field record waits. DONE is then set (with ABORTED after an ABORT), BUSY
is cleared and the TE_DONE interrupt is raised, all in one cycle that is at
most 4 cycles after the last of these events. A fail of the last word is
therefore always in TE_STATUS, TE_FAIL and TE_FAIL_ADDR, and its record in the
FIFO, before DONE rises.

A HOLD_LIMIT pause (section 7.3) or an accepted ABORT stops the engine from
taking any further ARM. A word whose ARM has been taken runs through its
RESTORE. A word whose ARM has not been taken is dropped, and after a hold it
starts again from its ARM. An ARM taken in the cycle in which the ABORT write
is accepted still runs through its RESTORE.

15.3 Share of the port
----------------------

An operation of the engine takes its port for one macro cycle. In that cycle
the port's functional ready is low. The engine never takes a port in two
consecutive cycles, so a functional access waits at most one extra cycle, and
it issues at most N operations in any W consecutive cycles, counted at the
macro pins. A take is allowed exactly when fewer than N takes lie in the
previous W-1 cycles and no take was in the previous cycle. The other port is
never stalled by the engine. The share holds across runs as well, because the
first operation of a run waits until the last operation of the previous run is
W cycles old, W being the new run's window.

At its peak the engine takes a word every 11 cycles (ARM in cycle a, CPL in
a+5, CHECK in a+7, RESTORE in a+9 and the next ARM in a+11). The peak rate is
the same at read latency 1 and 2, because v returns ``SM_DIR_LAT`` cycles
after the ARM at either latency, and mission traffic does not lower it. At
the peak a 16,384-word memory takes 180,224 cycles. The table below gives the
peak rate at each read latency.

============ ============== ===============================
Read latency Cycles a word  Operations in any 11 cycles
============ ============== ===============================
1            11             at most 4
2            11             at most 4
============ ============== ===============================

The share slows the engine when N is below the number of operations that the
peak pattern places in W consecutive cycles. That number is given below for
some windows. TE_SHARE values at or above it are accepted and run at the
peak. A lower share is reached exactly: in every window the engine takes as
many operations as the share allows, except where a CPL waits for v or an ARM
waits under the rules of section 15.2.1.

========== ===== ===== ===== ===== ===== =====
W          11    16    22    32    44    64
========== ===== ===== ===== ===== ===== =====
Peak ops   4     7     8     12    16    24
========== ===== ===== ===== ===== ===== =====

At the mission share of 8 in 64 the engine takes two words at the peak
pattern and then waits for the window, 32 cycles a word on average. At 16 in
64 it takes 16 cycles a word on average.

With the collars ready, the RESTORE of a word is taken at most
``max(W,5) + 2*max(W,2)`` cycles after its ARM.

15.4 Word in flight
-------------------

Each memory keeps one record of the word in flight (pending flag, address,
saved value and the bytes written while the read is outstanding), on por_n.

* The record is armed in the cycle ``a`` in which ARM reaches the macro. In
  cycles ``a`` to ``a+L_m-1`` functional accesses to the word from either
  port go to the array as usual, and the bytes of each functional write are
  also kept. When v returns, in cycle ``a+L_m``, the saved value is v with
  those writes laid over in order.
* From then until the RESTORE's macro cycle, inclusive, a functional read of
  the word from either port returns the saved value as of the read's cycle, at
  the functional read latency ``R_m``. A functional write of the word from
  either port is merged into the saved value under its byte enables and does
  not reach the array.
* In the RESTORE's cycle the restore writes the saved value merged with a
  same-cycle functional write of the other port, whose own write of the word
  is suppressed. The record clears after that edge.
* CHECK expects the complement of the original v, whatever was merged.

The record hands over from word k to word k+1 without a gap in service. The
RESTORE of word k is at the macro in cycle r+1 and the record is free from
cycle r+2. The ARM of word k+1 is taken in r+2 at the earliest and arms the
record in its macro cycle, r+3 at the earliest. A functional access to word k
in cycle r+2 or later goes to the array, which holds the restored value, and
a functional access to word k+1 before its ARM's macro cycle is an ordinary
access. This holds when RESTORE and ARM use different ports.

Every word therefore ends with its current mission value, under any legal
mission traffic, and no word is abandoned.

A functional read of the word in flight is still issued to the macro, and
only its data is replaced by the saved value. A merged functional write does
not enable the macro port at all.

15.5 Core reset during an in-field run
--------------------------------------

A core reset alone ends the in-field run without DONE. A memory whose record
holds the returned value v when the macro block begins keeps its record,
whether or not the complement has reached the array, because functional
writes merged into the saved value have not reached the array. Both of its
ports stay not ready after the core reset until the collar has written the
saved value itself, in the first cycle the macro is unblocked, so the restore
is never a test write in mission mode. That write goes to port A with the
whole logical word enabled. A record whose v has not returned yet is dropped,
as the array still holds the mission value with every functional write of the
read window. por_n clears every record.

These rules hold at every step of the word pipeline. An operation that has
been taken but is not yet at the macro pins when the core reset is applied
never reaches the macro. A CHECK whose compare is pending gives no fail
status and no record. When CHECK and RESTORE are both between their take and
the compare or the macro, the record still holds v, so the collar writes the
saved value back as above.

16. TAP
=======

16.1 Instructions
-----------------

The TAP implements the IEEE 1149.1 state machine on ``tck`` with ``trst_n``,
a 4-bit instruction register and the instructions below. Unlisted codes select
BYPASS. Test-Logic-Reset selects IDCODE. ``tdo`` changes on the falling edge of
``tck`` and ``tdo_en`` is high in Shift-IR and Shift-DR only. Shift-IR
captures 0b0101.

Both outputs are registered on the falling edge. ``tdo_en`` rises at the
first falling edge in Shift-IR or Shift-DR and falls at the first falling edge
in another state, and ``tdo`` is 0 while ``tdo_en`` is low. ``trst_n`` must be
released while ``tms`` is high, so that the state machine stays in
Test-Logic-Reset on the first rising edge. por_n resets the TAP as well, and
the TAP leaves that reset at the second rising ``tck`` edge after por_n rises.

====== ======== =========================================================
Code   Name     Data register
====== ======== =========================================================
0x1    IDCODE   32 bits, 0x1534D001 (version 1, part 0x534D, bit 0 set)
0x8    ACCESS   46-bit access register, section 16.2
0x9    STATUS   8-bit status register, section 16.3
0xF    BYPASS   1 bit, captures 0
====== ======== =========================================================

16.2 Access register
--------------------

ACCESS carries one register or backdoor access to the core. All registers
shift least significant bit first. Update-DR with GO set posts the access.
The falling ``tck`` edge in Update-DR latches WRITE, ADDR and WDATA, and the
access is posted at the first rising edge after the edge that ends
Update-DR, so ``tck`` must give that edge. When ``trst_n`` is asserted while
the TAP is in Update-DR, nothing is posted, and DONE, the status and the
read data keep their values. When it is asserted at the edge that ends
Update-DR, the access is either posted whole or not at all, and when it is
asserted later, the access is posted whole and completes.

======= ======== ===========================================================
Bits    Update   Capture
======= ======== ===========================================================
[0]     GO       DONE, the last posted access has finished
[1]     WRITE    0
[13:2]  ADDR     [3:2] STATUS of the last access, 0 elsewhere
[45:14] WDATA    read data of the last finished access (0 after a write)
======= ======== ===========================================================

ADDR is the APB byte address (``paddr``) of the access, with bits [1:0]
ignored. The status codes are 0 OK, 1 ERROR (the core answered with PSLVERR),
2 BUSY (the last post was refused because an access was unfinished) and 3
RESET (the last post was refused, or a pending access ended, because of a
core reset).
The access reaches the access manager with all byte lanes enabled and
privileged, and is served as in section 10. A post while an access is
unfinished is refused with BUSY and does not disturb that access.

An access is unfinished from its post until the core's answer has reached the
TAP and the handshake has returned to idle. DONE reads 1 whenever no access is
unfinished, also before the first post. A register access that the access
manager answers in ``n`` clk cycles sets DONE within 8 tck cycles plus
``n + 16`` clk cycles after Update-DR.

The status and the read data change when an access ends, and a refused post
changes the status alone. A post refused in the cycle an earlier access ends
leaves BUSY in the status, so the refusal is never hidden, and the read data
is that access's. An access that ends with RESET returns read data 0. An
access whose answer reaches the TAP before the core-reset flag ran before the
reset and ends with its own status.

16.3 Status register and resets
-------------------------------

STATUS captures [0] CORE_RESET, a sticky flag set when the core has been reset
since the flag was last captured, [1] PENDING, an access posted and not
finished, and zeros above. Capture-DR of STATUS clears CORE_RESET at the next
rising ``tck`` edge, unless ``trst_n`` is asserted while the TAP is in
Capture-DR, which leaves it set. While CORE_RESET is set the TAP refuses every
post with RESET, and an access that was pending when the core reset came ends
with RESET and never runs after it. The core side takes a request only after
it has seen the request level low since its own reset, so an access never runs
twice. ``trst_n`` resets the state machine and instruction register but not
the held address and data of an access in flight, which completes.

CORE_RESET stays set while the core is in reset and until the flag has
crossed back, so a capture in that time leaves it set. After por_n it is set,
because the core starts in reset, and STATUS must be captured once before the
first post. ``trst_n`` keeps CORE_RESET, PENDING, DONE, the status and the
read data. por_n clears all of them except CORE_RESET, which it sets.

17. ECC slots
=============

A slot whose row of the slot table sets the ECC flag stores a SECDED codeword
in every macro word. The code sits in the collar on the logical side of the
repair steering, the spare words and the word in flight, which all hold raw
codewords. The functional ports encode every write and decode every read. The
March test, the in-field engine and the backdoor work on the raw codeword
unless a mode below says otherwise. The delivered table makes slots 0, 2, 6
and 7 ECC slots, and the four-slot table slot 0.

17.1 Code
---------

The data width ``D_m`` of an ECC slot is its codeword width. The code has
``c`` check bits, the smallest count with ``D_m`` at most ``2^(c-1)``, and
``k = D_m - c`` data bits. Logical bits 0 to ``k-1`` hold the data bits and
logical bit ``k+i`` holds check bit ``i``. Check bit ``i`` is the XOR of the
data bits ``j`` whose column ``H_j`` has bit ``i`` set.

The columns of the code are given below in hexadecimal for every width of the
delivered and four-slot tables. Every column has an odd weight of 3 or more,
and the columns of one width are distinct. The table of every width from 8 to
72 is the constant table ``rtl/include/sm_ecc_table.vh``, written by the
script beside it.

.. code-block:: text

   Width  k   c  Data bits  Columns
   72     64  8  0-7        07 0B 0D 0E 13 15 16 19
                 8-15       1A 1C 23 25 26 29 2A 2C
                 16-23      31 32 34 38 43 45 46 49
                 24-31      4A 4C 51 52 54 58 61 62
                 32-39      64 68 70 83 85 86 89 8A
                 40-47      8C 91 92 94 98 A1 A2 A4
                 48-55      A8 B0 C1 C2 C4 C8 D0 E0
                 56-63      1F 3E 7C 8F C7 E3 F1 F8
   64     57  7  0-7        07 0B 0D 0E 13 15 16 19
                 8-15       1A 1C 23 25 26 29 2A 2C
                 16-23      31 32 34 38 43 45 46 49
                 24-31      4A 4C 51 52 54 58 61 62
                 32-39      64 68 70 1F 2F 37 3B 3D
                 40-47      3E 4F 57 5B 5D 5E 67 6B
                 48-55      6D 6E 73 75 76 79 7A 7C
                 56         7F
   40     33  7  0-7        07 0B 0D 0E 13 15 16 19
                 8-15       1A 1C 23 25 26 29 2A 2C
                 16-23      31 34 38 43 45 46 4A 4C
                 24-31      51 52 54 58 61 62 64 68
                 32         70

A codeword is decoded from its syndrome, the XOR of its check bits and the
check bits computed from its data bits. The outcomes are listed below.

========================== =============================== ==================
Syndrome                   Data returned                   Flag
========================== =============================== ==================
zero                       the data bits                   none
equal to column ``H_j``    the data bits, bit j inverted   corrected
one bit set                the data bits                   corrected
any other value            the data bits as read           uncorrectable
========================== =============================== ==================

17.2 Functional ports
---------------------

The functional ports of an ECC slot carry ``k`` data bits. ``func_wdata``
bits at and above ``k`` are ignored, and ``func_rdata`` holds the decoded data
in bits 0 to ``k-1`` and zeros above. The data lanes are byte enables 0 to
``ceil(k/8)-1``, and enables above them are ignored. The outcome of a write
depends on its data lanes as follows.

* All data lanes set: the data is encoded and the whole codeword (logical bits
  0 to ``D_m-1``) is written, through the repair steering of section 13.2.
* No data lane set: nothing is stored and nothing is reported.
* Some but not all data lanes set: the write is taken but not performed. The
  macro, the spare registers and the word in flight are left unchanged,
  ECC_PARTIAL[m] is set and the ECC interrupt source is raised, because
  writing the whole word would overwrite bytes the owner kept.

Ready and the collision rules of section 8 are unchanged, and apply to the
codeword. The macro word is decoded in the cycle it returns and the decoded
data and flags are registered, so a read's valid comes ``R_m = L_m+1`` cycles
after its take (section 8.1). ``func_corr`` and ``func_uncorr``
(``func_b_corr`` and ``func_b_uncorr`` for port B) give the decoder's flag of a
read in its ``func_rvalid`` (``func_b_rvalid``) cycle. They are 0 in every
other cycle, and always 0 on a slot without ECC. A read of a spare-word address
decodes the spare register's codeword, and a read of the word in flight decodes
the saved value (section 15.4).

A whole-word write to the word in flight is encoded and merged into the saved
value as a whole codeword, and a partial write to it is neither merged nor
written. A read taken in the last ready cycle before a core reset is decoded
and flagged like any other read.

17.3 Sticky bits and interrupt
------------------------------

The registers below hold one bit per memory. Each bit is set by its event,
cleared by writing 1, and reads 0 on a slot without ECC. An event in the same
cycle as the write that clears its bit leaves the bit set. A core reset clears
them all.

============ ==============================================================
Register     Event that sets bit m
============ ==============================================================
ECC_CORR     a functional read of memory m is flagged corrected
ECC_UNCORR   a functional read of memory m is flagged uncorrectable
ECC_PARTIAL  a partial write to memory m is refused (section 17.2)
ECC_ENC_FAIL a failing compare of memory m in an encoder-path run
             (section 17.5); an accepted START also clears it
============ ==============================================================

INT_STATUS.ECC (bit 8) is set in every cycle with an event of ECC_CORR,
ECC_UNCORR or ECC_PARTIAL, whether or not the sticky bit was already set. An
event is seen by every register read that starts three or more cycles after
the cycle of the read valid or of the refused write. A clearing write that
lands within two cycles after an event may leave that event's bit set. A
clearing write of INT_STATUS.ECC that lands on the edge at which the read
valid of a flagged read ends clears INT_STATUS.ECC, and with it ``irq``, for
one cycle before the event sets them again.
Backdoor and test accesses never set these bits.

ECC_GEOM[n] reports the code of slot n: [6:0] ``k``, [11:8] ``c`` and [16] the
ECC flag. A slot without ECC reads ``k`` equal to its width and ``c`` 0.
GEOM[n] bit 29 repeats the ECC flag.

17.4 Raw test
-------------

The March test is raw by default. It writes and compares physical words as in
section 6.4, check bits and spare column included, so every background, the
walking one included, writes and reads every check-bit cell both ways. The
code is neither applied nor checked. Repair analysis and wafer-sort repair use
raw runs.

17.5 Encoder-path test
----------------------

MODE.ENC_PATH (bit 6) selects the encoder-path test of ECC slots. It checks
the encoders and the check-bit wiring, and it is not a repair run. START is
refused, in addition to the rules of section 5.2, when ENC_PATH is set and
REPAIR_MODE.BIRA_EN is set, or BGSEL does not select the walking background.

In such a run every March write to an ECC memory takes the background bits 0
to ``k-1`` of section 6.4, polarity and row inversion included, as its data
bits. Its check bits come from the functional encoder of the port the
operation runs on. The codeword is then placed as follows.

* REPAIR_MODE.RAW clear: the codeword is written as a logical word with every
  bit enabled, through the repair steering of section 13.2. A spare-word
  address updates the spare register, and without a spare column the spare
  column is not written.
* REPAIR_MODE.RAW set: logical bit i is written to physical bit i, and the
  spare column gets its background bit ``D_m``.

A read and compare expects the physical word that the write of the same data
would have placed, and compares it under the mask of section 13.2: physical
bit ``c`` of a repaired column, or the spare column without one, is ignored
with RAW clear, and every bit is compared with RAW set. The decoder is not
used. In walking passes at indices ``k`` and above every data bit takes the
polarity's value, inverted on odd rows of a slot with row mirroring.

A failing compare of an ECC memory sets SLOT_FAIL, FAIL_CNT, the stop count
and the fail FIFO as in section 6.5, and sets ECC_ENC_FAIL[m]. The analyzers
never take it, so the verdicts and allocations of the last raw run are kept.
Memories without ECC in the same session run the ordinary test of sections
6.4 and 13.2, with their usual fails.
Test time, stop and resume and the compare latency are unchanged. ENC_PATH has
no effect on the backdoor or the in-field engine.

17.6 In-field test
------------------

The in-field engine works on the raw codeword of an ECC slot, with every
logical bit read, complemented, checked and restored as in section 15. A
failing check bit is therefore found by CHECK, and TE_FAIL_ADDR gives the
lowest failing logical bit of the codeword. Mission accesses during the run
follow section 17.2. An uncorrectable word is restored unchanged.

17.7 Backdoor
-------------

BD_CMD bit 2 (DECODE) turns a backdoor read into a decoded read, and bit 3
(PORT) selects the decoder of port B instead of port A. A decoded read reads
the word on the selected port of the macro, through the current repair and
that port's functional decoder, and places the decoded data bits 0 to ``k-1``
in BD_DATA with zeros above. BD_FLAGS then shows [0] CORRECTED, [1]
UNCORRECTABLE and [8] DECODED. Every other completed backdoor access sets
BD_FLAGS to 0. A decoded read sets no sticky bit and raises no interrupt.

The backdoor command is refused with PSLVERR, and no access is made, in these
cases besides those of section 9:

* DECODE with WRITE;
* DECODE on a memory without ECC;
* PORT without DECODE, or PORT on a single-port memory.

Raw backdoor reads and writes reach the whole codeword on port A as in
section 9.

18. ROM slots
=============

Besides its RAM slots the block tests up to four read-only memories (ROM
slots). A ROM cannot be written, so it is tested by reading every word and
compressing the read data into a 32-bit signature, which is compared with an
expected value that software computes from the ROM image. The pattern
engine, the scheduler and the in-field engine serve the ROM slots, and a ROM
slot has a collar of its own (``sm_rom_collar``) in front of its macro. A ROM
slot has no repair, spare words, spare column, ECC, analyzer, fail FIFO record
or FAIL_CNT. The RAM slots, their ports and their registers are as specified
in the sections above, and this section gives every rule that ROM slots add
or change.

18.1 Slot table
---------------

The ROM slots are listed in a second table of ``rtl/include/sm_config.vh``.
Each row gives the word count ``N_r`` (1 to 16,384), the data width ``D_r``
(8 to 72) and the read latency ``L_r`` (1 or 2) of ROM ``r``. ROM slots are
numbered r = 0 to 3 in the registers and at the ports. The tables are listed
below.

======= ===== ========== ======= ============
Table   ROM   Words      Width   Read latency
======= ===== ========== ======= ============
default 0     16,384     72      2
default 1     1,000      24      1
default 2     256        8       2
4-slot  0     300        40      1
======= ===== ========== ======= ============

The table of four single-port slots without ECC (``SM_CONFIG_PLAIN``) has
the ROM row of the four-slot table, and the table without a ROM row
(``SM_CONFIG_NOROM``) has none. In a build without ROM slots every ROM is
absent in the sense of section 18.7, and the ROM fields of TESTMODE and
BD_ADDR read 0 and are ignored, so such a write names a RAM slot.

Inside the block the scheduler works on one candidate list of the RAM slots
followed by the ROM slots, so ROM r is candidate ``16 + r`` (``4 + r`` in the
four-slot build, whose RAM slots are 0 to 3).

18.2 Ports
----------

Every ROM slot has a read-only functional port, a macro port and a quiesce
handshake. The signals are packed buses of ``R`` slots (the table's ROM
count, 3 in the default build), ROM r at bits ``[r*W +: W]`` of a bus of
stride ``W``. The strides are 14 for addresses and 72 for data. A build
without ROM slots keeps one lane of every bus (R is 1 at the ports), whose
outputs are 0 and whose inputs are ignored.

================== ===== ======= ==================================================
Port               Dir   Width   Description
================== ===== ======= ==================================================
rom_req            in    R       functional read request
rom_addr           in    Rx14    functional read address
rom_ready          out   R       the port can take a request
rom_rvalid         out   R       functional read data valid
rom_rdata          out   Rx72    functional read data, bits ``D_r`` and up 0
rom_mem_en         out   R       macro read enable
rom_mem_addr       out   Rx14    macro address
rom_mem_rdata      in    Rx72    macro read data, bits ``D_r`` and up ignored
rom_quiesce_req    out   R       quiesce request to the ROM's mission owner
rom_quiesce_mode   out   R       0 destructive, 1 transparent
rom_quiesce_ack    in    R       quiesce acknowledgement from the owner
================== ===== ======= ==================================================

A request is taken in a cycle where ``rom_req`` and ``rom_ready`` are both
high, and the macro sees it in the same cycle (enable 1 and the address).
``rom_rvalid`` is high exactly ``L_r`` cycles after the take, with the word in
``rom_rdata``. ``rom_ready`` depends only on state, and it is 1 when all of
the following hold:

* neither por_n nor the core reset is applied, and the macro block of section
  2.2 is not in force;
* the ROM is not in test mode;
* in transparent mode, the in-field engine does not take the port in this
  cycle (section 18.8).

The fuse load does not hold a ROM port, because no repair applies to it. A
read that has been taken always completes unless por_n intervenes, as on a
RAM slot (section 8.1). The macro contract is that of section 8.2 without the
write: a read taken at a clock edge shows its data in the next cycle for read
latency 1, or one cycle later for read latency 2. In mission mode the macro is
driven only by the functional port, and no test read ever reaches a ROM macro
in mission mode.

The quiesce handshake follows section 7.2 exactly. March sessions and the
backdoor test mode raise a destructive request (the ROM is then in test mode
and ``rom_ready`` is low), in-field passes a transparent one.

18.3 Signature
--------------

A ROM collar holds a 32-bit signature register ``S``, a CRC with the
polynomial 0x04C11DB7 (the IEEE 802.3 CRC-32) in a left-shifting register.
``S`` is set to 0xFFFFFFFF when a ROM session or an in-field ROM pass starts.
Each word ``d`` read by the test enters ``S`` bit by bit, from bit 0 up to bit
``D_r-1``, by the step below, and the signature is ``S`` itself, with no
output reflection and no final inversion. The step below defines it.

.. code-block:: text

   for i = 0 to D_r-1:
       f = S[31] xor d[i]
       S = (S << 1) mod 2^32
       if f: S = S xor 0x04C11DB7

Only the test's own reads enter ``S``: the reads of the signature program
(section 18.4) in a March session and the reads of an in-field ROM pass.
Functional reads and backdoor reads never do. A read stream is compared
complete, once its last word has entered ``S``, and a stream cut short is
never compared (section 18.6).

As an example, a ROM of three 8-bit words 0xA5, 0x3C and 0x0F is read in the
order 0, 1, 2, 2, 1, 0. The register then takes the values listed below, and
the expected signature of this ROM is 0xAE4FB2A7.

====== ====== ============
Read   Word   ``S`` after
====== ====== ============
start         0xFFFFFFFF
1      0xA5   0xA8E282D1
2      0x3C   0xD49B9C42
3      0x0F   0x10BB823C
4      0x0F   0x7E2B1A79
5      0x3C   0x161E3219
6      0xA5   0xAE4FB2A7
====== ====== ============

Note that each word enters from bit 0 upward, which the usual CRC catalogues
call a reflected input. For a width that is a multiple of 8, ``S`` is the bit
reversal of the CRC-32 of zlib before its final inversion, taken over the
word's bytes in ascending order. Every read stream of this block is shorter
than 2^32 - 1 bits, so a fault that changes one or two bits of the stream
always changes the signature.

18.4 Signature program
----------------------

A ROM session runs the signature program, the third program of the algorithm
ROM: an up sweep and a down sweep of read-without-compare operations over
every word, in fast-column (linear) address order, with one background pass
and one port pass on port A. Its sweep length ``N`` is the largest word count
among the session's ROMs, and a ROM whose word count is below ``N`` takes only
the steps below its count, so each ROM reads the stream ``0, 1, ..., N_r-1,
N_r-1, ..., 0``. ADDR_LO and ADDR_HI, BGSEL, PORT_MODE, ENC_PATH, ALGO, PROG,
the microcode, PAUSE and REPAIR_MODE do not apply to ROM sessions, so one
expected signature per ROM serves both engines.

A ROM session takes at most ``2*N + 8*2 + 32`` cycles of SESS_CYC, the bound
of section 6.7 with two operations per word, one background pass and two
elements. Its signature compare, made after the last read has entered ``S``,
is within this count.

18.5 Run and sessions
---------------------

One START tests every enabled RAM slot with the programmed algorithm and
every enabled ROM slot with the signature program, in the same loop pass. The
rules of section 5.2 change as follows. START is refused when no RAM slot and
no ROM slot has ENABLE set. The rules on BGSEL, the address window, ALGO, the
microcode and ENC_PATH apply only when some RAM slot has ENABLE set, so a run
of ROM slots only is accepted whatever those registers hold. An accepted START
also clears ROM_DONE, ROM_FAIL, ROM_UNSCHED, ROM_QTIMED and ROM_SIG.

Sessions are formed as in section 7.1 on the candidate list of section 18.1.
A ROM whose WEIGHT exceeds BUDGET is set in ROM_UNSCHED and skipped. The
first member of a session decides its kind, and a session holds RAM slots
only or ROM slots only. In parallel mode a candidate of the other kind never
joins. A ROM joins a ROM session under the rules of a RAM slot, with its own
WEIGHT and GROUP in the one group space of section 7.1. The fold rule of a
fast-row element does not apply to ROM sessions. Quiesce, its timeout, power
tokens, HOLD_LIMIT, WAIT_LIMIT, SESS_CYC, SESS_COUNT, RUN_CYC and WAIT_CYC
work for ROM sessions as for RAM sessions. A ROM dropped on a quiesce timeout
is set in ROM_QTIMED and raises the QTIMEOUT interrupt.

ROM fails make no record and are not counted toward STOP_N, so a ROM session
never stops on a fail of its own. The holds of sections 6.5 and 7.3 work in a
ROM session as in a RAM session: a stop left by an earlier RAM session holds
the next session, of either kind, until RESUME, and the hold for records
still queued from a RAM session and the HOLD_LIMIT release hold a ROM session
too. ``S`` and the read position are kept across a hold, so the signature
equals that of a run without the hold. SESS_CYC counts the hold, as for a
RAM session, and the bound of section 18.4 holds for a session without
holds. The round-robin pointer is set to 0 at START only, as section 7.1
states, so a later loop pass can begin with a ROM session.

18.6 Verdict
------------

At the end of each pass of a ROM the signature is compared with ROM_EXP[r].
The compare is made after the last read of the stream has entered ``S``, and
the session ends only after it, so ROM_FAIL, ROM_SIG and ROM_DONE are final,
and STATUS.PASS reflects them, before STATUS.DONE rises and ``run_done``
follows. A mismatch sets ROM_FAIL[r]. With the ROM slots STATUS.PASS is set
with DONE when the run was not aborted and SLOT_FAIL, UNSCHED, QTIMED,
ROM_FAIL, ROM_UNSCHED and ROM_QTIMED are all zero.

ROM_SIG[r] takes the signature of each compared key-on pass, except that once
ROM_FAIL[r] is set in a run it keeps the first failing signature of that run.
An accepted START clears it. With LOOPS above one each pass starts again from
0xFFFFFFFF. In-field passes write ROM_TE_SIG[r] instead (section 18.8).

ROM_DONE[r] is set when a ROM session completes. Only a complete read stream
is compared. A ROM session whose last read was issued before the cycle in
which the ABORT write completes is complete: its stream is compared,
ROM_SIG[r], ROM_FAIL[r] and ROM_DONE[r] are updated and the session is counted
in SESS_COUNT, all before DONE rises. A ROM session with a read not yet issued
at that point, or one ended by a core reset, compares nothing and sets neither
ROM_DONE nor ROM_FAIL. A ROM fail makes no fail FIFO record, does not count
toward STOP_N and never reaches an analyzer.

18.7 Registers
--------------

The RAM registers keep their layout. The ROM window is listed below. Bit r
of a mask belongs to ROM r, and the bits of absent ROMs read 0.

====== ============== ====== =========== ===========================================
Offset Name           Access Reset       Fields
====== ============== ====== =========== ===========================================
0x500  ROM_DONE       RO     0           [3:0] ROM session completed in this run
0x504  ROM_FAIL       RO     0           [3:0] signature mismatch in this run
0x508  ROM_UNSCHED    RO     0           [3:0] ROM heavier than BUDGET
0x50C  ROM_QTIMED     RO     0           [3:0] ROM dropped on quiesce timeout
0x510  ROM_TE_SLOTS   RW, T  0           [3:0] ROMs of the in-field list
0x514  ROM_TE_FAIL    RO     0           [3:0] in-field signature mismatch
0x518  ROM_TE_QTIMED  RO     0           [3:0] in-field quiesce timeout
0x520  ROM_GEOM[r]    RO     config      [14:0] words [21:15] width
                                         [24:23] read latency
0x530  ROM_CFG[r]     RW, LT 0x001       [3:0] WEIGHT [7:4] GROUP [8] ENABLE
0x540  ROM_EXP[r]     RW, LT 0           expected signature
0x550  ROM_SIG[r]     RO     0           signature of the last key-on pass
0x560  ROM_TE_SIG[r]  RO     0           signature of the last in-field pass
====== ============== ====== =========== ===========================================

Registers with ``[r]`` repeat for r = 0 to 3 at a stride of 4 bytes. The
registers of an absent ROM read 0 and refuse writes with PSLVERR (section
3.2), and mask bits of absent ROMs read 0 and ignore writes. ROM_CFG resets
with ENABLE clear, so a run tests a ROM only after software has enabled it,
normally after writing its ROM_EXP, and software written for the RAM slots
alone runs as before. A core reset returns every ROM register to its reset
value. The ID register is unchanged. An accepted TE START clears ROM_TE_SIG.

Two fields are added to existing registers, as listed below. Each reads 0
and is ignored where no ROM slot is built.

================ ======= ==================================================
Register         Bits    Field
================ ======= ==================================================
TESTMODE         [4]     ROM: SLOT[1:0] selects ROM r, SLOT[3:2] ignored
BD_ADDR          [20]    ROM: SLOT[17:16] selects ROM r, [19:18] ignored
TE_STATUS        [12]    ROM: the SLOT field names a ROM
TE_FAIL_ADDR     [26]    ROM: the first mismatch was a ROM's signature
================ ======= ==================================================

18.8 In-field ROM passes
------------------------

The in-field run tests the RAM slots of TE_SLOTS in increasing order and then
the ROM slots of ROM_TE_SLOTS in increasing order, each in its own
transparent session (sections 7.2, 7.3 and 15.2). The rules of section 15.1
change as follows. TE START is refused when TE_SLOTS and ROM_TE_SLOTS are
both 0, or when either names a memory whose ENABLE is clear or whose WEIGHT
exceeds BUDGET. An accepted TE START also clears ROM_TE_FAIL and
ROM_TE_QTIMED. ROM_TE_SLOTS is locked like TE_SLOTS while TE_STATUS.BUSY is
set.

In a ROM pass the engine reads words 0 to ``N_r-1`` and then ``N_r-1`` down to
0 through the collar's direct port, one read per take, with no write, record
or restore. TE_CTRL.PORT does not apply, although a TE START with PORT 3 is
still refused. The first read is taken no earlier than the third cycle after
the ``pwr_grant`` cycle, so it reaches the macro in the fourth cycle or later.
Each read is taken in the first cycle in which the share of section 15.3
allows a take and the direct port is ready. Because a take is never allowed in
the cycle after a take, the peak is one read every 2 cycles, and a pass takes
about ``2*N_r*max(W/N, 2)`` cycles at a share of N in W. A read taken in cycle
t is at the macro pins in cycle t+1, and ``rom_ready`` is low in that macro
cycle and in no other cycle of a transparent pass, so a mission read waits at
most one cycle and never meets an in-field read at the macro. The engine takes
at most N reads in any W consecutive cycles.

A hold of the session (section 7.3) stops the takes after the reads already
taken have returned, and the pass goes on at the next address after the new
grant, with ``S`` kept, so its signature equals that of a pass without the
hold.

Each ROM read counts as a word in flight (section 15.2.2) from the cycle of
its take until its data has entered ``S``. A pass ends once its last read has
been taken, no read is in flight and the signature has been compared. Its
quiesce request then falls with the ``pwr_rel`` pulse in the eighth cycle
after the macro cycle of its last read, also when HOLD_LIMIT is reached after
that read has been taken. So no test read reaches a ROM macro after its
quiesce request has fallen.

A mismatch sets ROM_TE_FAIL[r] and TE_STATUS.FAIL, raises the TE_FAIL
interrupt and ``infield_alarm``, and, if it is the run's first mismatch, sets
TE_FAIL_ADDR with [24:21] the ROM index r, [26] ROM and [31] valid, every
other field 0. ROM_TE_SIG[r] takes the pass's signature. These all happen
before the run's DONE rises. No fail record is made. With ROM slots
``infield_alarm`` is the OR of the TE_FAIL, ROM_TE_FAIL and LOAD_ERR bits,
which replaces the rule of section 12, and ROM_TE_FAIL is cleared by the next
accepted TE START.

A ROM whose owner does not acknowledge within QTIMEOUT is set in
ROM_TE_QTIMED and skipped. TE_STATUS.SLOT with TE_STATUS.ROM names the memory
of the current or last session request, a ROM included. An ABORT accepted
during a ROM pass stops the takes (a read may still be taken in the cycle in
which the ABORT is accepted) and lets the reads already taken return. A pass
whose every read has then been taken is complete and is compared as above.
Any other pass compares nothing and sets no fail bit. The session and the run
then end with DONE and ABORTED. A core reset ends the pass with nothing
compared, and the next pass starts its signature from 0xFFFFFFFF.

18.9 Backdoor and test mode
---------------------------

TESTMODE.ROM with SLOT[1:0] raises the destructive quiesce of section 7.4 for
ROM r, and STATUS.TESTMODE_ACTIVE is set once its owner acknowledges. A
timeout sets ROM_QTIMED and raises the QTIMEOUT interrupt, as for a RAM slot.
A TESTMODE write that sets EN and ROM with an absent ROM is refused with
PSLVERR. A backdoor command with BD_ADDR.ROM set reads word
BD_ADDR.ADDR of ROM ``BD_ADDR[17:16]`` and places bits 0 to ``D_r-1`` in
BD_DATA, with zeros above, under the rules of section 9 (that ROM must be in
test mode). A backdoor command on a ROM is refused with PSLVERR, and no access
is made, when WRITE, DECODE or PORT is set, or when the ROM is not built. A
backdoor read does not change ``S``.

18.10 Resets and requests that meet
-----------------------------------

A ROM collar holds no repair and no word in flight. por_n and the core reset
act on a ROM slot as on a RAM slot (sections 2.2 and 11): a core reset ends a
ROM session or pass with nothing compared, drops the quiesce request and
releases the tokens, and the functional port follows section 8.1, so its
read-valid stages are the only state of the collar on por_n. ``rom_ready``
rises after por_n and after the core reset in the same cycle as
``func_ready`` of a RAM slot that has no fuse load to wait for. The outcome
wherever two requests meet on a ROM slot is listed below.

========================================== =========================================
Meeting                                    Outcome
========================================== =========================================
Functional request in test mode            not taken (``rom_ready`` low)
Functional request in the macro cycle of   not taken, waits one cycle
an in-field read
Backdoor write, decoded read or PORT on a  refused with PSLVERR
ROM
ABORT before the last read of a ROM        reads issued return, nothing compared,
session or pass is issued                  no fail bit, DONE with ABORTED
ABORT after the last read is issued        stream compared, DONE with ABORTED
Core reset during a ROM session or pass    ended with nothing compared, no DONE
ROM_EXP or ROM_CFG write while BUSY or     refused with PSLVERR
TE_STATUS.BUSY
ROM_TE_SLOTS write while TE_STATUS.BUSY    refused with PSLVERR
ROM_TE_SLOTS write while BUSY              accepted
FIFO_CLR during a ROM session              no effect on the ROM verdicts
Backdoor ROM read while BUSY or            refused with PSLVERR (section 9)
TE_STATUS.BUSY
TESTMODE.EN meeting START or TE START      refused with PSLVERR (sections 5.2
                                           and 15.1)
========================================== =========================================
