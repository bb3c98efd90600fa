=============================
Stewartia-MBIST design review
=============================

1. Method
=========

The architecture plan was reviewed against the requirements before design
work, from the requirements and the plan alone. Concrete cases were traced
through it (requests meeting on one state, full queues, errors and resets in
mid-operation) and its budgets were recomputed. A second reading of the plan
against the requirements added the cases of section 3, and the later changes
of the plan were reviewed against the requirements as well (sections 5 to 8).
Every finding of those sections held for the plan and changed it. Section 4
lists the findings of the build. A row whose covering test does not exist yet
says so.

2. First review
===============

The findings of the first review are listed below with their severity, fix
and covering test or run.

===== ============================================== ======== ============================================== ==========================================
Row   Failing case                                   Severity Fix                                            Covered by
===== ============================================== ======== ============================================== ==========================================
R1    A mission read of the transparent word meets   serious  The collar serves a read of the word in flight ``te_inflight`` (functional reads and
      the complement write, waits, and then waits             from the saved value and merges a write into   writes of the word in flight in every
      again for a restore, so it waits two cycles             it. The restore stays a scheduled operation.   phase from both ports, waits and false
      and a later check read raises a false alarm.                                                           alarms checked), ``te_share_traffic``.
R2    A core reset alone during a transparent word   serious  The in-flight record is on por_n and the       ``te_core_reset_l1``, ``te_core_reset_l2``
      leaves the complement in mission memory.                collar writes a pending restore before its     (rst_n at each phase of a word, every word
                                                              port becomes ready.                            checked afterwards).
R3    A reset of one clock domain alone lets the TAP serious  Sticky core-reset flag in the TAP domain, the  TAP unit tests ``tap_trst_mid``,
      crossing accept, repeat or corrupt an access.           core takes a request only after seeing its     ``tap_core_reset_mid``,
                                                              level low since its reset, trst_n keeps the    ``tap_both_reset_mid``, ``tap_por_mid``,
                                                              held address and data.                         and at the top ``tap_reset_trst``,
                                                                                                             ``tap_reset_core``, ``tap_reset_por``,
                                                                                                             ``reset_trst_in_program`` (trst_n just
                                                                                                             after a TAP post of PROGRAM, which runs
                                                                                                             exactly once). Rule in interface section
                                                                                                             16.3.
R4    A core reset alone reloads the fuses and drops serious  Repair registers and spare-word data are on    Repair unit bench: ``repair_load_reset``
      soft repair, so the port returns the faulty             por_n. The fuse load runs after por_n only.    (no reload), ``repair_merge`` (merged
      word.                                                                                                  entries kept). Top level:
                                                                                                             ``repair_core_reset_keeps`` (soft repair,
                                                                                                             core reset alone, re-test) and
                                                                                                             ``repair_load_reset``.
R5    A session stopped on a fail keeps its tokens,  serious  A held session releases its tokens once its    ``sched_stop_tokens``,
      and another instance's token wait has no                operations drain and requests again before     ``sched_hold_limit``, scheduler unit
      bound.                                                  resuming. Grants are in request order and a    bench, request-order power manager model.
                                                              hold limit bounds the wait (see S5).           ``dual_stop_release``,
                                                                                                             ``dual_hold_limit``, ``dual_rand_pool``
                                                                                                             (stops, loops and in-field sessions on
                                                                                                             both instances, pool total, grant order
                                                                                                             and aging bound checked every cycle).
R6    At read latency 2 a spare-word read returns    serious  The spare hit and value are sampled at issue   ``repair_spare_read_write`` (March C- and
      data written after it.                                  and delayed by the read latency in both paths. a functional read then write of spare
                                                                                                             words loaded from fuses on latency-2
                                                                                                             slots), ``repair_wafer_sort`` (re-test
                                                                                                             after soft repair, latency-2 slots
                                                                                                             included), spare bench ``dv/unit/spare``.
R7    One quiesce request cannot tell the owner to   serious  A per-slot ``quiesce_mode`` output, stable     Owner model checks the mode on every
      stop or to keep running.                                while the request is high.                     request in all top-level tests,
                                                                                                             destructive in the March tests and
                                                                                                             transparent in the ``te_*`` tests, and
                                                                                                             both kinds on two instances in
                                                                                                             ``dual_rand_pool``.
R8    A complement sweep to the next power of two    serious  Each collar pairs step i with N_m-1-i of its   ``march_test_time``,
      breaks the test-time bound, and a smaller               own count; the engine runs ceil(N/2) steps of  ``march_corner_1000``,
      memory sees no complement pairs.                        the largest count.                             ``march_ucode_rand`` (per-slot access
                                                                                                             stream checked), sequencer unit bench.
