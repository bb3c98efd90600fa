============================
Stewartia-MBIST design notes
============================

1. Architecture
===============

Stewartia-MBIST is one pattern engine shared by up to 16 memory collars. The
engine sends each March operation to every collar over a narrow registered
broadcast bus, so the die carries about 40 wires to each memory instead of a
72-bit data word. Each collar turns the broadcast operation into its own
macro access, builds its own write and expected data, compares locally and
reports a short fail summary back. The split of one engine and many collars,
run in parallel or one memory at a time, follows the parallel and sequential
architectures of the paper that presents "a flexible Memory Built-in Self-Test
(MBIST)" (sections IV and V). Power-limited grouping of memories that are
spatially apart follows "Multi-Memory Grouping Wrapper with Top Level BIST
Algorithm" (sections 1 and 2).

The figure below shows the units of this release.

.. code-block:: text

   APB ──► sm_apb ──► sm_access ──► sm_regfile ◄── sm_rom
                         │   ◄── TAP (tck)     │ config, commands, status
                         │ backdoor            ▼
                         │             sm_sched ◄─► quiesce, power tokens
                         │                 │ sessions
                         │                 ▼
                         │              sm_seq (sm_addr_gen, sm_data_gen)
                         │                 │ broadcast bus + tag ring
                         ▼                 ▼
                  ┌─────────── sm_collar x16 ───────────┐ ◄─► functional ports
                  │ sm_addr_map  sm_data_expand  compare│ ◄─► SRAM macros
                  └───────────── fail queues ───────────┘
                                   │
                                   ▼
                              sm_fail_cap ──► fail FIFO, counters, hold

2. Units
========

The RTL units and their modules are listed below. Wrappers hold the cells a
team changes per technology.

==================================== ==================================================
Unit                                 Modules
==================================== ==================================================
APB slave and register file          ``sm_apb``, ``sm_regfile``, ``sm_rf_prog``,
                                     ``sm_rf_testmode``, ``sm_rf_geom``, ``sm_rom``
Access manager and backdoor          ``sm_access``, ``sm_reg_decode``,
                                     ``sm_reg_target``
ECC registers                        ``sm_ecc_regs``
Nested test-control sequencer        ``sm_seq``, ``sm_seq_rom``
Address generation                   ``sm_addr_gen`` (central), ``sm_addr_map`` (per slot)
Background and expected data         ``sm_data_gen`` (central), ``sm_data_expand`` (per slot)
Session scheduler and token keeper   ``sm_sched``, ``sm_sched_form``, ``sm_sched_slot``,
                                     ``sm_sched_sum``, ``sm_token``
Memory collar                        ``sm_collar``, ``sm_collar_test``,
                                     ``sm_collar_flight``, ``sm_collar_cmp``,
                                     ``sm_collar_spare``, ``sm_col_steer``,
                                     ``sm_fail_queue``
Failure capture                      ``sm_fail_cap``
Redundancy analyzer (per slot)       ``sm_bira``
Repair registers and fuses           ``sm_repair``, ``sm_repair_fuse``,
                                     ``sm_repair_entry``
Transparent in-field engine          ``sm_tengine``, ``sm_te_word``,
                                     ``sm_te_share``, ``sm_te_rom``
ROM collar and registers             ``sm_rom_slots``, ``sm_rom_collar``,
                                     ``sm_rom_sig``, ``sm_rom_regs``
Reset sequencing                     ``sm_reset_ctrl``
TAP and its crossing                 ``sm_tap``, ``sm_tap_cdc``
Wrappers                             ``sm_sync``, ``sm_reset_sync``, ``sm_ram_2p``
Top level                            ``sm_top``
==================================== ==================================================

Every array in the block is below 4,096 bits, so ``sm_ram_2p`` is built from
flops and no SRAM macro sits inside the block. The block has no clock gates.

3. Configuration
================

The per-slot hardware geometry is one constant table in
``rtl/include/sm_config.vh``: word count, data width, port type, read latency,
column fold, address XOR twist and row mirroring. The integrator edits that
table, and the four instances on the die share it. The delivered table covers
a 16,384 x 72 memory, a 1,000-word memory, further non-power-of-two counts
(100, 777, 1,536, 2,000, 3,000, 5,000), widths from 8 to 72, folds from 1 to
16, both port types and both read latencies. The XOR twist may only use address
bits below the lowest set bit of the word count, so a twisted address stays
inside the memory.

A second table, ``rtl/include/sm_config_reduced.vh``, holds four slots and is
selected by defining ``SM_CONFIG_REDUCED``. Its slots are 1,000 words of 72
bits (single-port, read latency 1), 1,024 words of 9 bits (two-port, read
latency 2), 512 words of 8 bits (single-port, read latency 2) and 100 words
of 24 bits (two-port, read latency 1). The whole-block layout and its
gate-level run use it. The slot count of a build is taken from its table, so
the same sources build at either size. The register map keeps 16 entries in
each per-slot block, and the entries of absent slots are not defined in the
four-slot build.

Two further tables keep the four RAM rows of the four-slot table. The table of
``rtl/include/sm_config_norom.vh`` (``SM_CONFIG_NOROM``) has no ROM row, and
that of ``rtl/include/sm_config_plain.vh`` (``SM_CONFIG_PLAIN``) clears the
two-port and ECC columns and keeps the ROM row. They exist to show that the
sources build, lint and run without ROM slots, without two-port slots and
without ECC slots. The tables that build are listed below.

============ ================== ========= ========= ========= =========
Table        Define             RAM slots Two-port  ECC       ROM slots
============ ================== ========= ========= ========= =========
delivered    none               16        6         4         3
four-slot    SM_CONFIG_REDUCED  4         2         1         1
no ROM       SM_CONFIG_NOROM    4         2         1         0
plain        SM_CONFIG_PLAIN    4         0         0         1
============ ================== ========= ========= ========= =========

A table may hold zero to four ROM rows. Every ROM vector is
``SM_ROM_LANES`` wide, which is ``SM_ROMS`` or 1 where the table has no ROM
row, so that no vector has zero width, and the candidate count ``SM_CANDS``
is ``SM_SLOTS + SM_ROM_LANES``. The lane of a table without a ROM row has no
collar and its outputs are tied to 0 in ``sm_rom_slots`` and
``sm_rom_regs``. It is never enabled, so the scheduler and the in-field
engine never take it, and the registers treat it as an absent ROM. The
top's ROM ports keep that one lane, as interface section 18.2 states.

4. Test control
===============

4.1 Control chain
-----------------

``sm_seq`` is a chain of nested start and done controllers: loop, session,
background, port, March element, address step and March phase. Each level
starts the one below and advances when it reports done. The session level
hands over to the scheduler, which returns one session at a time and reports
when no memory is pending.

The sequencer issues one operation per cycle with no bubble inside an element.
It reads the next element while the current one runs, so an element change
costs at most 8 cycles, and a session's start, drain and status update cost at
most 32. A retention pause element waits with no access.

