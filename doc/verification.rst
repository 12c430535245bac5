Reference model and sampler
===========================

The reference model is the specification of :doc:`decoder` and :doc:`interface` written as C++17. It works on whole packets and whole records, with no clock, and it is what the top-level testbench compares the block against. It has three parts: a window decoder that knows nothing about streams, a transaction model that parses ingress packets and produces records, and the testbench's own sampler of the surface code memory experiment with the weight derivation that goes with it.

=============================  ===============================================================
file                           contents
=============================  ===============================================================
``dv/model/mq_graph.h``        lattice, window graph, unit-step growth, peeling, weight tables
``dv/model/mq_model.h``        ``Model``, packet builders, record header fields
``dv/sampler/mq_sampler.h``    ``Sampler``, the circuit, explicit-fault shots for unit tests
``dv/sampler/mq_weights.h``    edge probabilities, 4-bit and real weight tables
``dv/model/tests/``            self-tests, run by ``dv/model/tests/run.sh NAME``
=============================  ===============================================================

Window decoder
--------------

``decode_window()`` takes one window of one type (distance, height, open or closed top, whether its bottom is experiment layer 0 and whether its top is the final layer, and the events and erasure flags by window address) together with a weight table. It builds the graph with every edge stored once, applies the erasure rule to the weights, grows the clusters one unit step at a time exactly as the growth section defines it, and peels. It returns the radius of every detector, the grown edges and the correction, so a test can compare any of the three.

An edge is named by one end detector and a direction code. The canonical name starts at the end with the lower window address, which gives codes 2, 3, 5, 8 and 9 for edges between detectors. Boundary edges keep the code of their only end (0 to 3 for the space boundary, 5 for the time boundary). The peeler of the block may name an edge from either end, so the testbench should convert it before comparing.

``decode_window_by_passes()`` runs the same growth with the pass rule of :doc:`microarchitecture`. The self-tests check on random windows that it gives the unit-step radii, grown edges and correction, which confirms the pass rule as written. The model itself always uses unit steps.

``decode_window_float()`` is the same algorithm with real weights. Each advance moves every growing detector by the exact distance to the next edge event: ``w - r(x)`` for a boundary edge or an edge to a detector that does not grow, and ``(w - r(x) - r(y)) / 2`` for an edge between two growing detectors. Radii do not saturate, and a zero-weight edge is grown as soon as a cluster reaches it. It is used for the accuracy comparison with the 4-bit table.

Transaction model
-----------------

``Model`` takes ingress packets with ``push()`` in arrival order and returns the records due so far with ``take_records()``. It keeps the histories of both types as whole layers, the commit lines, the last outcome of every ancilla, the logical accumulator and the SEQ counter. Every window is decoded as soon as it is ready, so the records come in the order the block would send them with no preemption and no backpressure:

#. for every ordinary window, the basis type's FRAME records and then the other type's,
#. on the final readout, the LOGICAL record, the basis type's last FRAME records (up to round R) and the other type's last FRAME records,
#. on a malformed packet, the ERROR record and then the ABORT record, and on an ABORT packet the ABORT record alone.

A watchdog end cannot be predicted, so the testbench reports it with ``mark_watchdog(seq, type, first_round)``, normally after it has seen the block's ERROR record with code 6. That job then commits no flips and no toggles, and its ERROR record follows its FRAME records. For the basis type's last window the order is LOGICAL, FRAME records, ERROR.

The ingress is modelled beat by beat, so a packet may be split over several ``push()`` calls and a packet with no TLAST carries on into the next call. The header is checked first (BAD_KIND, then NO_FIRST, then BAD_ROUND), and a packet with a header error is taken through its TLAST without a length check. A FIRST header that passes the check starts the experiment and takes its SEQ at once, so a FIRST packet that then fails its length check still uses up a number.

====================  ============================================================================
record field          value in the model
====================  ============================================================================
SEQ of an experiment  number of FIRST headers accepted before it (the first experiment after reset
                      is 0)
SEQ outside one       number the next experiment will get (ERROR and ABORT records with no
                      experiment running)
ABORT ROUND           stabilizer and readout packets accepted in the experiment, 0 with none running
ERROR ROUND           ROUND of the offending header, or the first round of the window for WATCHDOG
====================  ============================================================================

An experiment ends when its FINAL packet is accepted. An ABORT packet after that point finds no experiment in the model, while the block may still be sending the last records. Tests that abort an experiment should therefore send the ABORT before the FINAL packet or after the experiment's last record. When an experiment is aborted, the block drops the records it has not started, so its FRAME records of that experiment are a prefix of the model's for each type.

