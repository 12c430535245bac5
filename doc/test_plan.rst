Top-level test plan
===================

The top-level tests drive the build top (mq_decoder_mem, or mq_decoder_lsx with the same ports) through its three ports and compare every record with the reference model. They are written from :doc:`interface` and :doc:`decoder` only, so a test failure points at a difference between the block and those documents, or at a question the documents leave open.

Testbench
---------

The testbench is a C++ Verilator harness in ``dv/harness``. It runs one clock, drives the inputs at the falling edge and samples handshakes just before the rising edge. The DUT starts from random register values (``randReset(2)`` with X assignment ``unique``), seeded from the test seed, so nothing may rely on initial values. The parts are:

=====================  ==========================================================================================
part                   what it does
=====================  ==========================================================================================
APB master             Setup and access phases, random PPROT, back-to-back transfers. Every access must complete
                       without wait states except WEIGHT_DATA.
AXI4-Stream source     Sends round packets built with ``make_stab_packet`` and ``make_final_packet``, with a random
                       TVALID gap in a given percentage of cycles. TVALID never drops before its handshake.
AXI4-Stream sink       Random TREADY (output backpressure in percent), or stalled on request, for example right
                       after a record header.
model and scoreboard   Every packet goes to the model when its last beat is taken. The records it returns are
                       compared with the block's records, see below.
watchdog               A test fails when nothing moves on any port for a number of cycles (100,000 by default)
                       while packets, records or an APB access are still outstanding. A wait for a condition
                       also fails after 50 times that limit.
=====================  ==========================================================================================

Record comparison
~~~~~~~~~~~~~~~~~

The model returns the records of each packet in canonical order. The scoreboard splits them into four queues: the FRAME records of the X graph, the FRAME records of the Z graph, the MERGED records, and the LOGICAL, ERROR and ABORT records. Each queue must match the block's records of that class exactly, header and payload, in order. Across these queues the interleaving is free, as :doc:`interface` allows. MERGED has a queue of its own because the job that sends it may belong to the other type and finish after the basis type's last job.

These ordering rules are checked on top:

* A LOGICAL record comes after exactly as many basis-type FRAME records of its experiment as the canonical order puts before it, so after the earlier windows and before the last window.
* A MERGED record comes after exactly as many FRAME records of the measured type as the canonical order puts before it, so before the FRAME records of the job that commits round t_m. When that job is also the basis type's last, MERGED must come before the LOGICAL records.
* Every record of an experiment has been sent before a FIRST header is taken (the last beat may go out in the same cycle), and no record of an experiment comes while a record of an earlier experiment is still due.
* While TVALID is high and TREADY low, TDATA and TLAST hold and TVALID stays high.
* While rst_n is low, s_axis_tready, m_axis_tvalid and s_apb_pready are 0.
* TREADY is low at a FIRST header in every cycle with an APB write in its access phase.

An abort makes the block drop the records it has not started. When the model answers a packet with an ABORT record, every record still due becomes optional. The block must send a prefix of each queue's optional records (the record in progress finishes, the rest are dropped), then the ERROR record if any, then the ABORT record. Optional records that remain are removed when the ABORT record arrives. A soft reset makes the records due optional in the same way, and they are removed once CTRL.SOFT_RESET reads 0 and the record in progress has ended.

Statistics
~~~~~~~~~~

Each test ends with a ``STAT`` line. It gives the number of LOGICAL records whose OUTCOME differs from the sampler's true observable (logical errors, a statistic and never a failure), and the reaction time per shot, counted from the cycle the last beat of the FINAL packet is taken to the first cycle in which the LOGICAL header is valid (minimum, mean and maximum). Random tests also read MAX_WINDOW_CYCLES and CNT_FALLBACK.

Running a test
--------------

Every test is one line of ``dv/tests.list`` and one command:

.. code-block:: text

   dv/harness/run_top.sh mem --name top_random_d3_x_cc --test random --seed 11 --d 3 --basis 0 \
       --noise cc --p 0.03 --shots 40 --rounds sweep --bp 30 --gap 20

``run_top.sh`` rebuilds the testbench in ``build/harness/obj_mem`` (or ``obj_lsx``) when an RTL, model or harness source is newer than the binary. It reads the build's file list ``rtl/mq_mem.f`` or ``rtl/mq_lsx.f``, and ``FILE_LIST`` names another one. The options are:

==================  ===========================================================================================
option              meaning
==================  ===========================================================================================
--test              test body, see the tables below
--seed              seed of the stimulus, the sampler and the random initial state
--d, --basis        distance and basis (0 X, 1 Z)
--noise, --p        sampler noise (cc code capacity, phen phenomenological, circuit) and its probability
--shots             experiments in the test
--rounds            R of every experiment: a number, ``sweep`` (1 to 3d in turn) or ``random`` (1 to 3d)
--bp, --gap         percentage of cycles with m_axis_tready low, and with an s_axis TVALID gap
--weights           ``uniform`` (as rst_n leaves them, every weight 2), ``random`` (every table entry 0 to 15) or ``noise`` (weights
                    derived from the noise model), always mirrored in the model
--stall-limit       watchdog limit in cycles
--watchdog          WATCHDOG register value, 0x10000 by default (d = 17 tests use 0xFFFFFF)
--period            cycles from one round packet's header to the next, 0 (back to back) by default
--total-rounds      ``perf`` only: stop after the shot that reaches this many rounds (10,000 by default)
--merge             two-patch tests: ``xx`` (the default) or ``zz``, written to MERGE_CFG.XX
--truth-limit       two-patch tests: percentage of results allowed to differ from the sampler's truth, 10 by
                    default
--loopback          the model's records stand in for the block's, see below
--verbose           print every record with its cycle
==================  ===========================================================================================

A test prints ``PASS name``, or ``FAIL name: options: cycle N: expected ..., observed ...`` with the options needed to replay it. Only the first failure is reported.

With ``--loopback`` each packet's model records are fed to the scoreboard as if the block had sent them, and the block's own records are dropped. The DUT still takes every packet and answers every APB access, so register checks still see the RTL. We use it to check a new test's stimulus and its checks before the RTL supports them. A loopback run ends with ``LOOPBACK name`` instead of ``PASS name``, so it can never count as a pass.

Random tests
------------

Random tests configure DISTANCE, ROUNDS and BASIS, send the sampler's shots as FIRST, BULK and FINAL packets and compare every record. A new shot is queued as soon as the previous one is nearly sent, so a FIRST header often arrives while the previous experiment is still decoding. When R changes between shots the testbench first waits for STATUS.BUSY to fall. At the end STATUS.BUSY must read 0 within 64 cycles of the last record (it was seen 5 to 17 cycles after), and CNT_ROUNDS, CNT_DEFECTS, CNT_WINDOWS, CNT_ERRORS and CNT_ABORTS must equal the model's counters.

