================================
Stewartia-MBIST measured results
================================

This document gives the figures measured on release 1.0 of Stewartia-MBIST,
each with the make target that read it, in sections 2 to 12. They were
measured before the ECC slots of interface section 17 were begun. Section 13
gives the figures measured on the RTL with ECC slots, and names the release
figures that were measured again on it and those that were not. Section 15
gives the closure runs made for the ROM slots of interface section 18. A
figure from an earlier run is named as such. The release
runs were made on the RTL as it stood before a last change to comment lines
only, and ``make format-equiv`` gives the same netlist for both. Section 4 of
the README sets each target of the requirements beside its figure, and
section 5 of the README lists the known issues.

1. Make targets
===============

``make lint elab formal mutants-equiv`` followed by
``make test mutants-ci coverage`` is the test command of CI, and
``tools/README.rst`` names the tool behind each target and its version. The
figures were read from the make targets in the following table.

=============== ==============================================================
Target          What it does
=============== ==============================================================
lint            Verilator ``-Wall`` and slang on ``rtl/sm_top.f``, waivers
                with reasons in ``rtl/lint/waivers.vlt``, ``lint-tables`` and
                ``lint-format``
lint-tables     Verilator ``-Wall`` and slang on ``rtl/sm_top.f`` with each
                further slot table (``SM_CONFIG_REDUCED``, ``SM_CONFIG_NOROM``
                and ``SM_CONFIG_PLAIN``), further waivers with reasons in
                ``rtl/lint/waivers_tables.vlt``
lint-format     names every RTL file that the formatter (Verible, settings in
                ``rtl/lint/verible.flags``) would change
format          rewrites every RTL file with the formatter
format-equiv    compares the netlist of the RTL in the work tree with that of
                ``FORMAT_BASE`` (default ``HEAD``), in the delivered build and
                with ``SM_CONFIG_REDUCED``, and fails if they differ
test            every unit and top-level test in the lists, closing with the
                line ``N passed, N failed``
elab            synthesis reads the whole design and refuses latches,
                combinational loops, and undriven or multiply driven nets
synth           synthesizes the full-size design to IHP SG13G2 and times it at
                the slow corner, with wires by fan-out and with the estimate
                of layout wires, failing on negative slack in either
synth-reduced   synthesizes the four-slot build in the same way
pnr             synthesizes, lays out and times every row of
                ``syn/pnr/units.mk`` (each unit, and the block whole) at the
                slow and fast corners and proves each routed netlist equal to
                its RTL (not in CI, section 8)
gl-sim          runs top-level tests on the synthesized full-size and
                four-slot netlists from X (not in CI, section 9)
test-verilator  builds every testbench once in Verilator and runs every
                listed test in it (CI runs it with coverage, by ``coverage``)
tb-verilator    builds every testbench in Verilator
fault-detect    runs the fault-detection campaign in its four parts and prints
                the figure summed over them
bira-maps       runs the analyzer acceptance on 100,000 random fault maps and
                prints the figures
coverage        runs every test in Verilator with coverage, less the further
                runs of ``dv/coverage/left_out.list``, and prints the line
                and branch coverage of the RTL and the cover points of the test
                plan (``dv/README.rst``, section 10)
mutants         runs every row of the mutation table
                ``dv/mutants/mutants.tsv``
mutants-ci      runs the rows listed in ``dv/mutants/ci.list``, each of which
                must be killed by its test
mutants-equiv   proves the rows of ``dv/mutants/equivalent.list`` equivalent
                to the design
mutants-planted runs each deliberate test bug of ``dv/mutants/planted.tsv``,
                planted in a copy of the RTL, against its named test (not in
                CI)
formal          proves with SymbiYosys that no test write reaches a memory in
                mission mode, that the in-field engine restores every word,
                that the granted power stays within the budget and with the
                session while a word is in flight, and that no in-field fail
                record is lost
                (``dv/formal/README.rst``)
formal-faults   shows that each formal property fails on its deliberate
                test bug, planted in a copy of the RTL
formal-slow     proves the restore bound of the in-field engine alone, which
                ``formal`` also proves, and the codec with a column repair at
                72 and 64 bits (not in CI)
=============== ==============================================================

2. Test time
============

These figures were measured on release 1.0.

The test ``march_test_time`` (``make test``) runs March C- on every slot
geometry alone, on two mixed parallel sessions and, from ROM, on two more
slots, and compares SESS_CYC with the bound ``10*N*B + 8*E + 32`` of the
requirements, where ``N`` is the largest word count of the session. Every
session met it, as the table shows. Memories of 2,048 words or fewer run
more than one background, and the smallest also the walking background, of
which every pass counts as one background in ``B``.

=================== ======= ===== ===== ======= ==== ==== ========== ========= ========
Session             Words   Width Ports Latency B    E    SESS_CYC   Bound     Overhead
=================== ======= ===== ===== ======= ==== ==== ========== ========= ========
slot 0              16,384  72    one   2       1    6    163,853    163,920   13
slot 1              1,000   32    one   1       2    12   20,013     20,128    13
slot 2              4,096   64    two   1       1    6    40,973     41,040    13
slot 3              2,048   72    two   2       2    12   40,973     41,088    13
slot 4              1,536   16    one   1       2    12   30,733     30,848    13
slot 5              512     8     one   2       2    12   10,253     10,368    13
slot 6              3,000   40    two   2       1    6    30,013     30,080    13
slot 7              256     72    one   1       2    12   5,133      5,248     13
slot 8              8,192   36    one   1       1    6    81,933     82,000    13
slot 9              100     24    two   1       26   156  26,013     27,280    13
slot 10             777     48    one   2       2    12   15,553     15,668    13
slot 11             1,024   9     two   2       2    12   20,493     20,608    13
slot 12             64      12    one   1       14   84   8,973      9,664     13
slot 13             5,000   56    one   2       1    6    50,013     50,080    13
slot 14             128     18    two   1       20   120  25,613     26,592    13
slot 15             2,000   64    one   1       2    12   40,013     40,128    13
slots 1, 3, 11, 13  5,000   -     -     -       1    6    50,013     50,080    13
slots 5, 9, 12      512     -     -     -       27   162  138,253    139,568   13
slot 1, ROM         1,000   32    one   1       2    12   20,013     20,128    13
slot 10, ROM        777     48    one   2       2    12   15,553     15,668    13
=================== ======= ===== ===== ======= ==== ==== ========== ========= ========

Elements follow each other with no idle cycle, and a session costs 13 cycles
beyond its operations (3 to start and 10 to drain), against limits of 8 per
element and 32 per session.

These runs use the default port mode, in which every element runs on its own
port of a two-port slot. In the A-then-B mode every operation runs once on
each port, so a session takes twice as long and the bound of the requirements
does not apply. The test ``ports_a_then_b_time`` ran March C- on slot 2
(4,096 words, two-port) in both modes, as the table shows.

============ ==== ========== ======== =========================
Port mode    E    SESS_CYC   Limit    Limit checked
============ ==== ========== ======== =========================
per element  6    40,973     41,040   ``10*N*B + 8*E + 32``
A then B     12   81,933     82,048   ``2*10*N*B + 8*E + 32``
============ ==== ========== ======== =========================

3. Fault detection
==================

These figures were measured on release 1.0.

The test ``march_fault_detect`` runs March C- with a retention pause against
random stuck-at, transition, address-decoder, inversion and idempotent
coupling (between words and between bits of one word) and data-retention
faults, one per memory per run, 80 of each of the eight classes, as a raw
test so that faults placed in the spare column count too. It detected
640 of 640 faults (100 %), each as predicted by the reference model, against a
requirement of 99 %. ``make fault-detect`` prints the figure.

The test ``ports_b_faults`` places one port-B decoder, read-path or
write-driver fault in each of the six two-port slots. With March C- in the
default port mode all 18 faults of each seed were detected, and a run on port
A only detected none, both as the reference model predicts.

4. Two instances on one token pool
==================================

These figures were measured on release 1.0.

The system testbench in ``dv/system/dual`` runs two instances on one pool of
9 tokens (``make test``). The pool was never exceeded. With an aging bound of
1,000 cycles and HOLD_LIMIT set from it to 978 (section 7.3 of the interface
specification), the waiting instance was granted after 969 cycles. With
HOLD_LIMIT at 0 it waited 20,477 cycles, the whole of the other session.

The test ``dual_rand_pool`` draws a pool of 4 to 24 tokens and an aging bound
``T`` of 300 to 2,000 cycles, and for 40,000 cycles starts March and in-field
runs on both instances at random times, with budgets above half the pool so
that the two instances compete for it. A March run has random weights, groups,
windows and loops, and is aborted at random or stopped on a stuck-at cell and
resumed. An in-field run tests some of the memories of 64 to 512 words on a
random port at a random share, under random mission traffic on both ports, and
is aborted at random. In some in-field runs the last word of one memory has a
stuck-at cell, which its CHECK must report. HOLD_LIMIT is at most ``(T - G) -
S - G``, where ``G`` is 3 cycles for the power manager model and ``S`` is the
release slack of section 7.3 of the interface specification (16 cycles for a
March session, ``4*W + 16`` for a transparent session with share window
``W``). Every cycle the testbench checks that the tokens in use stay within
the pool, that no request has waited more than ``T`` cycles and that no grant
has been held longer than HOLD_LIMIT plus ``S``. After each in-field run it
checks the in-field status, TE_FAIL and TE_FAIL_ADDR, that no functional
access waited more than one extra cycle and that every word of the tested
memories holds its mission value. A START of either kind while the other kind
runs must be refused. The table gives the three seeds of ``make test``.

==== ====== ======= ========== ============= ============== ======
Seed Pool   ``T``   March runs In-field runs Longest wait   Grants
==== ====== ======= ========== ============= ============== ======
1    22     1,765   7          4             1,686          85
2    7      968     9          6             957            117
3    9      635     7          5             559            131
==== ====== ======= ========== ============= ============== ======

5. Redundancy analysis and repair
=================================

These figures were measured on release 1.0.

``make bira-maps`` runs the analyzer bench (``dv/unit/bira``) on 20,000 random
fault maps in each of five geometry classes (slots 0, 1, 5, 11 and 12), each
map's fail stream derived from its defect list in March C- order, and compares
every verdict and allocation with an exhaustive search in the reference model.
Of 100,000 maps none was called repairable when it was not, and 100.00 % of the
allocations agreed with the search, against a requirement of 99.5 %. No miss
was printed. ``make test`` runs the same 100,000 maps as four runs of 5,000 per
class (``bira_maps`` with seeds 1 to 4). It also runs the directed cases and
3,000 random maps per seed on an analyzer of each of the 16 slot geometries
(``bira_geom_directed`` and ``bira_geom_maps``). Seed 1 gave 48,000 maps with
none unsound and 100.00 % agreement.

The test ``repair_wafer_sort`` runs the wafer-sort flow at the top level on a
fixed-seed sample of maps (two seeds, 16 memories of mixed geometry each): a
raw March C- with the analyzers on, the verdict of every memory against the
reference model, a merge, a re-test through the repair that passes for every
repairable memory, fuse programming, a power-on reset, the reload of the same
repair and a final passing test.

The test ``cov_repair_classes`` runs the raw test, the merge and the re-test
with transition, address-decoder, coupling and data-retention faults in place
of stuck cells, and compares both verdicts with the exhaustive search over
the reference model's fails. ``make test`` runs it with two seeds. With seed 1
(15 memories, slot 0 left out, 59 faults) 14 memories were repairable and
only the unrepairable one failed the re-test. With seed 2 (12 memories, 29
faults) all 12 were repairable and passed the re-test.

6. In-field test
================

These figures were measured on release 1.0.

The engine issues CPL five cycles after its ARM, once v is back, and CHECK,
RESTORE and the next ARM as soon as the share allows. Every top-level
in-field run that reaches DONE without ABORT is checked operation by
operation at the macro pins against the issue rules of interface section
15.2.1. The figures below were measured on an idle port of quiet memories at
read latency 1 and 2, on ports A, B and alternating.

The test ``te_full_share`` measured the cycles per word in the following
table, the mean taken over whole share windows. At 8 in 64 and 16 in 64
every window of W cycles from the first to the last operation of a session
held exactly N engine operations. Shares of 16 in 16, 16 in 20, 7 in 16 and
4 in 11 lie at or above the peak, and every word took exactly 11 cycles. At 6
in 16, just below the peak, words took 11 or 12 cycles.

========== ================= ==================
Share      Cycles per word   Test
========== ================= ==================
8 in 64    32.00             ``te_full_share``
16 in 64   16.00             ``te_full_share``
6 in 16    11.50             ``te_full_share``
7 in 16    11.00             ``te_full_share``
4 in 11    11.00             ``te_full_share``
16 in 20   11.00             ``te_full_share``
16 in 16   11.00             ``te_full_share``
========== ================= ==================

The test ``te_slot0_time`` ran all 16,384 words of slot 0 (latency 2). From
the START write to TE_DONE the run took 524,266 cycles (8.19 ms at 64 MHz) at
the mission share of 8 in 64 and 180,244 cycles (2.82 ms) at 16 in 16, the
peak. The engine bench's test ``peak`` (``make test``) also measured one word
every 11 cycles at shares of 16 in 16, 4 in 11, 8 in 22 and 1 in 1.

The test ``te_share_traffic`` runs the in-field engine at a share of 8
operations in 64 cycles on ports A, B and alternating, with random mission
traffic on both ports of every memory, read latency 1 and 2, single-port and
two-port slots. Each run of seed 1 took 6,800 engine operations in 54,380
cycles. A sliding window at the macro pins never saw more than 8 engine operations in 64 cycles,
no functional access waited more than one extra cycle, no false alarm was
raised, and every memory's contents equalled its owner's shadow image
afterwards. ``te_qtimeout`` shows an owner that never acknowledges being
timed out and reported while the other memories finish.

7. Synthesis
============

These figures were measured on release 1.0, except those named as from an
earlier run.

``make synth`` synthesizes the full-size design to IHP SG13G2 and times it at
the slow corner with 64 MHz on clk and 16 MHz on tck, using the constraints of
``syn/sm_top.sdc``. ``make synth-reduced`` does the same for the four-slot
build of section 8. The table gives the figures of release 1.0.

================================== ================ ======================
Figure                             ``make synth``   ``make synth-reduced``
================================== ================ ======================
Slots                              16               4
Cells                              247,330          78,703
Registers                          36,077           13,015
Cell area                          3,685,167 um2    1,230,773 um2
Worst setup slack, clk (64 MHz)    +1.126 ns        +1.553 ns
Worst setup slack, tck (16 MHz)    +14.789 ns       +14.791 ns
================================== ================ ======================

The worst clk path of both builds runs from the read data of one port of
the 100-word two-port slot, through its collar, to the write data of its
other port. The first run missed the clock by 1.95 ns through the fail
queues and the oldest-head choice of the failure capture, which now compares
every pair of queue heads at once. A second miss of 1.24 ns ran from the
repair registers through the column steering of the collars into the
in-field compare, which now uses the collars' two-stage compare, registered
before the lowest failing byte is chosen. Synthesis does not time hold. The
layouts of section 8 time it on every unit and on the block whole.

