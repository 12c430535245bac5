Formal proofs
=============

Four units are proved with SymbiYosys: the FIFO, the root lock table of the union-find unit, the job queue of the window manager and the occupancy and contents of the detection history. Each proof is a wrapper module in ``dv/formal/`` that instantiates the unit at a small size, constrains its inputs to the contract of the unit that drives them, and asserts the properties. The sizes are the smallest at which requests still collide: D_MAX = 3 (d = 3) and a FIFO depth of 4.

``make formal`` runs every ``dv/formal/*.sby`` from the top of the repository into ``build/formal`` and prints one line per proof with its result, the engine of the proof and its bound, then a count of passed and failed proofs. It exits non-zero on a failed or undecided proof and on a tool error. A task that runs longer than 240 s (``FORMAL_TIMEOUT``) is stopped and counts as failed. The whole run takes under two minutes.

Method
------

Yosys reads the RTL and the wrapper with ``read_slang``, and the proofs take only immediate assertions, so every property is written as a plain expression checked in every cycle after reset. The first cycle of every trace is a reset cycle. Every property also exists as a concurrent assertion in the unit's bound checker under ``dv/sva/``, so the simulations check it at the full size. The exceptions are the FIFO pointer check, which reads internal registers, and the history contents, which would need a copy of the whole ring.

Each ``.sby`` file has two tasks. The ``prove`` task runs ``abc pdr``, which either proves the properties for all time or returns a counterexample. The ``cover`` task runs ``smtbmc boolector`` (``btor btormc`` for the history, whose copy of the ring makes boolector too slow) to a depth of 40 and must reach every cover statement of the wrapper, for example a full FIFO or a completed experiment. A cover that cannot be reached points to an over-constrained wrapper, and we count it as a failure because the proof would then be vacuous.

We also checked the proofs against ten one-line faults in copies of the four units, for example a FIFO that keeps ``s_ready`` high, a lock table that ignores the second root of a pair and a job queue that offers the other type first. Every one of them fails its proof.

================  ======================  ==============  ================  ==========
proof             unit                    sizes           bound             run time
================  ======================  ==============  ================  ==========
mq_fifo           mq_fifo                 DEPTH 4,        unbounded         3 s
                                          WIDTH 2
mq_uf_lock_table  mq_uf_lock_table        D_MAX 3         unbounded         3 s
mq_job_queue      mq_job_queue            D_MAX 3, d 3,   unbounded in      30 s
                                          R from 1 to 10  time
mq_history        mq_history,             D_MAX 3, d 3    unbounded         77 s
                  mq_ram_1r1w
================  ======================  ==============  ================  ==========

The run times include both tasks.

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

Root lock table
---------------

The input contract is the one the union lanes keep. A lane asks for roots only while it holds none and is not releasing, and it releases only while it holds something. The roots and the pair flag are free, and a lane may ask for the same root twice.

=================  ==================================================================  ==========================
property           statement                                                           bound checker
=================  ==================================================================  ==========================
one lane           no root is held by both lanes                                       ``a_lock_one_lane``
free roots only    a grant answers a request, and none of its roots is held by the     ``a_grant_free_0``,
                   other lane                                                          ``a_grant_free_1``
no shared grant    the two lanes are never granted overlapping roots in one cycle      ``a_grants_apart``
progress           a request for free roots is granted unless the other lane takes     ``a_free_granted_0``,
                   an overlapping grant in the same cycle                              ``a_free_granted_1``
grant holds        the cycle after a grant, the lane holds exactly the roots it asked  ``a_grant_held_0``,
                   for                                                                 ``a_grant_held_1``
release frees      the cycle after a release with no grant, the lane holds nothing     ``a_release_frees_0``,
                                                                                       ``a_release_frees_1``
=================  ==================================================================  ==========================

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
=================  ==================================================================  ==========================

The wrapper also checks that the committed job's line, taken from the offer, equals the commit line. The proof holds for all time at these sizes. A run with R up to 16 also passes but takes three and a half minutes, so it is not part of the target.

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