=========================  ===============================================================================
test                       stimulus
=========================  ===============================================================================
top_random_d3_x_cc         d = 3, X basis, code capacity, R swept 1 to 9, 30 % backpressure, 20 % gaps
top_random_d3_z_phen       d = 3, Z basis, phenomenological, R swept, 50 % backpressure
top_random_d5_x_phen       d = 5, X basis, phenomenological, R swept 1 to 15
top_random_d5_z_cc         d = 5, Z basis, code capacity, R swept, no backpressure and no gaps
top_random_d3_z_circuit    d = 3, Z basis, circuit noise, random R
top_random_d5_x_bp90       d = 5, R = 16, 90 % backpressure, so the histories fill and the ingress stalls
top_random_d7_x_phen       d = 7, phenomenological p = 0.02, random R, a first step toward the larger distances
top_weighted_random        d = 5, random weight table, random R
top_weighted_random_d3     d = 3, random weight table, random R, phenomenological noise
top_weighted_noise         d = 5, the 4-bit weights that ``integer_weights`` derives from the noise model
top_final_phase            d = 3, R swept twice over 1 to 3d, so the final round falls at every phase of
                           the window and after every possible number of ordinary windows
top_final_phase_d5         the same at d = 5
=========================  ===============================================================================

Cover points: a LOGICAL record for every R from 1 to 3d, last windows of every height from 2 to 2d layers, at least one shot with logical errors at the higher noise levels, and FIRST headers that had to wait (``first_waits`` in the STAT line).

Directed tests
--------------

The directed tests cover the findings of :doc:`design_review` that concern the main path, plus the register map and the error paths.

=========================  ==========================================================================================
test                       stimulus and checks
=========================  ==========================================================================================
top_pass_step              Every weight of both types is set to 10, then a chain is placed in the local frame of
                           the basis type: defect a = (3, 3), b = (2, 2), c = (1, 1), with w(a, b) = 2,
                           w(b, c) = 1 and the boundary edge of c (data qubit (0, 0)) at 4, all in the class of the
                           defect's layer. The defect appears in layer 2 of R = 3d (committed by window 0), layer 2
                           of R = 4 (last window only) and layer 2d - 1 of R = 2d + 1 (top of window 0). Both types
                           are used. The frame must flip the three chain qubits in that round.
top_pass_step_erased       The same with b erased in the defect's layer.
top_corners                Defects at the four corner detectors of both types, (1, 0), (0, (d - 3) / 2), (d, 0)
                           and (d - 1, (d - 3) / 2), in layer 2d - 1, the top layer of window 0, with R = 3d + 1.
                           Three shapes: a one-round pulse (defects in layers 2d - 1 and 2d), a step (the outcome
                           stays flipped, so one defect per detector and a final-layer defect for the basis type),
                           and a step with the corners also erased in layer 2d - 1.
top_corners_d5_weighted    The same at d = 5 with a random weight table.
top_last_window_open       One measurement error in the last stabilizer round, on detectors of the other type
                           (corners and centre) and of the basis type, for R = 1, 2, d, 2d, 2d + 1 and 3d.
top_first_layer_other_x    One measurement error in round 0 of the other type, at each of its detectors two steps or
                           more from the space boundary, for R = 2, 2d and 3d at d = 5, first with unit weights and
                           then with the circuit-noise table. The shots carry no data error, so besides the model
                           comparison every FRAME payload must be zero and every LOGICAL outcome the prepared value.
top_first_layer_other_z    The same in the Z basis.
top_bottom_erasure_x       A round-0 measurement error of the other type at d = 5 with the round-0 erasure flag on
                           the detector below the defect, and again on the one diagonally below, so that the
                           weight-0 edge to the open bottom decides the correction. R = 16 and R = 2.
top_bottom_erasure_z       The same in the Z basis.
top_erasure_leak           Erasures (30 %) on one type with no defects in that type, noise on the other type, so
                           that an erased flag left in the work memory would change the next job at the same
                           address. The erased type alternates between shots.
top_back_to_back           R = 7 at d = 3 with 80 % backpressure and no gaps: every FIRST header comes right after
                           the previous FINAL. Fails unless at least one FIRST header had to wait for records.
top_back_to_back_d5        The same at d = 5.
top_preempt                d = 5, R = 2d + 1: the FINAL packet follows window 0 after a delay swept from 0 to 1,500
                           cycles, so it meets the other type's window-0 job in every phase. Fails unless at least
                           one LOGICAL record came ahead of the other type's window-0 FRAME records.
top_reset                  rst_n for 6 cycles in mid-traffic (a packet in progress, records being sent, random
                           weights). In the first cycle after rst_n rises an APB read of ID starts and a FIRST header
                           is presented, with a FRAME_DATA read right behind it. The reads must complete without a
                           wait state, FRAME_DATA must read 0, every register must read its reset value, TREADY
                           must stay low while STATUS.INIT_BUSY is 1, WEIGHT_DATA must read 2, and the experiment
                           must match a model with the reset configuration.
top_soft_reset_ingress     A soft reset written while the ingress is inside a BULK packet (the source holds after
                           the header). The rest of the packet is discarded, the next experiment's FIRST header
                           waits while CTRL.SOFT_RESET reads 1, SOFT_RESET_BUSY mirrors it, IRQ_STATUS
                           .SOFT_RESET_DONE is set, and configuration, weights and counters are kept.
top_soft_reset_output      A soft reset written while the sink holds a record after its header. The record must
                           hold and then finish, CTRL.SOFT_RESET reads 1 until then, no further record of the old
                           experiment may follow, and the next experiment must match.
top_abort_stalled_record   An ABORT packet while the sink holds a record of window 0 after its header. The record
                           finishes, the remaining records are dropped and the ABORT record follows. A new
                           experiment must then match.
top_abort_phases           An ABORT packet at a delay swept from 0 to 2,000 cycles after window 0 became ready, with
                           50 % backpressure, so aborts land in every job phase. CNT_ABORTS must match the model.
top_truncated_round        TLAST one beat early on a BULK, FIRST and FINAL packet, each followed by an ABORT packet
                           and a complete experiment (EARLY_TLAST).
top_overlong_round         One to three extra beats before TLAST on the same packets (LATE_TLAST).
top_malformed              KIND above 5, MERGE, SPLIT, a BULK out of order, a FIRST during an experiment, a FINAL
                           not at R and a BULK with no experiment, each followed by a complete experiment.
top_reset_state_d3_x       The first experiment after rst_n from the random initial state, X basis at d = 3, R = 1,
                           no errors and an all-zero readout, checked record for record. Seven sampled experiments
                           with R swept follow. The ingress checker asserts that data row -1 reads as zeros in
                           global row 0 of every walk.
top_reset_state_d5_x       The same at d = 5.
top_truncated_final        d = 13, X basis, R = 2: a FINAL packet with its last readout beat dropped (all-ones
                           readout, then a sampled one), so the walk stops inside a data row, each followed by a
                           clean experiment with an all-zero readout.
