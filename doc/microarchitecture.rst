Microarchitecture
=================

This document fixes the units, the memories and the signals between units, so that each unit can be built and tested on its own. The results are defined in :doc:`decoder` and the ports of the block in :doc:`interface`. Shared parameters, encodings and the geometry functions live in ``rtl/mq_defs.vh``.

Units and data flow
-------------------

.. code-block:: text

   s_axis -> mq_ingress -> mq_history -----------------------.
                 |            ^  toggles, commit               |
                 v            |                                v load
            mq_window_manager +---- jobs, phases ---> mq_growth <--> mq_union_find
                 ^    |                                  |  ^            |
       edges     |    v flips                            |  |  counts    v
            mq_peeler  mq_frame -> m_axis        mq_weight_table  mq_cluster_tracker
                 ^  radius, weights, search list, vertex words
                 '-------------------------------------------'
   APB -> mq_csr (configuration, weights, counters, interrupt)

The engine runs one job at a time. A job is one window of one type and has four phases: load, grow, peel and clear. The window manager starts each phase and waits for its done pulse.

Parameters and addressing
-------------------------

Every unit takes the parameter D_MAX (17 in the mem build, 11 in the lsx build) and includes ``mq_defs.vh``. Work memories are addressed by window address ``l * MQ_VPL + u * MQ_SLOTS + s`` with the strides of D_MAX, so window layer l, row u and slot s need no multiply by the live d. At d = 17 this is dense (4,896 detectors in 34 layers).

The live distance, the window height ``layers`` (1 to 2d), the open-top flag and the type travel with each job. ``mq_neighbour`` gives the far end of any direction, and ``mq_data_qubit`` the data qubit of a space or diagonal direction, both as in :doc:`decoder`.

Memories
--------

=====================  ===============  =================================================  ============  ============
memory                 owner            organization                                       mem d = 17    lsx d = 11
=====================  ===============  =================================================  ============  ============
detection history      mq_history       per type 52 layers x 18 rows, words of 8 events    30.0 k        8.2 k
                                        and 8 erasures, one 1R1W RAM per type
weight table           mq_weight_table  six row-word RAMs of 18 x 192, see below           20.7 k        8.6 k
radius memory          mq_growth        7 bits per detector (radius, erased, defect,       34.3 k        9.2 k
                                        cluster flag), nine banks by layer and row mod 3
union-find words       mq_union_find    16 bits per detector, two banks by address parity  78.3 k        21.1 k
frontier and dormant   mq_growth        512 x 26 bits (address and last root), lent to     13.3 k        11.3 k
                                        the peeler as its search list
touched list           mq_growth        768 x 13 bits                                      10.0 k        8.4 k
commit buffer          mq_frame         2d rounds x ceil(d^2 / 64) words of 64 bits        10.9 k        2.8 k
total                                                                                      197.5 k       69.7 k
=====================  ===============  =================================================  ============  ============

The figures are logical bits of the RAM wrappers as ``make sram`` reports them. FIFOs and queues are flip-flops. Two figures differ from the first budget, and the sum stays under 200 kbit. The weight table grows from 16.5 k to 20.7 k, because one lane visit needs the weights of all ten directions in one access. The radius memory carries the defect bit, so the peeler needs no access to the history.

Weight table layout. The weight of every edge is stored once, in a field of one detector's word. Detector (u, s) owns its NW and NE space edges, its DN time edge, its DNW and DNE diagonal edges and, when it has one, its south space-boundary edge (SB). A word holds these six 4-bit fields for every slot of a row. The six RAMs are the three classes times the row parity, each with a word per type and row. A lane visit of detector (l, u, s) reads rows u and u + 1 in the class of its layer and in the class of the layer above. The far detectors' fields give the SW, SE, UP, USW and USE weights, so at most four RAMs are read, one word each. For the top layer of an open window the class above is BULK, and the UP field then gives the time-boundary weight.

Inter-unit signals
------------------

All handshakes are valid/ready with the transfer in a cycle where both are high, unless a port is marked as a pulse or as a fixed-latency response. Widths use the names of ``mq_defs.vh``.

Configuration (mq_csr to all)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cfg_distance [MQ_D_W]``, ``cfg_rounds [MQ_ROUND_W]``, ``cfg_basis``, ``cfg_backlog_limit [MQ_D_W]``, ``cfg_watchdog [MQ_CYCLE_W]``, ``cfg_merge_xx``. They change only while no experiment runs. ``soft_reset_req`` is a level from CTRL.SOFT_RESET, and ``soft_reset_done`` a pulse back from the window manager. ``apb_write_active`` (PSEL and PENABLE and PWRITE) goes to the ingress for the FIRST-header rule.