A session that the scheduler offers with ``sess_rom`` set runs the signature
program, entries 16 and 17 of ``sm_rom``, which the register window does not
reach. ``sm_seq_rom`` gives such a session the solid background, one port
pass on port A and the whole address range, so the run registers that do not
apply to ROM sessions never reach the sweep. It raises ``rom_sig_init`` for
the members in the cycle of the session's ack. The compare follows the last
read by ``SM_CMP_LAT + 1`` cycles, and the drain ends two cycles after it,
when the register unit holds the verdict. A ROM session without holds
therefore takes ``2*N + 13`` cycles of SESS_CYC in the unit bench of
``make test``. A stream is complete, and is compared and counted in
SESS_COUNT, when its last read was issued before the cycle in which an ABORT
reaches the sequencer.

4.2 Address generation
----------------------

``sm_addr_gen`` produces the step address of the session. Fast-column order is
the linear address order of every memory, so one sweep of the largest word
count serves every memory of the session. Fast-row order adds the column fold
to the address and moves to the next column when the next row would pass the
last word, so a non-power-of-two count is swept exactly without a divide. In
complement order the engine issues every operation of the element to address
i and then to its pair, and each collar forms its own pair N_m-1-i. Running
the whole element on one address before its pair keeps the March order intact,
so a coupling fault between the two words of a pair is still detected.

Each collar's ``sm_addr_map`` qualifies the step against its word count and the
address window and computes the physical row and column from the slot's fold
and XOR twist.

4.3 Data generation
-------------------