top_registers              Reset values of every register, PSLVERR for unmapped addresses and PSTRB other than
                           4'b1111, DISTANCE even, below 3 or above D_MAX, DISTANCE below BACKLOG_LIMIT,
                           BACKLOG_LIMIT 0 or above d, WATCHDOG below 1024, MERGE_CFG in the mem build, WEIGHT_ADDR
                           with class or kind 3 or an index out of range, every configuration write while BUSY,
                           WEIGHT_DATA keeping bits 3:0, WEIGHT_DATA refused with PSLVERR after DISTANCE left its
                           WEIGHT_ADDR out of range (the entry kept), writes to read-only registers, the DONE and
                           ERROR interrupts with irq, write-1-to-clear, and CLEAR_COUNTERS.
top_weight_table           Every WEIGHT_ADDR entry at d = 17 is written and read back in four passes. Pass k writes
                           nibble k of the entry's sequence number to every entry before the reads, so two entries
                           that share a field read back wrong in at least one pass.
=========================  ==========================================================================================

Streaming and boundary tests
----------------------------

Except for the backlog and random tests, these tests place defects by hand in the local frame of a type. A defect at layer L is made by flipping one ancilla's outcome from round L on, which gives one event at L (and, for the basis type, one in the final layer, because the readout is all zero). Where a case needs one path to be the cheapest, the test writes the weights, and the model gets the same table. Each test also asks the model for its job trace and fails with ``cover:`` when the case it names did not happen, for example when no edge of the chain was committed below the line. The lone-defect tests cover review finding 22 of :doc:`design_review`, and top_touched_overflow_d17 covers finding 26.

============================  =============================================================================
test                          stimulus and checks
============================  =============================================================================
top_carry_chain_d5            Per type, defects at (d - 2, u, s) and (d + 1, u + 1, s) with u odd near the
                              middle. Every weight is 8 except the diagonal USE of (u, s) and the time edges
top_carry_chain_d17           of (u + 1, s), which are 1, so the only shortest chain runs up the diagonal
                              below the line, crosses it on a time edge and ends above it. Window 0 must
                              commit the diagonal's flip in round d - 2 and carry a defect to (d, u + 1, s),
                              which window 1 pairs with the upper defect. R = 3d + 1, both types in one shot.
top_time_space_corner         d = 5. The corner detectors (1, 0) and (d - 1, (d - 3) / 2) get time edges of
                              weight 1 and space-boundary edges of weight 2, everything else 6, so a defect
                              one layer below an open top grows into the top layer and touches the time
                              boundary and a space boundary in the same step. Once in window 0 of both types
                              (defect at layer 2d - 2, R = 3d + 1) and once in the last window of the other
                              type (defect at layer R - 2, R = 2d + 3).
top_backlog_burst_d7          BACKLOG_LIMIT = d and IRQ_ENABLE.BACKLOG. Random outcomes of the basis type on
                              rows 1 to (d + 1) / 2 for rounds 1 to d, held afterwards, on top of
top_backlog_burst_d17         the sampler's noise, R = 5d, no gaps. STATUS.BACKLOG_HIGH must read 1, irq
                              must rise, IRQ_STATUS.BACKLOG must be set, the source must be held at TREADY
                              while the history is full (backlog d + 1), the backlog must never exceed
                              d + 1, and the commit pulses must free exactly R + 1 basis layers and R other
                              layers. The d = 7 line writes every weight 1, and the d = 17 line uses
                              circuit noise and noise weights.
top_first_cycle_access        d = 5, no backpressure. rst_n in mid-traffic, then in the first cycle after it
                              an APB write of ROUNDS = 4 with a read back behind it, m_axis_tready high and a
                              FIRST header presented in the first cycle AXI4-Stream allows, then reads of
                              FRAME_DATA and FRAME_SELECT. The write must complete in the next cycle, both
                              frame registers must read 0 and the experiment must follow R = 4. Then a soft
                              reset inside a BULK packet while records go out, with the next FIRST header
                              already waiting. In the first cycle of irq (IRQ_ENABLE.SOFT_RESET_DONE) a write
                              to IRQ_STATUS and reads of CTRL and FRAME_DATA start, with m_axis_tready high.
                              CTRL and FRAME_DATA must read 0, irq must fall, and the next experiment must
                              match.
top_lone_boundary_d5          Lone defects (one type each, no partner in the window). Space boundary: at
                              d = 5 the chain (3, 1), (2, 0), (1, 0) has NW space edges of weight 1 among
top_lone_boundary_d17         weights of 10, and at d = 17 the defect sits at (8, 1), four detectors from
                              the boundary with every weight 1. Open top: the detector (d / 2, (d - 3) / 4)
                              has time edges of weight 1 among weights of 15, and its defect at layer d - 2
                              climbs to the top of window 0 through the commit line, so the carried defect
                              climbs again in every later window. Each correction must hold one boundary edge
                              and at least three edges.
top_touched_overflow_d17      Random outcomes on rows 0 to 9 for rounds 1 to 10 of one type, held afterwards,
                              and a data error that gives an ordinary pair at (d - 3, d - 3, (d - 3) / 2 - 1)
                              and its SE neighbour, R = 2d. The burst clusters must hold more than the 768
                              entries of the touched list, the pair must be corrected by its own edge, and
                              CNT_FALLBACK must count. The other type takes the burst first, then the basis
                              type. Every weight is 1.
top_random_d17                Two shots of circuit noise at p = 0.1 % with noise weights, random R, Z basis,
                              so that ``make test`` runs the largest distance.
============================  =============================================================================

Frame reader, peel and phase tests
----------------------------------

The frame-reader tests keep the Pauli frame twice in the testbench: from the FRAME payload beats at the cycle of their handshake, and from the model's FRAME records in the order the block sent them. A FRAME_DATA read is compared with the frame after every beat whose handshake came before the read's access phase. The phase tests take the job phases from the phase monitor and classify the cycle of the FINAL or ABORT header handshake, and they print the count per phase and type.

============================  =============================================================================
test                          stimulus and checks
============================  =============================================================================
top_frame_reader              d = 5, R = 3d, 40 % backpressure. FRAME_SELECT takes GROUP 18 and refuses 19,
                              31 and a partial strobe, and a write with every reserved bit set keeps GROUP
top_lsx_frame_reader          only. The sink is held after every FRAME and LOGICAL record while every group
                              is read (bits of qubits at or above d^2 must read 0). Then FRAME_SELECT is
                              written while STATUS.BUSY is 1, and FRAME_DATA is read every one to four
                              cycles while records stream. A read in the cycle of a FRAME beat that
                              changes its word must occur. FRAME_DATA must read 0 within two cycles of an
                              accepted FIRST header, right after a soft reset that met a non-zero frame,
                              and in the first access after rst_n. The lsx line runs two-patch mode with a
                              ZZ merge at random rounds, where GROUP 15 is the largest and 2d^2 + d qubits
                              count.
top_peel_pending_parent       d = 5, the cluster in the other type's window 0, once per basis. The defects
                              are r = (2, 0) at layer 2 and c = (4, 0), and r has a = (3, 0) and b = (3, 1)
                              as its SW and SE neighbours. c is a's SE neighbour at layer 2 in one shot and
                              its USE neighbour at layer 3 in another. Every weight is 15 except r-a, r-b
                              and a-c. The model's search must visit r, a, b, c with parents -, r, r, a,
                              and its correction must be (c, a) and (a, r) with no boundary path.
