Formal proofs
=============

Eight proofs run with SymbiYosys. Three of them cover single units: the FIFO, the job queue of the window manager and the occupancy and contents of the detection history. Four more prove the three invariants that the correctness of the decoder rests on, each on the smallest group of units where it can be stated. The forest invariant has two proofs, one with both union ports driven and one with a single port. The last one checks the window manager's records of the lsx build's two-patch mode.

1. The boundary of the committed correction equals the committed defect set (commit filter, with an abstract peeler).
2. Each round of each type is committed exactly once, in order (window manager, with an abstract engine).
3. The forest stays acyclic, and each root's size and parity equal its members' (union-find unit).

All three run on the d = 3 lattice. The window height is an input of the commit filter, so its proof takes a 4-layer window from the wrapper parameter WINDOW_LAYERS, and no parameter was added to the RTL.

Each proof is a wrapper module in ``dv/formal/`` that instantiates the units at a small size, constrains their inputs to the contract of the units that drive them, and asserts the properties. The sizes are the smallest at which requests still collide: D_MAX = 3 (d = 3) and a FIFO depth of 4.

``make formal`` runs every task of every ``dv/formal/*.sby`` side by side, ``FORMAL_JOBS`` at a time (every core by default), from the top of the repository into ``build/formal``. It prints one line per task with its result, the engine and its bound and its time, then a count of passed and failed proofs and the step's wall time. It exits non-zero on a failed or undecided task and on a tool error. A task that uses more than 600 s of CPU time (``FORMAL_TIMEOUT``), or runs for more than 1,800 s of wall-clock time (``FORMAL_WALL_TIMEOUT``), is stopped and counts as failed. The limit is on CPU time because the same task can take twice as long in wall-clock time on a machine busy with other builds. :doc:`verification` gives the time of the step in the last ``.ci/run``.

Method
------

Yosys reads the RTL and the wrapper with ``read_slang``, which takes immediate assertions and a clocked ``assert property`` of a single expression with ``disable iff``, but no sequence operators. So every property is written as a plain expression checked in every cycle after reset, and the first cycle of every trace is a reset cycle. The three unit proofs keep their properties in the wrapper, and the same properties exist as concurrent assertions in the unit's bound checker under ``dv/sva/``, so the simulations check them at the full size. The one exception is the FIFO pointer check, which reads internal registers.

The three invariants are bound checkers with auxiliary state, and the proofs read the very same checker files as the simulations, so there is one copy of each property. A checker keeps what the invariant talks about (a shadow forest, committed-round counters, parity accumulators per detector) and asserts a single expression over that state.

Each ``.sby`` file has two tasks, and the two forest proofs have a third, described with the forest checker. The ``prove`` task either proves the properties for all time (``abc pdr``) or checks them to a stated depth from reset (``abc bmc3``). The ``cover`` task runs ``smtbmc`` (``btor btormc`` for the history) to a stated depth and must reach every cover statement of the wrapper, for example a full FIFO, a completed experiment or a union checked against its members. A cover that cannot be reached points to an over-constrained wrapper, and we count it as a failure because the proof would then be vacuous. Every cover is reached within the depth of its bounded proof, so each bounded proof sees at least one complete instance of the behaviour it checks.

Four proofs use ``prep -flatten`` and, for their bounded tasks, lower the design to gates before ``abc bmc3``. The union-find proofs also map their RAMs to flip-flops, because the two write slots of the union lane are read from one array through two ports, and the merged memory cell looks like a combinational loop to the SMT back end.

We also checked the unit proofs against one-line faults in copies of the units, for example a FIFO that keeps ``s_ready`` high and a job queue that offers the other type first. Every one of them fails its proof. The three invariant checkers were each inverted once by hand and then failed in ``top_random_d3_x_cc`` or ``uf_d11``, which shows that their checks fire in simulation.

===============================  ===========================  ====================  ==================
proof                            units                        sizes                 bound
===============================  ===========================  ====================  ==================
mq_fifo                          mq_fifo                      DEPTH 4, WIDTH 2      unbounded
mq_job_queue                     mq_job_queue                 D_MAX 3, LSX 1, d 3,  unbounded
                                                              R from 1 to 10
mq_history                       mq_history,                  D_MAX 3, d 3          unbounded
                                 mq_ram_1r1w_mask
mq_union_find                    mq_union_find, both union    D_MAX 3 (24           16 and 17 cycles
                                 ports driven                 detectors)
mq_union_find_one_port           mq_union_find, one union     D_MAX 3 (24           16 cycles
                                 port driven                  detectors)
mq_window_manager                mq_window_manager,           D_MAX 3, d 3,         27 cycles
                                 mq_job_queue,                R from 1 to 8
                                 mq_commit_filter
mq_commit_filter                 mq_commit_filter             D_MAX 3, d 3,         8 cycles
                                                              4-layer window
mq_window_manager_two_patches    mq_window_manager,           D_MAX 3, LSX 1, d 3,  27 cycles
                                 mq_job_queue,                R from 1 to 8
                                 mq_commit_filter
===============================  ===========================  ====================  ==================

FIFO
----

The inputs are free, with no handshake rule on either side. We keep our own counts of pushes and pops and follow one tracked entry. Its value is a free input held constant over the trace. A push of that value marks the entry when no marked entry is stored, and we count the entries ahead of it, which drop by one at each pop.

=================  ==================================================================  ==========================
property           statement                                                           bound checker
=================  ==================================================================  ==========================
no overflow        a push finds fewer than DEPTH entries stored                        ``a_no_overflow``
no underflow       a pop finds at least one entry stored                               ``a_no_underflow``
count              ``count`` equals pushes minus pops                                  ``a_count``
pointers           the write and read pointers equal the push and pop counts modulo    none, the checker sees
                   DEPTH                                                               the ports only
valid              ``m_valid`` is high exactly when an entry is stored                 ``a_valid_when_stored``
order              once every entry ahead of the tracked one has left, the tracked     ``a_data_order``
                   value is on ``m_data`` with ``m_valid`` high
=================  ==================================================================  ==========================

The read and write pointers wrap at a power of two, so the FIFO is correct only for a DEPTH that is a power of two. A run at DEPTH = 3 fails, because the pointers reach entry 3, which does not exist. Every instance in the RTL uses a depth of 4 or 8.

Job queue
---------

The wrapper drives the queue with a model of the window manager and of the ingress. The window manager takes the offered job when it likes, at most one at a time, and later commits it or drops it (a dropped job stands for an abandoned one). A commit carries d layers for an ordinary window and the window height for a last window. The ingress starts an experiment with ``ing_first`` while none runs, gives at most R rounds and then one final readout, and accepts a round only while both types hold fewer than 3d + 1 layers, as the history does. ``restart`` is free and ends the experiment. R is free from 1 to 10, so there are zero, one or two ordinary windows per type. R and the basis type may change only between experiments, and d is 3.

From these inputs we keep, per type, the commit line and whether the last window has been committed. An ordinary window at line c is due once c + 2d rounds have arrived and c + 2d is at most R. The last window is due after the final readout.

=================  ==================================================================  ==========================
property           statement                                                           bound checker
=================  ==================================================================  ==========================
offer when due     ``job_available`` is high exactly when an experiment runs and a     ``a_offer_due``
                   window of either type is due
basis first        the offered type is the basis type whenever it has a window due     ``a_offer_basis_first``
next window        the offered line is the commit line of the offered type             ``a_offer_line``
last window        a window is offered as last only when no ordinary window of its     ``a_offer_last``,
                   type is due, and an ordinary offer is 2d layers high                ``a_offer_height``
final flag         only the basis type's last window is closed at the top              ``a_offer_final``
exactly once       no commit of a type follows its last window's commit                ``a_commit_once``
in order           an ordinary commit is of a window that was due and moves the line   ``a_commit_ready``
                   by d
last commit        a last commit comes after the final readout with no ordinary        ``a_commit_last``
                   window left and ends at R + 1 (basis type) or R (other type)
completion         ``experiment_complete`` is high exactly when both last windows      ``a_complete``
                   have been committed
commit lines       ``line_x`` and ``line_z`` equal the commit lines until the type's   ``a_commit_lines``
                   last window, and are 0 in the mem build
=================  ==================================================================  ==========================

The wrapper also checks that the committed job's line, taken from the offer, equals the commit line. The queue runs with LSX = 1, where the commit lines for the merge controller and B's raw parity exist, and is otherwise the same in both builds. The proof holds for all time at these sizes. A run with R up to 16 also passes but takes three and a half minutes, so it is not part of the target.

History
-------

The ingress model opens a round only while ``hist_space`` is high and then writes at most one complete layer per type. The window manager commits no more layers of a type than the history holds. We count complete layers in and committed layers out per type in a wider signed counter.

For the contents we keep our own copy of every ring slot of both types. The copy of a slot takes each row as it is written there and has its event bit flipped when a toggle writes back, two cycles after the toggle is taken. A read is compared with the copy as it stood in the cycle after the request. The RAM starts with arbitrary contents, so a slot is compared only once every one of its rows has been written since the slot last became the write slot (or since the last flush). Rows are otherwise free, in any order and of either type, with a row index inside the word. Reads and toggles are free except for two rules the window manager keeps: a read is never issued while a toggle is in flight, and a row is never written into the word that a toggle is reading.

=================  ==================================================================  ==========================
property           statement                                                           bound checker
=================  ==================================================================  ==========================
occupancy          ``hist_layers_x`` and ``hist_layers_z`` equal the count, which is   ``a_x_occupancy``,
                   never below 0                                                       ``a_z_occupancy``
never above        the count is at most 3d + 1                                         ``a_x_within_ring``,
                                                                                       ``a_z_within_ring``,
                                                                                       ``a_ring_length``
space flag         ``hist_space`` is high exactly when both counts are below 3d + 1    ``a_space_flag``
read latency       ``hrd_rvalid`` follows every read by two cycles                     ``a_read_latency``
contents           a read of a checked slot returns its copy, events and erasures      none, the checker sees
                                                                                       the ports only
read data held     ``hrd_events`` and ``hrd_erasures`` change only two cycles after a  ``a_read_data_held``
                   read request or a taken toggle
=================  ==================================================================  ==========================

Union-find forest
-----------------

The checker ``mq_uf_forest_checker`` is bound to ``mq_union_find`` and follows every write to the two word banks. Note that the union-find unit has no documented port that shows its words, so the checker reads the bank write signals (``bank_wr_en``, ``bank_wr_raw``, ``bank_wr_vertex``, ``bank_wr_data``) and will need new connections if the unit is rebuilt. It keeps a shadow of every vertex word and, per vertex, the root of its tree, the member count and defect parity of the tree (meaningful at roots) and a stamp. The stamp of a child is the order in which it stopped being a root. A write is classed by the old and new word:

=============================  ====================================================================
write                          shadow update
=============================  ====================================================================
root over a free word          a new singleton, one member, parity from the word (a load)
child over a free word         a join, one member more at the parent
child over a root              a link, the tree moves under the root of the parent
child over a child             path halving, no change to the trees
root over a root               a size, parity or boundary update, no change to the trees
zero                           the vertex is free again (sweep and clear)
raw write of a non-zero word   the word is the peeler's, and the vertex leaves the forest
=============================  ====================================================================

A load over a word in use leaves the forest undefined, so tracking stops until the next sweep. Only the unit testbench does that, in its raw-access phase.

=================  ==================================================================  ==========================
property           statement                                                           assertion
=================  ==================================================================  ==========================
no cycle           a link never puts a root under a vertex of its own tree             ``a_forest_no_cycle``
stamps rise        a halving write points at a vertex of the same tree that is a       ``a_forest_halving_up``
                   root or has a later stamp, so stamps rise along every path
link to a root     a join or link points at a root                                     ``a_forest_link_to_root``
parent in use      a child word points at a vertex of the window that is not free      ``a_forest_parent_in_window``
child stays        a child word is never turned back into a root                       ``a_forest_child_stays``
separate unions    two links in one cycle never involve each other's roots             ``a_forest_links_apart``
sizes, parities    each time the unit goes idle, every root's size field equals its    ``a_forest_root_sums``
                   member count and its parity bit the parity of its defects
=================  ==================================================================  ==========================

Together the first two show that the forest is acyclic: a parent pointer either ends at a root or leads to a vertex with a later stamp. Sizes and parities are checked when ``uf_idle`` rises, because a union writes its child and its root word in separate cycles.

The proof runs at D_MAX = 3. The wrapper drives the unit as the growth engine does: defects are loaded, each once, before the first union, a union names a loaded detector and any other detector of the window, and requests are held until taken. Status finds only read, so they are not driven, and ``jn_ready`` is free. To save the sweep's 12 cycles of depth, the trace starts from zeroed flip-flops and memory, the state after a sweep, and the checker starts tracking in the first cycle out of reset. The raw port is not driven, so the peeler's tree words and the clear are left to simulation, as is the sweep itself.

Two proofs use this wrapper. ``mq_union_find`` drives both union ports. Its ``prove`` task is bounded at 16 cycles and its ``sums`` and ``cover`` tasks at 17. The covers reach the check at idle after a first join in step 12 and after a first link of two roots in step 13, the write of a second link in step 13, where each port has had one union taken and each union linked two roots, and the check at idle after those two links in step 16. So ``prove`` checks every assertion on the written words through a link from each port, and ``sums`` checks the sizes and parities at idle after both. The second build's two-lane proof stopped one cycle short of its first link at 13 cycles. With one union lane the unit has less state, and ``prove`` at 16 cycles finished with ``smtbmc`` and yices in 370 s, where ``abc bmc3`` had not finished step 15 after ten minutes.

``mq_union_find_one_port`` sets the wrapper parameter PORTS_USED to 1, which holds ``un_valid`` of the second port low, and is bounded at 16 cycles. Its covers reach the check at idle after a first join in step 12, after a first link of two roots in step 13 and after a further union that follows that link in step 15. It leaves out the port turns and the unions that wait behind a union of the other port, which ``mq_union_find`` and the simulations check.

Both proofs split the bounded check into two tasks. The ``prove`` task checks every assertion on the written words, and the ``sums`` task checks the sizes and parities at idle with those assertions taken as assumptions. This is sound, because ``prove`` shows, without assuming anything of ``sums``, that they hold in every trace up to the bound. In ``mq_union_find`` the ``sums`` task runs one cycle further than ``prove``, so in its last cycle it assumes written-word assertions that ``prove`` has not checked. The sums checked in that cycle depend only on the writes before it, which ``prove`` covers, but a trace whose last write breaks an assertion is dropped from that cycle's check. Most of the time goes to ``prove``, and within it to ``a_forest_link_to_root``, which relies on every walker having found the current root. So the depth is limited by the union lane rather than by the checker.

Deeper bounds were not tried for the one-lane unit. The times above are from a machine shared with other builds, and ``sums`` of ``mq_union_find`` (403 s) and its ``prove`` (370 s) come closest to the limit of 600 s of CPU time per task.

Path halving needs deeper trees and more time, so ``a_forest_halving_up`` is not exercised by either proof. Long chains, halving, status finds and the raw port are checked by ``uf_d17``, ``uf_d11`` and the top-level tests with the same checker.

Round commits
-------------

The checker ``mq_round_commit_checker`` is bound to ``mq_window_manager`` and uses only its documented ports. It takes R and the basis type at ``ing_first`` and counts, per type, the rounds received, the layers committed (``hcm_valid``, ``hcm_layers``) and the layers framed (taken FRAME requests, ``rq_count``). An experiment ends normally when ``st_busy`` falls with no abort and no soft reset since ``ing_first``.

====================  ==================================================================  ==========================
property              statement                                                           assertion
====================  ==================================================================  ==========================
commit received       a commit is at least one layer, and the committed count never       ``a_commit_received``
                      passes the rounds received (plus the final layer for the basis
                      type), so no round is committed twice or before it arrives
frame in order        a FRAME run starts at the round where the last run of its type      ``a_frame_in_order``
                      ended and stops at the commit line
logical after basis   the LOGICAL record comes after every basis round is committed       ``a_logical_after_basis``
whole experiment      a normal end has committed and framed R + 1 layers of the basis     ``a_experiment_whole``
                      type and R of the other
====================  ==================================================================  ==========================

A FRAME or LOGICAL request may be taken in the same cycle as its commit pulse, so the checker compares it with the count after that commit.

The proof runs the window manager with its job queue and commit filter at d = 3 and R from 1 to 8. The engine is abstract: every phase command is answered by its done pulse at any later time, and ``grow_error`` comes only with ``grow_done``. The ingress sends nothing while ``ing_hold`` is high, starts an experiment only while none runs, gives at most R rounds and then the final readout, and keeps both types below 3d + 1 held layers. Aborts (with error code 0 or 1), soft resets, the frame's ``fr_idle`` and ``rq_ready`` are free, and the watchdog limit is any value below 16. The peeler sends no edges, because the edges only delay the drain. The proof is bounded at 27 cycles. The covers reach a LOGICAL record in 11 cycles, the second FRAME run of a type in 25 and the normal end of a short experiment in 26, so longer experiments are only checked up to their 27th cycle. The job queue proof above holds for all time and covers the order of the windows themselves.

``mq_window_manager_two_patches`` runs the same wrapper in the lsx build with TWO_PATCHES set. The merge controller is abstract: XX or ZZ, whether a merge was seen, the merge and split layers, t_m, RAW and CORR are free and held over the trace, and the wrapper raises ``mc_merged_due`` by the controller's rule, so that one MERGED record is due per experiment. It asserts that a running job carries the role and layers of its type, that a MERGED request comes only from the measured type's job with t_m, RAW and CORR, is taken once and pulses ``mc_merged_taken``, and that LOGICAL requests come as A then B, each with its own raw parity from ``ing_final_done``, with no other request between them. The covers reach a MERGED request, the LOGICAL request of B and a FRAME run after the MERGED record. The window manager's bound checker asserts the same order at the full size.

Commit boundary
---------------

The checker ``mq_commit_boundary_checker`` is bound to ``mq_decoder`` and uses the documented signals between the window manager, the union-find load port, the peeler and the frame. For each job it records the loaded defects (``ld_addr``), and for each correction edge on ``ce_*`` it flips the parity of both ends (one end for a boundary edge) in two accumulators: one for every edge and one for the committed edges, whose lower layer is below ``job_commit_layers``. It also keeps the parity of the toggles sent to the history and of the flips sent to the frame per round and qubit, next to the flips the committed edges call for. The far end of an edge, its data qubit and the lower layer come from ``mq_neighbour_modes`` with the job's layer modes and from ``mq_data_qubit_role`` in ``rtl/mq_defs.vh``, the geometry of the specification, and addresses take the row stride of the job's role. In the mem build every layer is split, and these give the one-patch geometry.

At the commit pulse, after the filter has drained, it checks the following, except for a job ended by the watchdog, which commits without a peel.

====================  ==================================================================  ==========================
property              statement                                                           assertion
====================  ==================================================================  ==========================
peel                  the boundary of all the job's edges is its defect set               ``a_peel_boundary``
committed             below the commit line, the boundary of the committed edges is the   ``a_commit_boundary``
                      committed defect set
carry                 on the commit line, the boundary of the committed edges is the set  ``a_commit_carry``
                      of toggles sent to the history, so the next window sees it
flips                 the flips sent to the frame are those of the committed space and    ``a_commit_flips``
                      diagonal edges, each once
edges                 every edge exists in the window                                     ``a_edge_exists``
toggles               every toggle lies on the commit line, every flip has the job's      ``a_toggle_on_line``,
                      type                                                                ``a_frame_type``
====================  ==================================================================  ==========================

For example, in a window with d = 3, a time edge from layer 2 up to layer 3 is committed and carried: its lower end counts against the defect in layer 2 and its upper end must come back as a toggle of layer 3. A space edge in layer 3 is not committed and sends nothing.

The proof puts the commit filter alone in a 4-layer window at d = 3 (the wrapper's WINDOW_LAYERS), with the basis and job type, the open top and a commit line from 1 to 4 held over the trace. An abstract peeler sends any sequence of existing edges of the window, held until taken, and ends only when the boundary of its edges equals the loaded defects, which is the peel property above taken as an assumption. ``fl_ready`` and ``htg_ready`` are free. So the proof covers the filter's classing, its queueing and its drain, and leaves the peeler's own result to simulation, where ``a_peel_boundary`` checks it on every job. The proof is bounded at 8 cycles, which holds a load, a few edges, the drain and the check (the covers reach a checked toggle and a checked flip in 7 cycles).