``sm_data_gen`` steps through the selected backgrounds and sends a descriptor
(kind, walking index, polarity) with every operation. ``sm_data_expand`` in the
collar builds the 73-bit physical word from it, so checkerboards and stripes
follow the bit-interleaved topology of each macro. The walking background runs
one pass per physical bit, spare column included, and together with the
complement polarity toggles every bit of a word both ways ("Configurable
Architecture for Memory BIST", section 2.1).

5. Memory collar
================

5.1 Modes
---------

A slot is in mission mode, test mode or transparent mode. In mission mode the
functional ports drive the macro through a combinational path (repair steering
and byte-enable to bit-mask expansion), so mission accesses keep the macro's
own latency. An ECC slot registers its decoded read data, which adds one cycle
to its functional reads (section 5.5). A slot enters test mode when its owner
acknowledges a destructive quiesce. Its functional ports are then not ready,
and only the test pipeline and the backdoor drive the macro. In transparent
mode both functional ports stay live and the in-field engine borrows one port
for one macro cycle at a time. A slot that owes a restore after a core reset
counts as transparent until the collar has written it.

5.2 Structure
-------------

The collar is split into the modules listed below.

===================== ========================================================
Module                Contents
===================== ========================================================
``sm_collar``         port readiness, functional ports A and B, steering of
                      the functional and direct words, macro pin multiplexer,
                      spare-word registers
``sm_collar_test``    bus register, qualify, map and expand, macro input
                      register shared by March and direct operations, read
                      capture, compare and fail queue
``sm_collar_flight``  record of the transparent word in flight and its
                      restore after a core reset
``sm_collar_cmp``     two-stage compare and fail summary
``sm_addr_map``       step qualification and address scramble
``sm_data_expand``    physical background word
``sm_fail_queue``     per-slot fail summary queue
``sm_col_steer``      column repair placement, gather and compare mask
``sm_collar_spare``   four spare-word registers serving both ports
``sm_collar_ecc``     SECDED codec of both functional ports of an ECC slot,
                      encoder-path write data and decoded backdoor read
``sm_ecc_enc``        check-bit encoder
``sm_ecc_dec``        syndrome decoder and corrector
===================== ========================================================

Each port of the macro carries, in order of priority, the collar's own
restore after a core reset (port A), the registered March or direct
operation, or the functional request of the cycle. Functional ready is low
whenever one of the first two holds the port, so the multiplexer never has to
drop a request that was taken. The spare-word registers watch the macro pins
of both ports, so a spare word follows exactly what reached the macro, and
their read data replaces the macro's at the read latency.

5.3 Test pipeline
-----------------

The test path is registered. The stages are listed below, counted from the
cycle the operation leaves the sequencer's output register.

===== ================================================
Cycle Stage
===== ================================================
t     sequencer output register (broadcast)
t+1   collar input register
t+2   qualify, map and expand into the macro input register
t+3   macro read latency 1, delayed one stage
t+4   macro read latency 2, read data
t+5   read capture
t+6   compare result, fail summary, queue push
===== ================================================

A latency-1 collar delays its read data by one stage, so every collar presents
the result for one operation in the same cycle (``SM_CMP_LAT`` = 6). That fixed
compare latency makes the fail order across memories deterministic and lets the
failure capture find the address of a fail from its tag alone.

A March operation of a two-port slot runs on the port carried by the bus, and
a single-port slot runs every operation on port A. March words are physical.
Unless the test is raw, a March access at a spare-word address reaches the
spare register and the compare mask leaves out the cut bit (the repaired
column, or the spare column without one). Direct operations enter the macro
input register one cycle after their take, as logical words placed by the
steering, and their read data returns gathered at ``SM_DIR_LAT``.

5.4 Word in flight
------------------

``sm_collar_flight`` keeps the record of the transparent word on por_n: a
pending flag, the address, the port of the ARM read, the saved value and the
bits written while the read is outstanding. The record moves through the
phases below, counted from the ARM's macro cycle m.

============== ============================================================
Cycles         Record
============== ============================================================
m to m+L-1     functional writes of the word reach the array and their
               bits are also kept
m+L            v arrives on the ARM's port and the kept bits are laid over
               it
m+L to restore the record stands for the word: reads of either port get the
               saved value of their cycle at the functional read latency,
               writes are merged into it and kept off the array
restore        the engine's RESTORE writes the saved value with a
               same-cycle write of the other port merged in; the record
               clears after that edge
============== ============================================================

The engine's data for a RESTORE is not used. A core reset is seen through
the macro block, which covers it, so the record's registers take no data from
the core reset. During the block a record whose v has not arrived is dropped,
because every write of its window reached the array. Once v has arrived the
record may hold merged writes that the array never saw, so it is kept and
marked due. Both ports then stay not ready, and in the first unblocked cycle
the collar writes the saved value on port A, steered like a functional write.

The engine's operations pass through one macro input register for both
ports, so they reach the pins in the order taken, one per cycle at most. The
RESTORE of a word clears the record after its macro cycle, and the ARM of the
next word reaches the pins two cycles later at the earliest, on either port,
so the one record per collar hands over with a free cycle between the words.
The served-read data registers load only with their flags, to save power.

The read-valid stages of both functional ports, the read flag registers of an
ECC slot and the flags of reads served from the record are cleared by por_n
only. The ports stay ready until the macro block begins, and a read taken in
that last cycle returns its valid and data inside the core reset.

5.5 ECC codec
-------------

An ECC slot keeps its SECDED code inside the collar, on the logical side of the
repair steering. The steering, the spare-word registers and the record of the
word in flight therefore hold raw codewords, and a spare column can stand in
for a check-bit column. Each functional port has its own encoder in front of
its steering and its own decoder behind the record's serve multiplexer, so a
read of the word in flight is decoded from the saved codeword. A slot without
ECC generates none of this logic.

The decoder works in the cycle the macro data returns, and its data and flags
are registered behind it, so a functional read of an ECC slot returns
``R_m = L_m+1`` cycles after its take. The register stage is there because
the macro data arrives 9.4 ns into the cycle (``syn/sm_top.sdc``), too late
for the gather, the decoder and the wire across the die to reach the port in
the same cycle. The data register loads only when a read returns. The valid
and flag registers are on por_n like the read-valid stages in front of them,
and each flag register holds the flag of the returning read, so it is 0
outside the read-valid cycle. Every input the decoder takes in the return
cycle (column repair, spare register, record) is held on por_n, so a read
whose return falls into a core reset still decodes its own word.

The encoder forms each check bit as the XOR of the data bits of its row of the
check matrix. The decoder forms the syndrome and compares it with every data
column and every single check bit in parallel, so the correction is one
compare deep behind the syndrome. Both take the matrix from
``rtl/include/sm_ecc.vh``, whose functions ``sm_ecc_row`` and
``sm_ecc_column`` read the generated column table.

The read flags are not taken from the column compares. Every column of a Hsiao
code has odd weight, so the parity of the codeword equals the parity of the
syndrome and comes from one more XOR tree beside the syndrome trees. A nonzero
even syndrome is uncorrectable. An odd syndrome is looked up without its top
bit, which its parity fixes, in a table from ``sm_ecc_odd_corr_set`` whose rows
are split on the upper syndrome bits. The syndrome, parity and lookup are
formed for the macro data and for the early source (spare word or record)
apart, and the registered select between them comes last.

The paths of an ECC slot are listed below.

======================== =====================================================
Path                     Behaviour
======================== =====================================================
Functional write         With every data lane set the codeword is written
                         with every logical bit enabled. With no data lane
                         the mask is empty. Any other write is taken but
                         leaves the macro enable, the spare registers and the
                         record untouched, and raises ``ecc_partial`` for
                         its cycle.
Functional read          Decoded in the return cycle and registered, so the
                         data in bits 0 to k-1 and the flags come with the
                         read valid at ``L_m+1``. The flags are 0 in every
                         other cycle.
Raw March, in-field      The codec is bypassed and the whole codeword is
engine, raw backdoor     written and read.
Encoder-path March write The background's data bits are selected in front of
                         the encoder of the operation's port. The codeword
                         goes through that port's steering, or with RAW set
                         is written unsteered with the spare column's own
                         background bit.
Encoder-path compare     A second encoder in ``sm_collar_test`` builds the
                         expected codeword from the descriptor at stage t+4,
                         steers it by the same rule and registers it into
                         t+5, so ``SM_CMP_LAT`` is unchanged. The compare
                         mask is the usual one. A fail raises
                         ``ecc_enc_fail`` and is kept off the analyzer.
Decoded backdoor read    The word is read on the port that ``dir_port``
                         names. When it returns, that port's decoder output
                         replaces the physical word in the read capture, so
                         data and flags reach ``dir_rdata`` at
                         ``SM_DIR_LAT``.
======================== =====================================================

The decoder adds an XOR tree and an 8-bit compare to the path from
``mem_rdata`` to the read register and to the test pipeline's read capture.
The encoder adds an XOR tree and one multiplexer to the path from
``func_wdata`` to ``mem_wdata``.

5.6 ROM collar
--------------

``sm_rom_collar`` sits in front of each ROM macro. It has the modes of a RAM
collar and no write path. Its functional port drives the macro through a
combinational path in mission mode and in transparent mode, and its test
pipeline has the stages of section 5.3, so a test read issued on the bus in
cycle t has its data captured in cycle t+5 like any RAM read. The
signature register ``S`` takes the captured word at the end of cycle t+6
(``SM_CMP_LAT``), so ``S`` holds it from cycle t+7. The next value of ``S``
is the XOR network of interface section 18.3 applied to all ``D_r`` bits at
once. The network is a constant matrix built at elaboration by a constant
function that runs the bit-serial step on unit vectors, so the RTL holds no
table.

A direct read of the in-field engine (``SM_DOP_SREAD``) taken in cycle t is at
the macro pins in cycle t+1 and returns on ``dir_rdata`` in cycle t+4
(``SM_DIR_LAT``), and its word enters ``S`` at the end of that cycle. A
backdoor read (``SM_DOP_READ``) returns in the same way and never enters
``S``. The functional port is not ready in any cycle in which the macro input
register holds a test or direct read.

A compare is requested by the one-cycle ``sig_cmp``, which compares ``S`` with
``sig_expected`` as they are in that cycle and gives ``sig_done`` with
``sig_fail`` and the compared value ``sig_result`` in the next cycle. The
engines raise ``sig_cmp`` only after the last read of a stream has entered
``S``: the sequencer at least ``SM_CMP_LAT + 1`` cycles after the last read
left its output register, the in-field engine at least one cycle after the
last read's ``dir_rvalid``. ``sig_init`` sets ``S`` to 0xFFFFFFFF at the
start of a session or pass. A stream cut short by ABORT or a core reset gets
no ``sig_cmp``, and the core reset sets ``S`` to 0xFFFFFFFF. The engines never
raise ``sig_init`` while a read of the stream is in flight, and where the two
meet all the same ``sig_init`` wins and the read is dropped. A ``sig_cmp`` in
the cycle in which a read enters ``S`` compares ``S`` without that read.

6. Failure capture
==================

The compare reduces each failing read to a summary (tag, first failing bit,
multi-bit flag). The sequencer keeps a ring of 64 issued positions indexed by
tag, so the collars never send an address back. ``sm_fail_cap`` drains the
per-slot fail queues into the 64-record fail FIFO, oldest tag first and lowest
memory among equal tags, and fills in the address, element, background and
phase from the ring.

Issue is throttled by one hold signal. Hold rises when a fail queue passes its
high-water mark (16 entries, with room left for every operation in flight),
when the FIFO could overflow, when the issue tag runs ahead of the oldest
queued tag by the ring depth less the in-flight depth, and on the Nth fail.
Issued operations always complete, so nothing is lost, duplicated or replayed,
and the sequencer resumes exactly where it held.

The stop on the Nth fail takes two steps. The Nth fail since START or the last
accepted RESUME raises the hold two cycles after its compare result, and
``stopped`` (STATUS.STOPPED and the source of the STOP interrupt) follows in
the cycle after the hold first meets the sequencer's ``idle``. ``idle`` rises
``SM_INFLIGHT`` cycles after the last operation left the sequencer, so every
operation issued before the hold has by then been compared, counted and,
with LOG_EN, queued, and its fails belong to this stop. The next stop
therefore needs N new fails after the RESUME. ``stopped`` is set 9 cycles
after the cycle in which the last operation issued before the hold was on the
broadcast bus (t in section 5.3), which is 1 to 9 cycles after the hold rises
and 3 to 11 cycles after the compare result of the Nth fail. The scheduler lets go of the tokens of
a held session in the cycle in which the hold meets ``idle``, and the keeper's
release pulse follows in the cycle in which ``stopped`` is set. A stop with
nothing left to issue does not delay the end of the session, and the run then
ends with DONE and STOPPED both set, STOPPED first.

7. Scheduling and power
=======================

``sm_sched`` forms sessions under the programmed power budget with per-memory
weights and exclusion groups, taking the first member in round-robin order. A
loop pass ends only when every pending memory has been tested or dropped, so
no memory can starve and no ages are kept. It raises the quiesce requests with the quiesce mode, drops an owner that
does not acknowledge in time, and then requests the session weight from the
chip power manager all at once. It never holds tokens while waiting and never
asks for more while it holds some, so instances sharing one pool cannot
deadlock. The power manager grants in request order.

The scheduler works on one candidate list, the RAM slots followed by the ROM
slots (section 10.7). ``sm_sched_form`` picks the first member in two cycles
and, in parallel mode, scans the list once from it, one candidate a cycle,
wrapping at its end. A candidate of the other kind than the first member is
passed over.
``sm_sched_sum`` adds up the members' weights and takes their largest word
count and width in two register steps, after the quiesce drops.

``sm_sched_slot`` handles the sessions of a single memory: the transparent
sessions that the in-field engine requests and the test-mode slot of the
backdoor. Transparent sessions take their tokens from the same keeper as the
March sessions, which never run at the same time, and follow the hold limit
by holding the engine after its word in flight. Before the first grant and
between a hold's release and the new grant no word can be taken, so a low
word-idle level there means an accepted ABORT. The scheduler then stops
asking for tokens, and a request already outstanding is granted and handed
back by the keeper.

The token keeper inside the scheduler runs on the power-on reset. A core reset
alone therefore cannot lose track of tokens: the keeper returns what it holds
and, if a request is outstanding, takes the grant and returns it at once. A
programmable hold limit makes a long session pause, drain, release and request
again, which bounds how long another instance waits for the pool. After such a
release, or one on a hold, the scheduler requests again only while the
sequencer reports work left (an element with operations or pause cycles still
to run, or one that may still follow). A session whose last operation has run
therefore ends without a request, even when elements of no cycles follow it.
The sequencer still reports work in the cycle in which an ABORT is taken, and
leaves its issue state only at the end of that cycle, so the scheduler masks
the work-left level with the ABORT to raise no request after it.

8. Reset sequencing
===================

``sm_reset_ctrl`` synchronizes the power-on reset and samples the core reset
with clk flops that only the power-on reset clears. When the sampled core reset
goes low, the macro enables are blocked first and the core flops are reset one
cycle later. The core reset therefore never changes a macro pin or the
retained state close to a clock edge, which an asynchronous reset arriving near
the edge would otherwise do inside the macro's setup window. The cost is that
rst_n needs a running clock and takes effect at the fourth clock edge.

9. Naming
=========

Every signal declared inside a module starts with the prefix of its unit,
listed below. A signal that belongs to a pipeline stage ends in ``_s<n>``,
where ``n`` counts stages from the unit's input register (the broadcast bus
leaves the sequencer in stage 0). A register outside a pipeline ends in
``_q``, and its next value, where it has a wire of its own, in ``_d``.
Combinational signals outside a pipeline carry no suffix. Module ports are
named for what they carry, without a prefix, and the parent connects them to
the signal of the unit that drives them. Generate blocks start with ``g_``,
instances with ``u_``, and constants are in capitals. The wrappers keep their
few signals short, with ``sync_`` in ``sm_sync``, ``rst_`` in
``sm_reset_sync`` and ``ram_`` in ``sm_ram_2p``.