R9    Running a full March sweep for each of the     serious  The reference model derives each map's fail    Analyzer bench ``dv/unit/bira`` and
      20,000 repair maps cannot fit the CI time.              stream from its defect list and the analyzer   ``make bira-maps`` (100,000 maps, none
                                                              bench runs the maps back to back.              unsound, all agreeing), top-level sample
                                                                                                             ``repair_wafer_sort``.
R10   The 64-entry tag ring wraps over a record      serious  Hold also rises when the issue tag leads the   ``march_fifo_full``, failure capture unit
      still queued while the FIFO is full.                    oldest queued tag by the ring depth less the   bench (tag-lead hold).
                                                              in-flight depth.
R11   A short or corrupt fuse record leaves a slot   minor    Check field, commit bit programmed last, load  Repair unit bench: ``repair_load`` (each
      unrepaired without notice.                              error and alarm.                               record treatment, LOAD_ERR, alarm),
                                                                                                             ``repair_program`` (records load back).
                                                                                                             Top level: ``repair_load_errors``.
R12   The backdoor needs test mode, but quiesce was  minor    TESTMODE places one memory in test mode        ``regs_backdoor``.
      raised only for sessions.                               outside any session.
R13   "8 per element" has two readings.              minor    It counts every element executed (program      ``march_test_time``, sequencer unit bench.
                                                              element, background, port pass and loop).
===== ============================================== ======== ============================================== ==========================================

3. Second review
================

The cases found in the second reading of the plan are listed below.

===== ============================================== ======== ============================================== ==========================================
Row   Failing case                                   Severity Fix                                            Covered by
===== ============================================== ======== ============================================== ==========================================
S1    rst_n falls just before a clk edge while a     serious  rst_n is sampled by clk flops on por_n. The    ``reset_core_phases`` (rst_n at several
      write is at the macro inputs. Flops on rst_n            macro enables are blocked at the third edge    phases, macro pins checked), reset
      change the macro pins and the retained state            and the core flops reset at the fourth, from a sequencer bench run with the failure
      inside their setup window.                              flop, so nothing changes near an edge.         capture bench (``fail_cap_seed1`` to
                                                                                                             ``fail_cap_seed4``),
                                                                                                             ``sm_reset_ctrl_chk``.
S2    A fuse record cut short before its commit bit  serious  A record is free only if all its bits are      ``repair_load_errors``,
      reads as blank and is programmed again, so its          unprogrammed. A partial record is ignored at   ``repair_por_mid_program``,
      blown bits mix with the new ones.                       load but counted as used, and a record is      ``repair_core_reset_mid_program`` (a cut
                                                              marked used before its first program request.  record is skipped by the next program),
                                                                                                             ``reset_por_in_program`` (por_n alone in
                                                                                                             each of the four requests of a two-record
                                                                                                             program, the cut record counted as used at
                                                                                                             the load and skipped by the next program).
S3    A core reset while tokens are held or a        serious  The token keeper is on por_n. After a core     ``reset_core_token_wait``,
      request is outstanding leaks tokens and blocks          reset it releases what it holds and releases a ``dual_core_reset`` (tokens held by one
      every other instance.                                   late grant at once.                            instance while the other waits), scheduler
                                                                                                             unit bench (core reset with tokens held
                                                                                                             and with a request outstanding).
S4    A word written by the mission every 16 cycles  serious  A functional write is merged into the saved    ``te_write_every_16``.
      is abandoned on every attempt, so the in-field          value, the original complement is kept for the
      test never ends.                                        check, and the restore writes the latest
                                                              value.
S5    The aging bound between instances is only      serious  HOLD_LIMIT: a session that has held its grant  ``sched_hold_limit``, scheduler unit
      reported. A 655,360-cycle session makes the             that long pauses, drains, releases and         bench, ``dual_hold_limit``,
      other instance wait past a 200,000-cycle                requests again.                                ``dual_hold_none``, ``dual_rand_pool``
      bound.                                                                                                 (random HOLD_LIMIT under the aging bound,
                                                                                                             March and transparent sessions).
S6    Complement order r(i), r(j), w(i), w(j) lets a serious  All operations of the element go to address i  ``march_cpl_pair_coupling``, sequencer
      rising write to i force word j after j was              first and then to its pair, so the March       unit bench (issue order).
      read, and March C- misses the coupling fault.           order holds for each word.
===== ============================================== ======== ============================================== ==========================================