``counters()`` gives CNT_ROUNDS, CNT_DEFECTS, CNT_WINDOWS, CNT_ERRORS and CNT_ABORTS as they stand with no preemption. ``soft_reset()`` drops the experiment and any packet in progress without a record and keeps SEQ, the weights and the counters. ``config()`` may be changed between experiments, as the block accepts configuration writes only while it is idle.

Sampler
-------

``Sampler`` draws shots of the memory experiment in either basis on the lattice of :doc:`decoder`. The prepared logical value is drawn at random per shot and returned as ``true_observable``, so a decoder that always reports 0 fails half of the shots. The basis type's stabilizers start deterministic, and the other type's start from a random reference per stabilizer that is kept through the rounds. The readout is also multiplied by a random set of the other type's stabilizers, because single readout bits of the real experiment are random, and only the parities that the decoder uses are fixed.

================  ===============================================================================
mode              noise
================  ===============================================================================
CodeCapacity      independent X and Z flips on every data qubit with probability p before round 0,
                  perfect measurements and readout
Phenomenological  independent X and Z flips with probability p before every round, every outcome
                  flipped with probability p, and every readout bit flipped with probability p
Circuit           ancilla reset flips, single-qubit depolarizing noise on the data before every
                  round, two-qubit depolarizing noise after every CNOT, measurement and readout
                  flips, all with probability p and with the CNOT orders of :doc:`decoder`
================  ===============================================================================

``set_erasure()`` flags each ancilla in each round with the given probability and replaces its outcome by a random bit. The zero weights of an erased detector cover its space edges too, which only pays off when the erasure also hits the data qubits of that ancilla. ``set_erasure_spread(true)`` therefore gives each data qubit of an erased ancilla a random Pauli before that round (code-capacity and phenomenological modes). With outcome-only erasures the flags make decoding worse than ignoring them: at d = 3, 5 and 7, phenomenological p = 0.5 % and 5 % erasure, the logical error rate is 3.0 %, 4.7 % and 6.0 % with the flags and 1.5 %, 0.8 % and 0.5 % without them.

``shot_from_faults()`` builds a deterministic shot from a list of data, measurement and readout faults, and ``run_circuit()`` runs the circuit with any fault source.

Weights
-------

``edge_probabilities()`` gives the flip probability of every weight table entry. The code-capacity and phenomenological tables follow directly from the noise. Diagonal edges are never excited there, and neither are the other type's FIRST space edges, because that type cannot see errors before its first round. The circuit table is built from every single fault of a four-round experiment, with FIRST, BULK and FINAL read from layers 0, 2 and 4. A fault that flips one detector is placed on the space-boundary edge of its data qubit. A fault that flips two detectors is placed on the edge between them, and we leave out the weight-two hook errors, which flip two detectors two rows apart in consecutive layers and are a chain of two edges.

``integer_weights()`` turns each probability into ``ln((1 - p) / p)``. An entry that is never excited counts as twice the largest excited value, and one scale for the whole table maps that value to 15. The result is rounded and clamped to 0 to 15, so excited edges land between 0 and about 8 and impossible ones cost more. ``float_weights()`` gives the same values unscaled for the real-weight decoder.

Self-tests
----------

==========================  =================================================================
test                        check
==========================  =================================================================
model_growth_example        the growth example of :doc:`decoder` gives radii 7, 5 and 4 and the
                            path to the boundary as correction
model_random_windows        on 4,000 random windows the boundary of the correction is the
                            defect set (integer and real weights), corrections use grown edges
                            only, and the pass rule gives the unit-step result
model_single_faults         every single data, measurement and readout fault at d = 3 and 5,
                            both bases, unit and derived weights, leaves no logical error and
                            no syndrome, with one FRAME record per round and type
model_logical_rate          phenomenological p = 1 %, ten rounds: the logical error rate falls
                            from d = 3 to d = 5, also with real weights
model_ingress_errors        every error code, abort and SEQ case, and the watchdog hook
model_sampler               quiet shots decode to the prepared value in every mode, the CNOT
                            orders never meet on a qubit, circuit faults map onto the graph,
                            circuit, erasure and code-capacity rates fall from d = 3 to d = 5,
                            and erasure flags help