8. Layout
=========

The paragraphs below the table name the RTL on which each row was last
laid out, and sections 13.4, 15.1, 16.3, 17.1, 18.3, 19.3 and 20.2 give those
runs with their worst paths.

``make pnr`` lays out every unit of ``sm_top`` on its own and the block
whole at a reduced size of four slots. Each row of ``syn/pnr/units.mk`` is
synthesized, placed and routed as its own top from one flow config
(``syn/pnr/config.mk``). The units take the SDC ``syn/pnr/units.sdc``, and
the whole block takes the block's own constraints, ``syn/sm_top.sdc``,
unchanged. ``PNR_UNITS`` selects a subset of rows, for example
``make pnr PNR_UNITS=top4`` for the whole block alone.

The collar is laid out as a unit at six slot geometries, among them every
ECC slot of the delivered table: slot 0 (16,384 words of 72 bits,
single-port, read latency 2, ECC, the largest), slot 2 (4,096 words of 64
bits, two-port, read latency 1, ECC), slot 3 (2,048 words of 72 bits,
two-port, read latency 2), slot 6 (3,000 words of 40 bits, two-port, read
latency 2, ECC with 33 data bits), slot 7 (256 words of 72 bits, single-port,
read latency 1, ECC) and slot 13 (5,000 words of 56 bits, single-port, a word
count that is not a power of two). The analyzer is laid out at slots 0 and 3.
The ROM collar (row ``rom0``) is laid out at ROM 0 of the delivered table,
16,384 words of 72 bits at read latency 2, which has the widest read
pipeline of the three ROMs.

The whole block (row ``top4``) is built from the same sources with the
four-slot table of ``rtl/include/sm_config_reduced.vh``. Its slots are
1,000 words of 72 bits (single-port, read latency 1, ECC), 1,024 words of 9
bits (two-port, read latency 2), 512 words of 8 bits (single-port, read
latency 2) and 100 words of 24 bits (two-port, read latency 1). It contains every
unit, the logic of ``sm_top`` itself (the direct-access multiplexers and the
tck reset synchronizer) and ``sm_reg_decode``, so every path between units
is timed there with routed wires, for setup and hold at both corners. The
flow keeps 0.5 ns of setup slack while it repairs the whole block, because
a whole block has a deep clock tree (about 1.5 ns at full size), and hold
repair at the macro read pins otherwise adds delay cells that detailed
routing then pushes past the clock.

The clocks are those of the block, 64 MHz on clk and 16 MHz on tck. A unit
port that is a pin of the block keeps its delays from ``syn/sm_top.sdc``.
Every other unit port gets a maximum input or output delay of 30 % of its
clock's period, the share of the block's own control ports, and a minimum of
0.3 ns. Resets that a unit gets from the block's synchronizers are timed as
data, and only the pins ``por_n``, ``rst_n`` and ``trst_n`` are false paths,
in the two units that take them straight from the pins and in the whole
block. The TAP crossing has its buses bounded by one period of the capturing
clock (README, section 5).

``make pnr`` runs each row through synthesis, the OpenROAD flow to a routed
layout and GDS, a timing check with extracted parasitics at the slow
(1.08 V, 125 C) and fast (1.32 V, -40 C) corners, and an equivalence check of
the routed netlist against the RTL. A row passes only with every net routed,
no DRC violation left by the router, no negative setup or hold slack on any
clock at either corner, a timed path on every port that drives or is driven
by logic, and a proved equivalence. The table gives the figures of the last
run of each row, with slacks in nanoseconds and the run time of all four
steps.

========== ===== ======= ========= ========== ========= ========== ========= === ======
Row        Clock Cells   Area um2  Setup slow Hold slow Setup fast Hold fast DRC Time s
========== ===== ======= ========= ========== ========= ========== ========= === ======
collar0    clk   16,191  219,337   +1.461     +0.446    +3.388     +0.150    0   109
collar3    clk   18,170  243,418   +1.736     +0.510    +2.879     +0.128    0   63
collar2    clk   19,531  253,787   +1.541     +0.534    +3.243     +0.155    0   462
collar6    clk   14,314  189,657   +1.886     +0.475    +3.461     +0.133    0   63
collar7    clk   15,603  212,049   +1.778     +0.418    +3.413     +0.159    0   82
collar13   clk   11,261  156,848   +2.119     +0.431    +2.996     +0.155    0   55
rom0       clk   2,344   35,178    +3.189     +0.420    +3.353     +0.184    0   76
bira0      clk   5,781   80,989    +4.951     +0.501    +8.274     +0.153    0   138
bira3      clk   5,021   69,911    +4.819     +0.431    +8.230     +0.134    0   367
seq        clk   16,460  271,240   +3.821     +0.416    +7.818     +0.143    0   61
sched      clk   6,421   84,551    +4.461     +0.424    +5.652     +0.140    0   93
regfile    clk   8,032   112,709   +3.971     +0.376    +5.139     +0.170    0   30
repair     clk   20,072  240,281   +5.626     +0.499    +8.588     +0.169    0   47
fail_cap   clk   22,860  364,486   +1.961     +0.513    +4.307     +0.168    0   42
tengine    clk   7,283   89,617    +3.082     +0.408    +4.783     +0.171    0   105
access     clk   4,335   43,809    +3.787     +0.449    +5.062     +0.195    0   27
apb        clk   271     3,819     +5.357     +0.350    +5.730     +0.204    0   293
tap        tck   813     12,906    +10.441    +0.378    +11.340    +0.203    0   27
tap_cdc    clk   855     13,873    +9.148     +0.405    +10.043    +0.182    0   29
           tck                     +40.158    +0.731    +41.947    +0.179
reset_ctrl clk   34      613       +9.957     +0.653    +10.379    +0.221    0   251
top4       clk   109,850 1,599,410 +2.162     +0.495    +3.015     +0.096    0   149
           tck                     +14.175    +0.424    +14.708    +0.210
========== ===== ======= ========= ========== ========= ========== ========= === ======

Every net of every row was routed with no wiring fault and no DRC violation
left by the router, and every routed netlist was proved equal to its RTL.
The smallest slack of each row is its hold slack at the fast corner. The
flow repairs hold to a margin of 0.2 ns before routing, and the routed
parasitics take part of that margin back.

The rows ``tengine``, ``sched``, ``seq`` and ``top4`` were last laid out on
the RTL of section 20 (section 20.2), and the six collar rows on the RTL of
the registered ECC read return (section 19.3). The table gives those runs. The
rows ``access`` and ``regfile`` were last laid out on the RTL of section 17
(section 17.1). The rows ``repair``, ``fail_cap``, ``tap`` and ``tap_cdc``
were last laid out on the RTL of the repairs of section 18. Before that, the
collar rows, the access manager and the whole block were laid out on the final
RTL by four ``make pnr`` runs, at most two side by side, on a machine shared
with other jobs at a load of 6 to 44: ``top4`` alone with ``PNR_CORES=3``,
``collar7 collar0`` and ``collar6 collar2 collar3`` with ``PNR_CORES=2``, and
``collar13 access`` with ``PNR_CORES=3``. The access manager's slot-kind
vectors were then moved into local constants, and ``access`` was laid out once
more with ``PNR_CORES=2`` at a load of 40 to 84, with the same synthesis,
cells, area and slacks. It was laid out again with the ROM slots, as given
below. The row ``top4`` was laid out once more after that step as well, with
``PNR_CORES=3`` at a load of 28 to 84, and gave the same figures. It was laid
out again with the ROM slots (section 15.3), after the decoder change of
section 16 (section 16.3) and after the repairs of section 18. The rows
``bira0``, ``bira3``, ``repair``, ``fail_cap``, ``apb``, ``tap``, ``tap_cdc``
and ``reset_ctrl`` were laid out earlier on the RTL with ECC slots by two
``make pnr`` runs side by side with ``PNR_CORES=2``. None of their RTL files
changed after that run, so their figures hold for the final RTL, and they gave
the cells, area and slacks of release 1.0 again. The rows ``regfile`` and
``access`` were laid out again on the RTL with ROM slots (commit 7de8759) by
``make pnr PNR_UNITS="regfile access" PNR_CORES=1`` beside a CI run. The rows
``seq`` and ``sched`` were laid out again after the sequencer gained its ROM
sessions and the scheduler took the candidate list of RAM and ROM slots, each
by ``make pnr`` with ``PNR_UNITS`` naming its row and ``PNR_CORES=2`` on a
machine shared with other jobs. The run times depend on the load of the
machine, which fell during the last runs.

The worst setup path of ``tengine`` at both corners runs from its input
``budget`` to the TE START pulse ``te_start``, an output of the unit.

The whole block's worst clk setup path runs at the slow corner from the
read data of a macro (``mem_rdata``) through its collar to the write data
of the same macro (``mem_wdata``), and at the fast corner from the port B
read data of a two-port macro (``mem_b_rdata``) to its functional read data
(``func_b_rdata``). Its worst hold path at the fast corner lies inside the
word pipeline of the in-field engine. Its cell count is that after layout,
with the clock tree, buffers, hold delay cells and tap cells, which is why
it exceeds the 81,921 cells of ``make synth-reduced``.

Some ports have nothing to time, and the check counts them apart instead of
failing on them. The collar of a single-port slot leaves its port-B inputs
unread and ties its port-B outputs. The in-field engine, the repair unit and
the access manager read only some bits of their wide buses, and the APB slave
does not read ``penable``. The whole block leaves 992 inputs unread and ties
1,397 outputs, which are the data bits above the width of each slot and of
its ROM (above the data bits on the ECC slot) and port B of its single-port
slots, its flags included. The three reset pins are false paths in the reset
controller, the TAP and the whole block, as described above.

The equivalence check of the whole block takes unknown values of the RTL as
don't-cares. The four-slot build keeps the four-bit slot fields of the
register map, so a register read of an absent slot (slots 4 to 15) is
undefined in its RTL, and only its netlist gives it a value.

A full-size layout of the block (row ``top16``, which runs only when named,
as in ``make pnr PNR_UNITS=top16``) was tried twice on an earlier RTL. The
first run missed setup at the slow corner by 0.150 ns, on a path from the
read data of slot 8 into its collar's spare-column register that hold repair
had lengthened by about 5 ns of delay cells. With the setup margin described
above, the second run met timing at both corners, but its equivalence check
ended after 2,076 s without an answer (exit 2). The same settings were run
once more on the RTL of release 1.0, as it stood before the commit that
only formatted it, with the figures of the table below. Its
equivalence check again ended without an answer, so the full-size row fails
and the block is laid out whole at four slots instead (README, section 5).

================================== ============================
Figure                             ``make pnr PNR_UNITS=top16``
================================== ============================
Cells after layout                 331,996
Cell area                          4,704,400 um2
Die                                3.8 mm by 3.8 mm
Setup slack, clk, slow corner      +0.281 ns
Hold slack, clk, slow corner       +0.407 ns
Setup slack, clk, fast corner      +2.517 ns
Hold slack, clk, fast corner       +0.042 ns
Worst setup slack, tck             +13.968 ns
Worst hold slack, tck              +0.197 ns
DRC violations                     0
Wiring faults                      0
Equivalence                        no answer after 2,126 s
Run time on two cores              3,096 s
================================== ============================