top_peel_large_cluster        d = 17, R = 2d. Random outcomes on every detector of one type for rounds 1
                              to 12, held afterwards, first on the other type and then on the basis type.
                              The test prints the largest window-0 cluster of the model, which must exceed
                              1,100 detectors against a search list of 1,022.
top_abort_peel_sweep          d = 7, R = 3d, 30 % backpressure, rounds paced so that they still arrive
                              during both peels of window 0. Each of 24 samples runs whole and then again
                              with an ABORT at an offset swept across that sample's peel of the basis type
                              or the other type. After each ABORT record the frame must hold exactly the
                              FRAME records sent, and the next experiment must match. At least one ABORT
                              must land in the peel of each type with rounds in flight.
top_final_every_phase_d5      d = 5, R = 2d + 1. The FINAL packet follows window 0 after a delay swept over
                              both of its jobs and beyond, then aimed at any phase still missed, and R = 2d
top_final_every_phase_d7      reaches the load of the basis type's job. The FINAL must land in the load,
                              grow, peel and clear of an X and a Z job and with no job running.
============================  =============================================================================

Stops, register waits and reset weights
---------------------------------------

These tests watch the ports cycle by cycle. A port monitor records the cycle in which each record header is first presented, each TLAST beat taken on s_axis and each completed CTRL.SOFT_RESET write. After the TLAST beat of an aborting packet only ERROR and ABORT may start, and after a soft reset write no record at all, until the next FIRST header is taken. Every test sends a whole experiment after each stop and compares its records with the model. The mem and lsx forms of each test (suffix ``_lsx``) differ only in the build.

=================================  ========================================================================
test                               stimulus and checks
=================================  ========================================================================
top_stop_soft_reset_in_packet      d = 7, R = 16. A soft reset inside FIRST, BULK and FINAL packets at 14
                                   cut points (after the header, between payload beats, with the rest
                                   presented from one cycle before the write to 30 cycles after it). The
                                   TLAST beat must be taken before the soft reset ends. The lsx form adds
                                   11 cut points in two-patch mode, in MERGE, merged BULK, SPLIT (also
                                   before the strip beat), FINAL and FIRST packets.
top_stop_soft_reset_bad_header     d = 5, R = 15. A packet with a bad kind, a bad round or a late TLAST is
                                   sent up to its TLAST beat, which is held back until a soft reset has
                                   ended. No ERROR or ABORT record may follow.
top_stop_abort_records             d = 5, R = 15, m_axis_tready low, the FRAME X round 0 header held at the
                                   sink, then an ABORT packet, with the sink opened 0 to 55 cycles after its
                                   handshake. Only that record, then ABORT, may be sent.
top_stop_soft_reset_records        The same with a CTRL.SOFT_RESET write in place of the ABORT packet, after
                                   which only the held record may finish.
top_stop_abort_request_waiting     As top_stop_abort_records, but the other type's outcomes repeat round 0,
                                   so its job commits without a flip while the sink holds the first record.
                                   The ABORT comes 400 cycles after the last round, or later once that job
                                   has committed, plus 0 to 15 cycles. Its FRAME request
                                   then waits when the stop starts, which a cover point checks for every
                                   one of the 56 stops.
top_stop_soft_reset_request_       The same with a CTRL.SOFT_RESET write.
waiting
top_stop_abort_sweep               d = 5, R = 15, 50 % backpressure. 37 aborting packets (ABORT, early and
                                   late TLAST, bad kind, ABORT without TLAST) at random points of the jobs
                                   and of the record stream. Cover points: an abort while a header waits at
                                   the sink, while a record is in progress, and while two records are due.
top_port_weight_read_busy          d = 11, R = 33, random weights of 1 to 4. WEIGHT_DATA is read back to
                                   back until the last record is out. Every read must return the written
                                   weight and complete within 16 wait states. Most reads meet a grow or a
                                   peel phase.
top_port_stop_at_load_end          d = 5, R = 16, no backpressure. A soft reset swept from 0 to 385 cycles
                                   after the FINAL packet in steps of 7, then aimed at 3 cycles either side
                                   of every load end found in a clean run of the same syndrome.
top_port_abort_at_load_end         The same with an ABORT packet after round 2d - 1 or 3d - 1. The ABORT
                                   record must carry the aborted experiment's SEQ and rounds.
top_port_stop_at_toggle_wait       d = 5, R = 16, p = 4 %, no backpressure. Rounds up to 2d - 1 or 3d - 1,
                                   and a clean run shows the cycles in which a history toggle waits behind
                                   the one before it. Replays of three such syndromes aim a soft reset from
                                   5 cycles before each wait to the wait itself. A cover point asserts that
                                   a stop met a waiting toggle.
top_port_watchdog_load_end         d = 17, R = 33, Z basis, reset weights, no backpressure. Noiseless
                                   rounds with every Z stabilizer erased, so the Z job of the one window
                                   per type loads every detector. A run at WATCHDOG 0xFFFFFF times the Z
                                   job's load end L and grow end G after load_start (4,759 and 4,764).
                                   WATCHDOG then steps from L - 2 to L + 1 and from G - 2 to G + 1, and
                                   the job is marked in the model as a watchdog end whenever L or G is
                                   above WATCHDOG. Each run checks the records against the model, the
                                   rise of CNT_ERRORS, that L is unchanged and that no grow phase starts
                                   after an expired load. A clean experiment follows.
top_port_watchdog_load_end_lsx     The same at d = 11, R = 21 (L = 1,267, G = 1,272)
top_port_two_patches_clear_lsx     d = 5, R = 12. Two-patch experiments with and without a merge, MERGE_CFG
                                   cleared with BUSY 0, a one-patch experiment, then two patches again.
top_port_reset_weights             A WEIGHT_DATA read in the first cycle after rst_n, then reads of the
                                   reset weights at every kind and class (and the two-patch ranges in the
                                   lsx build), which must be 2. Then d = 5, R = 15, Z basis with the reset
                                   weights: two circuit faults (Y on ancilla 14 and X on its data qubit
                                   after the fourth CNOT layer of round 10, X on data qubit 1 before round
                                   11), whose LOGICAL OUTCOME must be 0, and random pairs of single circuit
                                   faults, half of them pairs that every weight 1 decodes wrongly. Every
                                   OUTCOME must equal the sampler's truth.
=================================  ========================================================================

Peel frontier tests
-------------------

These tests aim at the peeler's search list. A cluster of more than 512 detectors takes the slow path, which keeps the breadth-first frontier (detectors claimed but not yet expanded) in the list and allows 504 of them (:doc:`microarchitecture`, Peeler). Each test sends one or two experiments of R = 2d - 1 rounds, so the basis type decodes a single closed window of 2d layers, and it plans that window's events detector by detector. The round outcomes are the running sum of the planned events, and the final readout is solved over GF(2) so that the final layer holds exactly its planned events. The other type has no events. Once the packets are sent, the test checks that the model's window is the planned one.