=================================== ==========
Unit                                Prefix
=================================== ==========
APB slave                           ``apb_``
Access manager                      ``acc_``
Register file and ROM               ``rf_``
Register decode                     ``rd_``
ROM slot registers                  ``rr_``
Reset sequencing                    ``rst_``
Sequencer, address and data gen     ``seq_``
Session scheduler and token keeper  ``sch_``
Memory collar and its submodules    ``col_``
ROM collar and its signature        ``rc_``
Failure capture and fail queues     ``fc_``
Redundancy analyzer                 ``bira_``
Repair registers and fuses          ``rep_``
Transparent in-field engine         ``te_``
TAP and its crossing                ``tap_``
=================================== ==========

10. Unit boundaries
===================

10.1 Register targets
---------------------

``sm_access`` passes every register access that is not a backdoor register to
``sm_reg_decode``, which hands it to one target by address: the repair unit
for 0x200 to 0x23F and 0x300 to 0x4FF, the in-field engine for 0x240 to
0x27F, ``sm_ecc_regs`` for 0x280 to 0x2FF, ``sm_rom_regs`` for 0x500 to
0x56F, and the register file for every other offset. Each target has the
protocol of the register file. It takes an access in the cycle ``valid`` is
high (it is always ready) and answers in the next cycle with ``rvalid``,
``rdata`` (0 unless a read hits) and ``err``.

Each target instantiates ``sm_reg_target`` for this protocol. It aligns the
address to the word, forms the write strobe and the byte-lane mask, and
registers the answer. The target decodes the word and returns whether it
hits, whether it is read-only or locked, the lock condition, a refused
command and the read value. An access is refused with ``err`` when it hits
no register (unless it is a write without byte lanes), or when it writes a
read-only register, a locked register while the lock is set, or a refused
command.

The answers of the targets are merged with an OR, since each answers only the
access it took. Until the in-field engine is built, ``sm_reg_decode`` is
instantiated with ``TE_PRESENT`` at 0 and sends the engine's window to the
register file, which refuses every offset there with PSLVERR.

10.2 Repair, analyzer and collar
--------------------------------

The signals between the repair unit, the analyzers and the collars are listed
below. Per-memory buses have a fixed stride per slot.

============================ ========= ===========================================
Signal                       From      Meaning
============================ ========= ===========================================
``rep_word_valid`` [S*4]     repair    spare-word entry valid
``rep_word_addr`` [S*4*14]   repair    spare-word entry logical address
``rep_col_valid`` [S]        repair    spare column in use
``rep_col_bit`` [S*7]        repair    physical bit the spare column replaces
``rep_raw``                  repair    REPAIR_MODE.RAW, steering off in the March path
``rep_loading``              repair    fuse load in progress, functional ports held
``rep_busy``                 repair    merge or program in progress
``rep_bira_en``              repair    REPAIR_MODE.BIRA_EN
``rep_bira_clear``           repair    one-cycle pulse, analyzers cleared
``rep_event``                repair    one-cycle pulse, REPAIR interrupt
``rep_load_alarm``           repair    OR of LOAD_ERR, into ``infield_alarm``
``col_bira_valid`` [S]       collar    failing compare, one per cycle at most
``col_bira_addr`` [S*14]     collar    its logical address
``col_bira_vec`` [S*73]      collar    physical bits that differ under the mask
``bira_feasible`` [S]        analyzer  some candidate is feasible
``bira_col_valid`` [S]       analyzer  chosen candidate takes a new column
``bira_col_bit`` [S*7]       analyzer  its physical bit
``bira_word_valid`` [S*4]    analyzer  chosen new spare words, packed from 0
``bira_word_addr`` [S*4*14]  analyzer  their logical addresses
============================ ========= ===========================================

The analyzer's outputs account for every fail taken at least four cycles
before. The collar instantiates ``sm_collar_spare``, which holds the four
spare registers of its slot and serves both macro ports, and
``sm_col_steer``, which places a logical word on the physical bits around a
repaired column and gathers it back.