4. Findings from the build
==========================

Building and testing the units, the coverage and formal work and the audit
of the tests added the findings below.

===== ============================================== ======== ============================================== ==========================================
Row   Failing case                                   Severity Fix                                            Covered by
===== ============================================== ======== ============================================== ==========================================
B1    The broadcast bus carried no complement flag,  serious  The sequencer sends a complement-sweep flag    ``march_corner_1000``,
      so a memory smaller than the session took               with every operation.                          ``march_test_time``, ``march_ucode_rand``.
      first-half steps it should skip.
B2    Within a loop pass every pending memory has    minor    AGE_LIMIT and the ages are removed. Interface  ``sched_random``, ``sched_groups``,
      the same age, so the age limit never changes a          section 7.1 states how starvation is           scheduler unit bench (round-robin first
      session.                                                excluded without them.                         member, every memory tested per pass).
B3    The first synthesis run missed the 64 MHz      serious  The oldest-head choice compares every pair of  ``make synth`` (figure in ``doc/results.rst``),
      clock by 2.2 ns on the path from the fail               queue heads at once instead of a tree of       failure capture unit bench, ``march_fifo_full``.
      queue levels through the oldest-head tree to            compare levels.
      the queue pops.
B4    The fuse read request was high while por_n was minor    The loader's reset state requests nothing, and Repair unit bench, ``sm_repair_chk`` (no
      applied, because the reset state was the read.          the first read follows por_n release by one    request in reset), ``repair_load_reset``.
                                                              cycle.
B5    At read latency 2 a functional read taken in   serious  The read-valid stages and the served-read      ``te_core_reset_l2`` (40 reset points,
      the last ready cycle before a core reset got            flags of the collar are on por_n. A taken read seed 1), collar unit bench,
      no read valid, so an owner waiting for it               always completes unless por_n intervenes       ``a_func_rvalid_latency``.
      would hang.                                             (interface 8.1).
B6    A core reset after the word's value had        serious  The record is kept and written back once its   ``make formal`` (``p2_word_restored``),
      returned but before the complement was written          value has returned, and dropped only while the collar unit bench (60 core resets on the
      dropped the record, and a functional write              read window is open (interface 15.5).          word in flight), ``a_keep_returned``.
      merged into it was lost.
B7    BUDGET or a weight lowered during an in-field  serious  BUDGET, HOLD_LIMIT and SLOT_CFG are locked     ``cov_lock_lt``, register unit bench,
      session left the tokens held above BUDGET.              while either run is busy (interface 4).        ``make formal`` (``p3_*``).
B8    Two instances asking at once could wait one    minor    The formula counts the waiting instance's own  ``dual_hold_limit``, ``dual_rand_pool``.
      grant latency longer than the aging bound that          grant (interface 7.3).
      the HOLD_LIMIT formula promised.
B9    An ABORT written in the last cycles of a run,  minor    An ABORT taken while BUSY always ends the run  ``audit_abort_at_end``, register unit
      while BUSY was still set, was lost and the run          as aborted (interface 5.2).                    bench.
      ended as passed.
B10   An ABORT at the end of a session counted the   minor    SLOT_DONE follows the sequencer's counting     ``march_abort``, scheduler unit bench.
      session in SESS_COUNT but not its memories in           rule.
      SLOT_DONE.
B11   An in-field session whose done came in the     serious  The request is dropped in that cycle and the   Scheduler unit bench (directed session and
      first cycle of its request was taken anyway             session is not taken.                          random seeds).
      and left a quiesce request high.
B12   A merge trusted the analyzer to propose no     minor    A merge that does not fit adds nothing for     ``repair_merge_unfit``, ``a_unfit_keeps``.
      more words than free entries, so surplus words          that memory and raises LOAD_ERR and
      were dropped unchecked.                                 UNREPAIRABLE (interface 13.4).
B13   A core reset withdrew the COMMIT request of a  serious  The load counts a duplicate committed record   ``repair_core_reset_program`` (a core
      fuse record after the macro had programmed it,          as used and sets no LOAD_ERR, which also       reset in every cycle of both requests),
      so the entry stayed not fused, the next                 covers a time-out the macro completed late     ``repair_load_errors``, repair unit bench.
      PROGRAM wrote it again and every load then              (interface 13.3 and 13.5).
      took the second record as a duplicate with
      LOAD_ERR, raising the alarm for good.