The four-slot layout leaves out 12 of the 16 collars and analyzers with their
geometries, among them the 16,384-word slot 0, which is laid out only as a
unit. It also leaves out the full width of the selections that grow with the
slot count (the failure capture's choice among the queue heads, the per-slot
register reads, the fuse load and the access manager's direct ports), which
are laid out at full size only inside their units, and the wire lengths of a
block three times its area. A path between units of the full-size block is
timed with estimated wires by ``make synth`` and with routed wires only by the
full-size layout, whose routed netlist is not proved equal to the RTL.

9. Gate-level run
=================

These figures were measured on release 1.0, except those named as from an
earlier run.

``make gl-sim`` runs top-level tests in the simulator on the full-size
netlist of ``make synth`` and on the four-slot netlist of
``make synth-reduced``, with the kit's cell models, no delays and four-state
values, so that every register without a reset starts as X. A bound check
(``dv/gl/sm_gl_check.sv``) requires every control output (APB ready and
error, functional ready and read valid, macro enables and write enables,
quiesce, power token and fuse requests, interrupt, run and alarm outputs) to
be known at every clk edge once ``por_n`` and ``rst_n`` are released, and
``tdo_en`` at every tck edge once ``trst_n`` is released. The table lists
the tests and their results.

============================= ========== ==== ========== ========= ========
Test                          Netlist    Seed clk cycles Run time  Result
============================= ========== ==== ========== ========= ========
``regs_reset_values``         full size  1    1,114      10 s      passed
``mission_traffic``           full size  1    3,743      14 s      passed
``march_corner_1000``         full size  1    42,429     74 s      passed
``march_rom_par``             four slots 1    13,627     6 s       passed
============================= ========== ==== ========== ========= ========

``regs_reset_values`` reads every register after the power-on fuse load.
``mission_traffic`` runs random functional reads and writes on both ports of
every memory and compares each memory with its owner's shadow image.
``march_corner_1000`` runs a windowed March C- on four memories and a
microcode program over four folded memories, with stuck-at, transition and
random faults, and compares every fail record with the reference model.
``march_rom_par`` runs the MATS+ and March C- programs of the ROM six times
in parallel mode over an address window, four times with random faults, and
compares every fail record with the reference model. No control output was
unknown after reset in any run. To show that the check can fail, a copy of
an earlier full-size netlist in which every flip-flop had lost its
asynchronous reset was run once with ``regs_reset_values``, and it failed
with unknown outputs from the first cycle after reset.

The testbench ``dv/system/reduced`` runs eleven top-level tests on the
four-slot RTL in ``make test``, and ``dv/system/norom`` and
``dv/system/plain`` run three each on the tables without a ROM row and
without two-port and ECC slots. Most other top-level tests name slots of the
delivered table and do not apply to them. The 17 runs of the three benches
passed in ``make test TEST_BENCHES="reduced norom plain"``.

10. Mutation
============

These figures were measured on release 1.0.

``make mutants`` runs the 57 deliberate one-line faults of
``dv/mutants/mutants.tsv`` (these are test bugs planted in copies of the RTL,
never in the design), half in control logic, each against its named test.
Rows M001 to M052 come from earlier draws, and rows M053 to M058 were drawn
from ``rtl/sm_te_word.v``, the in-field word issue that is new in
release 1.0. On the release RTL 53 are killed and 3 are proved equivalent by
``make mutants-equiv``. M056 survives and is waived in
``dv/mutants/waivers.list``, because its fault (the value v kept without its
width mask) changes only write-data bits above the slot width, where no byte
is enabled and no compare reads, so no port can show it. Row M018 of the
first draw left the table, because its line is gone from the collar.
``make mutants-ci`` runs the 53 killed rows in CI. The release run took
751 s for rows M001 to M052 and a second run the six new rows.

11. Formal proofs
=================

These figures were measured on release 1.0, except those named as from an
earlier run.

``make formal`` proves with SymbiYosys, on small harnesses, that no test
write reaches a memory in mission mode, that every word the in-field engine
takes ends with its mission value and every functional read of it returns
that value, that the tokens lent to the instance stay within BUDGET and
cover the weights of the running memories, that the session stays granted
and quiesced while a word is in flight, and that no fail record of the
in-field engine is lost or left waiting after its run. The restore harness
models the pipelined engine from the in-field specification, and two cover
jobs show that it reaches the pipelined steps (a CPL as soon as v is
registered, the next ARM two cycles after a RESTORE and on the other port).
The twelfth job proves the restore bound of the in-field engine
(``max(W,5) + 2*max(W,2)`` cycles from ARM to RESTORE). All twelve jobs
passed on the release RTL, each in 7 to 166 s and 235 s in all, two at a
time at a load of about 30 on 8 cores (``make formal``). ``make formal-slow``
proves the restore bound alone, in 22 s. ``make formal-faults`` plants ten
deliberate test bugs in copies of the RTL, at least one for each group of properties, and every one
was found.
``dv/formal/README.rst`` lists the harnesses, assumptions and results. The
first proof of the restore property found a word lost across a core reset in
the collar, which is mended.

12. Coverage
============

These figures were measured on release 1.0.

``make coverage`` builds every testbench in Verilator with line, branch and
user coverage, runs every listed test, and reads the merged database. In the
run of ``bash .ci/run`` on a clean clone of the release it covered all 2,354
of the RTL's lines and 997 of its 998 branches (99.9 %), with six points
excluded as unreachable, each with its reason, and all 126 cover points of
the test plan were hit, the five corner cases of the requirements among them.
Every file met the goal of 90 % of its branches. ``dv/README.rst`` (section
10) gives the per-file figures, the exclusions and the one hole. That run of
``bash .ci/run`` passed in 1,627 s on 8 cores, of which the coverage build
and its 256 runs took 1,546 s beside the regression and the mutants. An
earlier run of the release, beside the release layouts, took 2,462 s.

13. ECC slots
=============

The figures below were measured on the RTL with ECC slots, in which slots 0,
2, 6 and 7 of the delivered table and slot 0 of the four-slot table carry the
SECDED code of interface section 17.

13.1 Regression and proofs
--------------------------

The runs of the test command on this RTL are listed in the following table.

=================================== ==========================================
Figure                              Make target
=================================== ==========================================
307 passed, 0 failed                ``make test``
line 100.0 %, branch 99.9 % of 41   ``make coverage`` (307 passing Verilator
RTL files, 248 of 248 cover         runs)
points
64 of 64 rows of the CI list        ``make mutants-ci``
killed
25 of 25 formal jobs as expected,   ``make formal``
among them the mission-write
property on collars of slots 0, 2,
6 and 7, the restore property on
the in-field engine's RTL and the
SECDED codec of each ECC width,
all proved unbounded
``bash .ci/run`` on a clean clone   passed in 5,366 s on 8 cores, beside a
                                    run of ``make formal-slow``
15 of 15 planted faults found       ``make formal-faults``
3 of 3 jobs proved, the codec with  ``make formal-slow``
a column repair at 72 and 64 bits
among them
68 rows: 64 killed, 3 proved        ``make mutants``, ``make mutants-equiv``
equivalent, 1 waived                (section 13.6)
4 of 4 deliberate codec bugs        ``make mutants-planted``
killed (section 13.6)
=================================== ==========================================

The final RTL is the RTL with ECC slots after the last changes of the ECC
work: the read flags of the decoder formed from the codeword parity and a
lookup of the odd syndromes, the expected background of ECC slots expanded
once in the collar's test path, the raw codeword placement written once, and
the slot sets of the access manager and ECC registers taken from one
constant function, which the access manager then holds in local constants.
Every figure of the table above and of section 13.2 was measured on it. The
regression and coverage figures come from one run of ``bash .ci/run`` on a
clean clone, in which ``make test`` and ``make coverage`` ran every test of
the lists, the new ECC tests ``ecc_tap_clear``, ``ecc_enc_fail_reg`` and
``dual_ecc_faults`` among them. In the Verilator run of that CI run the
longest tests were ``ecc_enc_time`` seed 2 (1,497 s) and
``march_fault_detect`` (1,316 s), and the coverage build and runs took
5,082 s. The one branch not taken is that of ``rtl/sm_seq.v`` named in
``dv/README.rst`` section 10.

13.2 Test time, fault detection, repair and two instances
---------------------------------------------------------

The figures of the following table were measured on the final RTL. The
``test`` rows come from the named tests alone, each run from its list in the
simulator as ``make test`` runs it, at a load of 3 to 56 on 8 cores.

======================================== ====================================== ==================
Figure                                   Measured                               Make target
======================================== ====================================== ==================
Test time per session                    met at all 16 geometries and 4         ``test``
(``march_test_time``)                    more sessions, 13 cycles beyond the
                                         operations, each SESS_CYC and bound
                                         as in the table of section 2
Encoder-path sessions (``ecc_enc_time``) each 13 cycles beyond its operations,  ``test``
                                         within the bound of interface 6.7
Fault detection, March C- with retention 912 of 912 (100.00 %), with five       ``fault-detect``
                                         check-bit classes
Analyzer against exhaustive search       100,000 maps, 0 unsound, 100.00 %      ``bira-maps``
                                         agreement, no miss, 41 s
Wafer sort with soft repair              12 of 16 memories repairable (seed     ``test``
(``repair_wafer_sort``)                  1) and 9 of 12 (seed 2), both
                                         re-tests pass
Two instances, aging bound               every wait within it, closest 620      ``test``
(``dual_rand_pool``)                     cycles against 631 (seed 3)
======================================== ====================================== ==================

Three figures differ from the earlier runs. ``make fault-detect`` counted
720 of 720 before, with 20 faults in each of four check-bit classes. The test
now places faults of each of those classes on every check bit of every ECC
slot, twice over, and adds check-bit data retention, so it counted the faults
of the following table. Seed 2 of ``repair_wafer_sort`` found 9 of its 12 memories
repairable, where the earlier run found 8. The cause of that change was not
traced, and the run's verdicts agree with the reference model. The figures
of ``dual_rand_pool`` were last measured on release 1.0, closest 957 cycles
against 968 (seed 2). The two-instance bench has changed with the ECC slots
since, and each seed now draws another pool and aging bound.

The fault classes of ``make fault-detect`` were counted as follows.

==================================================== ===============
Fault class                                          Detected
==================================================== ===============
stuck-at, transition, address decoder, inversion     80 of 80 each
and idempotent coupling (between words and in the
word), data retention
check-bit stuck-at, transition, inversion coupling   60 of 60 each
in the word, idempotent coupling
check-bit data retention                             32 of 32
==================================================== ===============

The design and the reference model agreed on all 912 faults. The run took
255 s, and ``make bira-maps`` took 41 s against 51 s before, both wall-clock
times on a loaded machine. The campaign now runs as four parts of 228 faults
each (section 14), and ``make fault-detect`` on that split gave the same
912 of 912 with every class count of the table above, in 182 s of
wall-clock time with one job on a shared machine.

The runs of ``ecc_enc_time`` gave the sessions of the following table, in
which the bound is ``10*N*B + 8*E + 32``. Slot 7 runs over its whole array,
slots 2 and 6 over their top 512 words (3,584 to 4,095 and 2,488 to 2,999),
slot 0 in a window of 256 words (1,000 to 1,255) and the joint session over
words 64 to 127. A full encoder-path run of slot 0 would take about 12
million cycles. The rows of seeds 2 and 3 were measured again after the
windows of slots 2 and 6 were set (section 14). Over their whole arrays the
same sessions took 2,662,413 cycles against 2,665,552 and 1,230,013 against
1,232,000, also 13 cycles beyond their operations.

==== ================== =========================== ===== === === ========== ==========
Seed ``ENC_TIME_SLOTS`` Session                     N     B   E   SESS_CYC   Bound
==== ================== =========================== ===== === === ========== ==========
1    0081               slot 0, window              256   73  438 186,893    190,416
1    0081               slot 7                      256   73  438 186,893    190,416
1    0081               slots 0, 2, 3, 6 and 7      64    73  438 46,733     50,256
2    0004               slot 2, top 512 words       512   65  390 332,813    335,952
3    0040               slot 6, top 512 words       512   41  246 209,933    211,920
==== ================== =========================== ===== === === ========== ==========

The four-slot bench has no test-time test and no wafer-sort test. Its
``ecc_enc_four_slot`` passed with seeds 1 and 2 in the same regression run.

The three seeds of ``dual_rand_pool`` gave the following figures, where the
runs and grants are counted over both instances and the longest wait is that
of either instance. They come from a second run, made after the bench bound
the sticky-bit monitor into both instances and its report of the longest
wait was mended to count each instance's own waits, which changed every
seed's draws. The first run gave a closest wait of 844 cycles against 855.

==== ====== ======= ========== ============= ============== ======
Seed Pool   ``T``   March runs In-field runs Longest wait   Grants
==== ====== ======= ========== ============= ============== ======
1    19     422     3          7             376            491
2    4      1,566   3          8             1,452          83
3    14     631     6          5             620            598
==== ====== ======= ========== ============= ============== ======

``dual_hold_limit`` and ``dual_hold_none`` gave the figures of section 4 once
more. With HOLD_LIMIT at 978 the waiting instance was granted after 969
cycles, against an aging bound of 1,000, and with HOLD_LIMIT at 0 it waited
20,477 cycles.

13.3 Synthesis
--------------

The decoder adds the syndrome tree and the correction to the combinational
read path from ``mem_rdata`` to ``func_rdata``. The macro data leave the block
about 3.5 ns for that path (``syn/sm_top.sdc``). The first build missed it by
0.738 ns on the flags and 0.149 ns on the data. The decoder was then reworked
three times. The syndrome of the macro data is taken from the physical word
with masks that follow the column repair, and the record and spare-word
sources get their own syndrome, which is selected after the XOR trees. The
flags are formed from the codeword parity and a lookup of the odd syndromes
without their top bit, one lookup for each source ahead of the registered
select. With the last rework both builds meet the clock, as the following
table shows for the final RTL.

=========================== ================ ================ =================
Figure                      ``make synth``   ``make           Release 1.0
                                             synth-reduced``  (``make synth``)
=========================== ================ ================ =================
Cells                       251,843          81,814           247,330
Registers                   34,469           13,094           36,077
Area um2                    3,683,307        1,265,581        3,685,167
clk worst setup slack       +0.066 ns        +0.209 ns        +1.126 ns
Worst endpoint              ``func_corr`` of ``func_uncorr``
                            slot 0           of slot 0
Worst ``func_rdata`` slack  +0.108 ns        +0.231 ns
tck worst setup slack       +14.789 ns       +14.791 ns       +14.789 ns
=========================== ================ ================ =================

Both runs are estimates of synthesis, with wires by fan-out and ideal clocks.
They were made by ``make gl-sim JOBS=2``, which runs both targets first,
before the access manager's slot-kind vectors moved into local constants. A
second ``make gl-sim JOBS=2`` after that step printed the same figures and
worst paths for both builds. The
ten worst clk endpoints of the full-size build are all read paths of ECC slots
from the macro data: the flags of slot 0 (+0.066 ns), slot 7 (+0.079 ns) and
slot 2 (+0.103 ns, uncorrectable), the read data of slot 0 from +0.108 ns,
and the port B flag of slot 2 (+0.112 ns). At four slots every one of the ten
worst endpoints is a read path of the ECC slot 0. Before the last rework the
flags of slot 0 missed the clock by 0.370 ns at full size and 0.269 ns at four
slots.

13.4 Layout
-----------

The collars of all four ECC slots of the delivered table and the four-slot
block, whose slot 0 is an ECC slot, were laid out on the final RTL by
``make pnr`` and passed every check of section 8, the equivalence of the
routed netlist included. The row ``collar7`` is new. The following table
gives their figures with the endpoint of the worst setup path at the slow
corner, each path starting at the macro read data of port A (``mem_rdata``)
or port B (``mem_b_rdata``).

========== ======= ========= ========== ========= ========== ========= === ==================
Row        Cells   Area um2  Setup slow Hold slow Setup fast Hold fast DRC Worst setup path
========== ======= ========= ========== ========= ========== ========= === ==================
collar0    16,132  217,318   +0.434     +0.443    +2.208     +0.156    0   ``func_rdata``
collar2    19,605  250,267   +0.290     +0.495    +2.133     +0.154    0   ``func_uncorr``
collar6    14,272  186,687   +0.626     +0.447    +2.280     +0.146    0   ``func_b_corr``
collar7    15,731  209,632   +0.490     +0.439    +2.213     +0.147    0   ``func_corr``
top4       106,946 1,550,210 +0.651     +0.420    +2.279     +0.118    0   ``func_corr`` of
                                                                           slot 0
========== ======= ========= ========== ========= ========== ========= === ==================

The read paths through the decoder are the worst setup paths of every ECC
collar and of the block, and they meet the clock with the routed wires at
both corners. The smallest setup slack is that of ``collar2`` (+0.290 ns at
the slow corner). The first layouts on the RTL with ECC slots, before the
last rework of the read flags, gave +0.179 ns for ``collar0``, +0.414 ns for
``collar2`` and +0.627 ns for ``collar6``, and the four-slot block then
stopped at its synthesis step.

13.5 Gate-level run
-------------------

``make gl-sim JOBS=2`` passed on the final RTL, with both synthesis targets
of section 13.3 run first. Its tests ran from X on the full-size netlist of
``make synth`` and the four-slot netlist of ``make synth-reduced``, with the
bound check of section 9, and no control output was unknown after reset in
any of them, as the following table shows. The run took about 37 minutes,
about 18 of them in the two syntheses, at a load of 28 to 84 on 8 cores. A
first run before the access manager's slot-kind vectors moved into local
constants had passed the same tests in 19 minutes.

========================= ========== ==== ========== ======== ======
Test                      Netlist    Seed clk cycles Run time Result
========================= ========== ==== ========== ======== ======
``regs_reset_values``     full size  1    1,180      21 s     passed
``mission_traffic``       full size  1    3,758      48 s     passed
``march_corner_1000``     full size  1    42,435     282 s    passed
``ecc_backdoor_decode``   full size  1    87,013     513 s    passed
``march_rom_par``         four slots 1    15,349     4 s      passed
========================= ========== ==== ========== ======== ======

13.6 Mutation and planted bugs
------------------------------

The last changes of the ECC work moved or removed lines that rows of
``dv/mutants/mutants.tsv`` name. M062 left the table with its line (the ECC
slot set of the access manager, now a constant function), and M009, M011,
M016 and M064 took their new line numbers, their text unchanged. Five rows,
M069 to M073, were drawn by ``dv/mutants/draw.py`` with seed 5 from the lines
changed in ``rtl/sm_ecc_dec.v``, ``rtl/sm_collar_test.v``,
``rtl/sm_collar_ecc.v``, ``rtl/sm_access.v`` and ``rtl/sm_ecc_regs.v``. The
changed lines hold only five candidates, all of the control class, so every
one was drawn and no data row. The moved and new rows were run as the
following table shows, and the five new rows joined ``dv/mutants/ci.list``.

====== ======================== ================== ================ ======
Row    Line                     Operator           Test             Result
====== ======================== ================== ================ ======
M009   ``sm_collar_test.v:403`` invert_condition   ``collar_seed1`` killed
M011   ``sm_access.v:318``      invert_condition   ``regs_seed1``   killed
M016   ``sm_access.v:389``      drop_invert        ``regs_seed1``   killed
M064   ``sm_access.v:256``      drop_invert        ``regs_seed1``   killed
M069   ``sm_ecc_dec.v:152``     swap_logic         ``collar_seed1`` killed
M070   ``sm_collar_test.v:515`` swap_logic         ``collar_seed1`` killed
M071   ``sm_ecc_dec.v:149``     swap_logic         ``collar_seed1`` killed
M072   ``sm_ecc_dec.v:119``     swap_equality      ``collar_seed1`` killed
M073   ``sm_ecc_dec.v:148``     swap_logic         ``collar_seed1`` killed
====== ======================== ================== ================ ======

The run (``make mutants MUTANTS="M009 M011 M016 M064 M069 M070 M071 M072
M073" JOBS=2``) took about 7 minutes at a load of 17 to 44 on 8 cores. The
slot-kind constants of the access manager then moved by five lines, and
M011, M016 and M064 took their lines once more and were killed again on the
final RTL (``make mutants MUTANTS="M011 M016 M064" JOBS=2``). Each kill is a
failed check of its test: the four decoder rows gave wrong read
flags on slots 2, 6 and 7, and M070 raised the encoder-path fail on passing
encoder-path compares of slot 7. The table now holds 68 rows, of
which 64 are killed, 3 proved equivalent and 1 waived. The other rows were
not run again on the final RTL. Their lines are unchanged, M067 and M068 of
the decoder included, and the equivalence proofs of ``make mutants-equiv``
name files that these changes did not touch.

``make mutants-planted JOBS=2`` found all four deliberate codec bugs of
``dv/mutants/planted.tsv`` on the final RTL. ``collar_seed1`` failed on T1 at
the first functional port A writes of slots 0, 6 and 7, whose pins differed
from the expected codeword, and ``ecc_backdoor_decode`` failed on T2 with
port B decoded reads of slot 2 with data bit 7 inverted and the flags
unchanged. T3 and T4 hold the same check bit of the port-A encoder at 1 and
at 0 and are run against the encoder-path test ``ecc_enc_good``, which fails
on both in the first encoder-path run at the checker's assertion
``a_enc_write_a``. Each run stopped at its limit of 100 errors before the
test's own compare of the fail records, so whether that compare alone finds
T3 and T4 was not seen.

13.7 Formal proofs
------------------

``make formal`` passed all 22 jobs on the final RTL in about 12 minutes, two
jobs at a time at a load of 17 to 44 on 8 cores. The jobs took 10 s to 193 s
each and 1,434 s in all. The slowest were ``p3`` (193 s), the cover jobs with
the engine RTL (173 s and 151 s, every cover reached) and ``p2b`` (130 s).
The mission-write jobs of the ECC collars took 118 s (slot 2), 77 s (slot 0),
64 s (slot 6) and 62 s (slot 7).

Three jobs were added afterwards, ``p5_w72``, ``p5_w64`` and ``p5_w40``, which
prove the SECDED encoder and decoder of each ECC width against the column
table of interface section 17.1 for every data word and every codeword
(``dv/formal/README.rst``, section 3). A later ``make formal`` passed all 25
jobs in 249 s at a load of about 20 to 40, the new ones unbounded by
``abc pdr`` in 12 s, 21 s and 40 s. Its ``make formal-faults`` found all 15
planted faults, the two new ones (F14, a flipped column bit of the 40-bit
encoder, and F15, a 72-bit decoder correcting on a wrong syndrome) on their
named properties within 10 s each.

The earlier ``make formal-faults`` found all 13 planted faults of
``dv/formal/faults.tsv`` on the final RTL, each on its named property, in about 10 minutes and 1,108 s
of search time in all. F12 and F13 name lines of ``rtl/sm_collar_ecc.v`` by
number, and both still hold their text. F12 was found in 82 s and F13 in
150 s.

14. CI run time
===============

The test command of CI runs its two make calls with one job a core in all.
The regressions, the mutant runs and the proofs take their job slots from
make's jobserver, every simulator build and run uses one thread, a Verilator
build takes the slots that are free at its start, and every regression starts
its builds and runs longest first by the expected seconds of
``dv/run_costs.tsv``. The longest runs were split or cut where the
specification allows it. ``march_fault_detect`` runs in four parts and
``march_test_time`` in two, ``bira_maps`` in four runs of 5,000 maps, and
``ecc_enc_time`` sweeps the top 512 words of slots 2 and 6 (section 13.2).
``make coverage`` leaves out the ten further seeds of
``dv/coverage/left_out.list``, whose runs add no line, branch or cover point
(``dv/README.rst`` section 10.6).

The runs of ``bash .ci/run`` on a clean clone with an empty HOME on
2026-12-21 are listed in the following table. The 6-core and 2-core runs ran
at the same time on separate cores of one 8-core machine (``taskset``), so
they shared its memory bandwidth.

=================== =========== ==============================================
Run                 Wall time   Result
=================== =========== ==============================================
8 cores, before the 5,366 s     passed, beside a run of ``make formal-slow``
changes                         (section 13.1)
8 cores             2,259 s     passed, alone on the machine, with the same
                                figures as the 6-core run
6 cores             3,061 s     passed: ``make lint elab formal
                                mutants-equiv`` 92 s, ``make test mutants-ci
                                coverage`` 2,969 s
2 cores             stopped     the first call, the 64 CI mutants and 89 of
                    after       about 650 regression runs done
                    3,317 s
=================== =========== ==============================================

The targets are about 1,800 s on 8 cores and under 6,000 s on 2 cores.

The 6-core run gave 332 passed and 0 failed in ``make test``, 322 passing
Verilator runs in ``make coverage`` with line 100.0 % and branch 99.9 % over
43 RTL files and 252 of 252 cover points, 64 of 64 CI mutants killed and 28
of 28 proofs as expected. Its jobs used the CPU time of the following table,
read from the results of the regressions (``build/test``,
``build/coverage`` and ``build/mutants-ci``).

====================================== ========== ========
Jobs                                   Runs       CPU time
====================================== ========== ========
simulator runs of ``make test``        332        6,061 s
Verilator builds of ``make coverage``  16         1,902 s
Verilator runs of ``make coverage``    322        8,201 s
mutant builds and runs                 104        1,060 s
====================================== ========== ========

These jobs need about 17,200 s of CPU time, and the first make call adds
about 400 s. A 2-core machine therefore needs at least about 146 minutes for
the whole run, which misses the target of 100 minutes and exceeds CI's limit
of 120 minutes, and an 8-core machine at least about 37 minutes, against
the 38 minutes measured. README
section 5 lists both misses.

After these runs the CPU time of the jobs was cut in the four ways of the
following table. Each figure was measured on a machine of 8 cores shared
with other work, with at most two jobs of these measurements at once, and
the CPU times of the regressions were read from their results files. CPU
time under such load differs from that of the CI run above (the clean run
of ``collar_seed1`` took 47.6 s against 66.9 s there), so the saving in the
CI run is an estimate, scaled to the CPU times of ``dv/run_costs.tsv``.

=================================== =============================== ===================== ==========
Change                              Measured by                     Measured              Estimated
                                                                                          saving
=================================== =============================== ===================== ==========
23 further runs of long tests left  ``make test-verilator`` with    2,066 s of the        2,955 s
out of ``make coverage``            the options of                  5,765 s of runs, the
(``dv/README.rst`` section 10.6)    ``make coverage`` on the        same coverage
                                    benches ``top``, ``collar`` and figures without them
                                    ``bira``, ``dv/coverage/
                                    compare.py``
``-O2`` for the Verilator build of  ``dv/verilator.sh compile`` and 14.0 % less CPU time  500 s
the top-level bench                 three runs (``dv/README.rst``   in the runs, 92 s
                                    section 8.3)                    more in the build
Verilator run-time library through  ``dv/verilator.sh compile`` of  13 s to 17 s less for 200 s
a compiler cache                    four unit benches (section 8.3) each bench after the
                                                                    first
A collar mutant ends at its first   ``make mutants-ci JOBS=1``      325 s for the 64 CI   600 s
failed check                                                        mutants and their
                                                                    clean run, all 64
                                                                    killed
=================================== =============================== ===================== ==========

The first saving is the CPU time of the 23 runs in ``dv/run_costs.tsv``.
The second is 14 % of the 4,450 s of the top-level runs that stay in
``make coverage``, less the longer build. The third takes 14 of the 16
benches as built after the cache is filled. The fourth scales the 325 s by
the ratio of the two clean runs of ``collar_seed1`` and sets it against the
1,060 s of the table above.

The runs and builds that ``make coverage`` now makes were all measured in
these runs, in two calls of ``make test-verilator`` with its options and
list (``JOBS=2``). The 299 runs passed in 3,902 s of CPU time, the
top-level ones built at ``-O1``, and the 16 builds took 1,347 s, the
top-level one at ``-O2`` and 13 with the compiler cache, while the
``collar`` and ``bira`` benches were built before the cache was added. The
merged databases gave the figures of the CI run above (``dv/README.rst``
section 10.6). The same jobs had taken 10,103 s in that CI run, at a higher
load, under which the top-level runs that stay took about a third more CPU
time than here.

The build at ``-O2`` was later withdrawn, because two runs of the top-level
bench failed at that level in a whole coverage run and passed at ``-O1``
(``dv/README.rst`` section 8.1), so its saving is not in the CI run. Both
failures were traced to the C++ compiler at ``-O2`` (GCC 12.4), which gets
some of the coroutines of the testbench's waiting tasks wrong, so the level
stays withdrawn.

Together they bring the jobs to about 13,000 s of CPU time, against about
17,200 s before. No whole CI run has measured this figure. With the 400 s
of the first make call, a 2-core machine would need at least about 111
minutes, still above the target of 100 minutes, and an 8-core machine at
least about 28 minutes before the tail of the longest runs. The aim of about
11,000 s of CPU time for the jobs, with room for the top-level tests of the
ROM slots, is missed by about 2,000 s. The simulator runs of ``make test``
(about 6,060 s) were not shortened by these changes.

Three long top-level tests were then shortened without dropping a check
or changing the RTL. ``march_cpl_pair_coupling`` runs in two parts, seeds 1
and 2, which together run its 18 sessions once, where each seed ran all 18
before (``dv/README.rst`` section 7.7). ``repair_core_reset_keeps`` runs its
raw test and re-test over the address window 0 to 9,215, which holds every
faulty cell (``dv/README.rst`` section 9), and ``repair_spare_read_write``
runs its repaired March C- over the window 0 to 4,999, which holds every
spare-word address and slots 3, 5, 11 and 13 whole. All three pass, and
each failed once an expected value was corrupted in a copy of the testbench
(one detection verdict of the coupling test, REPAIRABLE of the core-reset
test, SLOT_FAIL of the spare-word test). The spare-word test also failed
with the spare word of slot 0 loaded one word below its stuck word.
The following table gives the simulator's CPU time of each run, user and
system, with the run before and the run after the change started together
on a machine of 8 cores shared with other work (load average 13 to 17), and
the simulated time of each run, which the load does not change. Seed 2 of
the coupling test runs part 2 after the change.

=============================== ======== ======== ============ ============
Run                             CPU      CPU      Simulated    Simulated
                                before   after    before       after
=============================== ======== ======== ============ ============
``march_cpl_pair_coupling`` 2   81.2 s   49.8 s   10.230 ms    5.121 ms
``repair_core_reset_keeps`` 1   54.7 s   38.5 s   5.149 ms     2.909 ms
``repair_spare_read_write`` 1   30.8 s   19.9 s   2.590 ms     0.811 ms
=============================== ======== ======== ============ ============

Under this load the CPU time of one run changed by up to a factor of two
between repeats (part 2 of the coupling test took 49.8 s here and 24.4 s
in another pair), so the simulated time is the better measure of the cut.
Part 1 of the coupling test simulates 5.121 ms as well. Scaled by the
simulated time, the runs of ``dv/run_costs.tsv`` drop by about 117 s for the
coupling test (234.6 s before), about 27 s for the core-reset test (62.7 s
before) and about 39 s for the spare-word test (57.3 s before) in the
simulator. The Verilator runs were not measured. ``make coverage`` now runs
both parts of the coupling test where it ran seed 2 alone, so its Verilator
time stays about the same, and the two repair tests would drop by about
51 s of 117.4 s and 44 s of 64.3 s on the same scaling. The aim of about
11,000 s is still missed by about 1,700 s. The other long tests were left
whole, because their rows claim a figure over a whole memory
(``te_slot0_time``, ``march_test_time``, ``march_rom_full``), a whole
campaign (``march_fault_detect``) or whole in-field runs, whose length the
specification fixes by the slot and the share (``ecc_te_traffic``,
``te_inflight``).

With these cuts and the ROM slots of section 15 in place, ``bash .ci/run``
ran on a clean clone of commit 07b3edc with an empty HOME on 2026-12-22, on
6 cores (``taskset -c 2-7``) of the 8-core machine, while the 2-core run
below used the other two. It passed in 1,863 s: ``make lint elab formal
mutants-equiv`` took 112 s and ``make test mutants-ci coverage`` 1,751 s.
``make test`` passed 378 runs with none failed, ``make coverage`` passed 343
Verilator runs with three listed runs failing (README section 5), line and
branch coverage was 100.0 % over the RTL files, with 2,777 of 2,777 lines
and 1,233 of 1,233 branches, and 261 of 261 cover points were hit. The 91
CI mutants were killed and the 31 proofs ended as expected. The jobs used
the CPU time of the following table, read from the results of the
regressions.

====================================== ========== ========
Jobs                                   Runs       CPU time
====================================== ========== ========
simulator runs of ``make test``        378        4,046 s
Verilator builds of ``make coverage``  16         1,255 s
Verilator runs of ``make coverage``    346        4,356 s
====================================== ========== ========

The mutant runs are not in the table, because their results give no CPU
time. ``make mutants-ci JOBS=2`` took 417 s of CPU time for the same 91
rows in an earlier run (section 15.2). The jobs therefore need about
10,100 s of CPU time, against about 17,200 s in the first attempt. With the
first make call, a 2-core machine would need about 88 minutes or more, and
the 6-core run above, at 31 minutes, is close to the aim of about 30 minutes
for 8 cores. The CPU time of a run depends on the load of the machine, and
no 8-core run alone on the machine was made with these changes.

The 2-core run (``taskset -c 0,1``) ran on a clean clone of commit 15b3763,
an earlier state of the same work, with an empty HOME on 2026-12-21 and
2026-12-22. It took 5,158 s (86 minutes): the first make call 239 s and the
second 4,919 s. It failed on five Verilator runs of ``make coverage``, which
led to the two changes after it. Two runs failed only with the top-level
bench built at ``-O2``, which was withdrawn, and three are the runs now
listed as failing in Verilator only (README section 5). Everything else
passed: 378 simulator runs, 340 Verilator runs, 91 mutants and 31 proofs.
The commit that CI runs differs from it by the top-level bench at ``-O1``
(about 500 s more CPU time, estimated above), by the three shortened tests
(about 280 s less) and by documents, so its 2-core time is estimated at
about 90 minutes, not measured.

The wall-clock limit of one run is now 400 s in the simulator
(``TEST_TIMEOUT``) and 900 s in Verilator (``VLT_TIMEOUT``), about three
times the longest run of each (``ecc_te_traffic`` in ``make test``, 128 s,
and ``te_slot0_time`` in ``make coverage``, 298 s).

15. ROM slots
=============

This section gives the closure runs made for the ROM slots of interface
section 18. Each names the commit of the RTL it ran on. A figure of an
earlier section that is not named here was not measured again on the RTL
with ROM slots. For this section ``make pnr`` ran the rows ``rom0`` and
``top4`` only, ``make mutants`` ran the new and moved rows and
``make mutants-ci`` the CI list, and ``make mutants-planted``,
``make pnr PNR_UNITS=top16``, ``make test``, ``make coverage`` and
``make formal`` were not run.

15.1 Layout of the ROM collar
-----------------------------

The row ``rom0`` of ``syn/pnr/units.mk`` lays out ``sm_rom_collar`` with
the geometry of ROM 0 (16,384 words of 72 bits, read latency 2). Its
functional and macro ports take the budgets of the block's ROM pins in
``syn/sm_top.sdc``, which are those of the RAM ports, and every other port
takes the unit budget of section 8. ``make pnr PNR_UNITS=rom0 PNR_CORES=2``
passed every check of section 8 on the RTL of commit f8eeb9e, in which the
collar and its signature register are unchanged since their unit tests were
written. The following table gives its figures, with slacks in nanoseconds.

============================ ==========
Figure                       ``rom0``
============================ ==========
Cells after layout           2,344
Cells after synthesis        1,687
Registers                    257
Cell area                    35,178 um2
Setup slack, slow corner     +3.189
Hold slack, slow corner      +0.420
Setup slack, fast corner     +3.353
Hold slack, fast corner      +0.184
DRC violations               0
Wiring faults                0
Untimed ports                0
Equivalence                  proved
Run time                     76 s
============================ ==========

The worst setup path at both corners runs from the macro read data
(``mem_rdata``) to the functional read data (``func_rdata``), which pass
the collar through the width mask alone and take about 0.3 ns of the
3.5 ns that the port delays and the clock uncertainty leave them. The worst
hold path at both corners ends at the signature register.

15.2 Mutation
-------------

Thirty rows, M074 to M103, were drawn by ``dv/mutants/draw.py`` with seed 6
in three draws. The first took six rows from ``rtl/sm_rom_collar.v`` and
``rtl/sm_rom_sig.v``, whose lines no row held, with ``rom_random`` of the ROM
collar's bench as their test. The second took 20 rows from the lines that
the ROM slots added or changed in the other units (``--since`` the RTL
before the ROM slots), over ``sm_rom_regs``, ``sm_rf_testmode``,
``sm_sched_sum``, ``sm_seq_rom``, ``sm_te_rom`` and the changed lines of the
scheduler, sequencer, algorithm ROM, register file, register decode, access
manager and in-field engine. It drew no row from ``sm_te_rom`` and only a
data row from ``sm_seq_rom``, so a third draw took four rows from those two
files.
``sm_rom_slots`` and ``sm_rf_geom`` hold no candidate line. Thirteen earlier
rows whose lines had moved took their new line numbers, their text
unchanged.

``make mutants`` ran the 30 new rows and the 13 moved rows on the RTL of the
merge of commit e148373, one job at a time, in 72 s (97 s of CPU time). The
13 moved rows were killed again. The new rows ended as the following table
shows.

====== ============================ ================ ===================== ==========
Row    Line                         Operator         Test                  Result
====== ============================ ================ ===================== ==========
M074   ``sm_rom_collar.v:137``      swap_logic       ``rom_random``        killed
M075   ``sm_rom_sig.v:91``          stuck_reset      ``rom_random``        equivalent
M076   ``sm_rom_collar.v:264``      stuck_reset      ``rom_random``        killed
M077   ``sm_rom_sig.v:80``          stuck_reset      ``rom_random``        killed
M078   ``sm_rom_sig.v:58``          drop_term        ``rom_random``        killed
M079   ``sm_rom_collar.v:170``      drop_term        ``rom_random``        killed
M080   ``sm_regfile.v:678``         stuck_reset      ``regs_seed1``        killed
M081   ``sm_tengine.v:388``         invert_condition ``basic``             killed
M082   ``sm_sched_form.v:124``      invert_condition ``sched_seed1``       killed
M083   ``sm_sched.v:327``           swap_logic       ``sched_seed1``       killed
M084   ``sm_sched_sum.v:142``       invert_condition ``sched_seed1``       killed
M085   ``sm_reg_decode.v:105``      swap_logic       ``regs_seed1``        killed
M086   ``sm_seq.v:602``             invert_condition ``seq_seed1``         killed
M087   ``sm_sched_slot.v:259``      stuck_reset      ``sched_seed1``       equivalent
M088   ``sm_rom_regs.v:309``        invert_condition ``regs_seed1``        killed
M089   ``sm_rf_testmode.v:85``      stuck_reset      ``regs_seed1``        killed
M090   ``sm_rom_regs.v:182``        drop_term        ``regs_seed1``        killed
M091   ``sm_access.v:348``          drop_term        ``regs_seed1``        killed
M092   ``sm_sched_form.v:150``      drop_term        ``sched_seed1``       killed
M093   ``sm_rf_testmode.v:81``      drop_term        ``regs_seed1``        killed
M094   ``sm_rom.v:66``              off_by_one       ``seq_seed1``         killed
M095   ``sm_sched_slot.v:291``      drop_term        ``sched_seed1``       killed
M096   ``sm_reg_decode.v:114``      drop_term        ``regs_seed1``        killed
M097   ``sm_sched_sum.v:118``       drop_term        ``sched_seed1``       killed
M098   ``sm_seq_rom.v:142``         drop_term        ``seq_seed1``         killed
M099   ``sm_regfile.v:333``         drop_invert      ``regs_seed1``        killed
M100   ``sm_seq_rom.v:119``         stuck_reset      ``seq_seed1``         killed
M101   ``sm_te_rom.v:151``          stuck_reset      ``basic``             waived
M102   ``sm_te_rom.v:117``          drop_term        ``rom_basic``         killed
M103   ``sm_te_rom.v:159``          drop_term        ``rom_stray``         killed
====== ============================ ================ ===================== ==========

The tests are those of each file's unit bench (``dv/unit``). M102 survived
the engine bench's first test ``basic``, which runs no ROM pass, and was
killed by ``rom_basic``, which the table now names. The 26 killed rows joined
``dv/mutants/ci.list``. The unit benches build and run them in about 2 s of
CPU time each, so they add about a minute of CPU time to CI. ``make mutants-ci
JOBS=1`` then killed all 90 rows of the list on the same RTL in 530 s
(926 s of CPU time), the 64 earlier rows included.

M075 and M087 are reset values that are loaded again before they are read.
M075 holds the signature result at all ones after a reset, which only
``sig_result`` outside ``sig_done`` shows, where the collar gives it no
meaning and ``sm_rom_regs`` does not read it. Its proof
(``dv/mutants/equiv/M075.eqy``) compares the signature unit with its result
seen through ``done``. M087 resets the scheduler's test-mode slot to 31,
which is read only once a test-mode request has loaded it. The partitions
of eqy cannot prove it from any state, because a slot value that names no
candidate hides every other test-mode register from the ports, so its proof
(``dv/mutants/equiv/M087.sby``) is a SymbiYosys miter of both copies that
starts from a reset and compares every output in every later cycle, proved
by ``abc pdr``. ``dv/mutants/equiv.py`` runs such ``.sby`` jobs
beside the ``.eqy`` ones. ``make mutants-equiv`` then proved all five listed
rows (M006, M010, M043, M075 and M087) in 244 s. The two new proofs took
25 s and 27 s when each was run alone. To show that the two proofs can
fail, each was run once with a second fault that shows at a port (the done flag or the
test-mode request reset to 1), and each then failed.

M101 holds the engine's ROM compare flag at 1 after a reset. The flag is
read only in a ROM session, which only a START reaches, and the START
clears it. It cannot be proved from any state for the same reason as M087,
and no reset miter of the whole engine was built, so it is waived in
``dv/mutants/waivers.list``, the second waiver of the table beside M056.
M103 makes a signature fail of any ROM count for the ROM under test. The
engine tests one ROM at a time and a key-on run never overlaps an in-field
run, so no top-level test can show it. It survived ``basic`` and is now
killed by the engine bench's test ``rom_stray``, which the table names. In
that test the ROM model raises ``sig_done`` and ``sig_fail`` of the ROMs
other than the one under test at random through each pass, and in every
cycle from the pass's last read to the cycle after its own compare result.
The test checks TE_STATUS, TE_FAIL_ADDR, the TE_FAIL events and the alarm of
clean and failing passes against the compares of the model. ``make mutants
MUTANTS=M103 JOBS=1`` killed M103 on the RTL of commit cad5717 in 4 s of
CPU time. Among the errors, the clean pass of ROM 2 read TE_STATUS.FAIL set
and TE_FAIL_ADDR naming ROM 2. M103 then joined ``dv/mutants/ci.list``,
which now holds 91 rows. The run of the whole list above predates it, and a
second ``make mutants-ci JOBS=2`` on the merge of commit ad843f9, whose RTL
is that of commit e148373, killed all 91 rows in 297 s (417 s of CPU
time).

15.3 Synthesis and whole-block layout
-------------------------------------

``make synth``, ``make synth-reduced`` and ``make pnr PNR_UNITS=top4
PNR_CORES=2`` ran on the RTL of commit e148373, in which every unit had its
ROM slots and no RTL file changed for the 20 minutes before the runs. The
two syntheses ran as the first steps of ``make gl-sim`` (section 15.4), and
the layout ran beside it on a machine shared with other jobs at a load of
about 5 to 7. The following table sets their figures beside those of the final
RTL with ECC slots (sections 13.3 and 13.4), with slacks in nanoseconds.

=============================== =========== =========== ============ ============
Figure                          ROM slots   ECC slots   ROM slots    ECC slots
                                full size   full size   four slots   four slots
=============================== =========== =========== ============ ============
Cells after synthesis           267,271     251,843     84,363       81,814
Registers                       38,018      34,469      13,569       13,094
Cell area after synthesis, um2  3,970,504   3,683,307   1,308,495    1,265,581
clk setup, synthesis estimate   +0.086      +0.066      +0.201       +0.209
tck setup, synthesis estimate   +14.788     +14.789     +14.791      +14.791
Cells after layout                                      110,386      106,946
Cell area after layout, um2                             1,602,510    1,550,210
clk setup, slow corner                                  +0.576       +0.651
clk hold, slow corner                                   +0.384       +0.420
clk setup, fast corner                                  +2.233       +2.279
clk hold, fast corner                                   +0.127       +0.118
tck setup, slow corner                                  +14.256      +14.236
tck hold, slow corner                                   +0.545       +0.549
tck setup, fast corner                                  +14.733      +14.725
tck hold, fast corner                                   +0.205       +0.205
DRC violations                                          0            0
Equivalence                                             proved       proved
=============================== =========== =========== ============ ============

Both syntheses and the layout passed. The ten worst clk endpoints of the
full-size estimate are all read paths of the ECC slot 2 from its macro data,
from the port B uncorrectable flag (+0.086 ns) through the read data of both
ports to the corrected flags (+0.126 ns). At four slots the ten worst are
read paths of the ECC slot 0 (+0.201 ns on ``func_corr``). The layout's
worst setup path at both corners runs from the read data of slot 0 to its
``func_rdata``, and every check of section 8 passed, the equivalence of the
routed netlist included. The layout took 260 s: 20 s of synthesis, 120 s of
layout, 7 s of timing and 113 s of equivalence.

The RTL for slot tables without a ROM row (commit cc1655f) changed the fuse
load, the in-field engine's register views and the absent-ROM checks, with
the same function in both builds. ``make synth`` and ``make synth-reduced``
ran on it and, for comparison, on the RTL of commit 88840e0 before it, one
after the other with ``JOBS=2`` on a machine shared with other jobs. The
following table gives both, with slacks in nanoseconds.

=============================== =========== =========== ============ ============
Figure                          88840e0     cc1655f     88840e0      cc1655f
                                full size   full size   four slots   four slots
=============================== =========== =========== ============ ============
Cells after synthesis           267,271     267,096     84,363       84,450
Registers                       38,018      38,016      13,569       13,569
Cell area after synthesis, um2  3,970,504   3,970,590   1,308,495    1,306,699
clk setup, synthesis estimate   +0.086      +0.074      +0.201       +0.223
tck setup, synthesis estimate   +14.788     +14.788     +14.791      +14.791
=============================== =========== =========== ============ ============

All four runs passed. The full-size netlist lost two registers that are 1
from the first clk edge after the core reset, in the fuse load and in ROM
collar 2, which synthesis now merged with equal registers, and the LOAD_ERR
flops lost their enables. No equivalence check was run between the two
netlists. The worst clk endpoints are still the read flags of ECC slot 2 at
full size and of ECC slot 0 at four slots, paths that the change did not
touch, so the slack moved with the synthesis of the rest of the design. The
layouts of section 8 and of this section were not run again on this RTL,
so the layout figures are those of the RTL before it.

Synthesis also gives an estimate of its own with layout wires, a clock tree
and port buffers, which the make targets do not read. For the full-size
build it put the path from the macro data of slot 7 to its corrected flag
0.12 ns past the clock, and for the four-slot build it met the clock with
0.02 ns to spare. The full-size block is not laid out (README, section 5),
so no routed figure checks that estimate.

15.4 Gate-level run
-------------------

``make gl-sim`` now runs ``rom_four_slot`` on the four-slot netlist besides
``march_rom_par``. The test checks that writes to the registers of the
absent ROMs 1 to 3, and TESTMODE naming them, are refused with PSLVERR. It
then runs ROM 0 of the four-slot table (300 words of 40 bits) after the four
RAM slots in a sequential and in a parallel key-on
run, and checks the order of the quiesce requests, ROM_DONE, ROM_FAIL and
ROM_SIG against the signature of the reference model. It then runs the
in-field engine over RAM slot 3 and ROM 0, and over ROM 0 alone.

``make gl-sim`` passed on the RTL of commit e148373 in 130 s, both
syntheses included, on a machine at a load of about 5 to 7. No control output,
the ROM ready, read valid, macro enable and quiesce outputs among them, was
unknown after reset in any run, as the following table shows.

========================= ========== ==== ========== ======== ======
Test                      Netlist    Seed clk cycles Run time Result
========================= ========== ==== ========== ======== ======
``regs_reset_values``     full size  1    1,261      2 s      passed
``mission_traffic``       full size  1    3,757      3 s      passed
``march_corner_1000``     full size  1    42,447     24 s     passed
``ecc_backdoor_decode``   full size  1    87,013     50 s     passed
``march_rom_par``         four slots 1    14,017     2 s      passed
``rom_four_slot``         four slots 1    10,064     2 s      passed
========================= ========== ==== ========== ======== ======

The full-size netlist runs no ROM test. Its ROM outputs are checked for
unknown values in each of its four tests, none of which is a ROM test.


15.5 Test time, in-field passes and fault detection
---------------------------------------------------

The figures of this section were measured on the merged RTL with ROM slots
(commit 15b3763). The session times of the following table were read from
SESS_CYC by ``rom_test_time`` (seed 1) in a ``make test`` run, against the
bound ``2*N + 8*2 + 32`` of interface section 18.4, where N is the largest
word count of the session.

============================ ====== ======== =======
Session                      N      SESS_CYC Bound
============================ ====== ======== =======
ROM 1 alone                  1,000  2,013    2,048
ROM 2 alone                  256    525      560
ROMs 0, 1 and 2 together     16,384 32,781   32,816
============================ ====== ======== =======

Every session ends 35 cycles under its bound, 13 cycles beyond its 2N reads,
the compare included. ``rom_te_only`` (seed 1) timed the in-field ROM passes
of the following table from the first to the last read at the pins, beside
the estimate ``2*N_r*max(W/N, 2)`` of interface section 18.8. The densest
window of each pass held at most N reads.

=========== ====== ====== ========== ==========
Share       ROM    Reads  Cycles     Estimate
=========== ====== ====== ========== ==========
16 in 16    0      32,768 65,534     65,536
16 in 16    1      2,000  3,998      4,000
16 in 16    2      512    1,022      1,024
16 in 64    1      2,000  7,966      8,000
16 in 64    2      512    2,014      2,048
8 in 64     1      2,000  15,950     16,000
8 in 64     2      512    4,046      4,096
=========== ====== ====== ========== ==========

In ``dual_rom_pool`` (seed 1) the two instances shared a pool of 9 tokens
with ROM and RAM sessions in both, and the longest wait for a grant was 989
cycles in each instance against the aging bound of 1,000.

``make fault-detect`` adds nine ROM fault classes to the March campaign of
section 13.2. Each class is placed in 9 key-on runs over the three ROMs of
the delivered table and in one in-field run on ROM 2 at a share of 16 in 16,
and a fault counts as detected when ROM_FAIL or ROM_TE_FAIL of its ROM is
set and the measured signature equals the reference model's signature of
the faulty read stream. The run reported 1,002 of 1,002 (100.00 %), and
the design and the model agreed on every fault. The ROM classes were counted
as follows.

=============================================== ======== ========
ROM fault class                                 Key-on   In-field
=============================================== ======== ========
cell flip                                       9 of 9   1 of 1
bit line stuck at 0, bit line stuck at 1        9 of 9   1 of 1
                                                each     each
word line reads all 0, word line reads all 1    9 of 9   1 of 1
                                                each     each
decoder: an address reads another word          9 of 9   1 of 1
decoder: two words read as AND, or as OR        9 of 9   1 of 1
                                                each     each
decoder: no word selected                       9 of 9   1 of 1
=============================================== ======== ========

16. Timing of the ECC read flags
================================

16.1 Synthesis
--------------

The read flags of the ECC slots were the tightest paths of the full-size
block. ``make synth`` met them by +0.086 ns, and the synthesis tool's own
estimate with layout wires, a clock tree and port buffers, which no make
target read, put the corrected flag of slot 7 0.12 ns past the clock
(section 15.3). Two changes were made. The decoder now gathers the macro word
under the column repair with one AND-OR per logical bit, and takes each
syndrome bit and the parity over its row of the gathered word, where it took
them over the whole physical word under masks that follow the repair. Each
syndrome tree is then about half as wide and one XOR level shallower. The
block builds of ``make synth`` and ``make synth-reduced`` also aim at 98 % of
the period at high effort (``tools/README.rst``, section 4), because the tool
spends any time its own estimate does not need on area.

Both targets now print the estimate of each clock beside the plain slack and
fail when either is negative. The estimate gives a figure for clk only, the
clock that is tightest for its period. It times tck again with its wires
and names it only if it is missed, so tck is reported as met without a
figure. The following table gives both builds before and after the change,
with slacks in nanoseconds. The figures before the change are those of
``make synth`` and ``make synth-reduced`` on the RTL of commit 88840e0, whose
estimate was read from the same run's log.

============================== ============ ============ ============ ============
Figure                         Full size    Full size    Four slots   Four slots
                               before       after        before       after
============================== ============ ============ ============ ============
Cells                          267,271      260,607      84,363       81,997
Registers                      38,018       37,302       13,569       13,569
Cell area, um2                 3,970,504    3,900,774    1,308,495    1,295,952
clk setup, plain               +0.086       +0.229       +0.201       +0.378
clk setup, estimate            -0.120       +0.199       +0.017       +0.330
tck setup, plain               +14.788      +14.788      +14.791      +14.791
tck setup, estimate            met          met          met          met
============================== ============ ============ ============ ============

After the change the ten worst plain clk endpoints of the full-size build are
read paths of ECC slots from their macro data: the read data of slot 2 from
+0.229 ns, the corrected flag of slot 7 (+0.250 ns) and the uncorrectable
flag of slot 2 (+0.273 ns). The estimate's latest path runs
from the macro data of slot 7 to its corrected flag. The full-size build
took 180 s of CPU time on two threads, against about 50 s before. The
716 registers fewer are, but for a few, bits that synthesis now proves
constant: test write data and masks above the width of narrow slots (the
ECC slots 2 and 6 among them) and the port B word-in-flight data of
single-port slots. Their RTL did not change.

The settings were chosen from the runs of the following table, each a
full-size synthesis with the decoder and settings given. These runs used a
copy of ``tools/synth.tcl`` with the estimate section added, before
``make synth`` read it, so they were not measured by a make target.

=========================== ====== ======= ============ ===============
Decoder syndrome            Aim    Effort  clk plain    clk estimate
=========================== ====== ======= ============ ===============
masks over physical word    1      medium  +0.086       -0.120
masks over physical word    1      high    -0.141       +0.010
masks over physical word    0.98   medium  -0.039       -0.020
gathered word               1      medium  -0.122       +0.005
gathered word               0.98   medium  -0.121       +0.020
gathered word               0.98   high    +0.229       +0.199
=========================== ====== ======= ============ ===============

Neither change alone met both timings. The masks over the physical word
with both the aim and high effort were not tried. Variants that kept the syndrome, the
parity or the lookup terms as named nets, so that synthesis could not merge
them, or built the flag lookup from decoded halves of the syndrome, missed
the estimate by 0.07 to 0.27 ns at the default aim and effort, and were
dropped.

16.2 Regression, proofs, mutants and gate-level run
---------------------------------------------------

The decoder change was checked by the runs of the following table. The
regression runs took the simulator's regression script of ``make test``
(``dv/regress.py``) with a selection of benches and tests, two jobs at a
time, because the whole of ``make test`` was not run.

=============================================== ================================
Run                                             Result
=============================================== ================================
``make lint-verilator lint-slang``              clean
``formal`` jobs ``p5_w72``, ``p5_w64``,         all proved
``p5_w40`` (``dv/formal/run.py --only``)
``formal-faults`` fault F15                     found by ``p5_w72``
``formal-slow`` jobs ``p5c_w72`` and            both proved, in 17 s and 96 s
``p5c_w64`` (column repair at 72 and 64 bits)   (657 s and 1,375 s before)
Bench ``collar``, all 5 runs                    5 passed
Bench ``reduced``, all 9 runs                   9 passed
Bench ``top``, 21 runs of ``mission_traffic``   21 passed
and the ECC tests ``ecc_mission_faults``,
``ecc_partial_writes``, ``ecc_spare_decode``,
``ecc_backdoor_decode``, ``ecc_regs``,
``ecc_tap_clear``, ``ecc_te_traffic``,
``ecc_te_flight``, ``ecc_raw_checkbits`` and
``ecc_enc_good``, every seed of the list
``formal`` jobs ``p1_ecc0``, ``p1_ecc2``,       all proved
``p1_ecc6``, ``p1_ecc7``
``make mutants MUTANTS="M069 M071 M073 M104     5 killed by ``collar_seed1``
M105"``
Planted bug T2 of ``dv/mutants/planted.tsv``    killed by ``ecc_backdoor_decode``
(``dv/mutants/run.py --only T2``)
``make gl-sim JOBS=2``                          6 of 6 passed
``make coverage VLT_BENCHES=collar JOBS=2``     ``sm_ecc_dec.v`` 5 of 5 lines and
(``collar_seed1``, the bench's coverage run)    10 of 10 branches,
                                                ``sm_collar_ecc.v`` 18 of 18 and
                                                32 of 32
=============================================== ================================

The coverage run of the collar bench alone reports every other file of the
design as missing and so fails as a whole. Only the figures of the two ECC
files were read from it, and the whole of ``make coverage`` was not run.

Rows M067, M068 and M072 left ``dv/mutants/mutants.tsv`` and
``dv/mutants/ci.list``, because their lines are gone from the decoder.
``dv/mutants/draw.py`` drew M104 (``sm_ecc_dec.v:73``, swap_logic on the
gather) and M105 (``sm_ecc_dec.v:84``, drop_term on the syndrome) from the
changed lines with seed 20261222 and a count of three. A count of three
asks for two control rows, and the changed lines hold one control line, so
the draw gave two rows for the three that left. The CI list now holds 90
rows.

``make gl-sim`` ran on the netlists of section 16.1 from X, with the bound
check of section 9, and no control output was unknown after reset, as the
following table shows. The whole target took about five minutes, both
syntheses included, on a machine with few other jobs.

========================= ========== ==== ========== ======== ======
Test                      Netlist    Seed clk cycles Run time Result
========================= ========== ==== ========== ======== ======
``regs_reset_values``     full size  1    1,261      8 s      passed
``mission_traffic``       full size  1    3,757      7 s      passed
``march_corner_1000``     full size  1    42,447     17 s     passed
``ecc_backdoor_decode``   full size  1    87,013     25 s     passed
``march_rom_par``         four slots 1    14,017     2 s      passed
``rom_four_slot``         four slots 1    10,064     2 s      passed
========================= ========== ==== ========== ======== ======

16.3 Layout
-----------

Every row of ``make pnr`` whose RTL holds the decoder was laid out again on
the RTL of this section: the four-slot block, whose slot 0 is an ECC slot,
and the collars of the ECC slots 0, 2, 6 and 7. Layout rows
synthesize at the default aim and effort (section 16.1). The following table
gives their figures beside the last runs of section 8, with slacks in
nanoseconds at the slow and fast corners.

========== ====== ======= ========= ========== ========= ========== ========= === ======
Row        RTL    Cells   Area um2  Setup slow Hold slow Setup fast Hold fast DRC Time s
========== ====== ======= ========= ========== ========= ========== ========= === ======
top4       before 110,386 1,602,510 +0.576     +0.384    +2.233     +0.127    0   260
top4       after  108,309 1,592,560 +0.651     +0.422    +2.279     +0.103    0   379
collar7    before 15,731  209,632   +0.490     +0.439    +2.213     +0.147    0   658
collar7    after  15,709  208,622   +0.491     +0.496    +2.221     +0.150    0   71
collar0    before 16,132  217,318   +0.434     +0.443    +2.208     +0.156    0   558
collar0    after  15,952  215,801   +0.515     +0.461    +2.231     +0.160    0   72
collar2    before 19,605  250,267   +0.290     +0.495    +2.133     +0.154    0   280
collar2    after  19,279  247,662   +0.319     +0.519    +2.150     +0.174    0   79
collar6    before 14,272  186,687   +0.626     +0.447    +2.280     +0.146    0   517
collar6    after  14,072  184,445   +0.523     +0.408    +2.243     +0.127    0   61
========== ====== ======= ========= ========== ========= ========== ========= === ======

``make pnr PNR_UNITS=top4 PNR_CORES=2`` passed every check of section 8, the
equivalence of the routed netlist with the RTL included (139 s). Its
synthesis step met clk by +0.124 ns plain and +0.047 ns by the estimate at
the default settings. The worst setup path at the slow corner runs from the
read data of slot 0 (``mem_rdata``) to its ``func_rdata``, and at the fast
corner to its corrected flag. The worst hold path at the fast corner lies in
the access manager (+0.103 ns), whose RTL did not change. tck met setup by
+14.217 ns and hold by +0.210 ns or more at both corners.

``make pnr PNR_UNITS=collar7 PNR_CORES=2`` passed every check as well, the
equivalence included. Its synthesis step met clk by +0.271 ns plain and
+0.004 ns by the estimate, which a layout row only prints. The worst setup
path at both corners still runs from the macro data to ``func_corr``. The
run took 71 s on a machine with few other jobs, against 658 s for the
earlier run on a loaded machine.

``make pnr PNR_UNITS="collar6 collar2 collar0" PNR_CORES=1`` passed every
check on all three rows, the equivalence included. The worst setup path of
each at the slow corner runs from the macro data to a read flag:
``func_uncorr`` of slot 0, ``func_b_corr`` of slot 2 and ``func_b_corr`` of
slot 6. The smallest setup slack of the ECC collars is now that of
``collar2``, +0.319 ns against +0.290 ns before. The synthesis steps of
``collar0`` and ``collar2`` missed the clock by the estimate, by 0.022 ns
and 0.071 ns, at the default settings and with the unit constraints, while
their plain slacks were +0.251 ns and +0.272 ns. A layout row only prints
the estimate, and both routed netlists met the clock at both corners.

17. Closure of the slot tables and the read flags together
==========================================================

17.1 Synthesis, layout and gate-level run
-----------------------------------------

The slot-table work (sections 8 and 15.3) and the decoder change of section
16 were measured apart. Their RTL together, which holds every RTL change of
both, was synthesized, laid out and run at gate level once more. ``make
gl-sim JOBS=2`` ran ``make synth`` and ``make synth-reduced`` and then the
six gate-level runs of section 16.2, which all passed with no unknown
control output after reset. The synthesis figures are listed below, with
slacks in nanoseconds.

=============================== ============ ============
Figure                          Full size    Four slots
=============================== ============ ============
Cells                           259,410      81,872
Registers                       37,302       13,569
Cell area, um2                  3,889,607    1,296,494
clk setup, plain                +0.195       +0.420
clk setup, estimate             +0.278       +0.320
tck setup, plain                +14.788      +14.791
tck setup, estimate             met          met
=============================== ============ ============

The worst plain clk endpoint of the full-size build is the corrected flag
of slot 2 (``func_corr[0]``) from its macro data, and the nine next are read
flags and read data of ECC slots. At four slots the worst is a register of
the in-field ROM pass from ``paddr`` (+0.420 ns), ahead of the corrected flag
of slot 0 (+0.422 ns).

``make pnr PNR_UNITS="top4 tengine repair access regfile seq" PNR_CORES=2``
laid out every row whose RTL changed in either piece of work, apart from the
ECC collars of section 16.3, whose RTL the slot-table work did not touch.
Every row passed every check, the equivalence of its routed netlist
included, and section 8's table gives the figures of ``access`` and
``regfile`` from this run. ``top4`` met clk setup by +0.590 ns and hold by
+0.115 ns, and tck by +14.326 ns and +0.211 ns.

17.2 Verilator runs
-------------------

The three runs of ``+ECC_PROBE=40`` at seed 3 that failed in the Verilator
run only (``mission_traffic``, ``ecc_partial_writes`` and
``ecc_spare_decode``) came from the testbench. The probe of the ECC sticky
monitor could start its first scan before the TAP had left the reset of
``por_n``, which reaches it through a two-flop ``tck`` synchronizer, and the
driver then ran out of step with the TAP. Whether a run started inside that
window depended on the seed's draws. The monitor now waits for the second
rising ``tck`` edge after ``por_n`` rises. The runs pass in both simulators
and ``dv/tests/known_issues_verilator.list`` holds no entry.

The failures of the top-level bench built at ``-O2`` lie in the C++
compiler (``dv/README.rst`` section 8.1). A whole top-level coverage run
at ``-O2`` again failed ``rom_regs`` and ``cov_rom_after_ucode`` (203
passed), and both passed when only the C++ unit that holds their tasks was
compiled at ``-O1``. Every bench stays at ``-O1``.

17.3 CI run time
----------------

``bash .ci/run`` ran twice on clean clones with an empty HOME on
2026-12-22, as the following table lists. The 2-core run was held to two
cores with ``taskset -c 0,1`` while other work used the other six cores of
the machine, and it installed ``ccache``, which the machine lacked. The
8-core run had the machine to itself.

=========== ======= =========== ===========================================
Run         Commit  Wall time   Result
=========== ======= =========== ===========================================
2 cores     7b71185 5,687 s     failed on one stale coverage exclusion row
                                and passed every other check: ``make lint
                                elab formal mutants-equiv`` 187 s, ``make
                                test mutants-ci coverage`` 5,497 s
8 cores     f9709c8 1,761 s     passed: ``make lint elab formal
                                mutants-equiv`` 107 s, ``make test
                                mutants-ci coverage`` 1,654 s
=========== ======= =========== ===========================================

The targets are about 1,800 s on 8 cores and under 6,000 s on 2 cores. The
2-core run found the coverage exclusion row of the fuse program state's
default arm at its old line, so the report counted that arm as a miss
(line 2,774 of 2,775, branch 1,229 of 1,230) and failed. Commit f9709c8
moves the row to the arm's new line and gives two mutant rows their moved
lines, and it changes no run, so the 2-core run was not made again. Both
runs gave ``make test`` 393 passed and 0 failed, 355 passing coverage runs
with 261 of 261 cover points, 90 of 90 CI mutants killed and 31 of 31 proofs
as expected. The 8-core run's coverage report gave line and branch
coverage of 100.0 % over 48 RTL files, 2,774 of 2,774 lines and 1,229 of
1,229 branches, with six points excluded.

The jobs of the 2-core run used the CPU time of the following table, read
from the results of its regressions.

====================================== ========== ========
Jobs                                   Runs       CPU time
====================================== ========== ========
simulator runs of ``make test``        393        5,085 s
Verilator builds of ``make coverage``  16         1,204 s
Verilator runs of ``make coverage``    355        4,178 s
====================================== ========== ========


18. Repairs of the fuse load, the stop and the TAP post
=======================================================

18.1 Changes and tests
----------------------

Three defects of the RTL were repaired together, each with the tests that
the following table names. Design review rows B13 to B15 give the failing
cases. Each new top-level test failed on the RTL before its repair, except
the TAP tests, which pass there as well, because a zero-delay simulation
cannot show the setup and hold window of a tck edge (README, section 5).

============ ============================== ==========================================
Repair       RTL                            New tests
============ ============================== ==========================================
Fuse load    ``sm_repair_fuse.v``: a        ``repair_core_reset_program`` (a core
             duplicate committed record     reset in every cycle of both program
             counts as used with no         requests, in three macro behaviours),
             LOAD_ERR (interface 13.3)      repair unit tests ``repair_load_duplicate``,
                                            ``repair_program_reset`` and
                                            ``repair_program_late_commit``
Stop drain   ``sm_fail_cap.v``: STOPPED     ``stop_drain_mats``,
             waits for the sequencer's      ``stop_drain_parallel``,
             idle after the stop hold       ``stop_at_run_end``, ``stop_drain_plain``
             (interface 6.6)                (plain bench), three fail-capture unit
                                            tests, ``a_stop_after_drain`` in two
                                            checkers
TAP post     ``sm_tap.v``,                  TAP unit tests ``tap_trst_update`` and
             ``sm_tap_cdc.v``: a por_n      ``tap_status_flag``, ``a_post_dropped``
             update stage posts one tck     and ``a_flag_over_clear``, top-level
             edge later, gated by a         ``tap_trst_update`` and ``tap_trst_exit2``
             synchronized trst_n
             (interface 16.2)
============ ============================== ==========================================

The tests of each repair were written from the interface alone. The older
tests that the repairs changed are ``repair_load_errors`` (its duplicate
record now sets no LOAD_ERR), ``bira_model_cases``, ``repair_load``,
``sched_stop_tokens``, ``dual_stop_release`` and the stop handling of the
random March runs and ``cov_fifo_clr_resume``, whose checks had allowed
operations after STOPPED.

18.2 Synthesis
--------------

``make synth`` and ``make synth-reduced`` were run on the repaired RTL, and
``make synth`` on the RTL before the repairs (commit 083d106) again, which
gave exactly the figures of section 17.1. The following table lists the
figures, with slacks in nanoseconds.

=============================== ============ ============
Figure                          Full size    Four slots
=============================== ============ ============
Cells                           260,892      82,111
Registers                       37,354       13,621
Cell area, um2                  3,904,173    1,300,536
clk setup, plain                +0.227       +0.387
clk setup, estimate             -0.160       +0.030
tck setup, plain                +14.788      +14.791
tck setup, estimate             met          met
=============================== ============ ============

The full-size build misses the clock by the synthesis tool's estimate of
layout wires, so ``make synth`` fails. The worst paths of the estimate are
read flags and read data of ECC slots from their macro data (``func_corr[7]``
from ``mem_rdata``), which none of the repairs touches. The synthesis of the
same settings on the RTL before the repairs met it by +0.278 ns, so the
estimate of these paths moves with changes elsewhere in the block. Two
further aims were tried on the repaired RTL, as the following table shows,
and none met the estimate. The make targets keep the aim of 98 %.

========= ============= ===============
Aim       clk, plain    clk, estimate
========= ============= ===============
98 %      +0.227        -0.160
97 %      +0.378        -0.060
96 %      +0.244        -0.170
========= ============= ===============

18.3 Layout
-----------

``make pnr PNR_UNITS="tap tap_cdc fail_cap repair top4" PNR_CORES=4`` laid
out every row whose RTL the repairs changed, and the whole block. Every row
passed every check, the equivalence of its routed netlist included, in 379 s
of wall time, and section 8's table gives the figures of its four units from
this run. ``top4`` met clk setup by +0.540 ns and hold by +0.097 ns, and tck
by +14.152 ns and +0.190 ns. The TAP's new falling-edge stages add half-period
tck paths, and ``tap`` met tck setup by +10.441 ns.

18.4 Gate-level run
-------------------

``make gl-sim`` ran its six tests on the netlists of section 18.2, built
with the estimate reported and not checked (``SYN_ESTIMATE=report``), and all
six passed with no unknown control output after reset. The new tests
``repair_core_reset_program``, ``stop_drain_mats`` and ``tap_trst_update``
were then run on the same full-size netlist and passed with no unknown
control output, in 30 s, 2 s and 187 s, the last over 240,314 clk and 59,889
tck cycles. They joined the full-size tests of ``make gl-sim``.

18.5 Mutation
-------------

Six rows, M106 to M111, were drawn by ``dv/mutants/draw.py`` with seed
20261223 from the lines changed since commit 083d106 in
``rtl/sm_repair_fuse.v``, ``rtl/sm_fail_cap.v``, ``rtl/sm_tap.v`` and
``rtl/sm_tap_cdc.v`` (option ``--since``). The changed line of the fuse
load holds no candidate, because it is a wire declaration, which the script
skips. That line was put back to its old text in a copy of the RTL as a
probe, and ``repair_load_duplicate``, ``repair_program_reset`` and both seeds
of ``repair_core_reset_program`` failed. The TAP rows name tests of the TAP
bench that exercise the changed logic, in place of the first test the
script gave them. The new rows ended as the following table shows.

====== ======================== ================ ===================== ==========
Row    Line                     Operator         Test                  Result
====== ======================== ================ ===================== ==========
M106   ``sm_tap.v:212``         stuck_reset      ``tap_trst_update``   equivalent
M107   ``sm_tap_cdc.v:150``     stuck_reset      ``tap_status_flag``   equivalent
M108   ``sm_fail_cap.v:455``    swap_logic       ``fail_cap_seed1``    killed
M109   ``sm_fail_cap.v:495``    drop_term        ``fail_cap_seed1``    killed
M110   ``sm_tap.v:273``         drop_term        ``tap_trst_update``   killed
M111   ``sm_tap.v:277``         drop_term        ``tap_trst_update``   killed
====== ======================== ================ ===================== ==========

M106 and M107 passed all 26 runs of the TAP bench. Both are reset values
that differ only before the first tck edge after a reset, when neither a
post nor a STATUS clear can occur. Each has a miter proof from reset in
``dv/mutants/equiv``, with the clocks and resets free, and each proof failed
when the faulted copy also carried a fault that reaches a port. ``make
mutants-equiv`` proved all seven listed rows in 288 s. The nine earlier rows
on these files (M013, M027, M035, M036, M039, M042, M044, M048 and M051)
were killed again on the repaired RTL. Rows M042 and M048 keep their
operator on the lines that now hold their logic, whose text the TAP repair
changed: M042 inverts the delayed STATUS clear, and M048 drops the
instruction term of the STATUS capture, which has moved into the update
stage. M108 to M111 joined ``dv/mutants/ci.list``, which now holds 94 rows.
The table holds 103 rows: 94 killed, 7 proved equivalent and 2 waived.

18.6 Coverage and CI run
------------------------

``make coverage JOBS=7`` on the repaired RTL passed 372 runs in 1,056 s of
wall time and gave line and branch coverage of 100.0 % over 48 RTL files,
2,816 of 2,816 lines and 1,243 of 1,243 branches with six points excluded,
and 264 of 264 cover points. A first run stopped at the Verilator builds of
the top-level and table benches, which refused an increment of a queue
element indexed by the queue's own size in the new stop tests, and the
tests were mended before this run.

``bash .ci/run`` then passed on a clean clone of commit 8ba3dcd with an
empty HOME, on 8 cores with no other work on the machine, in 1,894 s: ``make
lint elab formal mutants-equiv`` 134 s and ``make test mutants-ci coverage``
1,760 s. It gave ``make test`` 410 passed and 0 failed, 372 passing coverage
runs with line and branch coverage of 100.0 % and 264 of 264 cover points,
94 of 94 CI mutants killed and seven rows proved equivalent, and every proof
as expected. The later commits change documents only. The new tests and
proofs add about 400 s of CPU time to the run, read from its results: about
210 s in ``make test`` (``tap_trst_update``, ``repair_core_reset_program``
and ``tap_trst_exit2`` are the longest, at 36, 35 and 21 s), about 135 s in
``make coverage`` and about 55 s in the two new proofs. No 2-core run was
made, and from the 2-core figure of section 17.3 and these 400 s a 2-core
run is estimated at about 5,900 s, against the target of under 6,000 s.

19. Registered read return of the ECC slots
===========================================

19.1 Change and tests
---------------------

The full-size block missed the clock by the synthesis tool's estimate of
layout wires on the read paths of the ECC slots, which ran combinationally
from the macro data (``mem_rdata``, 9.4 ns after the edge) through the
column gather, the SECDED decoder and the source select to ``func_rdata``,
``func_corr`` and ``func_uncorr``, due 2.5 ns before the next edge. An ECC
slot now registers the decoded data and flags in the cycle the macro data
returns, so its functional read latency ``R_m`` is the macro latency plus
one (interface sections 8.1, 13.2, 15.4 and 17.2). The decoder, the
decoded backdoor read, the test pipeline and the in-field engine are
unchanged, and a slot without ECC keeps ``R_m = L_m``. The valid and flag
flops are on por_n like the valid stages in front of them, so a read taken
in the last ready cycle before a core reset returns in the first or second
cycle of the reset (``rtl/sm_collar_ecc.v``, ``rtl/sm_collar.v``).

The testbench takes ``R_m`` from one function of the slot table
(``slot_func_lat`` in ``dv/tb/sm_tb_pkg.sv``), which the owner models, the
collar bench and the tests that time functional reads use, while the macro
models keep ``L_m``. ``reset_core_phases`` now also checks that the read of
the last ready cycle before a core reset returns exactly ``R_m`` edges
later, at ``R_m`` of 1, 2 and 3. The collar checker states the new latency,
and ``a_ecc_return_a`` and ``a_ecc_return_b`` check every returned read
against a decode of the codeword of the cycle before. The decoder proofs
gained ``p5_dec_upper`` (zeros above the data bits), which fails on a copy
of the decoder that passes its codeword through above the data width.

Two top-level tests were added for the ECC read path, and both pass on the
RTL before and after the change with their latency taken from the
specification. ``ecc_mission_sweep`` places, under five column repairs, every
single error, double errors covering every bit in and across check rows,
and every syndrome value into the macros, and reads them back to back on
every port, checking all 72 data bits, the flags and the latency of each
read. ``ecc_source_switch`` switches the decoded source every cycle between
the macro word, a spare word and the word in flight, with a different error
class in each, on both ports at once. ``dv/README.rst`` section 7.4.1
describes both.

19.2 Synthesis
--------------

``make gl-sim JOBS=2`` ran ``make synth`` and ``make synth-reduced`` on the
changed RTL, and both passed. The following table lists their figures beside
those of section 18.2, with slacks in nanoseconds.

=============================== ============ ============ ============ ============
Figure                          Full size    Full size    Four slots   Four slots
                                before       after        before       after
=============================== ============ ============ ============ ============
Cells                           260,892      258,016      82,111       82,421
Registers                       37,354       38,517       13,621       13,688
Cell area, um2                  3,904,173    3,927,719    1,300,536    1,299,747
clk setup, plain                +0.227       +0.238       +0.387       +0.867
clk setup, estimate             -0.160       +1.040       +0.030       +0.730
tck setup, plain                +14.788      +14.788      +14.791      +14.791
tck setup, estimate             met          met          met          met
=============================== ============ ============ ============ ============

The ten worst plain clk endpoints of the full-size build are now registers
of slot 0 that take its decoded read data, the read capture of the test
pipeline and the new data register, from +0.238 ns. No ECC read path is
among the latest paths of the estimate. Its latest full-size path runs from
a fail queue's level to the failure capture, and its latest four-slot path
from ``paddr`` to the fail FIFO's read data.

Before the read return was registered, three restructurings of the
combinational decoder were synthesized at full size with ``make synth`` and
not kept, as the following table shows. The unit builds of the ECC collars
met the estimate with every one of them, but the full-size estimate times
the whole block with longer wires, and on these port-to-port paths no
variant gained more than the spread between runs of nearly equal RTL,
about 0.1 ns.

=========================================================== ============ ===============
Decoder                                                     clk, plain   clk, estimate
=========================================================== ============ ===============
As released, syndrome selected before the correction        +0.227       -0.160
Each source decoded apart, the selected flips applied last  +0.227       -0.190
The same, column compares from decoded syndrome halves      +0.053       -0.120
The same, read data above the data bits forced to zero      +0.223       -0.200
=========================================================== ============ ===============

The second and third builds still passed check bits to the read data above
the data bits, which the collar bench caught and the fourth mended.

19.3 Layout
-----------

``make pnr PNR_UNITS="collar0 collar2 collar6 collar7 collar3 collar13
top4" PNR_CORES=4`` laid out every collar row and the whole block, because
``sm_collar`` changed at every slot. Every row passed every check, the
equivalence of its routed netlist included, in 1,019 s of wall time, and
section 8's table gives the figures of the collar rows from this run. The ECC
collars gained 1.0 to 1.4 ns of setup slack at the slow corner, and ``top4``
met clk setup by +2.065 ns against +0.540 ns before. The rows ``collar3`` and
``collar13`` gave the same figures as before. The worst setup paths of the ECC
collars now run from the macro data into the test pipeline's read capture or,
as in every collar, to the macro write data.

19.4 Gate-level run
-------------------

The gate-level runs of ``make gl-sim`` passed on the netlists of section
19.2, seven on the full-size netlist and two on the four-slot netlist, with
no unknown control output after reset, in 365 s of wall time together with
both syntheses. The new tests ``ecc_mission_sweep`` and ``ecc_source_switch``
were then run on the same full-size netlist and passed with no unknown
control output, in 24 s and 13 s, and they joined the full-size tests of
``make gl-sim``.

19.5 Mutation
-------------

Four rows, M112 to M115, were drawn by ``dv/mutants/draw.py`` with seed
20261224 from the lines changed since commit efc2f71 in
``rtl/sm_collar_ecc.v`` and ``rtl/sm_collar.v`` (option ``--since``). These
lines hold only four candidates, all in control logic, so every one was
drawn. The other changed lines are reset values, wiring and assignments
whose only constants are bit indices. The script named ``collar_seed1`` for
every row, and it checks decoded reads on both ports at both read latencies.

====== ======================== ================== ================ ==========
Row    Line                     Operator           Test             Result
====== ======================== ================== ================ ==========
M112   ``sm_collar_ecc.v:352``  swap_logic         ``collar_seed1`` killed
M113   ``sm_collar_ecc.v:353``  swap_logic         ``collar_seed1`` killed
M114   ``sm_collar_ecc.v:358``  invert_condition   ``collar_seed1`` killed
M115   ``sm_collar_ecc.v:361``  invert_condition   ``collar_seed1`` killed
====== ======================== ================== ================ ==========

M114 and M115 leave the data register unloaded, and ``collar_seed1`` first
sees an unknown read word. Both were also run against
``collar_random_start``, whose registers start from drawn values, and failed
there on a wrong read word, so the kill does not rest on the unknown value.
The older rows on these files, M060 and M065, took the line numbers to which
their text moved and were killed again, and so were the other 16 rows whose
test is ``collar_seed1``. The planted bugs T1 to T4 of
``dv/mutants/planted.tsv`` took their new line numbers, because their text
occurs more than once in the ECC collar, and ``make mutants-planted`` caught
all six planted bugs. M112 to M115 joined ``dv/mutants/ci.list``, which now
holds 98 rows. The table holds 107 rows: 98 killed, 7 proved equivalent and
2 waived.

19.6 Coverage and CI run
------------------------

``make coverage JOBS=6`` on the changed RTL passed 376 runs in 1,229 s of
wall time and gave line and branch coverage of 100.0 % over 48 RTL files,
2,830 of 2,830 lines and 1,249 of 1,249 branches with six points excluded,
and 264 of 264 cover points.

``bash .ci/run`` then passed on a clean clone of commit 54d2f9d with an
empty HOME, on 8 cores with no other work on the machine, in 1,855 s: ``make
lint elab formal mutants-equiv`` 155 s and ``make test mutants-ci coverage``
1,697 s. It gave ``make test`` 414 passed and 0 failed, 376 passing coverage
runs with line and branch coverage of 100.0 % and 264 of 264 cover points,
98 of 98 CI mutants killed and seven rows proved equivalent, and 31 of 31
proofs as expected. The later commits change documents only. The two new
tests add about 30 s of CPU time to ``make test`` and about 35 s to ``make
coverage``, and the four new mutant rows about 40 s. No 2-core run was made,
and with these figures a 2-core run is estimated at about 5,950 s, against
the target of under 6,000 s.

20. Token requests at the end of a session
==========================================

After a hold or the hold limit has released the tokens, a session requests
them again only while its sequencer has work left, an in-field ROM pass that
has taken its last read keeps its tokens to its end, and no token request
rises after an accepted ABORT (interface sections 5.2, 7.3, 15.2.2 and 18.8).
The runs below were made on the RTL of commit 15a8c2e, which holds this change
in ``rtl/sm_sched.v``, ``rtl/sm_sched_slot.v``, ``rtl/sm_seq.v``,
``rtl/sm_tengine.v`` and ``rtl/sm_top.v``, on a machine shared with other
jobs.

20.1 Synthesis
--------------

``make synth JOBS=2`` and ``make synth-reduced JOBS=2`` both passed, in 247 s
and 69 s of wall time. The following table gives their figures, with slacks
in nanoseconds.

=============================== ============ ============
Figure                          Full size    Four slots
=============================== ============ ============
Cells                           257,898      81,921
Registers                       38,517       13,688
Cell area, um2                  3,927,146    1,299,375
clk setup, plain                +0.215       +0.690
clk setup, estimate             +0.480       +1.050
tck setup, plain                +14.788      +14.791
tck setup, estimate             met          met
=============================== ============ ============

The worst plain clk endpoint of the full-size build is the read capture of
the test pipeline of slot 7 from its macro data (+0.215 ns), ahead of eight
microcode registers of the register file from ``paddr`` (+0.302 to
+0.363 ns). The latest path of the full-size estimate runs from ``paddr`` to
a microcode register of the register file, which the change does not touch.
At four slots the worst plain endpoint is the address register of the
in-field ROM pass from ``paddr`` (+0.690 ns), ahead of the read captures of
slot 0, and the latest path of the estimate again ends at a microcode
register.

20.2 Layout
-----------

The rows whose netlist contains a changed module are ``tengine``, ``sched``,
``seq`` and ``top4``. ``make pnr PNR_UNITS="tengine sched seq" PNR_CORES=2``
laid out the three units in 259 s of wall time, and ``make pnr
PNR_UNITS=top4 PNR_CORES=4`` laid out the four-slot block in 149 s. Every row
passed every check, the equivalence of its routed netlist included, and
section 8's table gives their figures. ``top4`` met clk setup by +2.162 ns
and hold by +0.096 ns, and tck by +14.175 ns and +0.210 ns, with 992 unused
inputs, 1,397 tied outputs and the three reset pins counted apart. The
full-size row ``top16`` also contains the changed modules and was not run
(README, section 5). No other row contains a changed module, so the other
rows of section 8 were not laid out again.

20.3 Gate-level run
-------------------

``make gl-sim`` ran its eleven tests on the netlists of section 20.1, which
were not synthesized again (make's ``-o synth -o synth-reduced``), and all
passed with no unknown control output after reset, in 240 s of wall time.
The following table lists them.

============================== ========== ==== ========== ======== ======
Test                           Netlist    Seed clk cycles Run time Result
============================== ========== ==== ========== ======== ======
``regs_reset_values``          full size  1    1,261      2 s      passed
``mission_traffic``            full size  1    3,759      4 s      passed
``march_corner_1000``          full size  1    42,441     23 s     passed
``ecc_backdoor_decode``        full size  1    87,013     42 s     passed
``repair_core_reset_program``  full size  1    31,186     15 s     passed
``stop_drain_mats``            full size  1    1,210      1 s      passed
``tap_trst_update``            full size  1    252,125    123 s    passed
``ecc_mission_sweep``          full size  1    27,617     15 s     passed
``ecc_source_switch``          full size  1    17,412     10 s     passed
``march_rom_par``              four slots 1    13,585     3 s      passed
``rom_four_slot``              four slots 1    10,064     2 s      passed
============================== ========== ==== ========== ======== ======

The top-level tests of the change were then run once each at seed 1 on the
same full-size netlist, with the script and file list of ``make gl-sim``,
and passed with no unknown control output after reset, as the following
table shows. They are in-field ROM tests and key-on ROM and RAM sessions on
the full-size netlist, but they are not among the tests of
``make gl-sim``.

============================== ========== ==== ========== ======== ======
Test                           Netlist    Seed clk cycles Run time Result
============================== ========== ==== ========== ======== ======
``rom_te_hold_sweep``          full size  1    110,727    59 s     passed
``rom_te_hold_66``             full size  1    6,727      8 s      passed
``rom_te_hold_abort``          full size  1    43,728     27 s     passed
``sched_hold_end_rom``         full size  1    1,424,575  697 s    passed
``sched_hold_end_ram``         full size  1    67,965     33 s     passed
``sched_hold_end_zero``        full size  1    13,778     7 s      passed
============================== ========== ==== ========== ======== ======

20.4 Mutation
-------------

Nine rows, M116 to M124, were drawn by ``dv/mutants/draw.py`` with seed
20261223 from the lines changed since commit 7bdb337 in ``rtl/sm_sched.v``,
``rtl/sm_sched_slot.v``, ``rtl/sm_seq.v`` and ``rtl/sm_tengine.v`` (option
``--since``). These lines hold nine candidates, eight of them in control
logic, and every one was drawn. The other changed lines are port and wire
declarations, which the script skips, and the wiring of ``sm_top.v``, which
it leaves out. The new rows ended as the following table shows.

====== ========================== ================== ========================= ========
Row    Line                       Operator           Test                      Result
====== ========================== ================== ========================= ========
M116   ``sm_sched_slot.v:120``    swap_equality      ``sched_seed1``           killed
M117   ``sm_seq.v:528``           swap_logic         ``seq_seed1``             killed
M118   ``sm_tengine.v:505``       swap_equality      ``abort_request``         killed
M119   ``sm_sched.v:306``         swap_logic         ``sched_seed1``           killed
M120   ``sm_sched_slot.v:126``    swap_logic         ``sched_seed1``           killed
M121   ``sm_seq.v:529``           swap_logic         ``seq_seed1``             killed
M122   ``sm_sched.v:307``         swap_logic         ``sched_seed1``           killed
M123   ``sm_sched.v:305``         swap_logic         ``sched_seed1``           killed
M124   ``sm_tengine.v:643``       drop_invert        ``basic``                 killed
====== ========================== ================== ========================= ========

Three rows first survived the test that the script named. M118 closes the
engine's word-idle level after an ABORT in every state but the request
state, and ``basic`` takes no ABORT. The row names ``abort_request`` of the
same bench instead, in which the word-idle assertions of
``sm_tengine_chk`` fail. ``abort``, ``hold``, ``hold_abort``,
``rom_abort`` and ``rom_hold_end`` failed on it as well. M116 drops the
closing term of the in-field slot states in the state after a hold's
release, so a session aborted there asks for tokens again. It passed all
eight scheduler tests and the top-level tests ``rom_te_hold_abort``,
``rom_te_hold_sweep`` and ``rom_te_hold_66``. The scheduler bench now gives
an ABORT of the engine stub as the engine does, with the word-idle level
low from the ABORT to the session end, and a new case sweeps it across the
request after a HOLD_LIMIT release. ``sched_seed1`` then fails on a request
after the ABORT and on grants kept instead of handed back. M117 raises the
sequencer's work-left level outside its issue state. The sequencer bench
checked only that no operation comes without work left, and passed all six
runs. It now also fails when the level is high outside a session or after
the cycle in which an ABORT is taken, and ``seq_seed1`` fails on M117 after
an ABORT.

The nine older rows whose lines moved (M004, M007, M023, M025, M040, M083,
M086, M087 and M095) name the lines to which their text moved, and so do
three exclusions of ``dv/coverage/exclusions.list``.
``make mutants`` ran the 46 rows whose file changed or
whose test is one of the scheduler, sequencer or in-field bench, on the
final benches. It killed 41, and found M010, M043 and M087 equivalent and
M056 and M101 waived. ``make mutants-equiv`` proved all seven listed rows,
and ``make mutants-planted`` caught all six planted bugs of
``dv/mutants/planted.tsv``, none of which lies in a changed file. Row F10 of
``dv/formal/faults.tsv`` took its moved line, and ``make formal-faults``
found F6, F10 and F18, the rows on the changed files. M116 to M124 joined
``dv/mutants/ci.list``, which now holds 107 rows, and
``make mutants-ci JOBS=2`` killed all 107 in 141 s. The table holds 116
rows: 107 killed, 7 proved equivalent and 2 waived.

The scheduler bench's stub was then changed to build in Verilator (section
20.5), and ``make mutants`` killed the 15 rows of that bench again and found
M010 and M087 equivalent.

20.5 Coverage and CI run
------------------------

``bash .ci/run`` passed on a clean clone of commit aaac379 with an empty
HOME, on 8 cores with no other work on the machine, in 1,556 s: ``make lint
elab formal mutants-equiv`` 123 s and ``make test mutants-ci coverage``
1,430 s. It gave ``make test`` 436 passed and 0 failed, with
``hold_end_fifo_full`` the one listed known issue, 398 passing coverage runs
with line and branch coverage of 100.0 % over 48 RTL files (2,830 of 2,830
lines and 1,249 of 1,249 branches, six points excluded) and 269 of 269 cover
points, 107 of 107 CI mutants killed and seven rows proved equivalent, and
31 of 31 proofs as expected.

The same commit passed ``bash .ci/run`` on 2 cores of the same machine, with
no other work on the other six, in 5,576 s: ``make lint elab formal
mutants-equiv`` 269 s and ``make test mutants-ci coverage`` 5,307 s, with the
same results. Both runs ordered their jobs by the run-cost table that the
commit holds, which was written again from the 8-core run afterwards.