``sm_repair`` holds the entries of all 16 memories on por_n and reads them out
as static configuration. Each entry, spare word or column, is an
``sm_repair_entry``, which a fuse load fills as fused, a merge as not fused,
and a program marks as fused. ``sm_repair_fuse`` runs the fuse load on por_n
and the program sequence on the core reset, and keeps FUSE_USED, which both
of them advance. The merge is a single write of every repairable memory's
entries. ``sm_repair`` and ``sm_tengine`` take STATUS.BUSY from the register
file's ``run_busy`` output, the same bit that STATUS reads.

A core reset or a timeout drops the program request in progress and leaves
its entry not fused. The macro can still program a withdrawn COMMIT request,
which the block cannot see, so the next PROGRAM can write a second committed
record of the entry. The load takes such a record as a duplicate without an
error (interface section 13.3), and it tests for a duplicate before it looks
for a free spare.

``sm_col_steer`` is combinational. It has the ports below, where c is
``col_bit`` when ``col_valid`` is set and ``D_m`` otherwise.

============== === ===== ======================================================
Port           Dir Width Meaning
============== === ===== ======================================================
``col_valid``  in  1     spare column in use
``col_bit``    in  7     physical bit it replaces
``raw``        in  1     REPAIR_MODE.RAW, used for ``cmp_mask`` only
``log_wdata``  in  72    logical write data, bits from ``D_m`` up ignored
``log_mask``   in  72    logical bit mask, bits from ``D_m`` up ignored
``phys_wdata`` out 73    bit i below c at i, from c up at i+1, bit c at 0
``phys_wmask`` out 73    the mask placed the same way, bit c and bits above
                         ``D_m`` at 0
``phys_rdata`` in  73    physical read word
``log_rdata``  out 72    gathered logical word, bits from ``D_m`` up at 0
``cmp_mask``   out 73    test compare mask: bits 0 to ``D_m``, less bit c
                         unless ``raw``
============== === ===== ======================================================

``sm_collar_spare`` takes one access per port and cycle, as listed below for
port A. Port B has the same ports with the prefix ``b_``. The registers and
the read pipes are on por_n, so the collar must give it enables that the core
reset has already blocked.

============== === ===== ======================================================
Port           Dir Width Meaning
============== === ===== ======================================================
``word_valid`` in  4     the slot's spare-word entries
``word_addr``  in  56    their logical addresses, entry k at ``[k*14 +: 14]``
``a_en``       in  1     the access reaches the macro in this cycle
``a_we``       in  1     write
``a_addr``     in  14    logical address
``a_wdata``    in  73    physical write data
``a_wmask``    in  73    physical bit mask
``a_steer``    in  1     repair applies, 0 for a raw March operation
``a_hit``      out 1     the access meets a valid entry in this cycle
``a_rd_hit``   out 1     a read that hit, ``L_m`` cycles after its take
``a_rd_data``  out 73    the register as the read found it, 0 without a hit
============== === ===== ======================================================

10.3 In-field engine, scheduler and collar
------------------------------------------

The signals of the in-field engine are listed below.

============================ ========= ===========================================
Signal                       From      Meaning
============================ ========= ===========================================
``te_sess_req``              engine    level, a transparent session is wanted
``te_sess_slot`` [4]         engine    its memory, stable while requested
``sch_te_grant``             scheduler level, the session is live (quiesce
                                       acknowledged, tokens granted)
``sch_te_qtimed``            scheduler one-cycle pulse, the owner timed out and
                                       the request is dropped
``sch_te_hold``              scheduler level, pause after the word in flight
``te_word_idle``             engine    level, no taken word short of its RESTORE,
                                       no ROM read short of ``S``, and no
                                       session short of its end once it has
                                       nothing left to issue (a fully read ROM
                                       pass, or any session after an accepted
                                       ABORT)
``te_sess_done``             engine    one-cycle pulse, the session ends
``sch_slot_transparent`` [S] scheduler the memory is in transparent mode
``te_busy``                  engine    TE_STATUS.BUSY
``te_done_event``            engine    one-cycle pulse, TE_DONE interrupt
``te_fail_event``            engine    one-cycle pulse, TE_FAIL interrupt
``te_alarm``                 engine    OR of TE_FAIL
``te_rec_valid``             engine    in-field fail record offered
``te_rec_data`` [46]         engine    the record in FIFO layout
``fc_te_rec_ready``          capture   the record is taken in this cycle
============================ ========= ===========================================

The backdoor and the engine share the collars' direct-access port, whose
operation codes are in ``sm_defs.vh``. They never meet, because the backdoor
needs test mode and the engine transparent mode, and the top takes the
engine's request while ``te_busy`` is set. Read data of every direct read
returns ``SM_DIR_LAT`` cycles after the take, as a logical word.

10.4 Redundancy analyzer
------------------------

``sm_bira`` is placed once per memory with the parameter ``SLOT``, from which
it takes the data width ``D`` of ``sm_config.vh``. It takes one fail per
cycle and never holds the March. Its ports are listed below. The control
state is reset asynchronously by ``rst_n``.

==================== ===== ===== ================================================
Port                 Dir   Width Meaning
==================== ===== ===== ================================================
``clk``              in    1     core clock
``rst_n``            in    1     core reset, active low
``clear``            in    1     one-cycle pulse, empties the analysis
``enable``           in    1     REPAIR_MODE.BIRA_EN, fails are taken
``raw``              in    1     REPAIR_MODE.RAW, new columns may be proposed
``fail_valid``       in    1     failing compare
``fail_addr``        in    14    its logical word address
``fail_vec``         in    73    physical bits that differ, bit ``D`` is the
                                 spare column, bits above it are 0
``prior_word_valid`` in    4     spare-word entries in use
``prior_word_addr``  in    4x14  their logical addresses
``prior_col_valid``  in    1     spare column in use
``prior_col_bit``    in    7     physical bit it replaces
``feasible``         out   1     some candidate is feasible
``col_valid``        out   1     the choice takes a new column
``col_bit``          out   7     its physical bit, 0 without a new column
``word_valid``       out   4     new spare words, packed from 0
``word_addr``        out   4x14  their addresses, 0 where not valid
==================== ===== ===== ================================================

The analyzer has four register stages: the fail input, the analysis state,
the choice and the outputs. The outputs in cycle t+4 account for every fail
taken up to cycle t. After a reset or a clear they show the empty analysis,
which is feasible with no words and no column. A clear drops every fail taken
in its own cycle or before.

The analysis state holds the first five distinct words that fail at a data
bit, each marked single while all its fails were the same one data bit. Such a
word proposes that bit as a new column when it is among the first ``k+1``
words, where ``k`` is the number of free spare words. Each of the five column candidates keeps a list of up to four further
words that it leaves uncovered, with an overflow flag. A word that enters the
table leaves every list. Until the table is full, the lists take only words
that failed at the spare column alone, which no column covers, so a candidate
proposed late finds its list complete. With a prior column, candidate 0 is
that column and is live from the start.