B14   STOPPED and the STOP interrupt came in the     serious  The hold still rises at once, and STOPPED      ``stop_drain_mats``,
      cycle after the STOP_N-th fail, before the              waits for the sequencer's drain, 7 cycles      ``stop_drain_parallel``,
      operations issued ahead of the hold had                 after the macro cycle of the last issued       ``stop_at_run_end``, ``stop_drain_plain``,
      completed, so their fails were counted after            operation, with the token release in the same  fail-capture unit bench,
      the RESUME and could raise a second stop at             cycle (interface 6.6).                         ``a_stop_after_drain``.
      once.
B15   trst_n falling inside the setup and hold       serious  The TAP latches the access on the falling edge TAP unit bench ``tap_trst_update`` and
      window of the tck edge that ends Update-DR              in Update-DR into por_n flops and posts it one ``a_post_dropped``, top-level
      could post an access whose address, data and            rising edge later, gated by a synchronized     ``tap_trst_update`` and ``tap_trst_exit2``
      WRITE bit mixed shifted and held bits.                  trst_n (design notes 11.3).                    (zero delay, README section 5).
===== ============================================== ======== ============================================== ==========================================

5. Review of the two-port change
================================

The changed plan for two read-write ports per two-port slot, the port level
and the transparent write merge was reviewed against the requirements. Each
finding held and changed the plan. The findings are listed below.

===== ============================================== ======== ============================================== ==========================================
Row   Failing case                                   Severity Fix                                            Covered by
===== ============================================== ======== ============================================== ==========================================
T1    At read latency 2 a port-B write that reaches  serious  The record is armed in the cycle the read      ``te_inflight`` (writes in the ARM cycle
      the word while the engine's first read is in            reaches the macro. Functional writes inside    and each cycle of the latency window,
      flight is lost, because the record has no               the read-latency window are kept and laid over latency 1 and 2, both ports), contents
      saved value yet and the restore writes the old          the value when it returns.                     checked against the owner images.
      value.
T2    The restore races port B. A port-B write just  serious  The record stays live through the restore      ``te_inflight`` (reads and writes in the
      before or in the restore cycle is lost, and a           cycle. The restore takes same-cycle bytes of   restore cycle and the cycle before, both
      read right after the record clears returns the          the other port, whose own write of the word is latencies).
      complement.                                             suppressed.
T3    A port-A March pass misses a port-B defect,    serious  Every element carries a port. The default      ``ports_b_faults`` (port-B decoder,
      and two full port passes break the test-time            per-element mode runs March C- in ROM on ports read-path and write-driver faults found by
      bound.                                                  A A B B A B in one pass at 10n. A only, B only the default program and missed by A only),
                                                              and A then B remain options.                   ``ports_modes``, ``ports_a_then_b_time``,
                                                                                                             ``march_test_time``.
T4    After a core reset the pending restore runs in serious  A slot with a pending restore keeps both ports ``te_core_reset_l1``, ``te_core_reset_l2``
      mission mode while port B is live, which                not ready until the collar has written the     (rst_n at 40 points of a word, random
      returns or overwrites the complement.                   saved value.                                   traffic on both ports through the reset,
                                                                                                             mission-mode write check),
                                                                                                             ``te_reset_first_access`` (rst_n at 28
                                                                                                             points of a word at a share of 1 in 8,
                                                                                                             reads and a write of the word in flight on
                                                                                                             both ports from the first cycle after the
                                                                                                             reset, every read against the mission
                                                                                                             value).
T5    The in-field engine never uses port B, so a    serious  The engine port is chosen per run: A, B or     ``te_port_b_fault`` (port A, port B and
      port-B read-path fault raises no alarm.                 alternating per word.                          alternating runs against a port-B
                                                                                                             read-path fault).
===== ============================================== ======== ============================================== ==========================================

6. Review of the in-field word pipeline
=======================================

The changed plan for the in-field word pipeline and the in-field
specification as it then stood were reviewed against the requirements. The
three findings below held and changed the plan. The other cases worked
through held, among them mission traffic to the word at every step, RESTORE
and the next ARM on two ports, the share at 8 in 64 and 16 in 64, the hold
bound and a core reset at each step. The findings are listed below.