model_surgery               two-patch mode at d = 3, 5, 7 and 11, ZZ and XX: with no noise the
                            merged parity and the outcomes equal the sampler's truth with no
                            flips, so does every single fault near the seam and every tenth
                            circuit fault location at d = 5, the error rate falls from d = 3
                            to 7 with phenomenological (p = 1 %) and code-capacity (p = 2 %)
                            noise, and the rate at circuit noise p = 0.1 % is printed. A data
                            error between the CNOTs of the last merged round is flipped on its
                            own qubit, and the seam faults of one- and two-round merges give
                            the results worked in the specification
model_surgery_headers       every legal and illegal header sequence of two-patch mode, and the
                            order of the MERGED and LOGICAL records
model_surgery_faults        single circuit faults at d = 3 (every location) and d = 5 (every
                            seventh) for ZZ and XX, both bases and merges of 1 to 4 rounds:
                            no outcome changes, nor does the merged parity from 3 rounds on
                            (in the basis of O only for faults after round 0, where it is
                            still random), and no detector has more than five boundary edges
model_surgery_corr          d = 7, ZZ and XX, both bases, t_m on the commit line and one, two
                            and three rounds below it, merges of 1 to 4 rounds: every
                            measurement error of a seam ancilla in round t_m, every M error
                            on columns d - 1 to d + 1 before and inside round t_m, and every
                            97th circuit fault location. RAW, CORR and the events carried to
                            the next job of the measured type are recomputed from the commit
                            rules of :doc:`decoder` and must equal the model's, no outcome may
                            change, and from 3 merged rounds neither may the merged parity
==========================  =================================================================

Phase monitor
-------------

The performance figures need times that the ports do not show, so the testbench binds a small monitor, ``mq_phase_monitor`` in ``dv/sva``, into mq_decoder. It only watches the documented signals between the window manager and the engine, and the toggle handshake between the window manager and the history, and passes every event to the harness through a DPI-C call (``mq_phase_event``), which stamps it with the testbench cycle:

==================================  =========================================================
signal                              event
==================================  =========================================================
``load_start`` ... ``clear_done``   start and done of each job phase, with ``job_type``
``grow_abandon``                    rising edge, the job was abandoned by a final readout
``hcm_valid``                       commit of ``hcm_layers`` layers of type ``hcm_type``
``htg_valid``, ``htg_ready``        every cycle in which a toggle waits for the history
==================================  =========================================================

The toggle waits only serve to aim stops (top_port_stop_at_toggle_wait). The harness (``dv/harness/mq_monitor.cpp``) turns the rest into three results. Phase cycles are taken per job from each start pulse to its done pulse, over the jobs that committed, so a job abandoned in load or grow is left out. A window is ready when the packet of its top round, or the FINAL packet for a last window, has been taken. The n-th commit of a type since reset belongs to the n-th window, and that job ends at the next ``clear_done``, so the window time runs from ready to the later of its two jobs' ends. The backlog follows its definition in :doc:`interface` from the basis layers taken and the basis commit line. The worst window of ``make perf`` came out at 226,044 cycles against 225,891 in MAX_WINDOW_CYCLES. The block's own count starts and ends at internal events, so the two figures are close but not equal.

The monitor is in ``dv/sva/mq_checkers.f``, so every top-level build has it and the testbench must define ``mq_phase_event``. Unit testbenches do not use that list.

Stimulus pacing
---------------

A packet can carry an earliest cycle for its header. ``Testbench::pace(period)`` gives every packet queued after it a slot ``period`` cycles after the previous one, or the current cycle when the source has fallen behind, so a stalled ingress shows up as backlog and never as a slower round rate. A packet that waits for its slot does not count toward the stall watchdog.

Soft reset and SEQ
------------------

When a soft reset lands inside a packet, the testbench drops the rest of that packet from the model. If the header was a FIRST header, the block has already taken its SEQ, so the testbench first gives the model the beats sent so far and then a closing beat, which leaves the model one SEQ further on, as the block is.

Running the tests
-----------------

``make test`` runs every line of ``dv/tests.list`` through ``dv/run_tests.sh``, several tests at a time. Tests that share a binary form a group: the two top-level testbenches (one per build), the growth testbench in each of its three builds, each peeler build and the model library. The top-level testbenches and the first test of every other group are built first, and the rest of each group starts once its binary exists, because the build scripts rebuild in place and ``run_top.sh`` would otherwise rebuild under a lock inside the first test's time limit. Each test ends with one line, printed as it finishes, and the run closes with ``N passed, N failed`` (and ``N known`` when a listed known failure ran to its FAIL line).