The no-column candidate needs every table word. A column candidate needs the
table words that are not single at its bit, plus its list. Any feasible
column leaves one of the first ``k+1`` data-failing words fully covered, and
that word then proposed it, so the choice is exact. Every address field is
written only while its entry is invalid. The output stage therefore reads the
addresses one cycle after the choice that selected them.

10.5 ECC registers and backdoor
-------------------------------

``sm_ecc_regs`` holds the four sticky registers and the ECC_GEOM table. The
collar flags of both ports, the refused partial writes and the encoder-path
fails are registered once, masked with the ECC flags of the slot table, and
then set the sticky bits. A flag raised in cycle t is in its sticky bit from
cycle t+2, so a register read, which samples in its setup cycle, sees it when
it starts in cycle t+3 as the interface requires. The same registered events
form ``ecc_event``, which sets INT_STATUS.ECC in the register file one cycle
later. The encoder-path bits are cleared by ``cmd_start``, the pulse that
also clears SLOT_FAIL and FAIL_CNT in the failure capture. ECC_GEOM and GEOM
bit 29 are constants of the slot table, built at elaboration.

The register file checks the encoder-path rules of START, for which it takes
``bira_en`` (REPAIR_MODE.BIRA_EN) from the repair unit, and drives MODE.ENC_PATH
to every collar as ``enc_path``. MODE is locked while BUSY, so the bit is
stable through a run.

``sm_access`` keeps BD_FLAGS beside the other backdoor registers. DECODE and
PORT are latched with the command and checked in the cycle after it, with the
rules of interface section 17.7, against the ECC and two-port flags of
the slot table. A decoded read is sent as ``SM_DOP_DREAD`` with ``dir_port``
selecting the decoder, and the collar returns the decoded data on
``dir_rdata`` with ``dir_corr`` and ``dir_uncorr`` in its ``dir_rvalid``
cycle. The top passes ``dir_port`` from the in-field engine while it is busy
and from the backdoor otherwise. The table below lists the ECC ports of each
unit.

================= ============================ ====== =============================================
Unit              Port                         Dir    Meaning
================= ============================ ====== =============================================
``sm_regfile``    ``enc_path``                 out    MODE.ENC_PATH, to every collar
``sm_regfile``    ``rep_bira_en``              in     REPAIR_MODE.BIRA_EN, for the START rule
``sm_regfile``    ``ecc_event``                in     sets INT_STATUS.ECC
``sm_ecc_regs``   ``corr_a``, ``corr_b``       in     corrected read flag of each port, per slot
``sm_ecc_regs``   ``uncorr_a``, ``uncorr_b``   in     uncorrectable read flag of each port, per slot
``sm_ecc_regs``   ``partial``                  in     partial write refused, per slot
``sm_ecc_regs``   ``enc_fail``                 in     failing encoder-path compare, per slot
``sm_ecc_regs``   ``start``                    in     accepted START, clears ECC_ENC_FAIL
``sm_access``     ``dir_op``, ``dir_port``     out    direct operation and the port of a decoded read
``sm_access``     ``dir_corr``, ``dir_uncorr`` in     flags of a decoded read, per slot
================= ============================ ====== =============================================

10.6 ROM collar
---------------

The ports of ``sm_rom_collar`` (parameter ``ROM``, the row of the ROM table)
are listed below. The top places one collar for each row of the ROM table
inside ``sm_rom_slots``, which also forms ``sig_init`` and ``sig_cmp``. The collar takes the broadcast bus and the direct port of
a RAM collar with the fields a read needs, and the top forms ``sel``,
``test_mode``, ``transparent``, ``sig_init`` and ``sig_cmp`` of each ROM from
the scheduler's and the in-field engine's candidate index.

======================== ===== ===========================================================
Port                     Dir   Meaning
======================== ===== ===========================================================
``clk``                  in    core clock
``por_n``                in    power-on reset, on the functional read-valid stages only
``rst_n``                in    core reset
``core_block``           in    macro block of the core reset, ports not ready
``sel``                  in    the ROM is a member of the running ROM session
``test_mode``            in    the owner has acknowledged a destructive quiesce
``transparent``          in    the owner has acknowledged a transparent quiesce
``bus_valid``            in    broadcast operation valid
``bus_op`` [2]           in    operation, reads of ``SM_BOP_READNC`` only in a ROM session
``bus_addr`` [14]        in    word address, qualified by ``bus_addr < N_r``
``func_req``             in    functional read request
``func_addr`` [14]       in    functional read address
``func_ready``           out   functional port can take a request
``func_rvalid``          out   functional read valid, ``L_r`` cycles after the take
``func_rdata`` [72]      out   functional read data, zeros from bit ``D_r`` up
``mem_en``               out   macro read enable
``mem_addr`` [14]        out   macro address
``mem_rdata`` [72]       in    macro read data
``dir_req``              in    direct read request (backdoor or in-field engine)
``dir_op`` [3]           in    ``SM_DOP_READ`` or ``SM_DOP_SREAD``
``dir_addr`` [14]        in    direct read address
``dir_ready``            out   the direct port can take a request
``dir_rvalid``           out   direct read data valid, ``SM_DIR_LAT`` cycles after the take
``dir_rdata`` [72]       out   direct read data, zeros from bit ``D_r`` up
``sig_init``             in    one-cycle pulse, ``S`` to 0xFFFFFFFF
``sig_cmp``              in    one-cycle pulse, compare ``S`` with ``sig_expected``
``sig_expected`` [32]    in    ROM_EXP of this ROM
``sig_done``             out   one-cycle pulse, the cycle after ``sig_cmp``
``sig_fail``             out   with ``sig_done``, ``S`` differed from ``sig_expected``
``sig_result`` [32]      out   with ``sig_done``, the compared value of ``S``
======================== ===== ===========================================================

A bus read enters the test pipeline only while ``sel`` and ``test_mode`` are
both high, and a direct read only while ``test_mode`` (backdoor) or
``transparent`` (in-field engine) is high, so no test read reaches the macro
in mission mode. ``dir_ready`` is high in test mode and in transparent mode
except in the cycle after a direct take and in the cycle after a qualified
bus read, in each of which the macro input register is loaded for the next
cycle. In transparent mode it is also low while the macro input register
still holds a bus read qualified just before test mode ended, so that a
mission read never waits two cycles across the change of mode. The in-field engine never takes in two cycles in a row, so this costs
it nothing.

10.7 ROM slots in the units
---------------------------

Inside the block a candidate index c runs over the RAM slots and then the ROM
slots, so c below ``S`` is RAM slot c and c from ``S`` up is ROM ``c - S``
(``C = SM_CANDS``, index width ``SM_CAND_W``). Every per-memory vector of the
scheduler is a candidate vector of ``C`` bits, and the top concatenates the
RAM part from the register file with the ROM part from ``sm_rom_regs`` as
``{rom, ram}``. The ROM registers of interface section 18.7 are a fifth
register target, ``sm_rom_regs``, which ``sm_reg_decode`` selects for 0x500
to 0x56F. The signals that the ROM slots add or widen are listed below,
where ``R`` is ``SM_ROMS``.