===== ============================================== ======== ============================================== ==========================================
Row   Failing case                                   Severity Fix                                            Covered by
===== ============================================== ======== ============================================== ==========================================
W1    With LOG_EN set and the fail FIFO full, a      serious  Word k+1 starts before word k's compare is     ``te_w1_fifo_full`` (a March run fills the
      stuck column fails every CHECK. Word k+1                known only while no in-field record waits.     FIFO, then stuck words at the full share
      starts before word k's compare is known                 Otherwise its ARM waits until that compare has on latency 1 and 2, ports A, B and
      because one record register is free, so word            passed or the record has entered the FIFO, so  alternating, in runs and in a fail, pass,
      k+1's record is lost or overwrites word k's.            at most two records wait (interface 15.2.1).   fail, fail pattern, records read one at a
                                                                                                             time and compared with the model, the
                                                                                                             engine stopped with at most two failing
                                                                                                             words short of the FIFO),
                                                                                                             ``cov_te_fifo_full``, engine unit tests
                                                                                                             ``fail_stall`` and ``record_rule``,
                                                                                                             ``a_arm_record_rule``, ``a_record_room``.
W2    The last word of a run fails its CHECK at read serious  DONE, ABORTED, the clearing of BUSY and        ``te_w2_last_word`` (a failing last word
      latency 2. The session ends on its RESTORE,             TE_DONE wait until the last compare has        with and without LOG_EN at latency 1 and
      DONE rises before FAIL and the record, and a            finished and its record has entered the FIFO.  2, also with the FIFO full so that its
      START in that gap clears TE_STATUS so that the          Tokens and quiesce are released once the last  record waits, TE_STATUS read back to back,
      old fail lands in the new run. An ABORT                 RESTORE is at the macro (interface 15.2.4).    TE_DONE and infield_alarm watched every
      between CHECK and RESTORE does the same.                                                               cycle, ABORT swept from the failing word's
                                                                                                             CHECK to past its RESTORE, START written
                                                                                                             back to back from the end of the previous
                                                                                                             run), ``cov_te_last_record``,
                                                                                                             ``a_done_drained``.
W3    RESTORE k is taken and ARM k+1 follows two     serious  Word idle is a level that falls when an ARM is ``te_w3_hold_abort`` (HOLD_LIMIT and ABORT
      cycles later as the hold limit expires or an            taken and rises only after that word's RESTORE swept over every cycle from RESTORE k to
      ABORT lands. Word idle, reported a fixed time           is at the macro. Session end, hold release and the end of word k+1 at latency 1 and 2,
      after RESTORE k, lets the scheduler release             token release wait for it (interface 15.2.2).  tokens and transparent mode checked
      the tokens or end the session, so word k+1                                                             against every engine operation and word),
      runs without tokens or writes in mission mode.                                                         engine unit test ``hold``,
                                                                                                             ``a_word_idle_level``,
                                                                                                             ``a_session_end_idle``,
                                                                                                             ``a_idle_falls_granted``, with the
                                                                                                             mission-write and power assertions of
                                                                                                             ``sm_collar_chk`` and ``sm_sched_chk``
                                                                                                             bound in every run.
===== ============================================== ======== ============================================== ==========================================

7. Review of the ECC slots
==========================

The whole plan with the ECC slots added and the released interface
specification were reviewed against the requirements. The five findings below
held and changed the plan. The other cases worked through held, among them
mission reads and writes on both ports with flags per port, spare words and a
spare column on a check bit, raw March over every check-bit cell, a two-port
read and write of one address, the word in flight decoded and encoded through
the record, a core reset with a word in flight, stop and resume, an
uncorrectable word restored unchanged in the field, the test-time bound and
the fixed compare latency. The delay of the decoder in the read path was left
to synthesis and layout. The findings are listed below.

===== ============================================== ======== ============================================== ==========================================
Row   Failing case                                   Severity Fix                                            Covered by
===== ============================================== ======== ============================================== ==========================================
E1    An ECC slot with a spare column loaded from    serious  The expected codeword passes through the same  ``ecc_enc_repair`` (spare column, also on
      fuses runs the encoder-path test. Its writes            steering as the write and the unused physical  a check-bit column, and spare words, RAW
      are steered but an unsteered expected codeword          bit stays masked. With RAW the codeword is not clear and set, good and faulty arrays
      is compared, so every bit above the repaired            steered and the spare column gets its raw      against the model),
      column fails, and with RAW the spare column is          background (interface 17.5).                   ``ecc_enc_plain_repair`` (spare column on
      compared against whatever it held.                                                                     a check bit of slot 6 beside a repaired
                                                                                                             plain slot), ``ecc_enc_rand`` (a repair
                                                                                                             loaded from the fuses before each run),
                                                                                                             collar unit bench encoder-path sessions,
                                                                                                             ``a_enc_write_a``, ``a_enc_write_b``.