================  ==============  ===================================================================
variable          default         effect
================  ==============  ===================================================================
``TEST_JOBS``     every core      tests and testbench builds that run at once
``BUILD_JOBS``    every core      compile jobs of each Verilator build (``--build-jobs``)
``TEST_TIMEOUT``  600             seconds a test may run, its build included
================  ==============  ===================================================================

A test passes only when it exits cleanly with its own ``PASS NAME`` line. A time-out, a crash, a build failure or a log with no PASS line is a failure, also for a test listed in ``dv/known_failures.txt``. The logs are kept in ``build/tests/NAME.log``. On a shared machine ``make test TEST_JOBS=4 BUILD_JOBS=1`` keeps the run to four compile jobs, and ``make coverage COVERAGE_JOBS=4 BUILD_JOBS=1`` does the same for the coverage run.

``.ci/run`` calls ``make lint``, ``elab``, ``formal``, ``coverage``, ``mutants`` and ``test`` one after the other, prints the time of each and runs all of them even when one fails. The last ``.ci/run``, on a clean clone of the design as it is now with an empty HOME, took 27 minutes on the eight cores of the build machine, with nothing else running:

==================  ==============
step                time
==================  ==============
``make lint``       11 s
``make elab``       11 s
``make formal``     218 s
``make coverage``   547 s
``make mutants``    462 s
``make test``       372 s
==================  ==============

``make formal`` runs the tasks of all proofs side by side, ``FORMAL_JOBS`` at a time (every core by default), and prints one line per task with its result, engine, bound and time, then the count of passed and failed proofs and the wall-clock time of the step. A proof passes only when all its tasks pass. ``FORMAL_TIMEOUT`` (600 s) limits the CPU time of every process of a task, so a task that only waits for a core on a busy machine is not failed for it, and ``FORMAL_WALL_TIMEOUT`` (three times as long) stops a task that hangs. A task stopped by either limit, an undecided proof and a tool error all fail. In the run above every task passed, and the step took about as long as its longest task:

================================  ======  ======  ======
proof                             prove   sums    cover
================================  ======  ======  ======
mq_commit_filter                  8 s             5 s
mq_fifo                           2 s             1 s
mq_history                        29 s            57 s
mq_job_queue                      11 s            6 s
mq_union_find                     187 s   215 s   63 s
mq_union_find_one_port            103 s   47 s    28 s
mq_window_manager                 66 s            10 s
mq_window_manager_two_patches     88 s            3 s
================================  ======  ======  ======

The tasks add up to 929 s, against 1,625 s for the whole step when the proofs ran one after another on an earlier design. The coverage and mutation steps are now the longest. Both build their testbenches again from scratch (the coverage builds with instrumentation, and each mutation row in its own copy), and a compiler cache shared by the builds could shorten them, but we did not try it.

Gate-level check
----------------

``make gate`` checks the synthesized netlist of the mem build at full size (``make synth-mem`` first, not in CI). The macros are simulated with our own behavioural models in ``dv/gate``, with the port names of the fakeram7 and fakeregfile macros that ``syn/mq_ram_*_macro.v`` instantiates, because the platform's models OR each write into the old word. A read that meets a write returns the old word, a macro that is not read keeps its output, and an unknown enable or address makes the whole array unknown.

``make gate-reset`` simulates the netlist in Icarus Verilog with the platform's cell models, every register and macro word starting at X. The inputs are held idle, rst_n is low for 16 cycles, and TREADY, TVALID, TLAST, PREADY, PSLVERR and irq must be known in every one of the 200 cycles after reset. They already are after a single reset cycle. With no reset at all, TREADY, TVALID, TLAST and irq start at X and a control output is unknown in all 200 cycles, so the check does see X.

``make gate-test`` runs one top-level test (``GATE_TEST``, top_random_d3_x_cc by default) in the Verilator harness on the netlist, through ``run_top.sh`` with ``FILE_LIST`` set to the netlist's list. Verilator ignores specify blocks, and the platform's flip-flop models clock their state from signals that only the specify block drives, so this build takes the flip-flops from ``dv/gate/mq_flop_models.v`` and the combinational cells from the platform. The checkers of ``dv/sva`` are bound to RTL modules that a flat netlist does not have, so Verilator leaves them out and the test relies on the scoreboard alone. The build takes about five minutes with four compile jobs (``GATE_BUILD_JOBS``). On the netlist of the design as it is now (51,709 cells), ``make gate-reset`` passed, and the test passed against the model with 40 shots and 460 records in 46,855 cycles.