============================== ========== ===============================================
Signal                         From       Meaning
============================== ========== ===============================================
``slot_weight`` [C*4]          top        scheduler weights, RAM then ROM
``slot_group`` [C*4]           top        scheduler groups, one group space
``slot_enable`` [C]            top        scheduler enables
``rf_testmode_slot`` [5]       regfile    TESTMODE as a candidate index
``sch_sess_mask`` [C]          scheduler  session members
``sch_sess_rom``               scheduler  with ``sess_valid``, the session is of ROMs
``sch_sess_words``             scheduler  for a ROM session the largest ``N_r``
``sch_slot_sel`` [C]           scheduler  member of the running session
``sch_slot_test`` [C]          scheduler  destructive quiesce acknowledged
``sch_slot_transparent`` [C]   scheduler  transparent quiesce acknowledged
``quiesce_req/mode/ack`` [C]   scheduler  split by the top into the RAM and ROM pins
``sch_unsched`` [C]            scheduler  UNSCHED, then ROM_UNSCHED
``sch_qtimed`` [C]             scheduler  QTIMED, then ROM_QTIMED
``sch_slot_done`` [S]          scheduler  SLOT_DONE, RAM slots only
``te_sess_slot`` [5]           engine     candidate of the in-field session
``seq_rom_sig_init`` [R]       sequencer  one-cycle pulse, ROM session starts
``seq_rom_sig_cmp`` [R]        sequencer  one-cycle pulse, key-on compare
``te_rom_sig_init`` [R]        engine     one-cycle pulse, in-field pass starts
``te_rom_sig_cmp`` [R]         engine     one-cycle pulse, in-field compare
``rc_sig_done`` [R]            ROM collar one-cycle pulse, compare made
``rc_sig_fail`` [R]            ROM collar with ``sig_done``, mismatch
``rc_sig_result`` [R*32]       ROM collar with ``sig_done``, compared signature
``te_dir_req`` [C]             engine     direct request per candidate
``acc_dir_req`` [C]            access     direct request per candidate
``col_dir_ready``,             collars    per candidate, ROM data at stride 72
``col_dir_rvalid``,
``col_dir_rdata``
``te_start``                   engine     one-cycle pulse, TE START accepted
``te_rom_qtimed`` [R]          engine     one-cycle pulse, in-field ROM timed out
``rr_rom_enable`` [R]          ROM regs   ROM_CFG.ENABLE
``rr_rom_weight`` [R*4]        ROM regs   ROM_CFG.WEIGHT
``rr_rom_group`` [R*4]         ROM regs   ROM_CFG.GROUP
``rr_rom_exp`` [R*32]          ROM regs   ROM_EXP, the collars' ``sig_expected``
``rr_rom_te_slots`` [R]        ROM regs   ROM_TE_SLOTS
``rr_rom_fail``                ROM regs   OR of ROM_FAIL, for STATUS.PASS
``rr_te_alarm``                ROM regs   OR of ROM_TE_FAIL, into ``infield_alarm``
============================== ========== ===============================================

The top forms ``sig_init`` and ``sig_cmp`` of ROM r as the OR of the
sequencer's and the engine's pulses, which never meet because a key-on run and
an in-field run never overlap. ``sm_rom_regs`` notes which of the two raised
``sig_cmp`` and, with ``rc_sig_done`` in the next cycle, updates ROM_DONE,
ROM_FAIL and ROM_SIG for a key-on compare or ROM_TE_FAIL and ROM_TE_SIG for an
in-field one, so the registers hold the verdict from the second cycle after
``sig_cmp``. The sequencer raises ``sess_done`` of a ROM session no earlier
than that cycle, and the engine ends a ROM pass no earlier, so every ROM
verdict is final before DONE. ROM_DONE is therefore set by a compare, and a
session cut before its last read compares nothing and sets no done bit.

The sequencer runs the signature program for a session with ``sess_rom`` set.
It raises ``seq_rom_sig_init`` for the members before the first read leaves
its output register and ``seq_rom_sig_cmp`` at least ``SM_CMP_LAT + 1``
cycles after the last read left it. The engine raises ``te_rom_sig_init``
before its first take and ``te_rom_sig_cmp`` at least one cycle after the last
read's ``dir_rvalid``, and it takes ``rc_sig_done`` and ``rc_sig_fail`` for
TE_STATUS.FAIL, TE_FAIL_ADDR and the TE_FAIL interrupt only from the ROM of
its own compare, in the cycle after its ``te_rom_sig_cmp``, and ignores any
other. The register file takes
``rr_rom_enable`` for the START rules and ``rr_rom_fail`` with the candidate
vectors ``sch_unsched`` and ``sch_qtimed`` for STATUS.PASS and the QTIMEOUT
interrupt. The access manager decodes BD_ADDR.ROM and drives the ROM bits of
``acc_dir_req``. Where TESTMODE or BD_ADDR names a RAM slot or a ROM that is
not built, the register file and the access manager use the index 31, which
matches no candidate, so that no quiesce is raised and the backdoor command is
refused as one whose memory is not in test mode. In the four-slot build this
keeps a RAM slot number from 4 up away from ROM 0, whose candidate is 4.

11. TAP and its crossing
========================

11.1 TAP controller
-------------------

``sm_tap`` runs on tck and holds the 16-state controller, the 4-bit
instruction register and one 46-bit shift register that serves every data
register. A shorter register takes tdi at its own top bit, and the bits above
it stay 0. Capture and shift act on the rising edge, and ``tdo`` and
``tdo_en`` are registered on the falling edge. In Update-DR of ACCESS with GO
set, the falling edge latches WRITE, ADDR and WDATA into the update stage,
and a one-cycle post leaves at the first rising edge after the edge that ends
Update-DR. Capture-DR of STATUS likewise raises a one-cycle clear of
CORE_RESET at the first rising edge after the capture edge.

The controller, the instruction and shift registers and the output flops are
reset by trst_n and by por_n, which enters the tck domain through
``sm_reset_sync``. trst_n has no synchronizer on them. It is released with
tms high, and Test-Logic-Reset is then its own next state, so a release close
to a tck edge cannot move the controller. The update stage and the post are
on por_n alone (section 11.3).

11.2 Handshake
--------------

``sm_tap_cdc`` carries one access at a time with a four-phase handshake. Only
single-bit levels pass through the ``sm_sync`` wrappers. The multi-bit values
are held stable by their owner while the qualifying level is high and are
read only after that level has been synchronized. The signals that cross are
listed below.

============================================ ====== ================= ==========================================
Signal                                       From   Crossing          Meaning
============================================ ====== ================= ==========================================
``tap_req_q``                                TAP    ``sm_sync``       access posted, held until answered
``tap_write_q``, ``tap_addr_q``,             TAP    held              stable from before the request rises
``tap_wdata_q``                                                       until it falls
``tap_ack_q``                                core   ``sm_sync``       answer ready, held until the request falls
``tap_rsp_rdata_q``, ``tap_rsp_err_q``       core   held              stable while the acknowledgement is high
``tap_flag_q``                               core   ``sm_sync``       core reset not yet acknowledged
``tap_flag_sync``                            TAP    ``sm_sync``       acknowledgement of the flag
============================================ ====== ================= ==========================================