E2    An encoder-path run with BIRA_EN set lets the  serious  Encoder-path fails never reach the analyzers   ``ecc_enc_refusals`` (START with BIRA_EN
      analyzer allocate the spare column for a stuck          and set ECC_ENC_FAIL. START in that mode with  refused with and without RAW and the
      encoder output, which MERGE and PROGRAM then            BIRA_EN set is refused (interface 17.5).       walking background, nothing changed),
      burn into the fuses.                                                                                   ``ecc_enc_bira_kept`` (verdicts and
                                                                                                             allocations of a raw run kept through an
                                                                                                             encoder-path run with fails, MERGE of the
                                                                                                             raw allocations), ``ecc_enc_faulty``
                                                                                                             (verdicts and allocations unchanged by
                                                                                                             failing encoder-path runs),
                                                                                                             ``a_no_bira_on_enc_fail``. The deliberate
                                                                                                             test bugs of ``dv/mutants/planted.tsv``
                                                                                                             hold check bit 3 of the port-A functional
                                                                                                             encoder at 1 (T1, killed by
                                                                                                             ``collar_seed1`` at functional writes;
                                                                                                             T3, killed by ``ecc_enc_good``) and at 0
                                                                                                             (T4, killed by ``ecc_enc_good``).
E3    The decoded backdoor read uses port A only, so serious  The decoded backdoor read selects the decoder  ``ecc_backdoor_decode`` (no, one and two
      a port-B decoder with a correction stuck on             of port A or port B (interface 17.7).          flipped bits at every codeword position,
      passes every test while every port-B mission                                                           decoded on each port of slots 2 and 6 and
      read is wrong.                                                                                         on port A of slots 0 and 7), port-B reads
                                                                                                             of ``ecc_mission_faults``, the stuck
                                                                                                             port-B correction T2 of
                                                                                                             ``dv/mutants/planted.tsv``, killed by
                                                                                                             ``ecc_backdoor_decode``.
E4    With a balanced Hsiao matrix the all-ones word serious  START in the encoder-path mode is refused      ``ecc_enc_refusals`` (START refused with
      has zero check bits, so solid and stripe                unless the walking background is selected      BGSEL 0x01, 0x0F and 0x06),
      backgrounds write every check bit as 0 in the           (interface 17.5).                              ``ecc_enc_good`` (fails when any check bit
      encoder-path test and a check bit stuck at 0                                                           of an ECC slot was never written as 0 and
      passes.                                                                                                as 1), ``cg_check_bit`` (``dv/README.rst``
                                                                                                             section 10.5). A check bit stuck at 0 in
                                                                                                             the port-A encoder is the deliberate test
                                                                                                             bug T4 of ``dv/mutants/planted.tsv``,
                                                                                                             killed by ``ecc_enc_good``.
E5    A byte write to an ECC slot encodes the whole  serious  ECC slots take whole-word writes. A partial    ``ecc_partial_writes`` (both ports,
      func_wdata, so the bytes the owner kept are             write is taken, not performed, and sets        mission mode, spare words),
      overwritten with no flag.                               ECC_PARTIAL and the ECC interrupt (interface   ``mission_byte_enables``,
                                                              17.2).                                         ``ecc_te_partial`` (in-field runs, word in
                                                                                                             flight and restore cycle),
                                                                                                             ``a_partial_refused_a``,
                                                                                                             ``a_partial_refused_b``.
===== ============================================== ======== ============================================== ==========================================

8. Review of the ROM slots
==========================

The plan with ROM slots added (interface section 18) was reviewed against the
requirements and the released specification. The six findings G1 to G6
changed the plan, and a second reading of the first text of section 18
added G7 to G14, each of which changed the specification before any RTL of
the feature above the ROM collar was written. The session bound of 2N + 48
cycles, the CRC claim (a primitive polynomial and streams of at most
2,359,296 bits), the XOR network of 61 inputs at most at 72 bits and the
in-field time of 262,144 cycles for the largest ROM at 8 in 64 were
recomputed and held.