Timing before placement
-----------------------

``make timing`` loads each build's full-size synthesis result (``make synth`` first) into OpenROAD with the flow's own scripts and constraints and reports setup at the WC corner. Synthesis buffers the logic it maps, but not the nets from that logic to macro pins or the reset, which the flow buffers only after placement. Timed as it comes out of synthesis (the earlier ``make timing``, with rst_n left out, on the design before the peeler's tree walk), the mem netlist fails by 3,654.5 ps with 2,182 failing ends. The worst is a write-mask bit of the growth frontier's list RAM, where one inverter drives 52 mask pins.

``syn/timing.tcl`` therefore runs the resizer's pre-placement buffering (``repair_design -pre_placement``) before it times anything. It splits every net by gain and resizes no cell, so each path keeps the logic of synthesis and only gains buffers. The reset is buffered with the rest, so its paths are timed too. No wire is counted before placement, and the slack is optimistic by the wire delay of the layout. The report holds the worst path, the ten worst ends and one line for every end within a tenth of the period, with its slack, its logic cells and buffers, and the units of its start and end. The target prints the worst slack, the total negative slack, the failing ends, the ends within a tenth of the period and the buffers inserted, and fails on negative slack.

On the design as it is now ``make timing-mem`` at D_MAX = 17 inserts 9,564 buffers and meets setup with 319.6 ps of slack, with no end within a tenth of the period (the worst end is the union-find unit's forwarding register). ``make timing-lsx`` at D_MAX = 11 inserts 10,059 buffers and meets setup with 36.0 ps. Of its 150 ends within a tenth of the period, 136 lie in the union-find unit and the others in the growth engine, nine of them from the peeler. The worst is the growth issue's first-stage slot. No end of the record master's stop request is among them. With the mends of the overflow scan and the watchdog alone, the lsx build failed by 17.2 ps at two ends, from the growth load's history read state through the commit filter's ``ce_ready``, the tree walk's clear pulse and the clear address select into the radius clear locate (``clear_write_slot``). The walk's running flag now picks that address (:doc:`microarchitecture`, tree walk). The same path had failed by 84.5 ps in the run on an earlier design below. The runs below, on earlier designs, led to the peeler's request register and its own locate (:doc:`microarchitecture`, search pipeline).

In ``make timing-mem`` at D_MAX = 17 on the design with the tree walk, the buffering inserts 9,852 buffers. The worst slack is then -103.5 ps with 20 failing ends (total -948.7 ps), and 103 ends lie within 187.6 ps. Every failing end is the read enable or a read address bit of one of the growth engine's radius memory macros (128 x 64), and every one starts at the peeler's tail pointer (``tail_reg[1]``), through 27 to 31 logic cells and 14 to 17 buffers. Before the peeler's tree walk was added, the same run gave 4.4 ps with no failing end, and its nearest ends were radius memory reads too, from a flip-flop that synthesis renamed. On that design the worst flip-flop end of the unbuffered netlist (-1,754.9 ps, in the radius memory's read stage) owed 2,042 ps to one NAND2 cell driving 67 loads, and after buffering the worst flip-flop end kept 170.1 ps.

The lsx build at D_MAX = 11 (``make timing-lsx``, 10,476 buffers) fails by 480.2 ps at 167 ends (total -37,631.2 ps). These are long logic paths and not unbuffered nets. Two flip-flops that synthesis renamed start most of them, ``_103805_`` the radius memory ends and ``_103813_`` the growth issue ends:

==================================================================  =====  ===========  ===========  ========
end (start)                                                         ends   worst slack  logic cells  buffers
==================================================================  =====  ===========  ===========  ========
radius memory read stage, ``stage1_pending``                        11     -480.2 ps    31 to 32     27 to 30
radius memory read stage, ``stage1_pending_pair``                   14     -452.9 ps    28 to 31     29 to 30
radius memory read stage, ``stage1_pending_high``                   14     -447.2 ps    29 to 30     28 to 30
radius memory macros (32 x 46), read address and enable             78     -364.3 ps    24 to 29     26 to 29
radius memory read stage, ``stage1_slot``                           3      -269.3 ps    27 to 28     25 to 29
radius memory read stage, ``stage1_residue_half``                   3      -250.4 ps    24 to 27     27 to 28
growth issue, ``p1_slot``                                           4      -180.1 ps    29 to 32     18
radius, ``peel_slot``                                               3      -103.3 ps    25 to 26     24 to 25
radius memory read stage, ``stage1_row_code``                       3      -94.8 ps     24 to 25     25 to 28
radius, ``clear_write_slot`` (growth load ``head_rows``)            2      -84.5 ps     30 to 31     17
union-find ``forward2_data`` (peeler tree walk ``state``)           24     -53.3 ps     32           17
growth issue, ``p1_row`` and ``clear_row`` bits                     5      -49.4 ps     28 to 30     18
radius read stage and ``peel_slot`` (peeler front ``valid``)        3      -46.6 ps     25 to 26     18 to 19
==================================================================  =====  ===========  ===========  ========

We did not trace which logic of the two-patch mode makes the radius memory paths longer than in the mem build. Synthesis of the lsx build gives 60,494 standard cells (7,904 flip-flops).

Layout report
-------------

``make pnr`` runs each build at reduced size to the flow's ``finish``. ``syn/pnr_corners.tcl`` then loads the final database with its extracted parasitics and writes ``6_corners.rpt`` (setup and hold worst slack and total negative slack at every corner of CORNERS, and the signal nets with more than one pin and no wire), and ``syn/pnr_report.py`` prints one table from the flow's reports:

==================================  ============================================  =========================
figure                              read from                                     fails when
==================================  ============================================  =========================
router DRC violations               ``5_route_drc.rpt``, checked against          above 0, or the two
                                    ``detailedroute__route__drc_errors`` of       disagree
                                    ``5_2_route.json``
unrouted nets                       ``6_corners.rpt``                             above 0
setup and hold, WC and BC           ``6_corners.rpt``                             any slack below 0
clock period                        ``create_clock`` of ``6_final.sdc``           above 1,876 ps
ports without min and max delay     ``6_final.sdc`` against the ports of          any port
                                    ``6_final.v``
minimum period                      report_clock_min_period of ``6_finish.rpt``
max slew and max cap violations     their count sections of ``6_finish.rpt``
flow setup and hold worst slack     ``finish__timing__setup__ws`` and             below 0
                                    ``finish__timing__hold__ws`` of
                                    ``6_report.json``
standard cells and macros           cell type report of ``6_report.log``          no macro
design area and utilization         ``Design area`` line of ``6_report.log``
==================================  ============================================  =========================

A missing report, section or figure, or a line that cannot be read, fails the report too. We checked the script against the report formats of the installed flow by writing the finish stage's reports, metrics file, constraints and netlist from the synthesized mem netlist with the flow's own report procedure, and then removing or spoiling each section, figure and file in turn. Every such change failed the report, and so did a negative slack, a router violation and a router count that disagreed with the violation list.

``make pnr`` on the design as it is now (D_MAX = 7, five threads) ran both builds to ``finish``, one after the other. Detailed routing took 32 minutes and 16.0 GB for the mem build and 45 minutes and 19.0 GB for the lsx build, and the router reached 0 violations after its fourth iteration in both (11,749 and 13,710 after the first). The report read:

==================================  =========================  =========================
figure                              mem build                  lsx build
==================================  =========================  =========================
router DRC violations               0                          0
unrouted nets                       0                          0
WC setup / hold worst slack         40.6 / 53.6 ps             10.3 / 47.0 ps
BC setup / hold worst slack         801.2 / 21.5 ps            773.6 / 20.9 ps
total negative slack                0.0 ps at both corners     0.0 ps at both corners
minimum period                      1,835.4 ps                 1,865.7 ps
max slew and max cap violations     0 and 0                    0 and 0
standard cells (no fill, tap, tie)  41,269                     48,767
macros                              32                         33
design area, utilization            11,888.0 um^2, 41.0 %      14,322.0 um^2, 41.0 %
==================================  =========================  =========================

The lsx RTL does not decode a d = 7 experiment correctly at D_MAX = 7 (:doc:`known_issues`), so its layout stands for size and timing only. A mem layout of the design with the overflow scan and watchdog mends but before the clear address select failed the report with a WC setup slack of -6.7 ps at one end (BC and hold met, no DRC violation). Its worst path ran from s_apb_paddr through 30 hold buffers, most of them on the input net, and the registers' address decode into ``access_error_reg``, logic that had not changed, and the layout before it had met setup with 109.6 ps. The slack of these layouts moves by tens of picoseconds from run to run.

The flow's detailed placement is given a search of 100 um each way (``syn/pnr_place.tcl``), because with the default search the tie cells and clock buffers that land inside the block of the radius memory's 32x46 macros found no free row and the placement failed.