Most of the windows are dense: every detector from a chosen root upward is a defect, less the last one when that is needed to leave the cluster odd. The weight table of the basis type gives the space-boundary qubits weight 7 and every other entry weight 1 or 15, the same in all three classes. Every defect grows in the first step, so the cluster covers the window above the root and reaches about seven layers below it. Growth stops soon after a boundary detector reaches radius 7, so radii stay near 7 and most edges of weight 15 stay ungrown. Which entries weigh 15 is found by a hill climb seeded with the test seed. It flips one to three entries at a time, decodes the window with the model and keeps the change unless the aimed search scores lower.

The search figures come from ``cluster_searches`` in dv/model/tests/mq_search.h, which runs the specification's searches over the model's grown edges and gives, for each cluster, its size, its depth and its largest frontier (counted after each expansion). model_search checks it on small trees. Each test prints these figures before the block runs and fails when they miss its aim, and it prints a count of the model's records. Every record is compared bit for bit as in every other test.

A job of these windows runs a long time without a handshake. The grow phase took up to 808,684 cycles (top_peel_frontier_middle), and nothing in the documents bounds it, so the tests allow 1,500,000 cycles for it. The peel is bounded from the model's widest search of N detectors and depth D. On the chunked slow path it runs ceil(N / 512) searches of N entries, at 10 cycles per entry (9.0 were measured at N = 4,222). When the frontier is over 440, a walk of the tree by levels may take over, because the block can hand a search to it a little before the frontier reaches 504. The walk visits N (D + 1) detectors for the search and the pass together, and we allow 24 cycles per visit against the 17.8 measured on the peeler testbench (:doc:`microarchitecture`, Peeler). One pass over the whole window is added for the other clusters. A peel that runs past this bound fails the test, and the testbench watchdog of 6,000,000 cycles must be at least the grow allowance plus the peel bound, which each test checks. WATCHDOG is set to 0xFFFFFF, so no job ends by the block's own watchdog. A bound checker that fires also ends the test with a FAIL line, and the test then prints the phases of its jobs so far.

==============================  =============================================================================
test                            stimulus and checks
==============================  =============================================================================
top_peel_frontier_middle        d = 17, X basis, 20 % backpressure. Dense from (layer 16, row 1, slot 0),
                                a detector next to the space boundary. The climb stops at a frontier of 640.
                                The root must lie in layers d - 3 to d + 2 next to the space boundary, with
                                a frontier of 600 or more. Reached with seed 161: 3,589 detectors, depth 26,
                                frontier 640.
top_peel_frontier_mixed         d = 17. Twelve pairs of defects at layers 1 and 4 (rows 2, 7 and 12 with the
                                row below, slots 1 and 4), and dense from (20, 1, 0). The pairs must stay
                                twelve clusters of at most 512 detectors searched ahead of the wide one,
                                whose frontier must be over 504. Reached: pairs of at most 27 detectors and
                                a wide cluster of 2,982 detectors, depth 28, frontier 596.
top_peel_frontier_back_to_back  d = 17, 60 % backpressure. Two experiments with one weight table, dense from
                                (16, 1, 0) and from (17, 2, 7), queued together so that the second FIRST
                                header waits for the first experiment's records, which must happen. The
                                climb raises the first window alone to a frontier of 600, and then both
                                windows together to 540. Both must be over 504. Reached: 3,583 and 3,439
                                detectors, depth 28, frontiers 575 and 543.
top_peel_frontier_fit           d = 17, dense from (16, 1, 0). The climb aims at a frontier of exactly 504,
                                in a cluster larger than the list. Reached: 3,584 detectors, depth 26.
top_peel_long_chain             d = 17, every detector a defect but the last. Weight 1 only on a zigzag path
                                through each pair of rows (data row a = 2k), a link between pairs at
                                alternate ends, and the time edges of detector (8, 4). The cluster must be
                                larger than the list with a frontier of at most four entries per layer.
                                Reached: 4,896 detectors, depth 170, frontier 73.
top_lsx_peel_frontier_widest    d = 11 in the lsx build, one-patch mode, dense from (10, 1, 0). The climb
                                runs 3,000 steps toward 640 and the test reports the frontier against the
                                limit. The cluster must be larger than the list. The one-patch window at
                                d = 11 holds 1,320 detectors, and the climb reaches no frontier near 504,
                                so this test does not reach the case. Reached with seed 166: 1,130
                                detectors, depth 18, frontier 279 (292 in a longer trial of 6,000 steps).
==============================  =============================================================================

A fully grown window at d = 17 has a largest frontier of 514 by the model, with the root at row 15, slot 0 of layers 15 to 18. The frontiers over 600 come from windows in which only some edges grow, so that many detectors share one search level. Two-patch mode, where the M graph of a window at d = 11 holds 2,904 detectors, has no frontier test.

Performance run
---------------

``make perf`` is the customer's run. It feeds one round packet every 533 cycles at d = 17 with circuit-level noise at p = 0.1 % and the noise-derived 4-bit weights, in shots of R = 5d + (k mod d) rounds, so the final readout falls at every phase of the window. The basis changes after every d shots. The run stops after the shot that reaches 10,000 rounds (108 shots), and every record is compared with the model. Because ROUNDS changes with every shot, each shot waits for STATUS.BUSY to fall before its FIRST header, and its packets then follow the 533-cycle grid.

The figures come from the phase monitor (:doc:`verification`) and from the record stream:

=====================  =====================================================================  ==============
figure                 definition                                                             fails above
=====================  =====================================================================  ==============
window                 from the cycle a window's top round (or the final readout) is taken    9,061 cycles
                       to the clear_done of its second committed job
backlog                basis layers received above the top of the oldest window not yet       d layers
                       committed, from the commit pulses
reaction               from the last beat of the FINAL packet to the LOGICAL header, 50th,    2,665 cycles
                       99th and 100th percentile                                              (99th)
phase cycles           load_start to load_done and likewise for grow, peel and clear, mean
                       and 99th percentile over the jobs that committed
slowest grow phases    the ten longest grow phases with their passes, status parts, grow
                       visits, frontier peak and cycles by part, from a monitor bound into
                       mq_growth (``mq_growth_monitor``, DPI-C call ``mq_growth_job``)
reaction split         each reaction time split at the phases of the basis type's last job:   a shot that
                       wait for the jobs ahead (final readout to its load_start), load,       cannot be
                       grow (from load_done), peel (from grow_done) and the rest to the       split
                       LOGICAL header, mean and 99th percentile, and the split of the
                       99th-percentile shot
=====================  =====================================================================  ==============

``PERF_ARGS="--total-rounds 500"`` or ``PERF_ARGS="--shots 5"`` gives a short run. The run prints a progress line every ten shots and writes its log to ``build/perf/perf_d17.log``. On the present RTL ``make perf`` ran 12.4 million cycles in 195 s on one core (about 64,000 cycles a second) and missed every target:

================================  ==========================  ==============
figure                            value                       target
================================  ==========================  ==============
worst window                      226,044 cycles              9,061 cycles
MAX_WINDOW_CYCLES                 225,891 cycles
largest backlog                   18 layers                   17 layers
reaction 50th / 99th / 100th      13,898 / 24,112 / 24,881    2,665 (99th)
load per job, mean / 99th         1,170 / 1,241
grow per job, mean / 99th         1,970 / 14,052
peel per job, mean / 99th         6,256 / 14,881
clear per job, mean / 99th        136 / 435
================================  ==========================  ==============

lsx build
---------

The lsx build has the same ports and runs the same harness, built with ``-DMQ_LSX`` so that BUILD reads D_MAX = 11 and LSX = 1 and MERGE_CFG writes are accepted.

=============================  ===============================================================================
test                           stimulus
=============================  ===============================================================================
top_lsx_registers              the register test of the mem build, with MERGE_CFG bits 0 and 1 written and read
                               back and refused while BUSY. At d = 11 in XX and ZZ merges, WEIGHT_ADDR is taken
                               at the last index of each role's range and refused one past it, for every kind
                               and class. An entry of the measured X at b = 20 makes WEIGHT_DATA answer PSLVERR
                               and 0 once MERGE_CFG turns to ZZ or clears TWO_PATCHES
top_lsx_weight_table           top_weight_table at d = 11 (three passes)
top_lsx_random_d3              d = 3, Z basis, phenomenological, R swept, 30 % backpressure
top_lsx_random_d5              d = 5, X basis, phenomenological p = 0.02, random R, 30 % backpressure
top_lsx_random_d9              d = 9, X basis, phenomenological p = 0.002, R = 19
top_lsx_last_window_open_d9    top_last_window_open at d = 9
=============================  ===============================================================================

Two-patch mode
~~~~~~~~~~~~~~

The two-patch tests set MERGE_CFG.TWO_PATCHES and XX after DISTANCE, and draw their shots from the lattice-surgery sampler (``dv/sampler/mq_surgery.h``). A shot is sent as FIRST and BULK packets with MERGE at round t_m and SPLIT at round t_s, the SPLIT packet carrying the strip beat, then a FINAL packet with the 2d^2 patch qubits. Every record is compared with the model as above, which covers the FRAME records of 2d^2 + d bits, the LOGICAL records of A and B with their PATCH bit, the MERGED record with RAW, CORR and OUTCOME, and the ERROR records with BAD_MERGE.

On top, the records that the scoreboard has accepted are compared with the sampler's noiseless values. The merged parity must equal the truth. Each patch's outcome must too, except after a merge in the basis of O, where only the sum of the two outcomes is decided. A merge of fewer than d rounds is not fault tolerant (a measurement error of a seam plaquette in a single merged round is invisible), so for such shots only the model comparison applies. A test fails when more than ``--truth-limit`` percent of the compared results are wrong, and an experiment whose LOGICAL or MERGED records never came fails too. The STAT line gives the counts.

In the random tests R is drawn from 3 to 3d + 2 unless the line fixes it. One shot in eight has no merge, and where R leaves room three merges in four last at least d rounds. Weight writes follow the two-patch index ranges of :doc:`interface`.

===================================  =====================================================================
test                                 stimulus and checks
===================================  =====================================================================
top_lsx_merge_zz_d3_phen             ZZ merge, d = 3, Z basis (M), phenomenological p = 0.005, random R
                                     and merge rounds, 20 shots, truth limit 20 %
top_lsx_merge_xx_d3_circuit          XX merge, d = 3, X basis (M), circuit noise p = 0.002, 20 shots,
                                     truth limit 20 %
top_lsx_merge_xx_d5_phen             XX merge, d = 5, Z basis (O), phenomenological p = 0.005, 10 shots
top_lsx_merge_zz_d5_circuit          ZZ merge, d = 5, X basis (O), circuit noise p = 0.001, 8 shots
top_lsx_merge_zz_d7_phen             ZZ merge, d = 7, Z basis (M), phenomenological p = 0.003, 4 shots
top_lsx_merge_xx_d7_circuit          XX merge, d = 7, X basis (M), circuit noise p = 0.001, 3 shots
top_lsx_merge_xx_d11_phen            XX merge, d = 11, Z basis (O), phenomenological p = 0.002, R = 23,
                                     2 shots
top_lsx_merge_zz_d11_circuit         ZZ merge, d = 11, Z basis (M), circuit noise p = 0.0005, R = 23,
                                     2 shots
top_lsx_merge_weighted_d5            XX merge at d = 5 with every entry of the two-patch weight table
                                     random, so no truth limit
top_lsx_merge_consecutive            ZZ merge at d = 5, t_s = t_m + 1 with t_m stepping through 1 to
                                     R - 2 (R = 3d + 1), records only
top_lsx_merge_phases_d3              XX merge at d = 3, R = 4d, every pair 1 <= t_m < t_s <= R - 1, so
                                     both rounds fall at every phase of the window and on the commit line
top_lsx_merge_phases_d5              ZZ merge at d = 5, R = 4d, every t_m with t_s from t_m + 1 to
                                     t_m + d at alternating parity, so t_s covers every phase too
top_lsx_seam_error_xx_d3             One X or Z data error on column d - 1 or d + 1, every row, before
                                     round t_m - 2, t_m - 1 or t_m, no other noise, t_s = t_m + d. Every
                                     result must equal the truth.
top_lsx_seam_error_zz_d5             The same for a ZZ merge at d = 5
top_lsx_split_strip                  XX merge at d = 5, basis alternating between X and Z, random strip
                                     readout, and in two shots of three a flipped strip readout or a
                                     strip qubit prepared in the wrong O eigenstate. Every result must
                                     equal the truth.
top_lsx_merged_abort                 ABORT right after the MERGE packet and after 1, d and 2d - 1 merged
                                     rounds, each followed by a complete experiment
top_lsx_merged_soft_reset            Soft reset inside a BULK packet of the merged patch, then a complete
                                     experiment. MERGE_CFG must be kept.
top_lsx_merge_headers                Every illegal sequence of the header table of :doc:`interface`:
                                     MERGE and SPLIT with no experiment (NO_FIRST), MERGE at round 0, MERGE
                                     and SPLIT out of order, MERGE and SPLIT at R and FINAL not at R while
                                     merged (BAD_ROUND), MERGE at R - 1, MERGE while merged, a second
                                     merge, SPLIT while split, a second SPLIT and FINAL while merged
                                     (BAD_MERGE), and a SPLIT without its strip beat (EARLY_TLAST). The
                                     last ERROR record must carry the named code, and a complete
                                     experiment follows each case.
top_lsx_merge_header_limits          ZZ merge at d = 3. Legal merges at the edges of the header table
                                     (t_m = 1 and t_s = R - 1 at R = 3 and 4, t_m = R - 2 and t_s = R - 1
                                     at R = 5 and 6) must give no ERROR record. Then MERGE at round 0
                                     with no experiment (NO_FIRST), MERGE at R - 1 = 1 (BAD_MERGE), and
                                     SPLIT at R while split, MERGE at R while merged and SPLIT out of
                                     order while split (BAD_ROUND, checked ahead of BAD_MERGE)