===== ============================================== ======== ============================================== ==========================================
Row   Failing case                                   Severity Fix                                            Covered by
===== ============================================== ======== ============================================== ==========================================
G1    A ROM read in an in-field pass takes no ARM,   serious  Each ROM read is a word in flight until its    Key-on: ``rom_last_read`` (a read-indexed
      so word idle never falls. The session ends in           data has entered the signature, and a ROM      fault on the last read of ROM 2, last in a
      the cycle after the last take, quiesce falls            session ends only after its compare, which     mixed sequential, a ROM-only and a mixed
      while that read is on its way to the macro,             joins the drain (interface 18.6, 18.8).        parallel run, STATUS read in the first
      and DONE rises with FAIL clear before the last                                                         cycle of ``run_done``, ``run_pass``
      word has entered the signature.                                                                        sampled every cycle) and the top bench's
                                                                                                             monitor of test reads at the ROM pins,
                                                                                                             which fails on any test read without the
                                                                                                             ROM's quiesce request and acknowledgement.
                                                                                                             The collar's side is proved by ``p1_rom0``
                                                                                                             to ``p1_rom2`` and checked in
                                                                                                             ``rom_collar`` (``rom_infield``).
                                                                                                             In-field: ``rom_te_last_read`` (a
                                                                                                             read-indexed fault on the last read of ROM
                                                                                                             2, which follows RAM slot 5 and ROM 1,
                                                                                                             ``infield_alarm`` high in the cycle
                                                                                                             ``irq`` rises for TE_DONE, the tokens
                                                                                                             released only after that read has reached
                                                                                                             the macro, and a control run with the
                                                                                                             fault on the first read) and the in-field
                                                                                                             pin monitor of
                                                                                                             ``dv/tests/tests_rom_te.svh``, which fails
                                                                                                             on an engine read without the quiesce
                                                                                                             request of its ROM.
G2    An in-field ROM mismatch sits in the ROM       serious  The mismatch raises ``infield_alarm`` like a   ``rom_te_alarm``: the pin stays low
      window, and the alarm pin is the OR of TE_FAIL          RAM check mismatch (interface 18.8).           through a key-on ROM fail, rises with an
      and LOAD_ERR, so a corrupt boot ROM never                                                              in-field ROM fail, stays high through
      raises the alarm.                                                                                      reads, interrupt clears and a second
                                                                                                             key-on fail, equals the OR of TE_FAIL,
                                                                                                             ROM_TE_FAIL and LOAD_ERR at each read, and
                                                                                                             falls with the next accepted TE START.
                                                                                                             ``rom_te_last_read`` samples it in the
                                                                                                             cycle ``irq`` rises.
G3    Test mode and the backdoor address select a    minor    A ROM select beside the slot field, and        ``rom_backdoor``: reads of words 0, N_r-1,
      RAM slot by a 4-bit field that slots 0 to 15            backdoor writes to a ROM refused with PSLVERR  a middle word and random words of each ROM
      use up, so no ROM can be read by the backdoor.          (interface 18.9).                              over APB and the TAP, every word of ROM 2,
                                                                                                             and WRITE, DECODE, PORT, an absent ROM, a
                                                                                                             ROM not in test mode and a read while BUSY
                                                                                                             each refused with BD_DATA unchanged and no
                                                                                                             read at the macro. The collar's backdoor
                                                                                                             read is checked in ``rom_collar``
                                                                                                             (``rom_test_reads``).
G4    An in-field START with TE_SLOTS 0 and one ROM  minor    Refused only when neither list names a         ``rom_te_only`` (TE_SLOTS 0 with ROM lists
      listed is refused, and the status cannot name           memory, and the status names ROMs (interface   0x7 and 0x6, TE_STATUS.SLOT and
      a ROM session or a timed-out ROM.                       18.8).                                         TE_STATUS.ROM read during each pass),
                                                                                                             ``rom_te_qtimeout`` (a ROM owner that
                                                                                                             never acknowledges, first, last and after
                                                                                                             a RAM slot, named by the status) and
                                                                                                             ``rom_te_refusals``.