A post loads the held registers and raises the request. The core side raises
``tap_valid`` to ``sm_access`` once it sees the request, keeps it until
``tap_rsp_valid``, loads the answer and raises the acknowledgement. The TAP
side then loads the answer into the ACCESS capture and drops the request, and
the core drops the acknowledgement when it sees the request low. DONE reads 1
when both levels are low. Each of the four phases costs one synchronizer, so
an access takes a few tck cycles beyond the access manager's own answer time.
The bound is in section 16.2 of the interface specification.

11.3 Resets
-----------

The TAP side of the handshake is cleared by por_n alone, so trst_n never
touches an access in flight. On the core side the flops that record a low
request level, the issue and the acknowledgement are on the core reset. The
synchronizers and the flag are on por_n, so the core never sees a request
level that its own reset made up, and the answer registers have no reset, so
a reset in either domain never changes an answer while the TAP side may be
sampling it.

The core-reset flag rises while the core is in reset. The TAP side sets
CORE_RESET at every edge the synchronized flag is high, ends a pending
request with RESET and drops it, and sends the flag back. The core drops the
flag only after it has left reset and seen the flag returned, and at that
edge it also clears the bit that records a low request level. It takes no
request while the flag is up. A reset that starts while the last return is
still high is kept and raised once the return falls. As a result a request
that the TAP ends with RESET is never taken after the reset, no request is
taken twice, and an access whose answer reaches the TAP before the flag keeps
its own status.

trst_n is the one reset that crosses unsynchronized into logic it does not
clear. The update stage, the post and the CORE_RESET clear are on por_n, and
they load from the controller and the instruction and shift registers, which
trst_n can clear at any moment. A flop that samples such a clear can take the
old value in some bits and the cleared one in others, and the core would then
run an access whose address, data or WRITE bit was never shifted. A reset on
trst_n for the update stage would in turn lose an access that was already
posted. The TAP therefore keeps a live flag, which trst_n clears and every
rising tck edge sets, and passes it to the por_n side through two flops, the
first on the rising and the second on the falling edge. The post and the
clear leave only if the flag was set just before the edge that ends Update-DR
or Capture-DR, which means that trst_n stayed high from the rising edge that
entered that state. The fields were latched at the falling edge in between,
so the access is either posted whole or not at all. With the second stage on
the falling edge, the post leaves one rising edge after the edge that ends
Update-DR, and each stage still has half a tck period to settle.

The table below gives the result of a trst_n assertion against E, the rising
edge that ends Update-DR of ACCESS with GO set.

======================================== ===============================================
trst_n asserted                          Result
======================================== ===============================================
before the edge that enters Update-DR    the scan never reaches Update-DR, no post
after that edge and before E             no post, and DONE, status and read data kept
within the setup and hold window of E    the access posted whole at E + 1, or no post
after E                                  the access posted whole at E + 1 and completed
======================================== ===============================================

A trst_n assertion in Capture-DR of STATUS leaves CORE_RESET set, and one
after the capture edge lets it clear. Because the clear acts one edge after
the capture, the crossing keeps a core-reset flag seen at the capture edge
past the clear.

12. In-field engine
===================

``sm_tengine`` holds the TE registers, picks the memories of TE_SLOTS one at
a time and asks the scheduler for a transparent session for each. The word
pipeline is ``sm_te_word``. It issues the four operations of a word (ARM,
CPL, CHECK and RESTORE) on the collar's direct-access port in that order, each
in the first cycle that ``sm_te_share`` allows and its own rule below permits.
The share module keeps a down-counter per allowed operation, loaded with the
window length at each take, so an operation is allowed exactly when fewer than
N takes lie within the last W cycles and none in the cycle before.

Read data returns ``SM_DIR_LAT`` cycles after the take at either read
latency, so the word unit keeps a four-stage delay line of its ARM and CHECK
takes instead of waiting for the valid. The rules of each operation are
listed below.

========= ==================================================================
Operation Issued
========= ==================================================================
ARM       session granted, no hold, no ABORT, words left, record rule met
CPL       once v has been registered, five cycles after the ARM at the
          earliest, so the read path of the collars never feeds the CPL
          write data in one cycle
CHECK     at the share
RESTORE   at the share
========= ==================================================================

At the peak a word takes 11 cycles, measured by the unit test ``peak``
(``make test``, tengine bench) at shares of 16 in 16, 4 in 11, 8 in 22 and
1 in 1.

The CHECK data is compared with the complement of the value read by ARM in an
instance of the collars' two-stage compare ``sm_collar_cmp``, five cycles
after the CHECK take. The compare therefore finishes after the RESTORE has
been issued, and the value register is still valid because the next word's v
loads four cycles after the CHECK data at the earliest. The address and port
of the CHECK are held for the fail status and the record.

Fail records wait in two record registers. A record is offered once its
compare has finished and its word's RESTORE has been taken. The next ARM is
held while a record waits and either the last compare is still pending or
the waiting record is the last word's own, so at most two records ever wait
and none is lost while the FIFO is full.

The word-idle level is a register cleared by the ARM take and set at the end
of the RESTORE's macro cycle, with the ARM take itself also pulling the
output low. The session ends when the level is high and no further word
is due. The run then waits in its finish state until no compare is pending
and no record waits before it sets DONE and clears BUSY.

From the cycle in which an ABORT is accepted, the output to the scheduler
stays low until the session ends, in RAM sessions and ROM passes alike, and
also while the session still waits for its first grant. The drain of a hold
therefore never ends in or after that cycle, and the session ends inside the
hold and releases its tokens together with its quiesce request. A session
not yet granted raises no token request from that cycle on.
The accept pulse is taken straight from the register write decode, which
gives a combinational path from the decode to the token keeper's request
flop. The engine's own session end uses the level without this term.

The ROMs of ROM_TE_SLOTS are picked after the last RAM slot of the list, and
``sess_slot`` then carries the candidate index ``S + r``. ``sm_te_rom`` runs
the pass. It raises ``sig_init`` in the first request cycle of the session,
before any read can be taken, and then takes one ``SM_DOP_SREAD`` read per
share slot, stepping the address up to ``N_r-1`` and back down to 0. The
address and direction are held across a hold, so the pass goes on at the
next word after the new grant. Its takes enter the same share window as the
word pipeline's, through the share module inside ``sm_te_word``. A four-stage
delay line of the takes marks the reads not yet in the collar's ``S``, and the
word-idle level is low while it holds a read or a read is being taken. Once
the pass has taken every read, the level stays low until the session ends,
so a hold that comes after the last take never ends its drain. The pass then
keeps its tokens and releases them with its quiesce request at its end, with
no new request.

The compare is raised in the first cycle in which every read has been taken
and the delay line is empty, one cycle after the last read's ``dir_rvalid``.
``sig_done`` and ``sig_fail`` of that ROM are registered in the next cycle,
which gives the TE_FAIL event and the fail status, and the session ends in
the cycle after that, so ROM_TE_FAIL and ROM_TE_SIG are final before the
session's quiesce falls. On ABORT a pass whose every read was taken still
waits for its compare, and any other pass ends as soon as its reads have
returned, with no compare. The ROM outcome never sets TE_FAIL or the
engine's alarm, which stay those of the RAM slots, and no record is made.