top_lsx_erased_seam_xx_d3            XX merge at d = 3 with t_m = d + 1 and t_s = t_m + d. An M data
                                     error just before round t_m on a qubit shared by a patch plaquette
                                     and a seam M plaquette, whose ancilla is erased in the MERGE packet.
                                     The patch plaquette is A's (2, d - 1) or B's (1, d + 2), and the
                                     erased seam plaquette is either of its two seam neighbours. Every M
                                     BULK weight is 4 except SPACE 2 on the qubit toward the other seam
                                     neighbour. Each shot is sent again without the erasure. From the
                                     model's trace, the job that commits t_m must hold that one defect,
                                     its edge to the erased detector must be a merge-boundary edge, and
                                     its correction must leave through that edge, or through the
                                     weight-2 edge without the erasure. Every result must equal the truth.
top_lsx_erased_seam_zz_d5            The same for a ZZ merge at d = 5
top_lsx_merged_watchdog              XX merge at d = 7, WATCHDOG 1024 and every weight 15. In the first
                                     experiment rounds 0 to d - 2 are random and t_m = 2, so the first
                                     window's jobs end by the watchdog. In the second, t_m = d + 1, an
                                     M error on (1, d - 1) before round 2 is flipped by the first window,
                                     and rounds 2d to 3d - 2 are random, so the second and the last
                                     windows end by the watchdog. The MERGED record must carry t_m, the
                                     seam parity as RAW and CORR 0 and then 1, and the model's trace must
                                     show that the job committing t_m is a watchdog job. A third
                                     experiment at the usual limit follows.
top_lsx_merged_watchdog_seam         XX merge at d = 7, X basis (M), every weight 15, t_m = d + 1 and
                                     t_s = 2d + 1. An M error on (1, d - 1) before round 2 is flipped by
                                     the first window, and the M outcomes of rounds 2d to 3d - 1 are
                                     random, so only M's second and last windows hold random layers. The
                                     shot runs first at the test's WATCHDOG, where those two jobs must
                                     take at least 2,048 cycles of load and grow (phase monitor) and the
                                     others at most 512, and then at WATCHDOG 1024. There the MERGED
                                     record must carry t_m, the seam parity as RAW and CORR 1, the
                                     model's trace must show a watchdog job committing t_m, and two
                                     WATCHDOG ERROR records must come. A clean experiment follows.
top_lsx_scan_overflow_zz             ZZ merge kind at d = 11, R = 25, Z basis (M), reset weights, three
                                     experiments with no MERGE or SPLIT packet. Every O outcome of every
                                     round is random and the M outcomes are noiseless, so every O window
                                     lists more than 768 detectors and the peeler finds its start points
                                     by the overflow scan. Every record must match the model and every
                                     LOGICAL result the sampler's truth. Covers fail the test unless an O
                                     window overflowed by the model and every such window peeled, and
                                     CNT_FALLBACK must be at least the number of overflowing windows.
top_lsx_scan_overflow_xx             The same for an XX merge kind, X basis
top_lsx_scan_overflow_merged         The same for an XX merge kind with MERGE at round 4 and SPLIT at
                                     round 15, 20 % output backpressure, and every MERGED result against
                                     the truth
top_merge_bad_kind                   mem build: MERGE_CFG writes refused, then MERGE and SPLIT headers
                                     with and without an experiment and at R, each refused with BAD_KIND
top_lsx_merge_bad_kind_one_patch     The same on the lsx build with MERGE_CFG.XX set and TWO_PATCHES clear
===================================  =====================================================================

Note that top_lsx_merged_watchdog and top_lsx_merged_watchdog_seam tell the model in advance which jobs end by the watchdog, as top_watchdog does. In top_lsx_merged_watchdog the measured type's job of rounds 7 to 20 took 5,855 cycles with the watchdog raised. The basis type's last job overtakes the other type's watchdog job there, so its LOGICAL records come before that job's ERROR record, which :doc:`interface` allows. The scoreboard keeps the watchdog ERROR records in a queue per job type, each due after its job's FRAME records, and matches an observed one to the queue whose head it equals, because the record's TYPE field is always 0. top_lsx_merged_watchdog_seam times its jobs on the RTL before its watchdog run.

The customer's list of two-patch cases maps onto the tests as follows:

=========================================================  ==================================================
case                                                       tests
=========================================================  ==================================================
ZZ and XX merges at d = 3, 5, 7 and 11                     top_lsx_merge_zz_d3_phen, top_lsx_merge_xx_d3_circuit,
                                                           top_lsx_merge_xx_d5_phen, top_lsx_merge_zz_d5_circuit,
                                                           top_lsx_merge_zz_d7_phen, top_lsx_merge_xx_d7_circuit,
                                                           top_lsx_merge_xx_d11_phen, top_lsx_merge_zz_d11_circuit
merge and split on consecutive rounds                      top_lsx_merge_consecutive, top_lsx_merge_phases_d3,
                                                           top_lsx_merge_header_limits
merge and split at every phase of the window, on the       top_lsx_merge_phases_d3, top_lsx_merge_phases_d5
commit line included
pre-merge error on a seam column                           top_lsx_seam_error_xx_d3, top_lsx_seam_error_zz_d5
split with random strip readout                            top_lsx_split_strip
abort while merged                                         top_lsx_merged_abort
soft reset while merged                                    top_lsx_merged_soft_reset
MERGE and SPLIT headers rejected by the mem build          top_merge_bad_kind (and top_lsx_merge_bad_kind_one_patch
                                                           for one-patch mode)
legal header combinations                                  top_lsx_merge_header_limits, top_lsx_merge_consecutive
final readout while merged (BAD_MERGE, or BAD_ROUND when   top_lsx_merge_headers
not at R)
merge at round 0 (BAD_ROUND, NO_FIRST with no experiment)  top_lsx_merge_headers, top_lsx_merge_header_limits
merge in the last round (BAD_MERGE at R - 1, BAD_ROUND     top_lsx_merge_headers, top_lsx_merge_header_limits
at R)
second merge (BAD_MERGE)                                   top_lsx_merge_headers
erased seam ancilla in the MERGE packet, defect on either  top_lsx_erased_seam_xx_d3, top_lsx_erased_seam_zz_d5
side of the seam, XX and ZZ
MERGED record of a job that ends by the watchdog           top_lsx_merged_watchdog
=========================================================  ==================================================

Unit testbenches
----------------

The union-find unit, the growth engine and the peeler have testbenches of their own, in ``dv/unit``. The RAM wrappers, the FIFO and the bound checkers have small testbenches too (ram, fifo, sva_checkers), and the reference model and the sampler have self-tests (model_* in ``dv/tests.list``), which :doc:`verification` describes. Each compares against a software union-find or the reference model's window decoder, with the unit's bound checkers on.

Every job of every growth test also has each of its passes checked against the step rule of :doc:`microarchitecture` (pass rule as built). The radii after a pass must be those before it plus one step on exactly the detectors that the rule grows, and the step must lie between 1 and the rule's smallest share. The fold and merge-boundary tests compare the radii after every pass with the exact rule as well.