G5    ABORT in a ROM session compares the partial    minor    Only a complete stream is compared, and the    Key-on: ``rom_abort`` (ABORT in the
      stream and sets a fail bit on a good ROM.               done bit follows SLOT_DONE (interface 18.6).   quiesce and token waits, at the first
                                                                                                             read, in the up sweep, at the turn, around
                                                                                                             the last read, after it and between loop
                                                                                                             passes, on good and faulty ROMs) and
                                                                                                             ``rom_core_reset`` (rst_n alone at six
                                                                                                             stages). The collar's side is checked in
                                                                                                             ``rom_collar`` (``rom_cut_streams``).
                                                                                                             In-field: ``rom_te_abort`` (ABORT before
                                                                                                             the grant, after 1, 256, 510, 511 and 512
                                                                                                             of the 512 reads of ROM 2 and at the
                                                                                                             request of a second ROM, on a good and on
                                                                                                             a faulty ROM) and ``rom_te_core_reset``
                                                                                                             (rst_n alone in a pass, then a pass with
                                                                                                             the model's signature from 0xFFFFFFFF).
G6    With LOOPS 2 and a fault in the first pass     minor    ROM_SIG keeps the first failing signature of   ``rom_loops``: LOOPS 2 with a pass-indexed
      only, the measured register shows the good              the run (interface 18.6).                      fault in pass 1 only, then in pass 2 only,
      second signature beside a set fail bit.                                                                and LOOPS 3 with faults in passes 1 and 3,
                                                                                                             ROM_SIG against the model's first failing
                                                                                                             signature.
G7    ROMs enabled at reset make a START of software serious  ROM_CFG resets with ENABLE clear (interface    ``regs_reset_values`` (ROM_CFG reads 0x001
      written for the RAM slots test the ROMs                 18.7).                                         after power-on), ``regs_start_refusal``
      against an expected signature of 0, so a good                                                          (START with no RAM slot enabled still
      part fails.                                                                                            refused), ``rom_regs`` (reset values after
                                                                                                             por_n and rst_n) and ``rom_start_rules``.
G8    The ABORT rule of a ROM session and the table  minor    One rule: a stream whose reads have all been   ``rom_abort``: ABORT with two, one and no
      of meetings disagreed on a session whose last           issued when the ABORT takes effect is          reads left at the pins and after the last
      read was issued before the ABORT.                       compared (interface 18.6, 18.10).              read. A stream read whole at the pins
                                                                                                             before the write must be compared, and one
                                                                                                             three or more reads short must not be.
                                                                                                             In-field: ``rom_te_abort`` with the ABORT
                                                                                                             written after 510, 511 and 512 reads at
                                                                                                             the pins. A pass whose 512 reads all
                                                                                                             reached the pins is compared and one read
                                                                                                             short is not. Both sides were met in the
                                                                                                             run (511 and 512 reads).
G9    ROM_EXP could be written during an in-field    minor    ROM_EXP and ROM_CFG are locked in both         ``rom_regs``: ROM_CFG and ROM_EXP written
      pass, so the compare depended on the timing of          engines' runs (interface 18.7).                over APB and the TAP during a March run
      an APB write.                                                                                          and during an in-field pass, each refused
                                                                                                             and unchanged. ``rom_te_refusals`` does
                                                                                                             the same over APB.
G10   An in-field pass overwrote a key-on failing    minor    In-field passes write ROM_TE_SIG, key-on       ``rom_te_alarm``: a key-on fail of ROM 2,
      signature while ROM_FAIL stayed set.                    passes ROM_SIG (interface 18.7).               an in-field fail and a second key-on fail,
                                                                                                             then a good in-field pass, after which
                                                                                                             ROM_FAIL and ROM_SIG still hold the key-on
                                                                                                             failing signature and ROM_TE_SIG the good
                                                                                                             one. ``rom_start_rules``: START clears
                                                                                                             ROM_SIG and leaves ROM_TE_SIG.
G11   Dropping ``rom_ready`` in the cycle of the     minor    ``rom_ready`` is low in the macro cycle of an  ``rom_collar`` (``rom_infield``: a mission
      engine's take let a mission read meet the               in-field read (interface 18.8).                request after each take waits exactly one
      engine's read at the macro one cycle later.                                                            cycle), ``sm_rom_collar_chk``. At the top
                                                                                                             ``rom_te_traffic``: owners reading every
                                                                                                             cycle and at random rates on ROMs of read
                                                                                                             latency 1 and 2, each request served
                                                                                                             within one cycle, and ``rom_ready`` low in
                                                                                                             transparent mode only in the macro cycle
                                                                                                             of an engine read.
G12   The in-field pass time ignored the peak of one minor    The pass time is ``2*N_r*max(W/N, 2)`` cycles  ``rom_te_only`` prints each pass time
      read every 2 cycles.                                    (interface 18.8).                              beside ``2*N_r*max(W/N, 2)`` and fails on
                                                                                                             any read taken outside the share or any
                                                                                                             cycle inside a pass in which the share
                                                                                                             allowed a read that was not taken.
G13   The CRC prose named no input reflection while  minor    The bit-serial step defines the signature, and ``rom_collar`` (the reference model's
      the step feeds bit 0 first, so software taking          the text says how it relates to zlib's CRC-32  self-check of the worked example and of
      a catalogue CRC computed another value.                 (interface 18.3).                              zlib's byte-wise register at four widths),
                                                                                                             ``rom_sig_good`` at the top, and the
                                                                                                             deliberate test bug T5 (a dropped x^26
                                                                                                             tap), which ``rom_sig_good`` fails.
G14   The alarm rule of section 12 did not name the  minor    Interface 18.8 replaces the alarm rule of      As G2.
      ROM fail bits.                                          section 12.
===== ============================================== ======== ============================================== ==========================================