Ingress to history (rows)
~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  =====  ==========================================================
signal                     width  meaning
=========================  =====  ==========================================================
row_valid / row_ready      1      one row of one type's layer
row_type                   1      0 X, 1 Z
row_index                  ROW_W  row u
row_events                 SLOTS  detection event per slot
row_erasures               SLOTS  erasure flag per slot
row_last                   1      last row of this type's layer, the layer is then complete
row_final                  1      the layer is the final layer (class FINAL)
hist_space                 1      history to ingress: both types can take one more layer
=========================  =====  ==========================================================

The ingress sends both types' rows of a round (the final round: the basis type only), and takes a header only while ``hist_space`` is 1.

Ingress to window manager
~~~~~~~~~~~~~~~~~~~~~~~~~

Pulses: ``ing_first`` (a FIRST header was accepted), ``ing_round_done`` (a round's rows are all in the history), ``ing_final_done`` with ``ing_raw_parity`` (the final layer is in the history, and the raw readout parity on the cut), ``ing_abort`` with ``ing_error_code`` (0 for an ABORT packet) and ``ing_error_round``. Level back: ``ing_hold`` holds TREADY low (abort or soft reset in progress, or the previous experiment not finished at a FIRST header). Counter pulses ``ev_round`` and ``ev_defects`` (count of events in a row, up to SLOTS) go to mq_csr.

History ports
~~~~~~~~~~~~~

Read port, fixed latency of two cycles, one request per cycle: ``hrd_valid``, ``hrd_type``, ``hrd_layer`` (offset from the type's commit line), ``hrd_row`` in, then ``hrd_rvalid``, ``hrd_events``, ``hrd_erasures`` out. Toggle port (valid/ready): ``htg_type``, ``htg_layer`` (offset from the commit line), ``htg_row``, ``htg_slot``. Commit (pulse): ``hcm_valid``, ``hcm_type``, ``hcm_layers``, which frees that many layers at the bottom. ``hist_flush`` (pulse) empties both histories. Status out: ``hist_layers_x`` and ``hist_layers_z`` (layers held above the commit line), ``hist_full``.

Weight table read port
~~~~~~~~~~~~~~~~~~~~~~

Fixed latency of two cycles, one request per cycle. In: ``wrd_valid``, ``wrd_type``, ``wrd_row``, ``wrd_slot``, ``wrd_class``, ``wrd_class_up``. Out: ``wrd_rvalid`` and ``wrd_weights [10 * 4]``, the weights of directions 0 to 9 (direction k in bits 4k + 3 to 4k). Space-boundary weights come in the space direction and the time-boundary weight in UP. Erasure is not applied. APB access comes from mq_csr on ``wt_req_valid``, ``wt_req_ready``, ``wt_req_write``, ``wt_req_addr`` (the WEIGHT_ADDR fields), ``wt_req_data``, answered by ``wt_rsp_valid`` and ``wt_rsp_data``. The weight table initializes every weight to 1 after rst_n and reports ``wt_init_busy``.

Window manager to engine
~~~~~~~~~~~~~~~~~~~~~~~~

Job descriptor, held for the whole job: ``job_type``, ``job_layers`` (window height), ``job_top_open``, ``job_first`` (window layer 0 is layer 0 of the experiment), ``job_final`` (the top layer is the final layer), ``job_commit_layers`` (d, or the window height for a last window). Phase commands are pulses, each answered by a done pulse: ``load_start`` / ``load_done``, ``grow_start`` / ``grow_done``, ``peel_start`` / ``peel_done``, ``clear_start`` / ``clear_done``. ``grow_abandon`` asks the growth engine to stop at its next pass boundary and answer ``grow_done``. ``init_start`` / ``init_done`` run the sweep that initializes the work memories after reset and soft reset. ``grow_error`` (pulse with ``grow_done``) reports a watchdog end.

Growth engine and union-find
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Vertex words are 16 bits. A free detector is all zeros. A root is ``{1'b0, boundary, parity, size[12:0]}`` with size at least 1. A child is ``{1'b1, 2'b00, parent[12:0]}``. A cluster grows when its root has parity 1 and boundary 0.

=============================  =========  ===================================================================
port group                     direction  signals
=============================  =========  ===================================================================
load                           in         ``ld_valid``, ``ld_addr``: write a singleton defect root
status find, per bank b        in / out   ``sf_valid[b]``, ``sf_ready[b]``, ``sf_addr[b]`` (the entry's last root),
                                          ``sf_tag[b]`` (10 bits, returned) then ``sfr_valid[b]``, ``sfr_tag[b]``,
                                          ``sfr_root[b]``, ``sfr_grow[b]``
union, per lane i              in         ``un_valid[i]``, ``un_ready[i]``, ``un_a[i]``, ``un_b[i]``,
                                          ``un_boundary[i]``: a newly grown edge (a, b), or with
                                          ``un_boundary`` a newly grown boundary edge of a
join                           out        ``jn_valid``, ``jn_ready``, ``jn_addr``: a free detector joined a cluster
cluster deltas                 out        ``cd_valid``, ``cd_delta`` (signed, -2 to +1, change of the growing-cluster
                                          count), ``cd_wake`` (a cluster that did not grow is now part of one that
                                          grows)
idle                           out        ``uf_idle``: no union queued or in flight
raw access, per bank b         in / out   ``ra_valid[b]``, ``ra_write[b]``, ``ra_addr[b]`` (bit 0 equal to b),
                                          ``ra_wdata[b]`` then ``ra_rvalid[b]``, ``ra_rdata[b]`` two cycles
                                          later, for the peeler and the clear
sweep                          in / out   ``uf_init_start`` / ``uf_init_done``: write every word to zero
=============================  =========  ===================================================================

Union by size puts the smaller root under the larger one. Equal sizes put the higher address under the lower. A find halves the path it walks. A free far end takes the fast path (one parent write and a size update). The root lock table holds every root a lane is about to change, and a lane re-reads its roots under the lock and retries its find if one is no longer a root.

The growth engine owns the radius memory, the frontier and dormant RAM and the touched list. It runs the passes, each with status, grow, drain and settle parts, and reports to mq_cluster_tracker. The tracker keeps the growing-cluster count (loaded with the number of defects), takes the shares offered by the lanes and gives the next step s and the termination decision.

Pass rule. A pass adds s to the radius of every detector of a growing cluster, saturating at 15. After the pass every detector that will grow in the next pass offers one share per edge that is not grown: ``max(w, 1) - r(x)`` for boundary edges and edges to free detectors, ``ceil((max(w, 1) - r(x) - r(y)) / 2)`` for edges to detectors of a cluster, where r are the radii after the pass. A detector below radius 15 also offers ``15 - r(x)``. The next s is the smallest share. The settle part makes every detector that joined a cluster or woke from the dormant list in the pass offer its shares.

Peeler access
~~~~~~~~~~~~~

The growth engine gives the peeler two ports while the peel phase runs. Neighbourhood read (fixed latency of three cycles, one request per cycle): ``nb_valid``, ``nb_addr`` in, then ``nb_rvalid``, ``nb_self`` (radius, erased, defect, flag) and ``nb_radius [10 * 4]`` with ``nb_erased [10]``, the far ends of directions 0 to 9 (zero where a direction has no detector). Search list (fixed latency of two cycles): ``sl_valid``, ``sl_write``, ``sl_index``, ``sl_wdata`` then ``sl_rvalid``, ``sl_rdata``. The peeler keeps per detector its parent direction and parity in the vertex words through the raw access port of mq_union_find, and the weights come from the weight table read port.

Peeler to window manager
~~~~~~~~~~~~~~~~~~~~~~~~

``ce_valid``, ``ce_ready``, ``ce_layer``, ``ce_row``, ``ce_slot``, ``ce_dir``: one correction edge from detector (l, u, s) in direction ``ce_dir``. The window manager's commit filter applies the rules of :doc:`decoder` and sends flips to the frame and toggles to the history.

Window manager to frame
~~~~~~~~~~~~~~~~~~~~~~~

Flips (valid/ready): ``fl_type``, ``fl_round`` (offset in the job's commit region, 0 to 2d - 1), ``fl_qubit``. Record requests (valid/ready): ``rq_kind`` (FRAME run, LOGICAL, ERROR, ABORT), ``rq_type``, ``rq_round`` (first round), ``rq_count`` (rounds in the run), ``rq_code``, ``rq_raw_parity``, ``rq_seq``. A FRAME run request emits ``rq_count`` FRAME records from the commit buffer and clears it. The frame keeps the logical accumulator of the basis type's flips on the cut and answers ``fr_idle`` when no record is queued or being sent. ``fr_drop`` (pulse, abort) finishes the record in progress, drops every queued record and empties the commit buffer. Counter pulses go to mq_csr.

Job order and preemption
------------------------

The window manager keeps, per type, the commit line and a count of ready windows, and a job queue that puts the basis type first. A final readout marks the last window of each type. If the other type's job is in load or grow at that moment, the window manager raises ``grow_abandon``, clears the job and requeues it behind the basis type's last job. The logical record is requested after the basis type's last job has peeled and before its FRAME run.

Initialization
--------------

After rst_n and after a soft reset, the window manager runs ``init_start`` on the growth engine and the union-find unit, and the weight table runs its own sweep after rst_n only. The ingress holds TREADY low until every sweep is done.

As built
--------

The units are split into sub-modules, each in its own file:

=====================  ==========================================================================
unit                   files
=====================  ==========================================================================
growth engine          mq_growth (phases, tracker instance), mq_growth_load, mq_growth_status,
                       mq_growth_issue (the two mq_growth_lane instances), mq_growth_frontier
                       (mq_growth_lists, mq_growth_stream), mq_growth_radius (mq_radius_mem),
                       mq_growth_locate, mq_cluster_tracker
union-find unit        mq_union_find, mq_uf_lane, mq_uf_status, mq_uf_lock_table
peeler                 mq_peeler, mq_peeler_scan, mq_peeler_locate, mq_peeler_node, mq_peeler_walk
window manager         mq_window_manager, mq_job_queue, mq_commit_filter
=====================  ==========================================================================

A few choices made while building differ from the text above.

* The cluster tracker sits inside mq_growth, so the cluster deltas and uf_idle go to mq_growth.
* The frontier holds every detector of a growing cluster, not only the ones with an edge left to grow, so the final radii equal those of unit steps without a separate check. Dormant entries are detectors of clusters that do not grow.
* The radius word is {cluster flag, defect, erased, radius[3:0]}, and nb_self has the same layout.
* The touched list holds each detector once. The load lists defects and erased detectors, and a detector that joins a cluster is listed at its mark visit. On an overflow the engine waits until no status find is waiting for sf_ready before it starts the slow path.
* The peeler keeps a tree in the vertex words: bits 15:14 are 2'b11, bits 13:10 the parent direction (15 at the root) and bits 9:0 a child mask. The search list is a circular queue of the search frontier (1,022 entries). When it is full, the search goes on level by level through the tree links, so the search order does not change. The peel walks the tree in post-order and emits the edge to the parent of every subtree with an odd number of defects, which is the same sum as peeling in reverse search order. An odd cluster counts its boundary detector as one more defect, so the same walk emits the boundary path, and the walk clears each detector as it leaves it (see "Revised units").
* Each union lane handles one union at a time, and status finds read without halving the path.
* The weight table stores the DIAG entries of boundary data qubits in unused north fields of row 0. Where an entry is stored depends on d.
* A change of DISTANCE resets the history rings, which are empty between experiments.

Revised units
-------------

Peeler
~~~~~~

The peeler now starts its searches from the load's defect list instead of scanning the window, and it retires every detector of a cluster as its walk leaves it. A job's peel is a sequence of clusters. For each one we take a start point, search the cluster breadth-first, walk the search tree once in post-order to emit the correction, and clear each detector on the way out. The next start point is only checked after the last clear of the previous cluster has been issued.

Start points. The peeler reads the defect list at indices 0 to ``dl_count - 1`` in order, ahead of the search, into a small candidate FIFO. When a candidate is taken, we read its neighbourhood and look at ``nb_self``. A search starts only if the defect bit is set. This skips erased detectors that are not defects, and it skips a defect whose radius word was cleared because an earlier cluster contained it. Because the list is in address order, the first defect of every cluster is the one with the lowest address, as :doc:`decoder` requires.

Search. The breadth-first search order is unchanged. The tree is kept in the vertex words, the search frontier in the search list, and a full list falls back to the level walks. The search now keeps the parity of the defects it has met, from the defect bit of each detector's neighbourhood read, and it remembers the first boundary detector and its lowest boundary direction as before.

The root is searched straight after its start-point check and never enters the queue. While a detector is issued, the next queue entry is read, and its neighbourhood, coordinate and weight reads start as soon as the current detector has evaluated its own answers. The probe reads the far end of each grown edge in direction order, and a far end that comes back unmarked is claimed in the cycle its word arrives. The claim write goes on the other bank's port, and a probe read for the same bank waits one cycle. A child claimed while the queue is empty and no queue entry is prefetched is the next detector in search order anyway, so it skips the queue, and its reads start at once with the coordinates from the neighbour table.

Every answer is registered as it arrives, so a wait ends in the cycle of its last answer. The walk takes the defect bit straight from the arriving neighbourhood answer, and it leaves a detector without children in the cycle after entering it.

Parity fix-up and walk. If the cluster is odd, the walk counts the remembered boundary detector's defect bit as flipped. Every subtree then holds an even number of defects except those on the path from the boundary detector to the root, so the usual post-order rule (emit the edge to the parent of every subtree with odd parity) emits the tree edges and the boundary path together, and the root ends even. The boundary edge itself is emitted from registers after the root. This gives the same sum modulo two as :doc:`decoder`, and nothing is read after it has been cleared.

Take a lone defect a that grew into a, b, c with a grown boundary edge at c. The search from a meets b and then c, counts one defect and remembers c. The walk enters a, b and c, with c counted as a defect. Leaving c emits (c, b), and leaving b emits (b, a) because the subtree {b, c} is odd. The subtree of a is even, so nothing more is emitted from the tree, and the boundary edge of c follows.

Clearing. A detector is retired when the walk leaves it, which is its last use. The peeler writes its vertex word to zero on the raw port of its bank and sends its address on ``rc_addr``, which zeroes its radius word. The root is retired last. After peel_done the growth engine's clear only restores what no cluster contained.

Both banks. Each union-find bank (address bit 0) has its own raw port, and every read is tagged with its bank. The walk reads the next detector's vertex word, and starts its neighbourhood read and its neighbour table, in the cycle that moves to it. When the walk leaves a detector it reads the parent's word at once. The clear of the detector goes out in the same cycle on the other bank, or one cycle later when both sit in the same bank, because the walk then only waits for its reads. The peeler never has more than one read in a cycle.

Overflow. If the touched list overflowed during the load (``dl_overflow``), the defect list is incomplete. That job's candidates then come from the scan unit, which reads the neighbourhood of every detector in address order in the cycles the search leaves free and queues the defects. The check of ``nb_self``, the search, the walk and the clearing are the same in both cases.

The growth engine queues radius clears (16 entries) and writes one only in a cycle without a neighbourhood read. The walk leaves several such cycles per detector, but the scan would fill them all. We count the clears that have not yet had a free cycle, and the scan holds while that count is not zero.

=============================  =========  ==============================================================
port                           direction  meaning
=============================  =========  ==============================================================
``dl_count``, ``dl_overflow``  in         entries listed by the load, and the list is incomplete
``dl_valid``, ``dl_index``     out        read of one defect list entry, two cycles of latency
``dl_rvalid``, ``dl_addr``     in         the entry's window address
``rc_valid``, ``rc_addr``      out        clear the whole radius word of this detector
``ra_*[b]``                    out / in   raw access of union-find bank b, request address bit 0 = b
=============================  =========  ==============================================================

Cycle budgets
-------------

The customer's targets at d = 17 and p = 0.1% are a window's two jobs within 9,061 cycles of the window becoming ready, the logical record within 2,665 cycles of the last readout beat at the 99th percentile, and under 200 kbit of SRAM and 45,000 cells. The phase budgets below are our estimates for an average job (about 70 defects, 300 touched detectors, 600 frontier visits, 230 settle visits and ten passes). They are not targets, and the performance run measures them.

=======  =====================  ============================================================
phase    cycles per job         basis
=======  =====================  ============================================================
load     150                    one history row per cycle, defects written as they come
grow     1,100                  one lane visit per cycle for both lanes, status on two banks,
                                about 30 cycles of drain and settle per pass
peel     400                    search and peel about one detector per cycle each
clear    300                    one touched entry per cycle
=======  =====================  ============================================================

A window then takes about 3,900 of its 9,061 cycles. The worst reaction case is a final readout that meets a running observable job, and the estimate for it exceeds the target at the 99th percentile (:doc:`design_review`, finding 21), so peel and clear are the first places to save.

Departures from the customer's plan
-----------------------------------

============================================  ==================================================  ============================================================
plan                                          design                                              reason
============================================  ==================================================  ============================================================
edge state read per frontier edge             a radius per detector, the edge growth is the sum   per-edge counters would take 92.5 kbit at d = 17, and the
                                              of the two radii                                    results are the same
history of 2d + 1 rounds                      3d + 1 layers                                       with 2d + 1 the ingress would stall one round into every
                                                                                                  decode, while the budget gives a window d rounds
odd-cluster list                              growing-cluster count in the tracker                with a detector frontier nothing walks the list, and the
                                                                                                  count is all that termination needs
breadth-first search from each union-find     from each cluster's lowest-address defect           union-find roots depend on lane timing, which would break
root                                                                                              bit-exact agreement with the model
============================================  ==================================================  ============================================================