=============================  ===============================================================================
test                           stimulus and check
=============================  ===============================================================================
uf_d17, uf_d11                 random colliding unions on both ports (same free detector, shared roots),
                               status finds during unions, join backpressure, start hints, port turns
                               under a stream on one root, two joins of one free detector; partition,
                               sizes, parity and boundary flags against a software union-find, delta
                               sums, init sweeps
growth_random_d3, _d5, _d7     random windows with erasures, uniform and random weights, open and closed
                               tops; every radius and the grown-edge set against the model's unit steps
growth_pass_rule_d3, _d5, _d7  the random windows of growth_random_d3, _d5 and _d7, with the count of
                               passes against those of the exact pass rule and of steps equal to the
                               rule's smallest share. growth_lsx_pass_rule does the same on the one-patch
                               jobs of growth_lsx_one_patch
growth_example                 the growth example of :doc:`decoder` in the lattice
growth_dense                   full-height windows with high event rates, which overflow the lists and take
                               the slow path
growth_clear                   busy jobs followed by empty and single-defect jobs, nothing left behind
geometry                       the two-patch geometry functions of ``mq_defs.vh`` at every odd d from 3 to 11,
                               for one patch and both roles of XX and ZZ merges, every mode of windows one to
                               three layers high, open and closed top and bottom, every row, slot and
                               direction, against the model's neighbour, data-qubit and raster functions,
                               including the far erased bit
merge_ctrl                     mq_merge_ctrl at D_MAX = 11: BAD_MERGE for every kind and round near 0, R and
                               R - 1 in every state and for several R, no state change without ``hd_accept``,
                               the four clamped layers at lines from 26 below to 26 above t_m and t_s, CORR
                               over random pulses, RAW, ``mc_merged_due`` for every job layer and height,
                               one MERGED record per experiment, and the clear by abort, soft reset and FIRST
                               from each state. Expected values come from the header table and the rules of
                               the merge controller in :doc:`microarchitecture`
growth_block                   every slot of rows 4 and 5 in layers 10 and 11 at d = 17, weights all 1 and
                               then all 2, both types, where the visits of one row and layer grow five edges
                               each to active far ends; radii and grown edges against the model
growth_retire                  a lone defect inside a closed d = 7 window, uniform weights 1 and 3, both
                               types: it grows all ten edges in one pass and retires while its neighbours
                               join with a delta of 0, so the next status part must run; radii and grown
                               edges against the model
growth_recheck_hold            the same block and four dense random windows with a recheck queue of two
                               entries, which must hold a recheck at least once
growth_mark_pairs              every pair of defects in layers 2 and 3 of a d = 7 window, uniform weights
                               3 and 4 (2,256 jobs), whose clusters join their neighbours in the same
                               drain; radii and grown edges against the model
peeler_sl512, peeler_sl128     random windows at d = 3, 5 and 7, a tenth of them after a touched-list
                               overflow, the fully grown window of d = 7 and, with the full list, a d = 17
                               window whose middle defect grows into one cluster of 4,222 detectors, and the fully grown d = 17 window whose defect in the middle layer gives the model's widest search, which must enter the tree walk with the full list. Directed windows at d = 5 and 17: a lone defect that reaches a space
                               boundary through two or more detectors, one that reaches the open top, a
                               two-defect cluster with another cluster's defect between its two, the
                               search list r, a, b, c with parents -, r, r, a and defects r and c (taken
                               from the model's grown edges), and at d = 17 a cluster cleared while the
                               overflow scan runs. Sixteen d = 17 windows of about 70 defects give the
                               peel cycles, and a least-squares line through each cluster's search and
                               pass cycles against its size gives the cycles per cluster detector and per
                               cluster. The XOR of the emitted edges must equal the model's correction,
                               every cluster detector must be retired once with its vertex word zero at
                               the end, no nonzero vertex word may be written after a retire, and some
                               claim and some toggle must have been forwarded to a read in flight. The
                               second test has a search list of 128 entries, so the larger clusters take
                               the slow path, which the testbench requires at least twice
peeler_sl32                    the windows of peeler_sl512 with a search list of 32 entries, whose walk
                               limit of 8 entries sends 167 clusters into the tree walk, the fully grown
                               d = 17 window of 4,222 detectors among them. Results as for peeler_sl512,
                               and the walk's assertions must hold. The testbench requires at least 20
                               walks and prints their cycles per detector and level
peeler_lsx_sl64                the windows of peeler_lsx_sl512 with a search list of 64 entries (walk limit
                               40), which sends 84 clusters of up to 1,602 detectors into the tree walk.
                               Results and walk checks as for peeler_sl32
peeler_lsx_sl512               the peeler of the lsx build (D_MAX = 11): one-patch windows at d = 3 to 11,
                               then for XX and ZZ at every d two-patch windows of a random role with t_m at
                               every layer of the window, on the commit line, below it and not yet seen,
                               each with t_s on the next round, later or not yet seen, and ten full-height
                               windows. Seam ancillas of the first merged layer are erased at a rate of
                               0.3. The example of an erased seam ancilla with uneven weights (weight 4,
                               and 2 on the other edge) runs with the defect on either side of the seam,
                               and the model's correction must take the merge-boundary edge. The radius
                               side's answer leaves junk in the erased bit of every direction that does not
                               replace a detector, and at every evaluated detector the far erased bits the
                               weights take are compared per direction with the model's edges. Results as
                               for peeler_sl512
frame                          mq_frame of the lsx build (D_MAX = 11): 300 experiments at d = 3 to 11 in one-
                               patch and two-patch mode with random flips, FRAME runs, LOGICAL and MERGED
                               requests and a stalling TREADY, every beat against the record formats. Some
                               experiments begin with a soft reset. The Pauli frame is read at random
                               cycles, and each read must equal the XOR of the FRAME payloads taken up to
                               the read's cycle since the last FIRST or soft reset
weight_table                   mq_weight_table of the lsx build for one patch and for XX and ZZ at d = 3 to
                               11: every entry of both roles written with a random weight and read back,
                               out-of-range accesses answering 0 and storing nothing, and lane reads of
                               every detector of three-layer windows, split and merged, against the
                               model's ``edge_weight`` in every direction where an edge exists, folded rows
                               included
=============================  ===============================================================================

Not covered yet
---------------

top_watchdog sets WATCHDOG to 1024 and all weights to 15, and makes rounds 0 to 5 of a d = 7 experiment random, so both jobs of the first window end by the watchdog. Their rounds must come as empty FRAME records followed by ERROR records with code 6, CNT_ERRORS must count both, and the later windows and the LOGICAL record must match the model. No test aims at an overflow of the frontier list at the top level. CNT_FALLBACK counts overflows of both lists without telling them apart. It read 0 after the last ``make perf``.

The truth limits of the two-patch tests were set from loopback runs against the model, before the RTL decoded two patches. top_lsx_merged_soft_reset matches the model on every record but fails its truth check, because at d = 3 and p = 1 % one of its two checked experiments decodes wrong and its limit of 10 % on four results allows none (:doc:`known_issues`).
