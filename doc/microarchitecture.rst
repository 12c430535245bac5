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

Every unit takes the parameters D_MAX (17 in the mem build, 11 in the lsx build) and LSX (0 in the mem build, 1 in the lsx build) and includes ``mq_defs.vh``. Work memories are addressed by window address ``l * MQ_VPL + u * MQ_PATCH_SLOTS + s`` with the strides of D_MAX, so window layer l, row u and slot s need no multiply by the live d. At d = 17 this is dense (4,896 detectors in 34 layers). The lsx build's two-patch mode gives each type its own row stride (`Two-patch mode`_).

The live distance, the window height ``layers`` (1 to 2d), the open-top and open-bottom flags and the type travel with each job. ``mq_neighbour_modes`` gives the far end of any direction, and ``mq_data_qubit_role`` the data qubit of a space or diagonal direction, both as in :doc:`decoder`. Both take the layer modes and the role of the lsx build (`Two-patch mode`_), and in the mem build they give the one-patch geometry.

Memories
--------

=====================  ===============  =================================================  ============  ============
memory                 owner            organization                                       mem d = 17    lsx d = 11
=====================  ===============  =================================================  ============  ============
detection history      mq_history       104 words of one layer each, 144 events and 144    30.0 k        18.0 k
                                        erasures, both types in one masked 1R1W RAM
weight table           mq_weight_table  twelve masked slot-word RAMs of 36 x 48, see       20.7 k        19.0 k
                                        below
radius memory          mq_growth        7 bits per detector (radius, erased, defect,       34.3 k        20.3 k
                                        active flag), nine banks by layer and row mod 3
union-find words       mq_union_find    16 bits per detector, two banks by address parity  78.3 k        46.5 k
frontier and dormant   mq_growth        512 x 26 bits (address and last root), two to a    13.3 k        12.3 k
                                        row, lent to the peeler as its search list
touched list           mq_growth        768 x 13 bits, four to a row                       10.0 k        9.2 k
ingress rounds         mq_ingress       X round RAM of MQ_PATCH_ROWS x MQ_PATCH_SLOTS      0.6 k         0.8 k
                                        bits, Z round RAM three times as wide (outcomes,
                                        erasures and previous outcomes); in the lsx build
                                        12 x 33 and 24 x 15 (`Two-patch mode`_)
commit buffer          mq_frame         2d rounds x MQ_DATA_BEATS words of 64 bits         10.9 k        5.6 k
Pauli frame            mq_frame         ceil(MQ_QUBITS / 16) words of 32 bits              0.6 k         0.5 k
total                                                                                      198.7 k       132.2 k
=====================  ===============  =================================================  ============  ============

The figures are logical bits of the RAM wrappers as ``make sram`` reports them. The lsx build has the two-patch shapes of `Two-patch mode`_. The same report lists the macros that ``syn/mq_ram_1r1w_macro.v`` and ``syn/mq_ram_sp_macro.v`` pick for each wrapper, and in the mem build synthesis keeps 45 of them (30 of 128 x 64, 12 of 64 x 64 and 3 of 32 x 46, 299.3 kbit of capacity), the Pauli frame's one 32 x 46 macro included. FIFOs and queues are flip-flops. The ingress kept its rounds in flip-flop rings until the area revision, which moved them into two small RAMs. Three figures differ from the first budget, and the sum stays under 200 kbit. The weight table grows from 16.5 k to 20.7 k, because one lane visit needs the weights of all ten directions in one access. The radius memory carries the defect bit, so the peeler needs no access to the history. The Pauli frame moved from flip-flops into a RAM of its own. The weight table and the frame are described under `Revised units`_.

Every 1R1W RAM wrapper returns the old word when a read meets a write to the same address in the same cycle, and keeps its output while it is not read. The block depends on both, so a macro behind a wrapper must provide them. The ASAP7 fakeregfile macros define neither, so the ASAP7 mapping (``syn/mq_ram_1r1w_macro.v``) and the gate-level macro models in ``dv/gate`` assume them.

Inter-unit signals
------------------

All handshakes are valid/ready with the transfer in a cycle where both are high, unless a port is marked as a pulse or as a fixed-latency response. Widths use the names of ``mq_defs.vh``.

Configuration (mq_csr to all)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cfg_distance [MQ_D_W]``, ``cfg_rounds [MQ_ROUND_W]``, ``cfg_basis``, ``cfg_backlog_limit [MQ_D_W]``, ``cfg_watchdog [MQ_CYCLE_W]``, ``cfg_merge_xx``. They change only while no experiment runs. ``soft_reset_req`` is a level from CTRL.SOFT_RESET, and ``soft_reset_done`` a pulse back from the window manager. ``apb_write_active`` (PSEL and PWRITE, setup or access phase) goes to the ingress for the FIRST-header rule.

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

The ingress sends both types' rows of a round (the final round: the basis type only), and takes a header only while ``hist_space`` is 1. X rows 0 to d - 1 can arrive before the packet has passed its checks, and a layer left without ``row_last`` by a failed packet is removed by ``hist_flush``.

Ingress to window manager
~~~~~~~~~~~~~~~~~~~~~~~~~

Pulses: ``ing_first`` (a FIRST header was accepted), ``ing_round_done`` (a round's rows are all in the history), ``ing_final_done`` with ``ing_raw_parity`` (the final layer is in the history, and the raw readout parity on the cut), ``ing_abort`` with ``ing_error_code`` (0 for an ABORT packet) and ``ing_error_round``. Level back: ``ing_hold`` holds TREADY low (abort or soft reset in progress, or the previous experiment not finished at a FIRST header). Counter pulses ``ev_round`` and ``ev_defects`` (count of events in a row, up to SLOTS) go to mq_csr.

History ports
~~~~~~~~~~~~~

Read port, fixed latency of two cycles, one request per cycle: ``hrd_valid``, ``hrd_type``, ``hrd_layer`` (offset from the type's commit line) in, then ``hrd_rvalid``, ``hrd_events [MQ_VPL]``, ``hrd_erasures [MQ_VPL]`` out, a whole layer as laid out in `History and load`_. Toggle port (valid/ready): ``htg_type``, ``htg_layer`` (offset from the commit line), ``htg_row``, ``htg_slot``. Commit (pulse): ``hcm_valid``, ``hcm_type``, ``hcm_layers``, which frees that many layers at the bottom. ``hist_flush`` (pulse) empties both histories. Status out: ``hist_layers_x`` and ``hist_layers_z`` (layers held above the commit line), ``hist_full``.

Weight table read port
~~~~~~~~~~~~~~~~~~~~~~

Fixed latency of two cycles, one request per cycle. In: ``wrd_valid``, ``wrd_type``, ``wrd_row``, ``wrd_slot``, ``wrd_class``, ``wrd_class_up``. Out: ``wrd_rvalid`` and ``wrd_weights [10 * 4]``, the weights of directions 0 to 9 (direction k in bits 4k + 3 to 4k). Space-boundary weights come in the space direction and the time-boundary weight in UP. Erasure is not applied. APB access comes from mq_csr on ``wt_req_valid``, ``wt_req_ready``, ``wt_req_write``, ``wt_req_addr`` (the WEIGHT_ADDR fields), ``wt_req_data``, answered by ``wt_rsp_valid`` and ``wt_rsp_data``. The weight table initializes every weight to 2 after rst_n and reports ``wt_init_busy``.

Window manager to engine
~~~~~~~~~~~~~~~~~~~~~~~~

Job descriptor, held for the whole job: ``job_type``, ``job_layers`` (window height), ``job_top_open``, ``job_bottom_open`` (the other type's first window, whose layer 0 is the time boundary), ``job_first`` (window layer 0 is layer 0 of the experiment), ``job_final`` (the top layer is the final layer), ``job_commit_layers`` (d, or the window height for a last window). Phase commands are pulses, each answered by a done pulse: ``load_start`` / ``load_done``, ``grow_start`` / ``grow_done``, ``peel_start`` / ``peel_done``, ``clear_start`` / ``clear_done``. ``grow_abandon`` asks the growth engine to stop at its next pass boundary and answer ``grow_done``. ``init_start`` / ``init_done`` run the sweep that initializes the work memories after reset and soft reset. ``grow_error`` comes with ``grow_done`` to end the job by the watchdog, and the growth engine, which keeps no cycle count, holds it low. The window manager's own count ends jobs.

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

Union by size puts the smaller root under the larger one. Equal sizes put the higher address under the lower. A find halves the path it walks. A free far end takes the fast path (one parent write and a size update). One union lane serves both union ports, so only that lane writes links, and its walkers keep the words of their roots current from the writes they snoop (see "Revised units").

The growth engine owns the radius memory, the frontier and dormant RAM and the touched list. It runs the passes, each with status, grow, drain and settle parts, and reports to mq_cluster_tracker. The tracker keeps the growing-cluster count (loaded with the number of defects), takes the shares offered by the lanes and gives the next step s and the termination decision.

Pass rule. A pass adds s to the radius of every detector of a growing cluster that has an edge not grown. After the pass every detector that will grow in the next pass offers one share per edge that is not grown: ``max(w, 1) - r(x)`` for boundary edges and edges to free detectors, ``ceil((max(w, 1) - r(x) - r(y)) / 2)`` for edges to detectors of a cluster, where r are the radii after the pass. A detector below radius 15 also offers ``15 - r(x)``. The next s is the smallest share. The settle part makes every detector that joined a cluster or woke from the dormant list in the pass offer its shares.

Peeler access
~~~~~~~~~~~~~

The growth engine gives the peeler two ports while the peel phase runs. Neighbourhood read (fixed latency of three cycles, one request per cycle): ``nb_valid``, ``nb_addr`` in, then ``nb_rvalid``, ``nb_self`` (radius, erased, defect, active flag) and ``nb_radius [10 * 4]`` with ``nb_erased [10]``, the far ends of directions 0 to 9 (zero where a direction has no detector). At the open bottom, ``nb_erased`` also carries the erased bit of the layer-0 detector behind each DN, DNW and DNE boundary edge of a layer-1 detector, because that bit sets the edge's weight. The growth lanes read the same far word for the same reason. ``nb_radius`` stays zero there. Search list: writes on ``sl_valid``, ``sl_write``, ``sl_index``, ``sl_wdata``, and reads on ``sl_rd_valid``, ``sl_rd_index``, answered two cycles later on ``sl_rvalid``, ``sl_rdata``, so a write and a read can share a cycle. The peeler claims detectors and keeps parity toggles in the vertex words through the raw access ports of mq_union_find, and the weights come from the weight table read port.

Peeler to window manager
~~~~~~~~~~~~~~~~~~~~~~~~

``ce_valid``, ``ce_ready``, ``ce_layer``, ``ce_row``, ``ce_slot``, ``ce_dir``: one correction edge from detector (l, u, s) in direction ``ce_dir``. The window manager's commit filter applies the rules of :doc:`decoder` and sends flips to the frame and toggles to the history.

Window manager to frame
~~~~~~~~~~~~~~~~~~~~~~~

Flips (valid/ready): ``fl_type``, ``fl_round`` (offset in the job's commit region, 0 to 2d - 1), ``fl_qubit``. Record requests (valid/ready): ``rq_kind`` (FRAME run, LOGICAL, ERROR, ABORT), ``rq_type``, ``rq_round`` (first round), ``rq_count`` (rounds in the run), ``rq_code``, ``rq_raw_parity``, ``rq_seq``. A FRAME run request emits ``rq_count`` FRAME records from the commit buffer and clears it. The frame keeps the logical accumulator of the basis type's flips on the cut and answers ``fr_idle`` when no record is queued or being sent. ``fr_drop`` (pulse, abort) finishes the record in progress, drops every queued record and empties the commit buffer. Counter pulses go to mq_csr. From mq_csr the frame takes ``soft_reset_req`` (clears the Pauli frame), ``frame_read`` and ``frame_group`` (a FRAME_DATA read in its setup phase), and it answers ``frame_data`` in the next cycle.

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
growth engine          mq_growth (sub-unit wiring, tracker instance), mq_growth_sequence (phases
                       and parts of a pass), mq_growth_load, mq_growth_status,
                       mq_growth_issue (mq_growth_geometry, mq_growth_probe, mq_growth_visit and
                       the two mq_growth_lane instances), mq_growth_frontier (mq_growth_lists,
                       mq_growth_stream), mq_growth_radius (mq_radius_mem, mq_radius_address),
                       mq_growth_locate, mq_cluster_tracker
union-find unit        mq_union_find, mq_uf_lane, mq_uf_status
peeler                 mq_peeler, mq_peeler_scan, mq_peeler_convert, mq_peeler_front, mq_peeler_claim,
                       mq_peeler_pass
window manager         mq_window_manager, mq_job_queue, mq_commit_filter
ingress                mq_ingress (packet control, row register, defect count), mq_ingress_header,
                       mq_ingress_walk, mq_ingress_rows (round RAMs), mq_ingress_merge (lsx build)
=====================  ==========================================================================

A few choices made while building differ from the text above.

* The cluster tracker sits inside mq_growth, so the cluster deltas and uf_idle go to mq_growth.
* The frontier holds the active detectors of growing clusters, and the dormant list the active detectors of clusters that do not grow (see "Revised units").
* The radius word is {active flag, defect, erased, radius[3:0]}, and nb_self has the same layout.
* The touched list holds each detector once. The load lists defects and erased detectors, and a detector that joins a cluster is listed at its mark visit. On an overflow the engine waits until no status find is waiting for sf_ready before it starts the slow path.
* The peeler keeps the breadth-first tree of a cluster in the search list and peels it in reverse list order (see "Revised units").
* One union lane, shared by both union ports, keeps two unions in flight and completes them in order (see "Revised units"), and status finds read without halving the path.
* The weight table stores the DIAG entries of boundary data qubits in unused north fields of row 0. Where an entry is stored depends on d.
* A change of DISTANCE resets the history rings, which are empty between experiments.

Revised units
-------------

The units below were rebuilt after the first build missed its cycle and area targets. Each subsection gives the organization as built, and :doc:`design_review` keeps the review of this text.

Ingress
~~~~~~~

The ingress places stabilizers by counting, with no table of positions per distance. It walks the controller's ancilla order with counters and places up to two plaquettes per cycle into row words in the local frame of each type. The walk always covers MQ_ROWS global rows i of MQ_ROWS / 2 steps t each, whatever d is, so a round takes 162 steps in the mem build. Rows and steps beyond the live d place nothing.

Step t of global row i covers the plaquettes at j = 2t and j = 2t + 1. Each step holds at most one X and one Z plaquette, which come from the stream in order of j. The rules of :doc:`decoder` give the following for global row i:

======  ==============================================  ===========  ==============================
type    present at (i, j) when                          local row u  slot s
======  ==============================================  ===========  ==============================
X       i + j even, i <= d, 1 <= j <= d - 1             i            (j - 1) / 2, rounded down
Z       i + j odd, 1 <= i <= d - 1, j <= d              j            (d - i - 1) / 2, rounded down
======  ==============================================  ===========  ==============================

For example, at d = 3 global row 1 takes the Z plaquette (1, 0) and the X plaquette (1, 1) in step 0 and the Z plaquette (1, 2) in step 1, which are ancillas 1, 2 and 3.

A payload beat is held in a 64-bit shift register with a count of the elements left in it (32 outcome and erasure pairs, or 64 readout bits). A step takes its elements from the bottom of the register and shifts it by what it used. When a step needs two elements and the beat has one left, the first one is parked in a held register and the step completes with the next beat.

X rows. Global row i is local X row i, so X rows are complete in order. An assembly word (outcomes and erasures of SLOTS bits each) collects row i, and the previous X round is kept in the X round RAM, one word of SLOTS bits per row. Word i + 1 is read in the step that ends row i (word 0 when the walk starts), so the previous round's row i waits at the RAM output when row i ends. The row then goes straight to the row register with events ``cur ^ prev`` (``cur`` in a FIRST round, and 0 when X is not the basis), and its outcomes are written to word i in the same cycle. Rows 0 to d - 1 are sent during the walk, without ``row_last``, and the step that ends a row waits while the row register is full. Row d stays in the row register, not valid, until the packet has passed its checks. The history counts a layer only at ``row_last``, and an abort or soft reset empties it, so rows of a packet that then fails never become visible. Their events are kept out of CNT_DEFECTS in the same way: while the packet is open the ingress adds them to a backlog, and once the packet has passed its checks it releases the backlog on ``ev_defects`` in pulses of at most SLOTS.

Z rows. Global row i holds column v = d - i of the Z layer, so Z needs the whole round before any row is complete. The Z type has the Z round RAM, a masked 1R1W RAM of MQ_ROWS words, one per local row, with three fields of SLOTS bits:

=========  =============================================================
field      content
=========  =============================================================
cur        outcomes of the round being walked (the parity of the corners in the final round)
erasure    erasure flags of the round being walked
prev       raw outcomes of the previous round
=========  =============================================================

The Z plaquette of step t in global row i sits in local row 2t + 1 when i is even and 2t when i is odd. The step writes its outcome and erasure flag into that word through the mask, which selects its slot in the cur and erasure fields. One write per step is all the walk needs, so the rows no longer move.

After a clean packet the ingress raises X row d and then sends Z rows 0 to d, one per cycle. Each Z row is read one cycle ahead, word 0 in the cycle the finished walk is seen and word u + 1 in the cycle row u goes to the row register, so a row is always waiting at the RAM output. Its events are ``cur ^ prev`` (the FIRST rules as for X), and its events and erasures are both masked to the live slots, because slots beyond d hold whatever an earlier distance or the reset state left there. In the cycle row u goes to the row register, its ``cur`` field is written into its ``prev`` field through the mask, so the previous raw round never needs a copy. Rows above d are still stepped through at two rows a cycle without being sent, which keeps the end of a round at the same cycle as with the row rings of the earlier design. A malformed packet or a soft reset can leave the two RAMs holding parts of different rounds, but the next experiment starts with a FIRST round, which ignores ``prev``.

A soft reset stops the walk at once, so a beat that is being walked never finishes and TREADY would stay low for the next beat. A soft reset in S_PAYLOAD therefore moves to S_DISCARD in any cycle, with or without a payload step, and the rest of the packet is taken and dropped through its TLAST. A payload step on the TLAST beat goes to S_IDLE instead, and so does S_DISCARD on the TLAST beat that is in the beat register when it is entered. The soft reset clears a pending abort, so a packet that had already failed its checks is discarded silently, and the discard goes on after the soft reset when the source holds back TLAST. Headers are not taken while the soft reset runs (TREADY at a header tests ``soft_reset_req``), so the interrupted packet is never resumed and the next packet is never mistaken for its rest.

Final round. The FINAL packet runs the same walk, with the data readout as elements. In step t of global row i the elements are the bits of data row i at columns 2t and 2t + 1. A shift register of MQ_ROWS bits takes them in and gives out the same columns of data row i - 1, and the column 2t - 1 of both rows is kept from the step before. Each plaquette at (i, j) then has its four corners at hand, and the parity of those corners takes the place of the outcome. The register and the two kept bits are cleared by every header that starts a walk, so data row -1 reads as zeros in global row 0, and the X plaquettes of that row see only their two corners in data row 0. Bits left behind by a FINAL packet that ended early, or by the initial state after rst_n, never reach a parity. Only the basis type's rows are sent (X rows during the walk, or Z rows after it), with events ``cur ^ prev``, which is the final layer, and no erasures. The raw parity on the cut is summed in the same steps, from column 0 for the X basis and from data row d - 1 for the Z basis.

At d = 17 a stabilizer packet takes the 162 steps, one idle cycle per beat and 19 rows after the walk, and the FINAL packet the 162 steps and at most 18 rows. Both fit in the 533 cycles of a syndrome round.

TREADY. ``s_axis_tready`` comes from a register whose input is computed from the state the ingress will have in the next cycle. Inside a packet it is 1 when the beat register will be empty (a header is used up in the cycle after it is taken). At a header it is 1 only when the ingress is idle in this cycle and the next with no row waiting, ``hist_space`` is 1, ``ing_hold`` and ``soft_reset_req`` are 0 and no APB write is in its setup or access phase. ``apb_write_active`` is therefore PSEL and PWRITE, so that a write's access phase is known one cycle ahead. No header of any kind is taken during an APB write access phase or in the cycle after it. The second idle cycle gives ``ing_hold`` and ``hist_space`` time to show the ingress's own done and abort pulses before the register can rise again.

Weight table
~~~~~~~~~~~~

Every edge weight is stored once, in a field of the detector that owns the edge. Detector (u, s) owns its NW and NE space edges, its DN time edge, its DNW and DNE diagonal edges and, where it has one, its south space-boundary edge (SB). A word holds these six 4-bit fields for both types of one detector and class, type X in bits 23:0 and type Z in bits 47:24:

=====  =============  ================================================
field  bits (X / Z)   edge
=====  =============  ================================================
NW     3:0 / 27:24    space edge to (u - 1, west slot)
NE     7:4 / 31:28    space edge to (u - 1, east slot)
DN     11:8 / 35:32   time edge to the layer below
DNW    15:12 / 39:36  diagonal edge to (u - 1, west slot), layer below
DNE    19:16 / 43:40  diagonal edge to (u - 1, east slot), layer below
SB     23:20 / 47:44  space edge to the boundary on the south side
=====  =============  ================================================

The words are spread over twelve masked 1R1W RAMs, one per class, row parity and slot parity. When the even-slot and the odd-slot banks are equally deep, as in the mem build, the word of (u, s) is at address ``(u >> 1) * ceil(MQ_SLOTS / 2) + (s >> 1)`` of its bank. At d = 17 that is four slots per row, so the address is ``{u >> 1, s >> 1}`` and needs no adder. The lsx build, whose odd-slot banks are shorter, keeps ``(s >> 1) * HALF_ROWS + (u >> 1)``, where HALF_ROWS is MQ_ROWS / 2. At d = 17 every bank is 36 words deep, and the twelve banks hold the same 20.7 kbit as the six row-word RAMs they replace. In the lsx build the odd-slot banks are 12 words deep against 18, so the table stays at 8.6 kbit. We keep both types in one word because the reset sweep writes one word per bank and cycle. With the type in the address the sweep would take 72 cycles instead of 36, and a WEIGHT_DATA access soon after rst_n would see the difference as wait states.

A lane visit of (u, s) with class c and class above c' needs three words in each class: its own word (u, s) and the words of its two south neighbours (u + 1, w) and (u + 1, w + 1). The west slot w is s - 1 in odd rows and s in even rows. Row u + 1 has the other row parity, and w and w + 1 have different slot parities, so the three words always sit in three different banks of a class and one read of each is enough. When c and c' are the same class (every bulk layer except the one below FINAL, whose c' is FINAL), the same three words serve both. The growth engine gives c' from the class of layer t + 1 in every case. The ten weights come from these fields:

=========  ==================  ===========================================
direction  word                field
=========  ==================  ===========================================
NW, NE     c, (u, s)           NW, NE
DN         c, (u, s)           DN
DNW, DNE   c, (u, s)           DNW, DNE
SW         c, (u + 1, w)       NE, or SB of (u, s) in an odd row at slot 0
SE         c, (u + 1, w + 1)   NW, or SB of (u, s) in an even row at the
                               last slot
UP         c', (u, s)          DN
USW        c', (u + 1, w)      DNE
USE        c', (u + 1, w + 1)  DNW
=========  ==================  ===========================================

The read has three stages. In cycle 0 we compute one address for each row and slot parity, which the three classes share, and enable the RAMs of classes c and c' whose bank holds one of the three words. A south word outside the grid (row u + 1 past MQ_ROWS - 1, slot -1 or the slot after the last) is not read, and its direction then carries a stale value. Those directions have no edge or take SB instead, so the lanes never use it. In cycle 1 the class, the type, the two parities and the boundary flags are registered. Every RAM output is first cut to the half of the lane's type, and the own word and each of the five south and upper fields are then selected from these twelve halves, so the type multiplexers serve both selects. Cycle 2 registers the ten weights.

An APB access decodes WEIGHT_ADDR into row, slot and field as before, which gives the bank {class, row parity, slot parity}, the word address and one of the twelve fields of the word. It reads the word in a cycle without a lane request, so the type cut and the own-word select are free in the next cycle and pick up the half of the access's type for it. Only the access's field of that half is registered, and a read answers with it. Because an access reads only without a lane request, every bank takes the lane's address whenever a lane request is present, read or not, and the access's address otherwise. A write replaces only its field, with the weight repeated across the word and the write mask on the field's four bits, so no read-modify-write of the word is needed. The write keeps the cycle of the earlier write-back, and every access keeps its number of wait states. A lane read in the cycle of the write still gets the old word, and the next one gets the new word. WEIGHT_DATA writes are refused while BUSY is 1, so only reads can meet lane traffic.

The lanes of a grow pass read the table in every cycle, and so can the peeler's search, so a read that waited for a natural gap could wait for the whole pass. While an access waits in its issue state, the table raises ``wt_gap``. The growth engine's issue then admits no visit, and the peeler issues no search, start or tree-walk read. Both read the table two cycles after their issue, so the lane request is gone two cycles after ``wt_gap`` rises and the access reads then. An access therefore finds its slot at most two cycles after it reaches the issue state, and a WEIGHT_DATA access outside the initialization sweep completes within 16 wait states whatever the engine does. Each access costs the engine at most three bubbles.

The DIAG entries of boundary data qubits have no owning detector, so we keep them in the north fields of row 0, which no edge uses. Entry index a goes to slot a >> 2 and field NW, NE, DNW or DNE for a mod 4 equal to 0, 1, 2 or 3. In each type only one boundary qubit of a row a lacks a detector in row a + 1, and the two types share a word, so the d entries of a class end in slot (d - 1) >> 2. That is slot 4 of 8 at d = 17 and slot 2 of 5 at d = 11. Such an entry reads back what was written and is never used by a lane. Where any entry is stored depends on d.

After rst_n the table writes weight 2 to every field of all twelve banks in parallel, one address per cycle, so ``wt_init_busy`` is high for HALF_ROWS * ceil(MQ_SLOTS / 2) cycles, 36 in the mem build and 18 in the lsx build whatever DISTANCE is. A bank takes the sweep's writes only below its own depth, so the shorter odd-slot banks of the lsx build are not written past their end.

Frame unit
~~~~~~~~~~

The Pauli frame is kept in a RAM of ceil(MQ_QUBITS / 16) words of 32 bits (19 words at d = 17, 16 in the lsx build), one word per FRAME_SELECT group. Word g holds the X-graph flips of qubits 16g to 16g + 15 in bits 15:0 and their Z-graph flips in bits 31:16, so a FRAME_DATA read is one RAM read and can never mix two states of the frame. Before the reader was built the frame sat in a RAM of 64-bit words, one type per word, which nothing read, so synthesis removed it.

The frame follows the beats on m_axis, not the commit-buffer reads, because :doc:`interface` defines it by the records sent. Beside the output register the unit tracks the record being sent: whether the next beat is a header, whether the record is a FRAME record, its type and the payload word of the beat in the register. The handshake of a FRAME payload beat starts an update. For every 16-bit quarter of the beat that holds a flip, the update reads the word of that quarter's group and writes it back with the quarter XORed into the half of the record's type a cycle later. A quarter without flips is skipped, so a beat costs one cycle per flipped quarter and a beat with no flip costs nothing. The beat stays in the output register until its last quarter is written, and the next beat is held back from the register meanwhile. At d = 17 a FRAME record with a flip in every quarter therefore holds the stream for about 30 cycles instead of 6. A round has 533 cycles and two FRAME records, so the stream keeps up even then.

One valid bit per word makes a word read as zero until it is first written after a clear. rst_n, ``fr_start`` (the handshake of an accepted FIRST header) and ``soft_reset_req`` (CTRL.SOFT_RESET, for the whole soft reset) clear the valid bits and cancel an update in progress, which clears the frame in one cycle. The record that finishes during a soft reset is therefore not folded in. An abort does not clear the frame, and the record that finishes after an abort is folded in like any other.

mq_csr raises ``frame_read`` in the setup phase of a FRAME_DATA read, with ``frame_group`` from FRAME_SELECT. The read takes the RAM read port ahead of the update, which waits a cycle, and the word arrives in the access phase. It lacks the quarters not yet written, of the beat being taken in the setup cycle and of the beat being folded in. In the setup cycle we therefore register the matching quarter of the output register when it is one of those, and XOR it into the word in the access phase. A read so returns the frame after every beat taken before its access phase, as :doc:`interface` requires, and mq_csr ORs ``frame_data`` into PRDATA, because the frame unit drives it to zero outside that cycle.

The flip read-modify-write writes back in the cycle the commit buffer returns the word. A flip is taken only when the flip before it is not in that cycle (``fl_ready`` is low for a cycle after every flip), so every read sees the write before it and no forwarding register is needed. The valid and cut bits still pass through two stages, so the record engine waits for in-flight flips (``flips_empty``) and the logical accumulator toggles in the same cycles as before. Flips come from the peel's corrections, a few per window, so taking one every other cycle costs nothing that the syndrome cycle can see.

The record side has two beat registers and no FIFO. A beat is issued into the beat stage only when the stage will be free in the next cycle, that is, when it is empty or its beat moves on into the output register. A payload beat waits in the stage as the commit-buffer output, which moves only with a read, and nothing else reads the buffer meanwhile, because flips and requests are taken only while the stage is empty. A header beat is built from the record fields again while it waits, because no request or round step can reach those fields then. Only the logical accumulator can be cleared meanwhile (by ``fr_start`` or ``fr_drop``), so the two header bits that depend on it are registered at issue. The output register takes the beat when it is empty or its beat is taken, so a record still streams at one beat per cycle. The stage's move depends on TREADY in the same cycle, which is a path from the m_axis input through the issue decision to the commit-buffer address.

A record that has not presented its header must not start after the request that drops it, which is the cycle in which the aborting packet's last beat is taken or the CTRL.SOFT_RESET write completes. The drop itself reaches the unit as ``fr_drop`` up to three cycles later, after the ingress has checked the packet and the window manager has started the abort. The frame therefore takes ``stop_request``, the handshake of any beat with TLAST on s_axis or a CTRL write with SOFT_RESET set, in the cycle it happens. From that cycle a header in the beat stage does not move into the output register for three more cycles (a three-bit shift register of the request), nor while ``dropping`` is high, which it is from ``fr_drop`` until the drop state ends. ERROR and ABORT requests are taken only after that, so their headers are never held. When the drop arrives the held header is discarded, and a FRAME record whose header was discarded goes to the drop state without issuing its payload, so no payload beat leaves without its header. A payload beat is never held, because its record has started. A request that the window manager has not handed over is withdrawn in the cycle the stop starts (``request_valid`` tests ``start_abort`` and ``start_soft``), and one taken in that cycle reaches the drop with the stage. The frame checker asserts that ``fr_drop`` arrives while the window is still open or the frame is idle (a_drop_in_stop_window), because the window has no cycle to spare. A waiting header leaves four cycles after the last packet end before it, so short packets back to back can hold it longer, and records are a few per round, so the stream rate does not change. The request is combinational from s_axis_tvalid, s_axis_tlast and the APB access phase, so these inputs now also reach the output register's load enable. We replaced the four-entry beat FIFO and its credits with this stage to save area, and beats now leave two cycles earlier than before.

Register block
~~~~~~~~~~~~~~

Most of mq_csr is its seven 32-bit counters and the read multiplexer, which the interface fixes. The flow maps every adder and comparator to a parallel-prefix tree, which a counter does not need, so the counter sums and the MAX_WINDOW_CYCLES compare are written as ripple chains. The read multiplexer first picks a word within each group of eight addresses (control, configuration, weight and frame access, counters) and then the group. A one-event counter stops at all ones by not counting. The chains are 32 cells deep, and their timing has not been measured. The range check of WEIGHT_ADDR is built once. Both of its uses fall in the setup phase, the written value of a WEIGHT_ADDR write and the stored address of a WEIGHT_DATA access, so the address picks its input. FRAME_SELECT holds the group, and FRAME_DATA comes from the frame unit in the access phase, as described under `Frame unit`_.

Window manager
~~~~~~~~~~~~~~

The sequencer in mq_window_manager runs one job at a time. mq_job_queue counts the rounds in, keeps per type the commit line, the number of ready windows and the last-window flag, and offers the next job. mq_commit_filter classes the peeler's edges. Most of the unit's area is in a few counters, and we keep them small as follows.

* Window readiness is a count of the rounds still missing, instead of the round number of the next window and a 17-bit compare. A round counts at ``ing_round_done``, when its last row is in the history. The FIRST handshake loads 2d, long before the FIRST round itself counts, and the round that makes a window ready reloads d. A window is therefore ready with the same round as before, which the job queue's checker asserts against its own count of rounds.
* The backlog compare needs the basis type's held layers. These are the rounds accepted less that type's commit line, so no count of its own is kept. Both counts clear in the same cycle, at rst_n, at the FIRST handshake and at the end of an abort or soft reset, and no commit of the old experiment comes after that cycle. The ingress holds a FIRST header until the last job of the experiment has committed (``ing_hold`` is high while an experiment runs after its final readout), and an abort or soft reset commits nothing. At most 3d + 1 layers are held, so the low seven bits of the difference are enough. The earlier held counter had the same clear.
* The job watchdog counts down from WATCHDOG, loaded at ``load_start``, in the cycles of the load and grow phases only, and the job has expired from the cycle in which the count reads zero, WATCHDOG + 1 cycles after ``load_start``. The end of the load phase and the end of the grow phase both test that expiry in the cycle of ``load_done`` or ``grow_done`` itself, so a job whose load or grow phase ends WATCHDOG + 1 or more cycles after its ``load_start`` commits by the watchdog, and a load that ends in the cycle of the expiry never starts a grow phase that it would abandon in its first cycle. ``job_expired_reg`` holds the expiry from the next cycle on, for ``grow_abandon``, and clears at ``load_start``. In the cycle of ``load_start`` the load takes priority over the expiry, so the zero left by reset or by an expired job never ends the next job. WATCHDOG cannot change during a job, because BUSY is high then and configuration writes are refused, and it is never below 1,024.
* A stop can start in the cycle a phase ends. Every phase end and the commit therefore test ``stopping`` together with ``start_abort`` and ``start_soft`` of the same cycle, so a job that is being stopped goes to its clear instead of starting its next phase. Without this the grow phase of a stopped job started and was abandoned in the same cycle. The load and grow ends test the preemption of the same cycle in the same way, and then the expiry, so a stop or a preemption wins over an expiry in that cycle. A preempted job is requeued, runs again with a new count, and ends by the watchdog only if that run expires.
* The ERROR record of an abort takes its code and round straight from ``ing_error_code`` and ``ing_error_round``. The ingress changes them only at a header or a payload error. It raises ``ing_abort`` after the last beat of the packet, and it opens TREADY for the next header only after two idle cycles in S_IDLE, by which time ``ing_hold`` is high. The hold stays up until the frame is idle after the ERROR and ABORT records, and the frame takes a record's fields at its request handshake. Only aborts raised by the ingress use these fields. A watchdog end sends its own ERROR record with code WATCHDOG and the job's round. The window manager's checker asserts a_abort_error_held, that both fields hold in every cycle from the one after ``ing_abort`` until the abort ends.
* SEQ is one register, the sequence number of the running or last experiment, and a flag that a FIRST header was taken. The next number is that register plus the flag.
* The sums and compares of these counters are ripple chains (``mq_ripple.vh``), like those of the registers.

MAX_WINDOW_CYCLES needs the cycle in which each window became ready. The job queue keeps a free-running 32-bit cycle count, four stamps and the difference taken at the second type's commit. These 194 flip-flops and their adders are about 950 cells, a quarter of the unit, and the 32-bit register of :doc:`interface` fixes their width. The difference register has no reset, because mq_csr reads it only with its valid bit.

The commit filter takes the two-patch forms ``mq_neighbour_modes`` and ``mq_data_qubit_role`` in both builds. The mem build passes SPLIT modes and no measured role, which give the one-patch results. In one patch a data qubit's column is always below d, so ``mq_data_qubit_role`` then takes ``r * d + c`` alone and the mem build keeps no other term.

History and load
~~~~~~~~~~~~~~~~

Both types share one history RAM of one word per layer. The low half of a word carries the detection events and the high half the erasure flags, and detector (u, s) sits at bit ``u * MQ_SLOTS + s`` of each half, which is its window address less the base of its layer. Each type keeps its own ring of 3d + 1 layers, and ring position p of type t is word ``2p + t``, so the type is the lowest address bit and no adder sits in front of the RAM. At d = 17 a word is 288 bits, and the 104 words keep the total at 29,952 bits. The 104 x 288 wrapper maps onto five 128x64 macros, where the two 52 x 288 wrappers of one type each took five 64x64 macros (ten in all), as ``syn/mq_ram_1r1w_macro.v`` picks shapes. One RAM is enough because the history never needs two accesses of the same kind in a cycle. The window manager reads one layer of one type at a time, and a row write and a toggle write-back never meet, as described below.

The history RAM is a ``mq_ram_1r1w_mask`` instance, which adds a per-bit write mask (``wr_mask``) to the 1R1W wrapper. The ASAP7 regfile macros take the mask on their ``wmask_in`` pins, and ``mq_ram_1r1w`` ties it high. Each ingress row is written straight into its layer word at the type's write base. The row's events and erasures are repeated at every row position of the write data, and the mask selects the row's slots in both halves, so a row needs no shifter. The write base moves on with the row that has ``row_last``. Rows and slots outside the live distance may keep bits from an older layer, and the load masks them.

A toggle still reads the layer word, because flipping a bit needs its old value and the RAM holds the only copy. The read costs one cycle of the shared read port, and toggles come only between loads. In the mem build the write-back carries the toggle's row of the read word with the event bit flipped, repeated at every row position like an ingress row, and the mask selects the whole row, so no slot decode sits in the mask. The lsx build, whose rows have two strides, writes the inverted read word with a one-hot mask on the event bit. Either way only that bit changes, which the history checker asserts. The ring pointers add through ripple chains, because the flow would map each of their few-bit adders to a parallel-prefix tree. ``htg_ready`` stays low from the toggle until its write-back, and ``row_ready`` is low in the write-back cycle, because row writes and write-backs share the write port. Reads and toggles never overlap in time, because the window manager toggles only while no load runs, which also keeps a word waiting for the load intact. A toggle addresses only held layers, never the layer being written.

The read port keeps its latency of two cycles. The first cycle registers the ring address and the type, the second reads the RAM, and the data go out straight from the RAM output, so the 2 x MQ_VPL type multiplexer of the earlier two-RAM design is gone. The RAM output moves only with a read or a toggle, so ``hrd_events`` and ``hrd_erasures`` hold their value until the RAM is read again. The load relies on this. The history checker asserts it and the history proof covers it.

==================  =========  ======================================================
signal              width      meaning
==================  =========  ======================================================
hrd_valid           1          read one layer word
hrd_type            1          0 X, 1 Z
hrd_layer           LAYER_W    layer offset from the type's commit line
hrd_rvalid          1          two cycles after ``hrd_valid``
hrd_events          MQ_VPL     detection events of the layer, bit ``u * MQ_SLOTS + s``
hrd_erasures        MQ_VPL     erasure flags of the layer, same order
==================  =========  ======================================================

The load requests layers 0 to ``layers - 1`` in order. It holds one layer word (the head) in its own register and lets the next word wait in the history's read output, and it issues a read only while the reads in flight, the head and the waiting word number fewer than two. A waiting word moves into the head when the head is done, and no read can overwrite it before then. When a word arrives, the events and erasures of each row are ORed over the live slots, and the head keeps the result for the live rows as its row flags, one bit per row. A word without a row flag is dropped at once, so an empty layer costs no cycle beyond its read.

The head hands its flagged rows, lowest first, to a row register, which holds the events and erasures of one row (masked to the live slots), the row's base address and its bank split. A row moves in the cycle the row register gives up its last detector, and its flag in the head is cleared at the same time, so the head is done when its last flagged row has moved. Each cycle the row register gives up its lowest flagged slot, which keeps the detectors in address order. The detector is listed in the touched list, and a defect also goes to the frontier list and to the union-find unit (``ld_valid``). In the first cycle of a row the row register also writes that row's radius word (radius 0, the erased, defect and cluster-flag bits of every slot of the row), one cycle before the row's first detector is listed.

The two stages keep the priority logic small. The row pick works on MQ_ROWS flags and the slot pick on MQ_SLOTS, and the row is read out of the head through a multiplexer on the row number. The previous load masked every bit of the head word against the position of the last detector given up and picked the lowest of all MQ_VPL detectors in one cycle, which took most of the load's cells.

Rows without a flag are not written. This is safe because the radius memory is zero outside the window's touched detectors when a load starts. The init sweep zeroes it, and the clear (or the peel, for what it retires) restores every row a job touched. Writing one detector per cycle matches the touched list and the ``ld_*`` port, which take one entry per cycle each, so finding several detectors per cycle would not make the load faster. A load therefore takes about one cycle per flagged detector, plus about a cycle for each layer with fewer than two flags (only two words are in flight or held at a time) and a few cycles to start and drain. The head register holds 2 x MQ_VPL bits and the row register 2 x MQ_SLOTS.

The signals between the load and the rest of the growth engine (``load_touch``, ``load_defect``, ``pending_addr``, ``load_finished``, ``ld_*`` and ``fill_*``) keep their meaning. Only ``hrd_row`` is gone and the widths of ``hrd_events`` and ``hrd_erasures`` change.

The generic cell counts below are the module's own cells at D_MAX = 17, without the RAMs, from ``yosys -p "read_slang -f rtl/mq_mem.f --top MODULE -G D_MAX=17 --keep-hierarchy; synth -top MODULE; stat"``.

==============  =====  ===========
module          cells  flip-flops
==============  =====  ===========
mq_history      1,098  81
mq_growth_load  1,649  442
==============  =====  ===========

A load takes 102.5 cycles per job on average and 127 at most over the 40 jobs of ``make perf PERF_ARGS="--shots 4"`` (d = 17, p = 0.1 %), counted from ``load_start`` to ``load_done`` by a monitor bound to mq_growth. Keeping the next word in the RAM output instead of a second register did not change these counts, because the load still holds two words.

Union-find unit
~~~~~~~~~~~~~~~

One union lane serves both union ports. The lane holds up to two unions in a ring of two slots, and a request is taken into a free slot in the cycle it arrives. When both ports offer a union in the same cycle, the lane takes them in turn, so a union of one port waits behind at most one union of the other. Every slot has two walkers, one per end, and a walker keeps the address it has reached and, once it stops, the word there. The walkers issue reads on their own, the oldest slot first, and a new slot issues its first reads in the cycle it is filled. The lane completes its slots strictly in arrival order, so a union waits on its finds only while it is the oldest, and the younger slot's finds overlap its completion. Because the lane is the only unit that writes links, the words that the oldest slot holds can change only through the lane's own commit stage, and the unit needs no lock table.

Area and rate. The second build had two lanes of two slots each and a lock table between them. Before choosing, we broke the unit down by part with Yosys on the unit alone (D_MAX = 17, macros as black boxes, the flow's mapping as in ``syn/units.tcl``, each sub-module kept). There is no make target for this count, and it lies about 1.5 % above what ``make synth`` gives for the whole unit. The lane column of the other rows is one lane, and the difference between the second and third rows is the cost of one slot with its two walkers. The last row adds the status engines of three slots and the join queue of two entries described below. Note that the same lane moves by up to 200 cells between runs of this count, because ABC maps the whole unit at once.

==========================  ============  ============  =========  ===========  =====  =====
organization                union lanes   status finds  lock       bank rows    rest   total
==========================  ============  ============  =========  ===========  =====  =====
two lanes of two slots      7,997         1,598         432        928          1,956  12,911
one lane of two slots       3,783         1,597         none       928          1,559  7,867
one lane of one slot        2,339         1,619         none       928          1,719  6,605
as built                    3,860         1,455         none       928          1,433  7,676
==========================  ============  ============  =========  ===========  =====  =====

The bank rows are the macro wrappers with their tile select, and the rest is the join queue, the read and write arbiters, the forwarding registers, the sweep and the event registers. A slot with its two walkers costs about 1,450 cells, and the logic outside the walkers of the old unit came to about 7,100, so fewer walkers alone could not reach 7,000 while the lock table and the second lane's ports stayed.

The rate that the grow phase needs was measured with ``make perf PERF_ARGS="--total-rounds 500 +growth_stats"``, whose growth checker prints per job the unions taken and the grow-part cycles in which a union port waits. The run has 61 jobs and 5,500 unions.

==========================  ==========  =========  ================  =============  ============
organization                grow mean   grow p99   unions per grow   port waiting   worst window
                                                   part cycle        (grow part)
==========================  ==========  =========  ================  =============  ============
two lanes of two slots      920.0       1,706      0.207             20.3 %         9,066
one lane of two slots       974.0       1,859      0.185             35.7 %         9,228
one lane of one slot        1,114.4     2,096      0.145             64.3 %         9,901
==========================  ==========  =========  ================  =============  ============

The grow phase offers about 0.2 unions per cycle of its grow parts, and in bursts much more. One slot serves a union in about four cycles (reads, arrival, link, a free slot), which is too slow for those bursts and costs the grow phase 21 %. One lane of two slots keeps most of the overlap, costs the grow phase 6 % and halves the walkers, so it is the organization we chose. ``make synth-mem`` gives the unit as built 7,781 cells with 861 flip-flops, 781 over 7,000 (see :doc:`known_issues`). Note that the worst window of this short run is over the customer's 9,061 cycles with every organization, 9,066 cycles with the old unit and 9,228 with the one we chose. The full ``make perf`` run already missed that target by far before this change (13,829 cycles), and :doc:`known_issues` lists it. The full run was not repeated for this change. The growth engine has since skipped status parts that cannot change, and the same run on that engine gives a grow phase of 764.7 cycles on average (1,501 at the 99th percentile) with the two lanes and 811.0 (1,593) with one lane, a union port waiting in 9.4 % and 15.3 % of the grow-part cycles, and worst windows of 8,435 and 8,649 cycles, both within 9,061.

Banks. The words sit in two banks by address bit 0, and each bank keeps four words in a 64-bit row. At d = 17 a bank is then 612 rows deep and maps onto five 128 x 64 regfile macros. Address bits 2:1 pick the word and the bits above them the row. A write reaches its word through the write mask, and a read fetches the row and picks the word with the select it registered at issue. Each bank takes one read and one write per cycle. The lane and the two status engines share the read ports, the lane shares the write ports with the load, the raw ports and the sweep, and the raw ports answer two cycles after the request.

A union goes through these stages:

=========  ==============================================================================
stage      work
=========  ==============================================================================
accept     a free slot takes the union of the port whose turn it is and issues its reads
find       each walker steps to the parent on a child word, in the cycle the word
           arrives, and stops on a root or a free word, halving the path every second
           step
take       the oldest slot, with both walkers stopped, hands its roots and words to the
           decide stage and is freed
decide     in the next cycle the decide stage picks the child and the parent, computes
           the merged word and the event and hands them to the commit stage
write      the commit stage writes the child word and the parent word from the next
           cycle on
post       the commit stage puts the event into the event register
=========  ==============================================================================

A join to a cluster whose root the slot already knows therefore takes a take cycle, a decide cycle and a write cycle. The next slot can be taken in the write cycle of the one before, so the lane links at most one union every two cycles. The decide stage keeps the size order and the size add behind a register, away from the forwarding compares.

Port turns. A turn bit picks the port when both offer a union, and after every union taken the turn passes to the other port. Without it, a port that sends unions on one root back to back would keep the lane, as the lock table of the second build did, and a union of the other port on that root would wait until the run ends. The unit testbench has a case for this: port 0 sends 24 joins into the cluster of one root without gaps, and a join of port 1 into the same cluster arrives 2 to 7 cycles in. The case fails if port 0 gets more than one union taken while port 1 waits, and with a fixed priority for port 0 it counts 22. The bound checker asserts the turns as well.

Forwarding. A bank read returns the word as it was before the writes of its own cycle and the next one. The unit holds every bank write in a register for one cycle, compares the registered write and the write of the current cycle with the registered read address of each bank, and forwards a match into the lane's read data, so a walker sees every write up to the cycle before its word arrives. The lane snoops the same registered write, which keeps the read and write arbiters out of every compare. A stopped walker compares the snooped write with its address and takes the new word. When its root has become a child, the walker reads its own address again and walks on from the child word it gets back, so a union whose roots were merged away while it waited finds the new root without starting over. An arriving word already carries the snooped write. Every word that leaves a walker in a cycle, into the decide stage at a take or into a new walker with a hint, is taken after that cycle's snoop compare, so it includes the write of the cycle before. A walker filled from a hint snoops from the next cycle on, which is the write of its fill cycle, and a slot whose root has just become a child does not count as stopped. The commit stage's new parent word is forwarded into the words the oldest slot takes in the cycle it is written, so back-to-back joins to one root each build on the size written by the join before (three joins to a root of size 5 write sizes 6, 7 and 8). When both words sit in one bank, the commit stage writes the child word first and the parent word last, so a take in the cycle of the last write gets the new parent word from this forward. A slot whose walker stands on the commit stage's other target (a free detector or a root turning into a child, or a root getting the boundary flag) waits one cycle for that write. The snoop then shows the walker the new word, and a walker on a new child walks on to the new root. The unit testbench has a case for this: two singleton clusters join one free detector f from the two ports, the second union 0 to 6 cycles after the first, and the run fails unless the second union merges the clusters through f's new root and some walker of f was moved by the first join.

Start hint. The growth lanes send the edges of one visit one after another, all with the same ``un_a``. When a request has the same ``un_a`` as the union taken before it, the new slot's walker starts at the address that the previous slot's walker of a has reached, so it does not repeat the walk. Any ancestor of a is a valid start, because a child never becomes a root again. If the previous walker has stopped and its slot still holds its union, the new walker also takes over the word and counts as stopped. Otherwise the new walker starts from the address reached and issues its own read in the next cycle, because a walker that is still walking holds no word, and a walker of a freed slot no longer snoops the writes. The read is forwarded like any other. The hint is dropped while the lane is idle, because the raw ports and the sweep can rewrite the words then. The unit testbench replays this case in three shapes, in which the second union joins a free detector 1 to 12 cycles after the first and the first union, the other port or an older union moves a's root R. The summary line of ``make unit-uf-d17`` counts the hints taken from a freed slot, and those taken after R was written as a child. The run fails if either count is zero.

Root-to-root unions, boundary unions and unions inside one cluster run through the same stages as joins, and ``cd_*``, ``jn_*`` and ``uf_idle`` keep their meaning. A union inside one cluster, a boundary union on a cluster that already has the boundary flag and a union of two free detectors write nothing and free their slot at once. Path halving, union by size and the rule for equal sizes are unchanged.

Stalls. The lane stops taking requests while both its slots are busy. The oldest slot waits for its walkers, for one cycle while the decide stage holds the union before it, and for the commit stage while that is still writing or holding an event. The commit stage waits for a bank write port while the load, the raw ports or the sweep use it, and its event waits for the event register (a join event also needs space in the join queue). A path-halving write waits for a free port and is replaced by a newer one. A halving write that is still pending when the lane goes idle is dropped. The load, the raw ports and the sweep write only while no union is in flight (the bound checker asserts it for the raw ports), so a halving write never lands after another writer has rewritten its word, also not after an abort or a soft reset.

Status finds. Each status port has its own engine with three slots. A find that arrives while no other find of its engine waits for a read asks for its first read in the same cycle, so a find whose hint is still a root holds its slot for two cycles, and three slots carry one find per cycle. The engines of the second build had four slots and issued a cycle later. ``make perf PERF_ARGS="--total-rounds 500 +growth_stats"`` gave the same grow phase with either (973.1 and 974.0 cycles on average). The join queue holds two entries instead of four, because the lane posts at most one join every two cycles and the growth engine keeps its own join queue behind ``jn_ready``.

Raw access. The raw port is split into one port per bank (``ra_valid[b]``, ``ra_write[b]``, ``ra_addr[b]``, ``ra_wdata[b]``, then ``ra_rvalid[b]`` and ``ra_rdata[b]`` two cycles later). A request on port b must have address bit 0 equal to b. The peeler drives both ports, and the growth engine's clear goes to the port of its address bank.

Throughput. The unit testbench (``make unit-uf-d17``) feeds both ports without gaps in two streams: runs of one to four joins from one detector, half of them into one shared cluster, and a chain of root-to-root merges over distinct clusters with neighbouring links on opposite ports. Its summary line gives the rates below, counted from the first request to the cycle the unit is idle again.

==================  ======================  ======================
stream              two lanes of two slots  one lane of two slots
==================  ======================  ======================
joins per cycle     0.37                    0.31
merges per cycle    0.21                    0.14
==================  ======================  ======================

The merge chain loses most, because its links on opposite ports no longer overlap and every root it takes keeps moving under the younger slot.

Growth engine
~~~~~~~~~~~~~

The first build kept every detector of a growing cluster on the frontier. We now keep only the detectors that still have an edge to grow, so the frontier holds the rim of each cluster instead of its whole body. Bit 6 of the radius word becomes the active flag. The load sets it for every defect and a mark visit sets it for every detector that joins a cluster. A lane clears it when it finds that every edge of the detector, boundary edges included, is grown, and from then on the radius of that detector is left alone (:doc:`decoder`, growth).

A lane checks completeness on the radii it has just read. That is exact for a settle visit, because nothing grows in the settle part. A grow visit sees the new radius of every detector issued before it but the old radius of later ones, so a later visit can finish the last edge of a detector that has already been visited. To catch this, each lane queues the far end of every newly grown edge whose far end is active (two entries per lane). The issue takes these recheck visits after joins and ahead of streamed entries, and they need no union credit. A recheck only ever clears the flag.

The recheck queue is filled by the lane's edge emitter, one entry with each edge it sends to the union port, and not by the visit. When the queue is full, the emitter holds the edge until an entry leaves, so no recheck is dropped. The queue cannot deadlock, because it drains through the issue and not through the lane. The issue takes a recheck in every cycle without a join, sends it to either lane and needs no credit for it, and joins leave the join queue at one per cycle for the same reason. Nothing bounds how full the queue gets, because the two lanes' emitters can add two entries in a cycle while the one issue serves joins first. The unit test ``growth_block`` loads every slot of rows 4 and 5 in layers 10 and 11 at d = 17 (weights all 1, then all 2, both types). An edge between two loaded defects is newly grown only once, by the end visited first with weights of 1 and by the end visited second with weights of 2, so the visits of one row and layer grow five edges each to active far ends and the others about two. The lane checker asserts that no recheck is offered to a full queue without being held, and the test compares every radius and grown edge with the model. It reports the cycles in which a recheck was held, which is 0 in that test, in ``growth_dense`` and in the random tests, so those tests do not show that the queue never fills. The hold is therefore exercised by ``growth_recheck_hold``, which builds the engine with a recheck queue of two entries (parameter RECHECK_DEPTH of mq_growth, now also the default) and runs the dense block and four dense random scenarios. That test fails unless a recheck is held at least once. With the settling marks described below it held one in 3 cycles, and the two scenarios it ran before held none, so two more were added (d = 7 and d = 9, event rate 0.45). With the settling marks and the shared visit pipeline together it holds one in 6 cycles. The hold is therefore rare, and the test only just covers it. In a pass with s = 1 a recheck can clear a detector before its own grow visit, which must still grow it, so in the normal path a grow visit grows its detector whatever the flag says. Only a detector with an ungrown edge can be on the frontier at that point, because the status part below drops the others.

The status and rewake parts send each list entry through the visit pipeline as a probe before its status find. The probe reads the radius word, and an entry with a clear flag is dropped, so complete detectors leave the frontier and the dormant list within one pass. The probe adds about six cycles of latency to each of these parts and no throughput cost, because the radius memory is otherwise idle there.

In scan mode the touched list is walked instead. The scan grow visit grows only active detectors, the scan settle part visits every touched detector with the final radii and so sets every flag exactly, and no rechecks are queued. A scan report visit ignores the flag, because a free detector never has the larger radius on a grown edge and so never reports one.

The issue takes one visit per cycle and alternates the two lanes, and a visit goes to the other lane when its own lane has no union credit. With ``un_ready`` held high, a lane's union queue drains one edge per cycle, so the union credit stalls the issue only while the visits of a lane grow more than two edges each on average. A lane gets its neighbourhood three cycles after issue and writes its own radius entry one cycle after the data arrives. The radius memory merges writes into reads in flight (see `Radius memory and lanes`_), and the issue adds the step to a far end that was issued in the previous cycle. Together these make every visit see the radius written by every visit issued before it. A second visit per cycle is not built, because two visits would need the nine radius banks twice in one cycle.

A pass runs the status, grow, drain, optional rewake and settle parts in order, and each part waits until the pipelines it feeds are empty. The first pass of a job has no status part, because its frontier holds only singleton defects, which all grow. Two parts overlap with their neighbours. While the union-find unit drains, the settle stream already walks the joins listed so far. A new run starts as soon as the issue has taken the mark visits of every listed join. The stream needs three cycles to its first entry, so every mark visit has written its flag before the settle visit of the same detector reads it. The settle part after the drain then covers only the last joins and the woken entries. The tracker gives its verdict combinationally once the union-find unit is idle, so the next pass usually starts in the cycle the settle part ends. Marks issued in the drain now settle their own detectors, and a pass without a wake ends in the drain (`Settling marks and the end of the pass`_).

The status part cannot start the grow visits early. A union from a grow visit would change a cluster whose status find has not been made yet, and a recheck could drop a detector that must still take the step, while holding them back would need union queues as deep as a whole pass.

Grow phase at d = 17, in an earlier build of the revised units. ``make perf`` with ``PERF_ARGS=+growth_stats`` prints one line per job with the cycles of each part, the visits, the unions and the cycles in which a union port waited. Over the 1,080 jobs of the run a job takes 6.8 passes on average. Its grow phase of 1,105 cycles splits into status parts of 416 cycles, grow parts of 524 cycles for 380 grow visits, drains of 99, rewake parts of 53 and settle parts of 12. The slowest job (18,145 cycles) runs 47 passes over a frontier of up to 349 detectors, with status parts of 6,847 cycles, grow parts of 9,192 cycles for 7,634 grow visits and a union port waiting in 6,880 of them. Both the mean and the tail are therefore set by the two streams of each pass, status and grow, which each walk the frontier at one entry per cycle, plus about 60 cycles of pipeline latency per pass. The grow budget of 800 cycles per job needs the frontier walked at two entries per cycle, or a pass without a status stream when no cluster stopped growing in the pass before.

Starting the settle runs of the drain as soon as the issue has taken every listed mark visit saved about 0.1 % of the grow cycles. In that same earlier build two other changes were measured with ``make perf PERF_ARGS="--total-rounds 1000"`` and not kept. Sending each grow visit to the lane of its root's union-find bank raised the worst grow phase from 8,059 to 8,198 cycles, and four slots per union-find lane instead of two lowered it to 8,021 only.

Skipped status parts. We skip the status part of a pass when it could change nothing, instead of walking the frontier at two entries per cycle. Its finds read only union-find words and could use both banks, but every entry first goes through the probe, which reads the radius memory, and that memory serves one visit per cycle. Two probes per cycle would need a second read path through the nine banks.

The status part changes the frontier in two ways only. It drops an entry whose active flag is clear, and it moves an entry whose cluster no longer grows to the dormant list. Both have a single cause that the engine can watch:

* A flag is cleared only by a lane that finds its detector complete (the lanes' ``retire``), in a grow, recheck or settle visit. A mark visit sets the flag and never clears it.
* A cluster stops growing only through a union that leaves it even or gives it the boundary. Such a union always lowers the growing-cluster count, so the union-find unit reports it with ``cd_delta`` of -1 or -2. A union that wakes a dormant cluster reports 0 and leaves the merged cluster growing, and the rewake part of the same pass has already put the woken entries on the frontier.

Rule. The status part of pass k + 1 is skipped, and the pass starts with its grow part, when no lane retired a detector and no cluster delta was negative from the start of pass k to its verdict. The verdict is taken at the end of the settle part, after the drain and the rewake part, once the settle stream is done and the lanes are empty (a lane retires a detector in its first stage, so a settle visit's retirement is seen before its lane is empty). The union-find unit has been idle since the drain, so every event of pass k has arrived by then. A retirement in the verdict cycle itself is counted as well. Without either event a status part would keep every entry and move none, so the grow part streams the same set of entries. The order can differ, because the status part writes its answers back in the order they arrive from the two banks, and a find from an older root takes longer. Neither order changes a result: the step s is never larger than the pass rule's step (see below), every such step reaches the same radii as unit steps, and the peeler starts its searches from the lowest-address defect of each cluster, not from a union-find root. What the skipped part would also have changed is the root stored with each entry. That root is only where the next status find starts, and an old root is still an ancestor of the entry, so the find reaches the same root over a longer path. The growth checker asserts that a pass goes from its verdict straight to the grow part only after a pass with neither event (``a_status_skip_safe``). The first pass has no status part as before, and scan mode is not affected. The tracker starts a new minimum at the grow part of a skipping pass, as it does at the status part of any other pass, because probes offer no shares.

For example, a pass in which three clusters only grow into free detectors, each join reporting 0 and every visited detector keeping an ungrown edge, is followed by a pass without a status part. A pass in which two odd clusters meet (-2), or in which one settle visit finds a joined detector complete, is followed by a full status part.

``make perf PERF_ARGS="--total-rounds 600"`` ran 415 passes in 71 jobs before this change. A count added to the growth monitor for that run found that of the 344 passes after a first pass, 137 followed a pass with neither event, and a status part took 67.5 cycles on average, so skipping those 137 should save about 22 cycles per pass, or about 130 cycles per job.

Sequencing. The same run splits a pass of 152.5 cycles into status 55.9 (for 38.0 probes), grow 72.4 (for 50.2 visits), drain 14.0, rewake 8.3 and settle 1.8 cycles. About 60 cycles of each pass therefore go to latency and stalls rather than entries. Besides the skip, the grow part hands over to the drain as soon as its stream is empty, because every grow entry has then been admitted to the issue, and the drain already waits for the issue, the lanes and the union-find unit to be idle. The settle runs of the drain can then start while the last grow visits are still in the lanes. A settle visit issued right behind a grow visit sees that visit's step through the far-end adjustment of the issue and the write merge of the radius memory, exactly as a grow visit does. Neither change touches the drain itself (the union-find unit's own latency) or the rewake part, so we do not expect them to bring a pass down to 20 cycles of sequencing. ``make perf`` reports the split per pass after every change.

With both changes ``make perf`` (10,011 rounds) measured 5.9 passes per job and a pass of 129.9 cycles: status 38.2, grow 49.2, drain 33.0, rewake 7.6 and settle 1.8 cycles, for 44.2 grow visits. Status parts ran in 3,230 of the 5,365 passes after a first pass, so 40 % were skipped. The grow phase came down from 929 to 773 cycles on average and from 1,683 to 1,460 at the 99th percentile, against budgets of 700 and 1,200. The drain now also holds the tail of the grow visits that used to end the grow part, and the drain, rewake and settle parts alone still take 42.4 cycles per pass, twice the 20 cycles of sequencing that the budget assumes.

Pass rule as built. The engine does not take the step of the pass rule above, and the rule it does follow is this. The first pass of a job takes step 0 and only collects shares. In every later pass the step s is at least 1 and at most the smallest share of the rule, taken on the radii and clusters at the start of the pass, and its application is exact: every detector of a growing cluster that has an edge not grown gains exactly s, and every other radius stays as it is. Because s never exceeds the rule's smallest share, no pass goes past the next event of the unit steps, so the final radii and grown edges equal those of unit steps.

The step can fall short of the rule's because a grow visit offers its shares right after its own step, with the radii it reads. A far end that is visited later in the pass still has its old radius then, and the visit's share toward it can be larger or smaller than the rule's. It is larger when the far end is growing too (two singletons u and v across an edge of weight 8 after a step of 2: u, visited first, offers (8 - 2 - 0) / 2 = 3 where the rule gives 2). It is smaller when the far end stops in this pass or the later visit grows the edge. What keeps the step within the rule is the later of the two visits of an edge. It reads both ends as they stand after the pass, through the write merge and the far-end adjustment, and offers the rule's share or a smaller one, and since the tracker keeps the smallest share, a larger share from the earlier end never counts. For an edge between a grown detector and one that joined in the pass, the later visit is the joined detector's settle visit or settling mark. The visits that offer a smaller share than the rule, and a visit that offers shares for its cluster although a later union of the pass stops that cluster, are what make the engine's step smaller.

Take the case of the growth testbench: d = 3, uniform weights of 4, defects (0, 0, 0), (0, 3, 0), (2, 0, 0) and (2, 1, 0). Pass 2 grows all four by 2. Defects (2, 0, 0) and (2, 1, 0) meet and form an even cluster, and the two lone defects offer 2, so the rule would take them to 4 in pass 3. The engine visits (2, 0, 0) before (2, 1, 0). That visit still sees radius 0 across the edge of weight 4 and offers (4 - 2 - 0) / 2 = 1, so pass 3 takes the lone defects to 3 only, which is within the bounds above.

We kept the engine as it is because exact shares need another walk of the frontier in every pass. The shares would have to be taken after the unions of the pass, with the final radii, for example by a visit of every growing frontier entry in the next status part, and that is the part the skipped status parts leave out. A walk costs about one cycle per frontier entry, which is 42.5 grow visits in a pass of 134 cycles in ``make perf PERF_ARGS="--total-rounds 500 +growth_stats"``. Against that, the engine takes only 2 to 3 % more passes than the exact rule. The pass-rule tests count them on their random windows:

====================  =============  ===========  ========================================
test                  engine passes  rule passes  steps equal to the rule's smallest share
====================  =============  ===========  ========================================
growth_pass_rule_d3   1,004          982          582 of 604
growth_pass_rule_d5   1,165          1,130        830 of 865
growth_pass_rule_d7   1,258          1,229        1,028 of 1,058
growth_lsx_pass_rule  581            579          428 of 431
====================  =============  ===========  ========================================

The pass counts include the engine's first pass, and the steps counted are those of the passes that grew a detector. An exact rule would save about one pass in forty and cost about a third of every pass, so we keep the engine's shares.

The growth testbench checks this rule after every pass of every job in every growth unit test. After the first pass every radius must still be 0. For every later pass it forms the clusters from the radii after the previous pass, finds the detectors that must grow and the rule's smallest share, and requires the radii after the pass to be those radii plus one common step s on exactly those detectors, with s from 1 to that share. After the last pass no detector may be left to grow. The final radii and grown edges are compared with the model as before. The four tests ``growth_pass_rule_d3``, ``growth_pass_rule_d5``, ``growth_pass_rule_d7`` and ``growth_lsx_pass_rule`` run the random windows and the one-patch jobs of the two-patch testbench with this check and report how many passes the engine took against the rule.

The peeler gets two new ports from the growth engine, and the clear becomes shorter after a peel.

==================  =========  ======================================================================
signal              direction  meaning
==================  =========  ======================================================================
``dl_count``        out        entries the load listed (defects and erased detectors), valid from
                               ``load_done`` to the end of the peel phase, TOUCH_INDEX_W + 1 bits
``dl_overflow``     out        the touched list overflowed during the load, so the list is incomplete
``dl_valid``        in         defect list read in the peel phase, one per cycle
``dl_index``        in         entry index, TOUCH_INDEX_W bits
``dl_rvalid``       out        read answer, two cycles after ``dl_valid``
``dl_addr``         out        window address of the entry
``rc_valid``        in         write the radius word of ``rc_addr`` to zero, one per cycle, no ready
``rc_addr``         in         window address, MQ_VADDR_W bits
``rc_idle``         out        no radius clear is queued or waiting for its write-back
==================  =========  ======================================================================

The defect list is the head of the touched list, which the load fills in address order. TOUCH_INDEX_W is 10, as the touched list has 768 entries. A radius clear writes zero to the detector's entry in the cycle after ``rc_valid``, so a neighbourhood read issued in the cycle of the clear or later sees the cleared entry. A read issued one cycle before the clear can show it cleared as well, as with any other write to the radius memory.

After a job whose peel ran to ``peel_done``, the clear walks only the defect list and writes the rows of those detectors to zero. The peeler has retired every detector of every cluster by then, so only erased detectors outside every cluster are left, and those are on the defect list. Without a peel, and after a touched-list overflow, the clear runs as before. The growth testbench has no peeler to retire clusters, so it sets the parameter ``PEEL_RETIRES`` of mq_growth to 0 and keeps the full clear.

Status answers. A status find goes to the union-find bank of its root with one of eight search tags, and each tag has a register that holds the entry's address from the find and the root and grow bit of its answer. The answers are taken in the order they arrive in each bank, bank 0 first, so each bank only queues the tags of its answers (eight entries of three bits) and the engine reads the answer from the tag's register. A tag is therefore busy from its find until its answer is taken, not only until the answer arrives. At most eight answers can wait, and the queues cannot overflow. The previous design queued whole answers of 27 bits, eight per bank.

List RAMs. The frontier and dormant RAM keeps two entries of 2 x MQ_VADDR_W bits in each row, entry i in half i[0] of row i / 2, and the touched list keeps four entries of MQ_VADDR_W bits in each row. Both are ``mq_ram_1r1w_mask`` instances. A write repeats the entry in every position of the row and the mask enables only its own position, so the other entries of the row keep their value. A read fetches the row of the entry, and its position, registered with the read, selects the entry from the RAM output into the output register. An entry therefore keeps its index, its read latency of two cycles and the wrapper's rule that a read in the cycle of a write to the same entry returns the old value, and nothing outside the lists sees the change. The list RAM becomes 256 x 52 and the touched RAM 192 x 52 at d = 17, which map onto two 128 x 64 macros each instead of four and six. Five touched entries would fit a row only in the lsx build (5 x 11 bits) and would need a divide by five of the index, so we keep four.

The generic gate counts below are each instance's own cells in the mem build at d = 17, from the yosys run with the hierarchy kept (``synth -noabc``, then ``abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX``, the regfile macros as black boxes). The first column is the previous design and the second the design described above. The two list RAMs take four 128 x 64 macros instead of ten. The cluster tracker and the mq_growth top level were not changed.

======================================  ===========  =====
instance                                before       now
======================================  ===========  =====
mq_growth_load                          3,192        1,724
mq_growth_status                        706          966
status result queues (two mq_fifo)      950          226
mq_growth_frontier                      1,056        1,017
mq_growth_stream                        477          461
stream queue (mq_fifo)                  228          228
mq_growth_lists                         160          231
list RAM wrappers with their macros     229          122
total                                   6,998        4,975
======================================  ===========  =====

``make perf PERF_ARGS="--total-rounds 1000"`` gave a mean load of 101.3 cycles (100.9 with the previous design), a mean grow phase of 866.9 cycles (865.5) and a worst grow phase of 1,676 cycles (1,671). A tag now stays busy until its answer is taken, which costs the status parts little. Giving each bank four tags of its own would have removed the answer multiplexers of the tag registers, but it raised the mean grow phase to 911.9 cycles in the same run, so the eight tags stay shared.


Settling marks and the end of the pass
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make perf PERF_ARGS="--total-rounds 500 +growth_stats"`` splits a pass of 137.3 cycles into status 37.7, grow 47.5, drain 42.1, rewake 8.1 and settle 1.7 cycles. Most of the drain is the tail of the grow visits and the union-find unit's work on the unions of the pass. What follows the last join is pure latency: the join waits in the issue, its mark visit runs, a settle run starts three cycles after it, and its settle visit takes another seven cycles to offer its shares. Then the pass spends one cycle in the settle part even when there is nothing left to settle. This change removes both.

Marks settle in the drain. The drain begins only when the grow stream is empty, so every mark visit issued in the drain comes after the last grow visit of the pass, and it reads the final radii of its neighbours through the far-end adjustment and the write merge, exactly as a settle visit does. Such a mark carries a settle bit to the visit pipeline (mq_growth_visit), which then does the settle visit's work in the same visit: it checks the detector against its edges, writes the active flag set or, when every edge is grown already, clear, and offers the detector's shares. A mark that finds its detector complete counts as a retirement, because its entry is on the frontier and the next status part must drop it. The settle runs of the drain cover only the joins whose marks were issued before the drain. The frontier counts those marks, and a run walks the list from the last settled entry up to that count, so a settle run no longer waits until the issue has taken every listed mark. The drain ends only once the last of these runs has been issued.

Marks issued back to back. A visit cannot see the flag written by the visit issued one cycle before it, because that write lands after its answer is formed. Two settling marks of neighbouring detectors issued back to back would each see the other free and offer the whole weight as a share instead of half of it, which could make the step too large. The issue already covers the same gap for a grow visit, whose step it adds to the matching far end of the next visit. A settling mark now takes that path as well, with a bit that tells the visit pipeline to set the far end's flag and add no step. A settle visit right behind a mark needs nothing, because the mark saw the settle visit's detector set and offers the smaller share itself.

The pass ends in the drain. Outside scan mode, when the drain ends with no woken cluster reported, the settle part would walk an empty range, so the pass ends in the last cycle of the drain instead, with the verdict taken in that cycle. With a woken cluster the rewake and settle parts run as before, and the settle part walks only the woken entries. In scan mode, and after an overflow in the pass, the drain still goes to the scan settle part, which visits every touched detector with the final radii and is the only part that sets the flags exactly there.

No event of the pass can arrive after the verdict. The drain ends only after two cycles in a row in which the union-find unit is idle and no delta and no join is presented, and the unit keeps ``uf_idle`` low in every cycle in which it presents a delta. The last delta or wake of the pass is therefore at least two cycles old in the verdict cycle, and the wake flag, the skip rule's event flag and the tracker's growing-cluster count have all taken it. The tracker's verdict is combinational on that count. The growth checker asserts that a pass which ends in its drain saw no wake (``a_drain_end_no_wake``) and no delta in its last two cycles (``a_drain_end_quiet``). The growth checker's ``a_status_skip_safe`` now also covers a pass that goes from its drain straight to the next grow part.

The same run after this change gives a pass of 134.3 cycles: status 37.7, grow 47.5, drain 39.8, rewake 8.1 and settle 0.9 cycles, for the same 361 passes and 42.5 grow visits per pass. The drain, rewake and settle parts came down from 51.9 to 48.8 cycles per pass, and the grow phase from 811.0 to 793.1 cycles per job on average and from 1,593 to 1,570 at the 99th percentile, against budgets of 700 and 1,200 (`Cycle budgets and area`_). That is far from the 20 cycles of sequencing per pass that the budget assumes. A pass that skips its status part still spends about five cycles from its verdict to its first radius read (the stream's list read and the two issue stages) and eight from its last radius read to the verdict (the visit pipeline's share stages and one cycle to confirm the drain), the drain waits for the union-find unit, and the rewake part walks the whole dormant list after any wake. Taking the verdict before the last shares arrive, and loading the step only before the first grow visit of the next pass reaches its lane, would save about four cycles per pass. It was not built.



Radius memory and lanes
~~~~~~~~~~~~~~~~~~~~~~~

The radius memory keeps its nine banks, selected by (layer mod 3, row mod 3), and a bank word still holds one row of MQ_SLOTS entries of 7 bits at address ``(l / 3) * ROWS_PER_BANK + u / 3``, where ROWS_PER_BANK is ``(MQ_PATCH_ROWS + 2) / 3``. The banks are masked RAMs (mq_ram_1r1w_mask), and every write carries one mask bit per entry. A lane writes only the entry of its own detector, the radius clears of the peeler write one entry of zeros, and the load and the clear part write whole rows. The lanes therefore never read or hold a row word, and no write can undo a later write to another entry of the same row.

A visit of (l, u, s) needs eleven entries from seven rows. With w = s - 1 in odd rows and w = s in even rows, they are:

==============  ===========  ===================
row             slots        entries
==============  ===========  ===================
(l, u)          s            own entry
(l, u - 1)      w, w + 1     NW, NE
(l, u + 1)      w, w + 1     SW, SE
(l - 1, u)      s            DN
(l - 1, u - 1)  w, w + 1     DNW, DNE
(l + 1, u)      s            UP
(l + 1, u + 1)  w, w + 1     USW, USE
==============  ===========  ===================

The slot s is always w or w + 1, and the seven rows fall into seven different banks (the two banks left over are read but not used). Of w and w + 1 one slot is even and one is odd, so every bank gives up one even entry, at slot ``2 * ((w + 1) / 2)``, and one odd entry, at slot ``2 * (w / 2) + 1``. Each is a 4-to-1 select at d = 17. Take an even row with s = 3, so w = 3. Every bank gives slot 4 as its even entry and slot 3 as its odd entry, and NW is the odd entry of row u - 1 while NE is its even entry. Slot -1 and slot MQ_SLOTS wrap around inside the word, and only directions without a detector point there.

The read still takes three cycles. In cycle 0 we form the three layers l - 1, l, l + 1 and the three rows u - 1, u, u + 1 as (quotient, remainder) pairs. Each bank address is the centre address ``lq * ROWS_PER_BANK + rq`` plus a constant (0 or plus or minus ROWS_PER_BANK for the layer, 0 or plus or minus 1 for the row) chosen by the two remainders. A bank whose row lies outside the memory is not read, and its entries belong to directions without a detector. In cycle 1 every bank output gives up its even and odd entry, the nine pairs are moved to the seven row positions (by layer remainder first, then by row remainder), and the three rows that need one slot keep the entry of s. The stage register holds eleven entries (77 bits) instead of nine row words. Cycle 2 merges the last write, puts the even and odd entries of each pair row in west and east order (by the parity of w), clears the entries of directions without a detector and registers the answer.

Forwarding. A bank returns the old word for a write in the cycle of the read, and the answer is formed two cycles later, so every write in the three cycles of a read is merged into it. The write is matched on its row and not on the bank address. Its layer is compared with the three layers of the read and its row with the three rows, which gives the one position it can hit, and its mask bits at the even and the odd slot say which entries of that position it changes. Only those entries are taken from the write, so each stage forwards at most two entries of 7 bits. Lane writes, radius clears and the row writes of the load and the clear all go through the same compare.

What a visit sees. A visit issued in cycle t reads the banks in cycle t, and its lane writes in cycle t + 4. The memory therefore merges the writes of the visits issued two to four cycles earlier, and older writes are in the banks. The visit issued one cycle earlier writes after the answer is formed, and the issue adds the step to its far ends as before. A lane's own entry is used as read, so the issue never sends a recheck right behind a grow visit of the same detector. Such a recheck would read the entry before the grow visit's step lands and, finding the detector complete, write the old radius back. It waits one cycle instead, and then the memory merges the step. The bound checker of mq_radius_mem keeps a copy of every written entry and compares each answer with it three cycles after the read, which covers the own entry, every far end inside the memory and the zero of every direction without a detector.

Radius clears. The peeler's ``rc_addr`` is located in the cycle of ``rc_valid``, and the entry is written in the next cycle with zero data and the mask of its slot. The write port is free in the peel phase, so clears need no queue and never wait for a cycle without a neighbourhood read, and the port has no full signal. ``rc_idle`` is low only in the cycle of the write. With ``rc_valid`` in cycle c the write lands in cycle c + 1, so a neighbourhood read issued in cycle c - 1 or later always sees the zero, and one issued in cycle c - 2 or earlier never does.

Lanes. A lane keeps the eleven entries and the thresholds in its first stage and writes its new entry with the one-hot mask of its slot. Its union queue holds the address, the row parity and a two-bit code per direction (no edge, edge, boundary edge, edge with a recheck of its far end), 34 bits an entry instead of 44, because a boundary edge never takes a recheck. For each direction the lane forms the radius it needs, the weight less the far radius (the weight alone for a boundary edge), and compares the old and the new radius with it, so the two sums of the radii are not built. The need is signed and two bits wider than a radius, because a far end often has a radius above the weight of this edge (it kept growing for its heavier edges), and a negative need then reads as an edge already grown.

Area. The table gives generic gates of the mem build with the hierarchy kept, from Yosys (``synth -noabc``, then ``abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX``, RAM macros as black boxes), before and after this change. There is no make target for this count, and ``make synth`` has not been run on the change.

===============================================  ======  ======
part                                             before  after
===============================================  ======  ======
radius memory (mq_radius_mem)                    10,867  3,098
radius ports (mq_growth_radius and its locates)  3,006   1,420
two lanes with their union and recheck queues    7,714   6,788
issue with its locate, probe and join queues     1,920   1,920
total                                            23,507  13,226
===============================================  ======  ======

The radius ports now have two locates, one for the neighbourhood reads of the peeler and one for its radius clears, in place of the clear queue and the answer mask. The visits see the same radii as before, so ``make perf PERF_ARGS="--total-rounds 1000"`` gives the same grow phase before and after (865.5 cycles per job on average, 1,615 at the 99th percentile), and the peel phase went from 1,727.1 to 1,726.2 cycles.

Growth engine area
~~~~~~~~~~~~~~~~~~

``make area`` maps the growth engine alone (mq_growth at D_MAX = 17, the mem build) with the flow's liberty files, dont-use list, adder map and ABC script, exactly as ``make synth`` does, but it keeps every module, so that each instance's own standard cells and flip-flops can be counted (``syn/area.tcl`` and ``syn/area_report.py``). The regfile macros are black boxes. Nothing is optimized across a module boundary there, so the total is about 4,000 cells above what ``make synth`` gives the unit after its flat synthesis (21,452). ``make area AREA_FLAT=1`` flattens the unit first, as ``make synth`` does, and comes closer: 21,838 cells with 3,286 flip-flops before this work, the same flip-flops as ``make synth``. The 386 cells more come from the ports of mq_growth, which are constants of other units in the whole design. The table is for comparing parts, and only ``make synth`` measures the budget of 17,000.

The first column is the design before this work and the second the design described below, each as standard cells with the flip-flops among them in parentheses. A lane's FIFOs are listed apart from the lane.

=============================================  ================  ==============
part                                           before            after
=============================================  ================  ==============
visit stages of the lanes (mq_growth_visit)    5,132 (684)       2,060 (268)
union queues of the lanes (mq_fifo)            3,058 (574)       1,512 (294)
recheck queues of the lanes (mq_fifo)          1,274 (238)       296 (66)
edge emitters of the lanes (mq_growth_lane)    in the first row  1,064 (152)
probe queue with its credit                    1,181 (223)       1,220 (227)
join queue (mq_fifo)                           327 (63)          327 (63)
issue with its locate and geometry             1,358 (423)       1,632 (475)
radius memory with its bank addresses          3,997 (240)       3,870 (233)
radius ports with their locates                1,293 (59)        819 (45)
load (mq_growth_load)                          2,573 (442)       2,501 (442)
frontier, lists, stream, status, tracker, top  5,357 (697)       5,393 (697)
total                                          25,550 (3,643)    20,694 (2,962)
=============================================  ================  ==============

Parts that this work did not change moved between runs by up to 400 cells (the load gave 2,573, 2,514, 2,165 and 2,501 in four runs), because ABC maps each module in a different order once the hierarchy changes, so a difference of a few hundred cells in one part means little. The issue's own flip-flops rose by 52 when the geometry became a module of its own. The geometry's far-end erased bits are constant in the mem build, and the issue no longer sees that across the module boundary, so it keeps their pipeline registers (4 x 10 bits), which a flat synthesis removes. The mode terms of ``mq_neighbour_modes`` likewise stay in the count, because the merge and split layers are ports of mq_growth here and constants of the window manager in the mem build.

Before this work the FIFOs took 5,840 cells, about 5.5 cells per stored bit. An ASAP7 flip-flop has no enable, so every stored bit needs a hold multiplexer besides its share of the read multiplexer. The same mapping run by hand on the FIFOs alone (there is no make target for it) gave 1,548 cells for a shift-register FIFO of 8 x 34 bits and 1,523 for mq_fifo, so only fewer stored bits save area. The next largest parts were the two copies of the lane's visit stages, the radius memory's selection and forwarding, the load's layer word and the three address locates.

One visit pipeline. The issue sends at most one visit per cycle, to one lane or the other, so the visit stages of the two lanes never held a valid visit in the same stage in the same cycle. We keep one copy (mq_growth_visit), which carries the lane bit of each visit, and a lane (mq_growth_lane) keeps only its union queue with its credit, its edge emitter and its recheck queue. A visit's entry write, share and retirement come out in the same cycle as before, so the radius memory's write port takes one lane write, and every share goes to the first share port of the cluster tracker. Grown edges enter the union queue of the visit's lane and release its credit there, as before.

One entry forwarded. The lanes and the peeler's radius clears write one entry repeated over the row word, and the clear part writes zeros. The row writes of the init and the load are the only ones with different entries, and no read is in flight in those phases. A read therefore takes the first entry of the write for every entry the write's mask hits, in place of selecting the even and odd entries of the written row in each of its three stages. The bound checker of mq_radius_mem asserts that every write that meets a read in flight repeats one entry (``a_forward_uniform``).

Peeler reads located by the issue. Nothing is issued during the peel, so the issue's locate takes ``nb_addr`` while ``peel_active`` is high. The radius ports build the peeler's output masks from the geometry of the issue's first stage, one cycle after the read, as the second locate and its own copy of the geometry did. The growth checker asserts that no visit is offered during the peel (``a_no_issue_in_peel``). The radius clears keep their own locate, because a clear and a neighbourhood read can come in the same cycle. This cut was undone when the design was first timed with it. A shared locate is a path from the visit sources (the status results, the streams and the lists) through the locate into the radius memory's read address, which STA times although ``peel_active`` selects the locate's input on one side and the read address on the other, and ``make timing-mem`` failed by 113.5 ps on it once the peeler's requests were registered (`Search pipeline`_). The peeler's reads therefore have a locate of their own again, about 358 cells by ``make area``. Its quotients and remainders go to the radius memory with the read, which carries them through its own stages for the bank routing and the write forwarding, and only the first-stage layer, row and slot that feed the geometry take the peeler's coordinates while ``peel_active`` is high. Cycles at the port are counted from ``nb_valid`` as the port sees it, one cycle after the peeler's issue. Moving the peeler's request register behind a shared locate, into the growth engine, would save that locate with the same latency, but the path from the peeler's issue through the locate would then have to meet the clock into that register. It was not tried.

Shorter queues. Each lane's union queue now holds four entries and its recheck queue two, instead of eight each. A grow, settle, report or scan visit still takes its union credit at issue and gives it back about seven cycles later, so four credits per lane allow the alternating issue one visit per cycle only while the queues are nearly empty. Marks and rechecks take no credit and never bring grown edges, which the lane checker asserts (``a_uncounted_no_edges``). A full recheck queue that holds the emitter therefore still drains through the issue, which takes a recheck in every cycle without a join, however full the union queues are. ``growth_recheck_hold`` runs dense scenarios with recheck queues of two beside union queues of four and held a recheck in 1 cycle (88 with union queues of eight). ``growth_dense``, ``growth_block`` and the random tests never held one.

Flat count. ``make area AREA_FLAT=1`` gives 19,035 cells with 2,833 flip-flops after this work, against 21,838 with 3,286 before, so the flat saving is 2,803 cells, a little over half of the 4,856 of the table. Most of the difference is the shared visit pipeline. The two lanes' visit stages took the same inputs apart from their valid bit and had no enables, so a flat synthesis already merged most of the second copy, and only the count with the hierarchy kept showed it twice. The queue cuts and the forwarding save in both counts. Taken off the 21,452 cells of ``make synth``, that leaves the growth engine at about 18,650 cells, still about 1,650 over its budget of 17,000.

Results are unchanged, and the shared pipeline and the forwarding change no cycle. ``make perf PERF_ARGS="--total-rounds 500 +growth_stats"`` gave exactly the same figures with the first three changes and with recheck queues of four and then of two entries: a grow phase of 811.0 cycles on average and 1,593 at most, 137.3 cycles per pass and a reaction time of 2,649 cycles at the 99th percentile. Union queues of four raised the grow phase to 815.6 cycles on average (4.6 more per job) and 1,619 at most, the pass to 138.1 cycles, the reaction time at the 99th percentile to 2,663 cycles and the worst window from 5,986 to 5,995 cycles. That queue saves 1,546 cells by ``make area``, and it is a commit of its own, so it can be taken back alone. The full ``make perf PERF_ARGS=+growth_stats`` (10,000 rounds) on the design with all of these changes gave a grow phase of 825.2 cycles on average and 1,546 at the 99th percentile, a worst window of 7,361 cycles and a reaction time of 2,762 cycles at the 99th percentile, against 820.6, 1,539, 7,345 and 2,763 with the same design and union queues of eight, which are the figures of the design before this work (see `Cycle budgets and area`_). The reaction target of 2,665 cycles was missed before and is missed by the same margin now.

Files. The issue's geometry and layer classes moved to mq_growth_geometry and its probe answers to mq_growth_probe, and the radius memory's bank addresses to mq_radius_address, so that neither the issue nor the radius memory holds more than about 500 lines of logic. The geometry takes ``mq_neighbour_modes`` in both builds, which gives the one-patch neighbours in the mem build, where every layer is split, and the growth engine no longer calls ``mq_neighbour``.

Not cut. The union queues cannot go below four, and mq_fifo needs a power of two. The probe queue needs eight entries in flight for one probe per cycle. The load's layer word lets the next word wait in the history's read output, and reading the history row by row would lengthen the load. ``make synth`` was not run on this design.

With the settling marks. The settling marks (`Settling marks and the end of the pass`_) were built on the lanes' visit stages while this work moved them, and the two were then merged. The settle bit and the flag-only bit now travel with the visit from the issue into mq_growth_visit, which does the settle work of a mark there, and the lanes are unchanged. ``make perf PERF_ARGS="--total-rounds 500 +growth_stats"`` on the merged design gives a grow phase of 796.8 cycles on average and 1,587 at most, 134.9 cycles per pass (drain 36.2, rewake 8.1 and settle 0.9), a worst window of 5,928 cycles and a reaction time of 2,623 cycles at the 99th percentile. The settling marks alone gave 793.1 cycles on average and this work alone 815.6, so the union queues of four still cost about 4 cycles per job. The full run on the merged design is given in `Cycle budgets and area`_. ``growth_recheck_hold`` holds a recheck in 6 cycles of the merged design. ``make area AREA_FLAT=1`` gives the merged unit 19,072 cells with 2,853 flip-flops, 37 cells and 20 flip-flops more than this work alone gave, for the settling marks' bits, delay stages and counters. Taken off the 21,452 cells of ``make synth`` as above, that leaves the growth engine at about 18,690 cells, about 1,690 over its budget.

Peeler
~~~~~~

The peeler works on one cluster at a time with two pipelines. The search pipeline builds the cluster's breadth-first tree in the search list and issues one detector per cycle, with several detectors in flight. The pass pipeline then reads the list back in reverse and emits the correction at one entry per cycle. The pass of a cluster runs while the next start point is checked and the next cluster is searched, because two clusters share no detector and no grown edge. The tree lives in the list, so the peeler has no neighbour tables and no parent cache. Only a cluster whose search frontier does not fit the list is peeled by the slow tree walk, which keeps the tree in the vertex words (`Tree walk`_).

Search list
^^^^^^^^^^^

The search list is the growth engine's frontier RAM, which is idle during the peel: 256 rows of two entries, one read and one write port, two cycles of read latency and a write mask per entry. An entry is 26 bits wide in the mem build and 24 in the lsx build, and holds:

================  ==========  ===============================================================
field             bits        content
================  ==========  ===============================================================
slot              MQ_SLOT_W   the detector's coordinates, so the pass emits edges without an
row               MQ_ROW_W    address conversion (the address follows from mq_vaddr_stride)
layer             MQ_LAYER_W
parent direction  4           direction from the detector to its search parent, 15 at the root
defect            1           the detector's defect bit, its parity before the pass
================  ==========  ===============================================================

That is 19 bits in both builds. The pass keeps its parity toggles in the vertex words (below), so an entry needs no parent index. With a 9-bit parent index and a toggle bit the entry would take 29 bits, which fits neither the 26 bits of the mem build nor the 24 of the lsx build.

The list has 512 entries, the whole RAM. There is no second RAM for it, because the SRAM total is at 198.7 of 200 kbit. Entry i of a cluster sits at index (base + i) mod 512, where base is the index after the previous cluster's last entry.

Vertex words
^^^^^^^^^^^^

During the peel the peeler owns the vertex words of the detectors it reaches, through the raw ports of the two union-find banks. After the grow phase every cluster detector holds a nonzero union-find word: a root has a size of at least one, and a child has bit 15 set and a parent address below bit 13. Bits 15:14 are therefore never 2'b11 in a union-find word. The peeler uses three kinds of word:

==============================  ====================================================================
word                            meaning
==============================  ====================================================================
nonzero, bits 15:14 not 2'b11   union-find word from the grow phase, the detector is not claimed
0                               claimed by the search, or retired
{2'b11, T, E, 12'b0}            claimed with parity toggle T (bit 13) in search run E (bit 12), used
                                by the pass and by the slow path
==============================  ====================================================================

A claim writes 0, so a claimed detector stays claimed until the growth engine's clear phase, whatever the pass does to it. This makes the check of a start point safe against the retire clears of the pass (see Start points).

Search pipeline
^^^^^^^^^^^^^^^

=========  =====  ===============================================================================
stage      cycle  work
=========  =====  ===============================================================================
issue      0      pop the issue queue, form the address and register the neighbourhood request
read       1      request the neighbourhood read from the request register
weights    2      request the weight word
wait       3
answers    4      register the neighbourhood and weight answers, and form the existence, boundary
                  and far-erased flags of the ten directions with mq_neighbour_modes
evaluate   5      find the grown edges and grown boundary edges, rewrite the entry's defect bit,
                  note the first boundary detector and the cluster parity, and queue the detector
                  for the stream if it has a grown edge other than the one to its parent
stream     6 on   one far end per cycle, in direction order: address by mq_far_offset_stride,
                  coordinates by mq_neighbour_modes, and a read of its vertex word
claim      +2     one far end per cycle, in stream order: an unclaimed far end gets a claim write,
                  an append and a place in the issue queue
=========  =====  ===============================================================================

Request register. The neighbourhood port of the growth engine turns the window address back into layer and row quotients and remainders and forms nine bank addresses from them in the cycle of the request (`Radius memory and lanes`_). Without a register the issue's choice among the issue queue, a start point and the tree walk, the window address of mq_vaddr_stride, that conversion and the bank address arithmetic made one path into the macros' read address and enable pins, and ``make timing-mem`` failed by 345.7 ps on it (from the walk's state register, 27 to 32 logic cells). The peeler therefore registers ``nb_valid`` and ``nb_addr`` before the port. The choice between the front and the scan is made in front of the register, as before, so the scan issues only in a cycle in which the front does not. The port keeps its fixed latency of three cycles, so the front sees its answers four cycles after the issue, the weight word is requested one cycle later to meet them, and the front holds five detectors, one more than before. The scan's tags of the reads in flight are one stage longer in the same way. Every result and the order of the search stay as they were: the request register is in front of every neighbourhood read, so reads keep their order, and the claim window, which sees the far ends after the evaluate stage, is not affected. The cost is one cycle more from an issue to its evaluation, which adds about one cycle per level of each cluster's search tree, and a lower issue rate. The issue waits until the four-entry evaluation FIFO can take the detector and every detector between the issue and the evaluation, so with five stages instead of four it takes at most four detectors in six cycles instead of four in five. A detector with many grown edges to leaves fills the issue queue at one claim per cycle, and then the issue sets the pace. The peeler testbench and ``make perf`` give the peel with the register (`Cycles and area`_).

The issue queue holds four entries in flip-flops. A claim goes straight into it while it has room and no appended entry waits in the list. Otherwise the claim only appends, and the queue is refilled from the list in order, in cycles in which the pass does not read the list. The list RAM thus takes one append and one read per cycle, and the search never needs a list read to issue a detector that was claimed while the queue had room.

A far end's defect bit is not known when it is claimed, because only its own neighbourhood read returns it. The append writes the bit as 0, and the evaluate stage rewrites the whole entry with the bit set for a defect. The rewrite goes out in the next cycle and has priority over appends on the write port, so a claim waits a cycle when the two meet.

The claim window holds up to four far ends between their read and their claim. When the claim stage claims an address, every far end in the window with the same address is marked claimed, including one whose read goes out in the same cycle (the RAM returns the old word then). The order of claims is therefore exactly that of the specification's sequential search. Take detectors x (index 3) and y (index 4) with grown edges to the same unclaimed z. The read of z for y goes out one cycle after the one for x, before x's claim write. The claim stage claims z for x, marks y's far end z as claimed, and y skips it.

The evaluate stage hands detectors with grown edges to the stream through a four-entry FIFO, and the issue stage issues only while that FIFO can take the issued detector and every detector in the front stages after it, the one in the evaluate stage included. The search issues and evaluates its entries in list order, and a run starts only when no search detector is in the front, so the evaluate stage takes a detector's entry number from a count of the search's evaluations, and neither the issue queue nor the front carries it. In the first search run of a cluster, and only there, the evaluate stage keeps the cluster's parity (the sum of its defect bits) and the entry number within the cluster (13 bits), the coordinates and the lowest grown boundary direction of the first detector in search order that has a grown boundary edge. A claim requests its bank only in a cycle in which its append can go too (the write port is free, and neither the previous cluster's pass nor the frontier limit holds it, the walk limit in a first run), so a waiting claim never keeps a bank from the pass.

Pass pipeline
^^^^^^^^^^^^^

=============  =====  ==========================================================================
stage          cycle  work
=============  =====  ==========================================================================
read           0      list read of the cluster's entries from the last down to the first
entry          2      the entry arrives and its address is formed
toggle read    3      read of the detector's vertex word on its bank
answer         5      parity, edge to the parent, pending-parent register, retire
=============  =====  ==========================================================================

An entry's parity is its defect bit, XOR its toggle T, XOR 1 if its entry number within the cluster is that of the first boundary detector of an odd cluster. An odd entry other than the root emits the edge to its parent and toggles the parent's parity. The children of one parent are contiguous in the list, so a pending-parent register collects their toggles. When an odd entry's parent is not the one in the register, the register's toggle, if it is 1, is written to that parent's vertex word as {2'b11, 1, E, 12'b0}, and the register takes the new parent with T = 1. If that parent already sits in the pass window, the toggle goes to its entry as a mark and is not written at all. When the pass reaches the detector in the register, it takes T from the register and empties it. Otherwise T comes from the vertex word (bit 13 when bits 15:14 are 2'b11).

A write from the register can land while the read of the same parent is in flight. Every pending-parent write therefore marks the entries of the pass window whose read has gone out or whose answer is waiting, if they have the same address, and an entry whose read goes out while such a write still waits in the write buffer marks itself. A marked entry has T = 1. The write is a whole word, but the word of a claimed detector is known (0 in the first search run, {2'b11, 0, E, 12'b0} in later runs), so it changes only the toggle bit and cannot overwrite anything else. The boundary flip is never written at all. The read stage compares the entry's index with that of the boundary detector, and with 0 and the chunk's lowest index, and the window keeps only the three results.

Take the list r, a, b, c with parents -, r, r, a and defects b and c. The pass reads c, b, a and r in consecutive cycles. c is odd, emits (c, a) and puts a into the register. b is odd and emits (b, r), so the register writes a's toggle and takes r. The read of a went out a cycle before that write and returns 0, but the write marks a's entry, so a is odd and emits (a, r). That toggles r in the register back to 0, and r ends even. With defects r and c instead, a takes its toggle from the register, emits (a, r), and r ends even with T = 1.

Each entry is retired in its answer stage: its address goes out on ``rc_addr``, and its vertex word is written to 0 if the answer was nonzero or the entry was marked. In the first search run a claimed word is 0 and only toggled detectors need the write. The root is the last entry of the cluster. If the cluster is odd, retiring it also emits the remembered boundary edge from the registers. The root's parity is then even, and the checker asserts it.

Edges go into a four-entry correction FIFO in front of ``ce_*``. The answer stage waits while the FIFO is full or the write buffer has fewer than two free entries, and the read stage issues only while the pass window of eight entries has room. An entry stays in the window for seven cycles from its list read to its retire, so eight entries keep the pass at one entry per cycle.

Ports and priorities
^^^^^^^^^^^^^^^^^^^^

Each union-find bank takes one access per cycle. Requests for a bank are served in this order, and a request that loses waits in its stage:

========  ==============================================================================
priority  request
========  ==============================================================================
1         a pass write (toggle or retire clear) from the four-entry write buffer
2         a claim write
3         a toggle read of the pass
4         a vertex-word read of the stream, for a far end or the root of a later run
5         the vertex-word read of a start point, with its evaluation
========  ==============================================================================

The tree walk has no row, because it starts only when every requester above is idle and keeps them idle (see Tree walk).

The neighbourhood port serves the issue stage, where search entries go ahead of start points, and then the overflow scan. The list's read port serves the pass before the issue queue's refill, and its write port serves the defect-bit rewrite before the append.

Start points
^^^^^^^^^^^^

Candidates come from the load's defect list, which mq_peeler_scan reads ahead in order, or from its scan of the radius memory after a touched-list overflow. The scan reads the detector addresses of the window's layers at D_MAX in order, and the rows and slots beyond a smaller distance read as zero. A graph fills only the low offsets of each layer, up to its last row (MQ_PATCH_ROWS rows of MQ_PATCH_SLOTS slots for one patch, MQ_PATCH_ROWS of MQ_SLOTS for M and MQ_ROWS of MQ_PATCH_SLOTS for O), and the offsets above it name no detector, so the scan keeps its offset in the layer and jumps from a layer's last detector to the next layer's first. It ends after the last detector of the top layer, ``job_layers - 1``, and never reaches the jump target above it. The neighbourhood read locates an offset above the last row as a detector of the last row, so a read there could return the defect bit of a real detector and queue an address that names none. In the mem build a one-patch graph fills its layer and the scan steps by one. A candidate's address is converted to coordinates in two cycles, and the front then evaluates it like any detector, in a cycle in which the issue queue is empty, with a read of its vertex word in the issue cycle at the lowest priority. It issues only in a cycle in which that read is granted and the start FIFO can take it and every start point still in the front. A defect goes into the two-entry start FIFO with its grown edges and its lowest grown boundary direction, and it is marked claimed if its word was claimed (0 or 2'b11 in bits 15:14) or if a claim of the same address came after the read. While it waits, every claim of its address marks it too. A marked head is dropped at once. When no search is running, an unmarked head becomes the root of a new cluster: it gets a claim write and the append of entry 0 with its defect bit set, and its grown edges go straight to the stream, so a cluster starts without a read or an issue of its own. The evaluation of the next start points thus overlaps the search of the current cluster and the pass of the cluster before.

An early evaluation stays valid, because the only radius words that change during the peel are those of retired detectors, and an edge to a detector of another cluster is not grown before or after its retire. A candidate whose cluster has been retired fails the defect check, and one whose cluster is still being searched or passed has a claimed vertex word or gets marked. Because claimed words stay claimed, no order between the retire clears and the reads of a start point can make a claimed detector look free.

A cluster whose search has ended stays the current search until its pass starts, and the pass copies the cluster's base, size, parity and boundary registers when it starts. At most one searched cluster waits for the pass, and a new search starts only after it has handed over. A new cluster's entries follow the previous cluster's. If its search reaches the entry where the cluster in its pass begins, the append waits until that pass has ended.

Slow path
^^^^^^^^^

A cluster of more than 512 entries finishes on the slow path. When the append reaches entry 512, the search sets ``peel_fallback`` for the job and goes on with the list as a circular queue, overwriting entries that have been issued. Once the search ends, the list holds the last 512 entries of the N, and the pass runs over them. Toggles for parents below that chunk stay in the vertex words, and the pending-parent register keeps its parent into the next chunk, because the children of one parent can straddle two chunks and a second write to the same word would lose one toggle. The search then runs again from the root, and once its appends reach the first entry already passed (the stop), it drops every further far end without a claim write or an append, whatever its word. It still issues and evaluates every entry it has appended, so every defect bit is rewritten, and it ends when that frontier is empty. This leaves the next 512 entries in the list, and so on, until the chunk that holds the root has been passed. For N = 1,200, run 0 searches all 1,200 entries and passes 688 to 1,199, run 1 passes 176 to 687, and run 2 passes 0 to 175 and emits the boundary edge.

No new cluster starts until the pass of the chunk that holds the root has begun. Start points are still evaluated meanwhile, with the rule of a first run, so a retired detector (word 0) reads as claimed. The parity and the boundary registers come from run 0 only, and later runs leave them alone.

Every run repeats the order of the first, because the detectors it searches keep their radius words, and the retired ones can only have lost grown edges. A retired detector was first reached at or after the stop in the first run, so a later run can reach it only after its own stop, where it is dropped. Take N = 513, where the root's children are entries 1 to 3 and retired by the first pass. Run 1 issues the root alone, its stop is entry 1, so the children are dropped although their words are 0, and the run ends with the root's entry. From run 1 on, a claim writes {2'b11, T, E, 12'b0} with the run's bit E and the toggle T that the read returned, and a word counts as claimed only with E of the current run. A run starts only after the previous pass has ended, so no toggle is written while a run reads it.

The circular queue must hold the search frontier, the entries between the issue stage and the last append, plus 8 entries of margin, because up to six more detectors can be issued while one waits for its defect-bit rewrite. No fixed list holds every frontier. A fully grown window at d = 17 with its root in the middle layers next to a space boundary has a frontier of 514 entries in the model's search (`Cycles and area`_), and grown edges can form any subgraph of the lattice, so a tree whose leaves sit at one depth can put a third of the window into one level. A cluster whose frontier reaches the walk limit in its first run therefore leaves the list and finishes in the tree walk below. The walk limit is 16 entries below the frontier limit (488 and 504 entries of a 512-entry list). A later run of the chunked slow path repeats the first run's order up to an earlier stop. When an entry is appended, the detectors issued but not yet expanded are at most ten (the five stages from issue to evaluation, the four-entry evaluation FIFO and the detector in the stream), so at the same append the frontiers of two runs differ by at most ten entries. A first run that stayed below 488 therefore keeps every later run below 498, and the checker asserts that a later run never waits on the limit (a_later_run_below_limit).

Tree walk
^^^^^^^^^

The tree walk is a rare slow path with no throughput target, and it is built to be small. It runs one detector at a time through mq_peeler_walk, needs no list and no new RAM, and keeps the whole breadth-first tree in the vertex words. It also has no neighbour logic of its own. The far end of every move, scan and claim comes from the stream stage's mq_neighbour_modes and far-offset add in mq_peeler_claim, which take the walk's current detector and direction while the walk is busy, because the stream is idle then. The same instance returns the existence and boundary flags of the direction, and the scan reads the word of a direction only if it exists and is not a boundary, so an address that the add forms for a missing direction is never read. A walk word is {2'b11, T, 0, 7'b0, defect, parent direction}, with the toggle T in bit 13, the defect bit in bit 4 and the direction to the search parent in bits 3:0 (15 at the root). The children of a detector u are then exactly the neighbours v whose word is a walk word with the parent direction pointing back to u. The walk moves down to the first such child in direction order, and it moves up through the parent direction, reading the parent's word again and resuming its scan after the direction that led down. It needs no stack, only the current detector's coordinates and address, its depth and the level.

The breadth-first order of one level is the preorder of the tree restricted to that level when children are taken in direction order. The detectors of level k + 1 are claimed by those of level k in their order, each in direction order, and the preorder visits them in the same order. The walk therefore searches by levels. For k = 0, 1, 2 and so on, it walks the tree down to depth k and expands every detector of depth k in preorder, as the search pipeline would. The detector goes through the front for its neighbourhood and weights, its own word gets its defect bit, and every far end of a grown edge whose word is not a walk word is claimed with a walk word that points back. The walk keeps the cluster's parity and the first detector with a grown boundary edge in search order, with its lowest boundary direction, in registers of its own that are cleared when it starts, and only its own evaluations set them. The registers of the first run hold a prefix of the cluster and are not used. A level that claims nothing ends the search, and its k is the depth D of the tree.

The pass then runs by levels from k = D down to 1. The walk goes down to depth k, and each detector there has the parity defect XOR T, XOR 1 if it is the boundary detector of an odd cluster. An odd detector emits the edge to its parent. Every detector of depth k is retired as in the pass pipeline, with a radius clear on ``rc_addr`` and its vertex word written to 0. The walk's running flag, not its clear pulse, picks the walk's address for ``rc_addr``, because the pulse waits on ``ce_ready`` and would put the commit filter in front of the radius clear locate (``make timing-lsx`` failed by 17.2 ps on that path). The pass is idle while the walk runs, which a_clear_source asserts. The walk then moves up, and the read of the parent's word on the way up also writes the word back with T flipped when the child was odd. The parent sits at depth k - 1, which is passed in the next level, so every toggle of a parent has landed before its own parity is formed. A retired word is 0, which is not a walk word, so later levels never go down into it. The root is passed last, and if the cluster is odd it emits the remembered boundary edge. The order of the detectors within a level does not change the result, so the pass scans in the same direction order as the search.

Take the path r, a, b with a grown edge r-a in direction NE and a-b in direction SE, defects r and b, and no grown boundary edge. Level 0 expands r and claims a with parent direction SW. Level 1 walks from r to a and claims b with parent direction NW. Level 2 walks r, a, b, expands b and claims nothing, so D = 2. The pass of level 2 walks down to b. b is odd, emits (b, NW) and is retired, and the way up writes a's word with T = 1. The pass of level 1 finds a with T = 1 and no defect, so a emits (a, SW), is retired and flips r's T. The root r then has its defect and T = 1, so it ends even, and the correction is the path from b to r.

Entry. The walk limit first shows in the first run of a cluster, before any chunk of it is passed. From that cycle the first run claims nothing more, and it drains its pipeline. The walk starts once the run is idle, the pass of the previous cluster has ended with its write buffer empty and its correction FIFO is empty, so the walk has the vertex words, the front, the weights, ``rc_*`` and ``ce_*`` to itself. The words of the first run are 0 and every other cluster's words are union-find words or 0, so a word that is not a walk word counts as unclaimed, in the same way as the later runs of the chunked slow path use their run bit E. The previous cluster's pass may still run alongside the first run, exactly as it does for any cluster, and the walk only waits for its end. No new cluster starts while the walk runs, and start points are not evaluated then. A start point that was evaluated before, and that the first run did not reach because it stopped early, is marked claimed by the walk's claim of its address, exactly as by any claim. A start point evaluated after the walk finds a retired word of 0 and a cleared defect bit. ``peel_fallback`` is set for the job.

Cost. A level of the search or of the pass visits every detector of depth at most k once. A visit above the level scans the ten directions with one word read per cycle, and the move down to it and back up adds about seven cycles, with the reads that the move cut short, so such a visit takes about 18 cycles. An expansion adds the front's seven cycles and four per grown edge. On the peeler testbench (``dv/unit/peeler/run.sh 32``) a walk took 17.8 cycles per detector and level, N (D + 1) for a cluster of N detectors and depth D (`Cycles and area`_). The checker bounds every level at 64 cycles per detector claimed so far, so a walk takes at most 128 (N + 1)(D + 1) cycles.

Only a cluster whose frontier reached 488 entries enters the walk. The frontier spans at most two adjacent levels, so one level holds at least 244 detectors and D is at most N - 244. A path-shaped cluster has a frontier of one entry and never enters the walk. At d = 17 (N = 4,896, D at most 4,652) the checked bound is 2.9 x 10^9 cycles (5.5 s at 533 MHz) and the measured rate gives 4.1 x 10^8 cycles (0.76 s). With the full list, a fully grown d = 17 window whose frontier passed the limit walked 3,046 detectors of depth 15 in 5.5 x 10^5 cycles, and with a list of 32 entries the fully grown window with its defect in the middle walked 4,222 detectors of depth 18 in 1.27 x 10^6 cycles. The peel phase has no watchdog, and an abort waits for ``peel_done``, so the engine is held for as long as the walk runs.

Abort and reset
^^^^^^^^^^^^^^^

An abort does not cut the peel short. The commit filter drops every edge of the aborted job at once, and the window manager waits for ``peel_done`` before it starts the job's clear. Running the peel to its end keeps every retire clear, so no radius or vertex word of the aborted job survives into the next experiment. A reset ends the peel at once, and the sweep that follows every reset (see Initialization) clears the work memories before the first round is accepted.

End of the peel
^^^^^^^^^^^^^^^

``peel_done`` rises once the candidates are exhausted, no cluster is being searched, walked or waiting for a later run of the slow path, both pipelines and the write buffer are empty, the correction FIFO has drained and ``rc_idle`` is high. A cluster counts as searched from its root's claim until its last chunk's pass has started or its walk has ended, that is, the root is retired and its last edge has left. Neither the gap between two runs nor the walk lets ``peel_done`` rise, and no new cluster starts before the walk is idle, so the stream never drives the shared neighbour logic while the walk still uses it.

Cycles and area
^^^^^^^^^^^^^^^

On the peeler testbench (``dv/unit/peeler/run.sh 512``, sixteen d = 17 windows of 70 defects and 366.2 cluster detectors each) a window's peel takes 1,397.6 cycles, 3.8 per cluster detector, where the peeler of the second build took 4,763.9, or 13.0. A least-squares line through every cluster's cycles against its size gives 2.64 cycles per cluster detector and 9.5 per cluster for the search, from the root's claim to the end of its search, and 1.07 cycles per cluster detector and 7.9 per cluster for the pass. The search streams one far end per cycle, and a detector has about 2.6 of them, because every grown edge other than the one to its parent is read. The cycles per cluster are mostly the latency of a breadth-first level, about nine cycles from a claim through the issue queue, the issue stage, the evaluation and the stream to the next claim. The request register in front of the neighbourhood port (`Search pipeline`_) adds a cycle to that latency. With it the same run gives 1,484.9 cycles a window, 2.79 cycles per cluster detector and 10.6 per cluster for the search, and the same figures for the pass, and ``dv/unit/peeler/run.sh 32`` gives 5,402,414 cycles in all against 5,339,167.

``make perf`` measured the peel per job as follows. The second attempt is the start points evaluated ahead in the front.

=====================================================  ==========  ====================
peeler                                                 mean        99th percentile
=====================================================  ==========  ====================
second build, one detector at a time                   1,744       2,798
pipelines, start point read through the stream         1,061.4     1,496
start points evaluated ahead, start FIFO               661.2       994
request register in front of the neighbourhood reads   706.7       1,060
budget                                                 400         750
=====================================================  ==========  ====================

The jobs of this run hold 38 clusters of 3 entries on average (at most 65), so the time per cluster and not per detector sets the peel, and no cluster came near the list. The last run also gave a worst window of 7,775 cycles against the 9,061 of the target, and a reaction time of 2,937 cycles at the 99th percentile against 2,665. Clusters are searched one after another, because a start point is a root only if no earlier search reached it, so the peel budget would need a cluster to cost about 10 cycles instead of about 17.

Area. ``dv/unit/peeler/area.sh`` maps the peeler alone (D_MAX = 17, LSX = 0) with the mapping of ``syn/units.tcl`` onto the ASAP7 cells, keeps each sub-module as a unit and lists the register bits by name before mapping. There is no RAM in the peeler, since the search list and the vertex words sit in other units. The five cuts below took the peeler from 14,078 to 12,879 cells and from 2,277 to 1,984 flip-flops. ``make synth`` was not run on either design, and keeping the sub-modules apart costs some cells against a flat count, so these totals are a little higher than the flat figure that ``make synth`` reported for the unit before (11,503).

=====================  ==============  ==============  ==============  ==============
sub-module             cells before    flip-flops      cells after     flip-flops
                                       before                          after
=====================  ==============  ==============  ==============  ==============
mq_peeler              3,604           555             3,366           490
mq_peeler_pass         4,404           666             3,889           586
mq_peeler_claim        2,462           390             2,540           346
mq_peeler_front        1,260           342             1,114           238
mq_peeler_walk         1,496           158             1,085           158
mq_peeler_scan         672             136             710             136
mq_peeler_convert      180             30              175             30
total                  14,078          2,277           12,879          1,984
=====================  ==============  ==============  ==============  ==============

The widest registers, as the script lists them before the cuts, hold entries in flight:

==========================  ======  ====================================================================
registers                   bits    content
==========================  ======  ====================================================================
pass window entries         152     coordinates, parent direction and defect bit of eight entries
pass window addresses       104     the window addresses of the same entries
pass window indices         104     entry numbers within the cluster, now three flags per entry (24)
evaluation FIFO             148     address, coordinates and grown edges of four evaluated detectors
claim window                188     address, coordinates, parent direction and vertex word of four far
                                    ends, now with five bits of the word (144)
front stages                176     address, coordinates, parent direction and entry number of four
                                    stages, now without the entry number (124)
front direction flags       90      existence, boundary and far-erased flags held for three stages, now
                                    for one (30)
front answers               97      the registered neighbourhood answer and weight word
issue queue                 124     coordinates, parent direction and entry number of four detectors,
                                    now without the entry number (72)
start FIFO                  84      address, coordinates, grown edges and boundary direction of two
                                    start points
correction FIFO             72      four correction edges
address lists               3 x 52  addresses of the four latest claims (claim history), of the pass's
                                    four pending writes (write buffer) and of four start candidates
walk                        158     current detector, depth and level, claim address, boundary
                                    detector and output edge
==========================  ======  ====================================================================

The cuts keep every result and every cycle. The pass window keeps three flags per entry (boundary detector, root, last entry of the chunk), set by compares in the read stage, instead of the 13-bit entry number, and the claim window keeps the top four bits of each vertex word and a flag for the rest, which is all that the claim decision reads. The front forms the direction flags in the answers stage, so they are held for one stage instead of three. The entry number of an evaluated detector comes from a count in mq_peeler instead of travelling through the issue queue and the front (`Search pipeline`_). The walk lost its own mq_neighbour_modes and far-address add (`Tree walk`_). The peeler testbench gives the same cycle counts before and after (1,008,716 cycles for ``dv/unit/peeler/run.sh 512`` and 5,339,167 for ``dv/unit/peeler/run.sh 32``), and ``make perf PERF_ARGS="--total-rounds 500"`` gave a peel of 647.2 cycles per job on average and 991 at the 99th percentile (60 jobs, 356,145 cycles in all) both before and after. The cell counts of the untouched scan and conversion and of the claim stage moved by a few dozen cells between runs of the script with no change to those lines, so differences of that size mean nothing. The peeler is still far over its budget of 4,500 cells. Most of what is left is logic around the entries in flight (the 8:1 selects of the pass window's head, the address compares of the pass window, the claim window and the start FIFO, and the address arithmetic of each stage), and not the flip-flops. The FIFO depths were not changed. The peeler testbench counts the occupancy of each FIFO in every cycle of a peel, and with ``dv/unit/peeler/run.sh 512`` the issue queue was full in 14 % of the cycles, the evaluation FIFO in 9 % and the candidate FIFO in 8 %, and the start FIFO held two entries in 4 %, so none of them has an entry to spare. The correction FIFO was full in 0.4 % of the cycles, but its drain there is the testbench's random ``ce_ready`` and not the commit filter, so that figure says nothing about the decoder, and its occupancy in ``make perf`` was not measured.

The walk's cycles come from the peeler testbench with short lists, which send most large clusters into the walk:

=====================================================  =======  ============  ================  =====================
run                                                    walks    detectors     cycles a walk     cycles per detector
                                                                on average    on average        and level
=====================================================  =======  ============  ================  =====================
``dv/unit/peeler/run.sh 32``, d = 3 to 17              167      114.1         30,631.7          17.82
``dv/unit/peeler/run.sh 64 lsx``, d = 3 to 11          84       754.9         558,873.7         18.17
=====================================================  =======  ============  ================  =====================

The longest walk of the first run is the fully grown d = 17 window, 4,222 detectors of depth 18 in 1,265,657 cycles, where the chunked slow path of the full list took 175,792 cycles for the whole peel. The longest of the second run took 2,610,871 cycles for 1,602 detectors of depth 76. With the full list of 512 entries (``dv/unit/peeler/run.sh 512``), one window enters the walk. It is the fully grown d = 17 window whose defect in the middle layer, next to a space boundary, gives the model's search its widest frontier (514 entries), and its cluster of 3,046 detectors and depth 15 took 545,821 cycles in the walk (11.2 per detector and level) and 568,973 cycles for the whole peel. No other cluster of that testbench entered the walk, and the cycles of the normal path and of the chunked path are those given above.

Checks
^^^^^^

The bound checker asserts that a detector is claimed at most once in each search run, that the pass retires every entry of a cluster exactly once, that the root ends even, that every vertex word the peel wrote is 0 at ``peel_done`` and that ``peel_done`` comes with ``rc_idle``. The tree walk counts as a search run of its own and its retires as those of a pass, so the same assertions cover it. For the slow path the checker also asserts that a later run of the chunked path never waits on the frontier limit (a_later_run_below_limit), that a cluster handed to the walk has been walked by ``peel_done`` (a_walk_takes_over), that no other requester of the vertex words, the list or ``ce_*`` is active while the walk runs (a_walk_runs_alone), that an odd walked cluster has a boundary detector, that every detector the walk claimed is retired and every peel word is 0 when the walk ends (a_walk_done_retired, a_walk_done_words_clear), and that no level of the walk takes more than 64 cycles per detector claimed so far (a_walk_level_bounded).

=============================  =========  ==============================================================
port                           direction  meaning
=============================  =========  ==============================================================
``dl_count``, ``dl_overflow``  in         entries listed by the load, and the list is incomplete
``dl_valid``, ``dl_index``     out        read of one defect list entry, two cycles of latency
``dl_rvalid``, ``dl_addr``     in         the entry's window address
``rc_valid``, ``rc_addr``      out        clear the whole radius word of this detector
``rc_idle``                    in         no radius clear is queued or waiting for its write-back
``ra_*[b]``                    out / in   raw access of union-find bank b, request address bit 0 = b
``sl_*``                       out / in   search list, one read or one write per request, index of an
                                          entry, two cycles of read latency
=============================  =========  ==============================================================

Two-patch mode
--------------

The lsx build decodes the two-patch lattice of :doc:`decoder` (lattice-surgery build) on the one-patch engine. A job is still one window of one type. The measured type M is a graph of d + 1 rows of d slots, and the other type O is a graph of 2d + 2 rows of (d - 1) / 2 slots. We size the lsx build's memories for both shapes at D_MAX = 11, carry each window's layer modes in its job descriptor, and add one unit, mq_merge_ctrl, for the header sequence, the merge rounds and the merged parity. Every unit takes the parameter LSX, and with LSX = 0 every new term is a constant, so the mem build keeps its parameters, its RAM shapes and its logic.

Geometry
~~~~~~~~

``mq_defs.vh`` derives the strides from D_MAX and LSX. With LSX = 0 every constant keeps its present value, MQ_PATCH_SLOTS and MQ_PATCH_ROWS equal MQ_SLOTS and MQ_ROWS, and MQ_FOLD_SLOT is not used. With LSX = 1, MQ_SLOTS and MQ_ROWS describe the widest row and the tallest graph, and the new constants keep the one-patch sizes:

==================  =======================  ==========  ==========  ===============================================
constant            LSX = 1                  lsx d = 11  mem d = 17  used for
==================  =======================  ==========  ==========  ===============================================
MQ_SLOTS            D_MAX                    11          8           row stride of M, entries in a row word
MQ_PATCH_SLOTS      (D_MAX - 1) / 2          5           8           row stride of O and of one patch
MQ_ROWS             2 D_MAX + 2              24          18          rows of the O graph
MQ_PATCH_ROWS       D_MAX + 1                12          18          ingress walk, radius and weight table rows
MQ_VPL              D_MAX (D_MAX + 1)        132         144         layer stride of both graphs
MQ_FOLD_SLOT        (D_MAX + 1) / 2          6           none        slot offset of a folded O row
MQ_QUBITS           2 D_MAX^2 + D_MAX        253         289         FRAME payload bits
MQ_ANCILLAS         2 D_MAX^2 + D_MAX - 1    252         288         stabilizer payload elements
==================  =======================  ==========  ==========  ===============================================

The widths follow from these. In the lsx build MQ_SLOT_W is 4, MQ_ROW_W 5, MQ_VADDR_W 12 (2,904 detectors in 22 layers) and MQ_QADDR_W 8.

Window addresses. An address is ``l * MQ_VPL + u * stride + s``. The stride is MQ_SLOTS for an M job in two-patch mode and MQ_PATCH_SLOTS for an O job and for both types in one-patch mode. A new descriptor bit, ``job_measured``, is set for the M job and picks the stride. Both graphs use the layer stride of 132, so the M graph fills a layer (12 rows of 11) and the O graph uses 120 positions (24 rows of 5) and leaves the last 12 empty. The stride table of :doc:`decoder` gives 132 detectors a layer for O, and we take it as this shared stride. Addresses stay in the order of layer, row and slot, which the start points of the peel rely on. mq_vaddr, mq_far_offset, the growth locate and the peeler's address conversion take ``job_measured`` and choose between two constant strides, which are the same constant in the mem build.

Folded rows. The radius memory and the weight table are addressed by row and slot, and a word holds one row of MQ_SLOTS entries, of which an O row fills 5. We keep O row u >= MQ_PATCH_ROWS in the upper entries of row u - MQ_PATCH_ROWS, at slot s + MQ_FOLD_SLOT. At d = 11 rows 12 to 23 go into entries 6 to 10 of rows 0 to 11, and entry 5 stays free. MQ_PATCH_ROWS is a multiple of 3 and MQ_FOLD_SLOT is even, so a folded row keeps its row mod 3, its row parity and its slot parity. Every bank rule therefore holds as before. The seven rows of a radius read still fall into seven banks, and the three weight words of a lane visit into three. Only O graphs from d = 7 on have rows to fold, and no M row or one-patch row reaches MQ_PATCH_ROWS, so the fold depends on the row alone.

The table compares the choices by the memories they size, at d = 11 in bits:

====================  ======================  ==================  ================
memory                strides by type, fold   strides by type     one stride of 11
====================  ======================  ==================  ================
history               18.0 k                  18.0 k              35.9 k
radius memory         20.3 k                  40.7 k              40.7 k
weight table          19.0 k                  38.0 k              38.0 k
union-find words      46.5 k                  46.5 k              92.9 k
frontier and touched  21.5 k                  21.5 k              23.3 k
total                 125.3 k                 164.7 k             230.8 k
====================  ======================  ==================  ================

With one stride of 11, a layer of O would take 264 positions. Strides by type cost a choice between two constants wherever an address is formed or split, and the fold costs a half bit per row position in the radius memory, a half mask on every radius write and an offset of 3 on two weight word addresses. We take the first column.

The mem build. With LSX = 0, ``job_measured`` and the layer modes are tied to constants, the fold never applies, mq_merge_ctrl is not instantiated, and the two-patch paths of the ingress, the commit filter, the window manager and the frame sit behind generate blocks on LSX. Every RAM keeps its shape. Each work item below checks that the mem build's generic gate count per unit stays the same.

Layer modes
~~~~~~~~~~~

An experiment has at most one merge, so the mode of every layer follows from t_m and t_s. mq_merge_ctrl keeps the two rounds and nothing stores a mode per layer. The history needs none, because the ingress writes the seam M slots of split layers as zero, and the seam M detectors of the FIRST MERGED layer with event 0 and their erasure flags. An eventless detector has no edges, so its stored 0 never counts as an event.

For each type, mq_merge_ctrl registers both rounds relative to that type's commit line, which is window layer 0 of the type's next job. The two values are ``merge_layer = t_m - line`` and ``split_layer = t_s - line``, clamped to the range -1 to MQ_LAYERS + 1 and held as signed values of MQ_LAYER_W + 1 bits. A round not yet seen reads MQ_LAYERS + 1. Once both rounds lie below the line, both values clamp to -1, and layer -1 then reads as FIRST MERGED although it is split. No edge takes the mode of layer -1, because layer 0 of a window has no downward edges, so the clamp does no harm. At a job start the window manager copies the pair of the job's type into ``job_merge_layer`` and ``job_split_layer``. The registers trail a MERGE or SPLIT header by a cycle, which does no harm, because no window can hold layer t_m or t_s before the rows of that round's packet are in the history.

Window layer l is FIRST MERGED when l equals ``job_merge_layer``, FIRST SPLIT when it equals ``job_split_layer``, MERGED between the two, and SPLIT otherwise. A new function ``mq_layer_modes`` in ``mq_defs.vh`` gives the modes of l - 1, l and l + 1 (2 bits each) from six small compares. Each user of the neighbour rule calls it from the register that already holds the layer and passes the six bits to mq_neighbour in the same cycle:

* the growth issue, from ``p1_layer_reg``,
* the peel neighbour mask of mq_growth_radius, from ``peel_layer_reg``,
* the direction flags of mq_peeler_front, from the issued detector's layer, and the far ends of mq_peeler_claim's stream, from the streamed detector's layer,
* the commit filter, from ``edge_layer_reg``.

No RAM is read for a mode. mq_neighbour also takes ``job_measured`` and applies the edge rules of :doc:`decoder`. The detector itself and its space edges need mode(l), DN, DNW and DNE need mode(l - 1), and UP, USW and USE need mode(l) and mode(l + 1). In the M graph the seam is slot (d - 1) / 2 and the last slot is d - 1, and the strip is column d of the M frame and data row d of the O frame. The result gets one more bit, ``merge``, and becomes {exists, boundary, merge, step, far row, far slot}. The added compares sit beside the open-bottom terms, and their timing has not been measured.

Take the example of :doc:`decoder` at d = 3 with t_m = 4 and t_s = 7, in the window at line 3. ``job_merge_layer`` is 1 and ``job_split_layer`` is 4, so window layers 0 to 5 are SPLIT, FIRST MERGED, MERGED, MERGED, FIRST SPLIT and SPLIT.

A merge-boundary edge, like a bottom-boundary edge, takes weight 0 from the erasure flag of the detector it replaces. Unlike the bottom-boundary edges, merge-boundary edges of the M graph come in seven directions: NW, NE, SW and SE of a detector in layer t_m whose far plaquette is a seam M plaquette, and DN, DNW and DNE of a detector in layer t_m + 1. The open-bottom rule of the lanes and the peel neighbour mask keys on MQ_DIRS_BELOW, so ``merge`` must not be added to it as a second case. We key the far erased bit on the edge kind instead. A direction takes it when mq_neighbour reports a merge-boundary edge, in any direction, or a bottom-boundary edge in MQ_DIRS_BELOW. The far entry is always in the read, because a space edge ends in row u - 1 or u + 1 of the same layer and a downward edge in layer l - 1. The eventless detector has a radius entry, because the load lists it when it is erased, and only its erased bit is used. Its radius and flags read as zero, as for the open bottom. In the lanes a merge-boundary edge is a boundary edge, so the radius it needs is its weight alone, and it never takes a recheck.

Take the example above with every X BULK weight at 4 except the SPACE weight 2 of qubit (2, 2), the erasure flag of seam ancilla (1, 3) set in the MERGE packet, and a Z error on qubit (1, 2) just before round 4. The only defect is A's plaquette (2, 2) in layer 4, window layer 1. Its NE edge (qubit (1, 2)) ends on the erased eventless (1, slot 1) and has weight 0, and its SE edge (qubit (2, 2)) ends on the unerased (3, slot 1) and keeps weight 2. The cluster reaches the merge boundary through NE in the first pass, so the job flips qubit (1, 2) in round 4 and toggles CORR. With NE at its table weight of 4, SE would grow first and the job would flip qubit (2, 2) instead. The MERGED record is the same either way, so only the FRAME record and the radii show the difference.

Merge controller
~~~~~~~~~~~~~~~~

mq_merge_ctrl sits between the ingress, the window manager and the commit filter. It checks each MERGE, SPLIT and FINAL header against the merge state, keeps t_m and t_s, turns them into window layers, and sums RAW from the ingress and CORR from the commit filter until the window manager hands the MERGED record to the frame.

====================================  ===  ===========  ================================================================
port                                  dir  width        meaning
====================================  ===  ===========  ================================================================
``cfg_two_patches``                   in   1            MERGE_CFG.TWO_PATCHES
``cfg_merge_xx``                      in   1            MERGE_CFG.XX
``cfg_rounds``                        in   ROUND_W      R
``hd_valid``                          in   1            the ingress is checking a header (``header_step``)
``hd_kind``                           in   4            its KIND
``hd_round``                          in   ROUND_W      its ROUND
``hd_bad_merge``                      out  1            the header breaks the merge sequence, in the same cycle
``hd_accept``                         in   1            pulse, the header passed every check and was taken
``ing_first``                         in   1            pulse, a FIRST header was taken
``ing_seam_valid``                    in   1            pulse, the MERGE packet passed its checks
``ing_seam_parity``                   in   1            XOR of its d + 1 seam M outcomes
``mc_merged``                         out  1            a MERGE was taken and no SPLIT yet
``line_x``, ``line_z``                in   LINE_W       commit lines of the window manager
``merge_layer_x``, ``merge_layer_z``  out  LAYER_W + 1  t_m less the type's line, clamped, registered
``split_layer_x``, ``split_layer_z``  out  LAYER_W + 1  t_s less the type's line, clamped, registered
``cf_corr``                           in   1            pulse from the commit filter, toggle CORR
``job_measured``                      in   1            from the job descriptor
``job_merge_layer``                   in   LAYER_W + 1  from the job descriptor
``job_commit_layers``                 in   LAYER_W      from the job descriptor
``mc_merged_due``                     out  1            the running job commits layer t_m and no MERGED record was taken
``mc_merged_taken``                   in   1            pulse, the frame took the MERGED request
``mc_merge_round``                    out  ROUND_W      t_m
``mc_raw``, ``mc_corr``               out  1            RAW and CORR
``mc_clear``                          in   1            pulse, abort or soft reset
====================================  ===  ===========  ================================================================

=====================  ============  ====================================================
register               width         content
=====================  ============  ====================================================
``state_reg``          2             ST_SPLIT, ST_MERGED, ST_AFTER (split after a merge)
``merge_round_reg``    ROUND_W       t_m
``split_round_reg``    ROUND_W       t_s
``last_round_reg``     ROUND_W       R - 1, taken from ``cfg_rounds`` every cycle
``raw_reg``            1             RAW
``corr_reg``           1             CORR
``sent_reg``           1             the MERGED record of this experiment was taken
four layer registers   LAYER_W + 1   ``merge_layer_x`` to ``split_layer_z``
=====================  ============  ====================================================

Reset, ``ing_first`` and ``mc_clear`` return the unit to ST_SPLIT with RAW, CORR and ``sent_reg`` at 0. In one-patch mode it stays in ST_SPLIT and never flags a header.

Header sequence. The ingress checks BAD_KIND, NO_FIRST and BAD_ROUND as it does now, with the round rule of BULK for MERGE and SPLIT, and takes ``hd_bad_merge`` as the last of its header checks, with the new code MQ_ERR_BAD_MERGE (7). A BAD_MERGE header aborts like every other header error. ``hd_bad_merge`` comes from the state and one compare of ROUND with ``last_round_reg``:

=======  ==================================  ===============  ===============
KIND     ST_SPLIT                            ST_MERGED        ST_AFTER
=======  ==================================  ===============  ===============
MERGE    BAD_MERGE at R - 1, else ST_MERGED  BAD_MERGE        BAD_MERGE
SPLIT    BAD_MERGE                           ST_AFTER         BAD_MERGE
BULK     taken                               taken            taken
FINAL    taken                               BAD_MERGE        taken
=======  ==================================  ===============  ===============

The state moves on ``hd_accept``, and ``merge_round_reg`` or ``split_round_reg`` takes ROUND at the same time. A packet that then fails its length check aborts the experiment, and ``mc_clear`` undoes the move.

RAW. The ingress XORs the seam M outcomes while it walks the MERGE packet and raises ``ing_seam_valid`` with ``ing_round_done`` once the packet has passed its checks. ``raw_reg`` takes the parity then.

CORR. The commit filter raises ``cf_corr`` for an edge of an M job in two-patch mode in the cycle its input register advances (``edge_advance``), when either of these holds:

* the edge is a merge-boundary edge and its lower layer is committed,
* the edge flips a data qubit of column d - 1 or d + 1 (local b of the M frame) in a round below t_m, that is, with ``lower_layer < job_merge_layer``.

The two never hold together, because a merge-boundary edge flips a qubit in round t_m or not at all. Before the MERGE header ``job_merge_layer`` reads MQ_LAYERS + 1, so every committed round of such a job counts, as the model does. ``corr_reg`` toggles at the end of the cycle. The window manager leaves STATE_DRAIN only when ``filter_empty`` is high, and that is low in the cycle of the pulse, so CORR holds every edge of the job when the records are requested. A job that is abandoned, discarded or ended by the watchdog sends no edges.

MERGED record. ``mc_merged_due`` is high while ``job_measured`` is set, the state is not ST_SPLIT, ``sent_reg`` is 0 and ``job_merge_layer`` lies from 0 to ``job_commit_layers - 1``. The window manager tests it in STATE_COMMIT and then goes to a new state STATE_MERGED before STATE_LOGICAL and STATE_FRAME. There it requests kind MERGED with ``mc_merge_round``, ``mc_raw`` and ``mc_corr``, and it pulses ``mc_merged_taken`` when the frame takes the request. RAW is in by then, because the job loaded layer t_m. A watchdog job that commits t_m still sends the MERGED record, ahead of its FRAME and ERROR records. CORR is complete by then. Every merge-boundary edge has its lower layer at t_m and a seam-column flip counts only below t_m, and the window that commits t_m also holds t_m + 1, so that job decides every edge that enters CORR. A later job's layer 0 has no downward edge to reach back to t_m. The merge controller's checker asserts that no CORR pulse comes after the record.

Ingress
~~~~~~~

In two-patch mode the ingress walks a stabilizer packet in three passes. Pass A is the one-patch walk over A's ancillas, pass B the same walk over B's, and the seam pass takes the d + 1 seam M ancillas, one per step. The element stream runs on from pass to pass, so the beat register and the held element work as now. The walk reads M for X and O for Z, and places by role:

=========  ========  =====================================  =====================================
pass       role      row                                    slot
=========  ========  =====================================  =====================================
A          M         i                                      one-patch X slot
A          O         j                                      one-patch Z slot
B          M         i                                      one-patch X slot + (d + 1) / 2
B          O         j' + d + 1 (j' in B's own frame)       one-patch Z slot
seam       M         i                                      (d - 1) / 2
=========  ========  =====================================  =====================================

Each pass still covers MQ_PATCH_ROWS global rows of MQ_PATCH_ROWS / 2 steps, so pass B only adds two offsets to the one-patch counters. Neither graph has a complete row before the packet ends, because B and the seam come last. Both roles are therefore kept like the Z rows of one patch, in round RAMs with the fields cur, erasure and prev. The identity-frame RAM grows to MQ_PATCH_ROWS words of 3 x MQ_SLOTS bits (12 x 33) and the turned-frame RAM to MQ_ROWS words of 3 x MQ_PATCH_SLOTS bits (24 x 15). A step writes its plaquettes through the write mask, one word in each RAM. In one-patch mode the lsx build sends X rows during the walk as before and uses only the prev field of the identity RAM. This builds on the round RAMs of the ingress's area revision.

After a clean packet the ingress sends M rows 0 to d and then O rows 0 to 2d + 1, one a cycle, each row read one cycle ahead, with ``row_last`` on the last row of each type. ``row_type`` is the role's type (M is X for an XX merge). Events are ``cur ^ prev`` with the FIRST rules, and ``prev`` takes ``cur`` as each row goes out. The round's mode is set at its header from KIND and ``mc_merged``. MERGE gives FIRST MERGED, SPLIT gives FIRST SPLIT, BULK gives MERGED while ``mc_merged`` is high, and the rest are SPLIT. The mode changes two things:

* The seam slot of every M row has event 0 in a FIRST MERGED round and keeps its erasure flag. In SPLIT and FIRST SPLIT rounds both bits are 0, whatever the packet carried.
* In a FIRST SPLIT round, O rows d and d + 1 take the strip readout. The SPLIT packet's strip beat goes into a register of D_MAX bits, and slot s of row d is XORed with ``strip[d - 2 - 2s] ^ strip[d - 1 - 2s]`` and slot s of row d + 1 with ``strip[d - 3 - 2s] ^ strip[d - 2 - 2s]``. These are the two strip corners of A's seam plaquette (d - 1 - 2s, d) and B's (d - 2 - 2s, d + 1).

For example, at d = 3 O row 3 is A's plaquette (2, 3) and takes ``strip[1] ^ strip[2]``, and O row 4 is B's (1, 4) and takes ``strip[0] ^ strip[1]``.

The strip beat comes after the last stabilizer beat, whose padding elements the walk never takes. The beat register counts as empty once the walk has ended, as at the end of every packet, so TREADY rises for the strip beat only after the seam pass. The two XOR terms of every O slot are registered from the strip register and ``cfg_distance`` in the cycle after the beat, long before O rows d and d + 1 go out.

Final readout. The FINAL walk runs passes A and B over readout bits 0 to d^2 - 1 and d^2 to 2d^2 - 1 and has no seam pass. The data-row shift register and the two kept bits are cleared at the start of pass B, as at a header, so that B's data row -1 reads as zeros. Only the basis type's rows go out, M rows with the seam slot at 0 or O rows 0 to 2d + 1. Pass A sums A's raw parity and pass B sums B's, with the cut rule of the basis role (column 0 for M, data row d - 1 for O). When the basis is O and the state is ST_AFTER, B's parity also takes ``strip[d - 1]``, the readout of strip qubit (d - 1, d). ``ing_final_done`` carries both parities.

==========================  ===========================  =====================
packet                      payload beats                at d = 3, 5, 7, 9, 11
==========================  ===========================  =====================
FIRST, BULK, MERGE          ceil((2d^2 + d - 1) / 32)    1, 2, 4, 6, 8
SPLIT                       one more, the strip readout  2, 3, 5, 7, 9
FINAL                       ceil(2d^2 / 64)              1, 1, 2, 3, 4
==========================  ===========================  =====================

A stabilizer round at d = 11 takes two walks of 72 steps, 12 seam steps, 8 beat gaps and 36 rows, about 200 cycles.

The registers that only two-patch mode needs sit in a sub-module, mq_ingress_merge, which only the lsx build instantiates. It holds the pass, the round's mode, the strip register with its XOR terms, the seam parity, B's raw parity, the emission phase (M or O rows) and the decodes of the live M slots, the seam slot and the SPLIT packet's length. mq_ingress sees these registers as constants in the mem build. The other parts of the ingress have their own modules. mq_ingress_header checks each header and registers the per-distance decodes (live slots and the last payload beat). mq_ingress_walk holds the walk counters, the element supply, the corner parity and the X row word, and places each plaquette by role. mq_ingress_rows holds the round RAMs and forms the row words that are sent. The packet control, the row register and the defect count stay in mq_ingress.

History, weight table, growth engine and peeler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

History. A layer word holds 2 x MQ_VPL bits (264 in the lsx build), and row u of a type sits at bit ``u * stride + s`` with the stride of that type's role. A row write repeats the row at that stride and the mask selects it, so the history has two repeat patterns and two mask decodes, chosen by the row's type and MERGE_CFG. The toggle port uses the same position. The rings keep 3d + 1 layers a type. With both types in one RAM, as in the revised history, that is 68 words of 264 bits.

Load. The row flags cover MQ_ROWS rows, and the row register takes its row through one of two multiplexers by stride. The live mask is rows 0 to d and slots 0 to d - 1 for M, rows 0 to 2d + 1 and slots 0 to (d - 3) / 2 for O. The whole-window sweep of the scan uses the same last row and slot and steps its row base by the job's stride. A row write to the radius memory carries the mask of its half (entries 0 to 4 of an O row below MQ_PATCH_ROWS, entries 6 to 10 of a folded row, all entries otherwise), so that two rows sharing a word never overwrite each other. The row writes of the clear phase take the same mask. This builds on the load's row register and on masked radius banks.

Radius memory. A word holds MQ_SLOTS entries of 7 bits (77 bits). The banks keep 4 rows each, since rows are folded to MQ_PATCH_ROWS, so they stay 32 and 28 words deep as in today's lsx build, and the init sweep keeps its length. The locate gives the row quotient q = u / 3 from 0 to 7. The bank address uses q mod 4, and q >= 4 is the half bit, which adds MQ_FOLD_SLOT to the slot. With the even and odd entry select of the revised radius memory, the half bit adds 3 to both entry indices of its row position. The range check of a read row uses the row before the fold, so a row past the graph is still q >= MQ_ROWS / 3. Rows 11 and 12 of an O read are neighbours in different halves, and each row position carries its own half bit.

Writes to a folded word. An O word holds rows u and u + MQ_PATCH_ROWS, and both can be live in the same pass, so every write must change its own half and nothing else. We build on the area revision of the radius memory (subsection "Radius memory and lanes"), in which every write already carries one mask bit per entry, a lane writes only the entry of its own detector and a radius clear of the peeler writes one entry of zeros. With the fold, a lane write and a radius clear put their mask bit at s + MQ_FOLD_SLOT when the half bit of their own locate is set. The load and the clear phase write rows with the mask of their half, as given under Load, instead of the whole-row mask of that revision. No write of an O job then reaches the other half, and nothing reads a word and writes it back whole.

Forwarding compares the folded word, not the row before the fold. The write's layer is compared with the three layers of the read and its folded row (q mod 4 and u mod 3) with the folded rows of the three row positions. Three neighbouring rows stay distinct after the fold, so a write can still hit only one position. Its mask bits at that position's even and odd entries, which include the position's half offset, decide which entries are taken. A write to the other half of the word matches but has no mask bit there, so it changes nothing, and the compare is right whatever mask a writer uses. The issue's step for a far end issued in the previous cycle compares window addresses, which the fold does not touch. The lanes hold no row word, so there is nothing for them to snoop.

For example, take d = 11 and an O job whose window holds only x = (layer 5, u 2, slot 0) and y = (layer 5, u 14, slot 0), with every weight 1. Both sit in the radius word of layer 5 and row 2, x in entry 0 and y in entry 6. The first pass issues x in cycle t and y in cycle t + 1. Lane 0 writes entry 0 in cycle t + 4 and lane 1 writes entry 6 in cycle t + 5, each with the mask of that entry alone, so both radii are 1 after the pass. Had lane 1 written back the word it read in cycle t + 1, r(x) would have returned to 0.

Weight table. The folded grid is MQ_PATCH_ROWS rows of MQ_SLOTS slots, so the even-slot banks are 36 words deep and the odd-slot banks 30 at d = 11. A word still holds both types, and each half follows its type's role. For a folded O word, ``s >> 1`` gains 3 in the word address, which the own word and the two south words each compute from their own row. The bottom M row at d = 11 has its south words in row 12, where the fold would put them past the last slot. Those edges do not exist, and both south reads check their slot after the fold, so no bank is read out of range. SB is taken at slot d - 1 for M. The DIAG entries of boundary qubits stay in the north fields of row 0 at slot a >> 2. M has d of them (slots 0 to 2 at d = 11), and O has 2d + 1, up to slot 5, which is the free entry between the two halves. WEIGHT_ADDR decodes by role, with the ranges of :doc:`interface`. The init sweep takes 36 cycles instead of 18.

The fold never puts two entries of one type in a word, because a folded O row moves to other slots of the grid. The word of a folded position holds O row u + MQ_PATCH_ROWS in its O half and M row u in its M half, just as every word holds two types. An APB access reads the word, replaces one field and writes the word back before ``wt_req_ready`` rises again, and the init sweep runs before any access, so the other half is always written back as it was read.

Union-find unit. Only the widths change. 2,904 words fit the 13-bit parent and size fields.

Peeler. The address conversion takes the layer from the reciprocal of 132 and the row from the reciprocal of 11 or 5, chosen by ``job_measured``. The neighbour table takes its flags from mq_neighbour with the modes, and the window address of its detector, the probe addresses and the walk's moves use the stride of the role. ``nb_erased`` carries the far erased bit of every merge-boundary edge, in the space directions of layer t_m as well as in DN, DNW and DNE of layer t_m + 1, and ``nb_radius`` stays zero there. The peeler takes weight 0 for such an edge when that bit is set, as it does for the bottom-boundary edges. This builds on the conversion and far offsets of the revised peeler.

The neighbour table keeps a third flag per direction in the lsx build, set for an edge between two detectors and for a boundary edge that replaces one (``mq_far_erased_used``). The weights take ``nb_erased`` only where it is set, so the peeler does not depend on the radius side clearing the bit of the other boundary directions. In the mem build the flag is a constant 1. The overflow scan reads the detectors of the role's graph in each layer of 132 positions: all 132 for M, the first 120 for O and the first 60 for one patch, and it jumps over the rest of each layer (`Search pipeline`_).

Commit filter, window manager and frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Commit filter. The edge class comes from mq_neighbour with the modes. A merge-boundary DN, DNW or DNE is not a time boundary, so each one toggles its own detector when t_m + 1 is the commit line, and a DNW or DNE also flips its data qubit in round t_m, as the commit table of :doc:`decoder` gives. The seam time boundary and the seam-end USW and USE edges toggle nothing, because their far detector does not exist. ``mq_data_qubit_role`` takes ``job_measured`` and maps the local (a, b) to the global (r, c) of the role's frame (for O, r = d - 1 - b and c = a), and then to the FRAME bit, which is ``r * d + c`` in A, ``d^2 + r * d + c - d - 1`` in B and ``2d^2 + r`` on the strip. The square d^2 is registered from ``cfg_distance``, and 2d^2 is its shift. ``fl_cut`` becomes ``fl_cut[1:0]``, one bit per patch:

========================  ===============================  ===================================
basis role                A's cut                          B's cut
========================  ===============================  ===================================
M                         b = 0                            b = d + 1
O                         b = 0 and a < d                  b = 0 and a >= d (the strip at a = d)
========================  ===============================  ===================================

b = 0 is a western edge from slot 0 of an odd row, as now. The commit filter also raises ``cf_corr`` as described under the merge controller.

Window manager. The job descriptor gets ``job_measured``, ``job_merge_layer`` and ``job_split_layer``. The request port gets ``rq_patch`` and ``rq_corr``. STATE_LOGICAL sends two requests in two-patch mode, A and then B, each with its patch's raw parity from ``ing_final_done``, and the new STATE_MERGED comes before it. The records of a job then go MERGED, LOGICAL of A, LOGICAL of B, FRAME, as :doc:`interface` orders them.

Frame. The commit buffer keeps MQ_LAYERS rounds of MQ_DATA_BEATS words, 22 x 4 at d = 11. A FRAME record has ceil((2d^2 + d) / 64) beats, which at every odd d up to 11 equals the FINAL beat count. Two logical accumulators take the two cut bits of each flip. The header of a LOGICAL record carries PATCH from ``rq_patch`` and the accumulator of that patch, and a MERGED record carries TYPE (0 for XX, 1 for ZZ), ROUND t_m, RAW from ``rq_raw_parity`` and CORR from ``rq_corr``, with OUTCOME their XOR.

Registers
~~~~~~~~~

MERGE_CFG gets bit 1, TWO_PATCHES, next to XX. Both bits can be written in the lsx build while BUSY is 0, and every MERGE_CFG write is refused in the mem build. mq_csr checks WEIGHT_ADDR against the ranges of the type's role when TWO_PATCHES is set. ``cfg_two_patches`` goes with ``cfg_merge_xx`` to the ingress, the history, the weight table, mq_merge_ctrl, the window manager, the commit filter and the frame. No counter is added. MERGE and SPLIT packets count in CNT_ROUNDS, their events in CNT_DEFECTS and BAD_MERGE in CNT_ERRORS.

Budgets of the lsx build
~~~~~~~~~~~~~~~~~~~~~~~~

The lsx build has no target of its own. The mem build's targets stay as they are, and no shared unit may grow in the mem build.

SRAM at d = 11, from the shapes above:

=====================  ===========  ==================================  ==========
memory                 one patch    two-patch shape                     bits
=====================  ===========  ==================================  ==========
detection history      8.2 k        68 x 264                            18.0 k
weight table           8.6 k        3 x 2 x (36 + 30) words of 48       19.0 k
radius memory          9.2 k        264 words of 77                     20.3 k
union-find words       21.1 k       2,904 x 16                          46.5 k
frontier and dormant   11.3 k       512 x 24                            12.3 k
touched list           8.4 k        768 x 12                            9.2 k
commit buffer          2.8 k        22 x 4 x 64                         5.6 k
Pauli frame            0.3 k        16 x 32                             0.5 k
ingress round RAMs     0.2 k        12 x 33 and 24 x 15                 0.8 k
total                  70.2 k                                           132.2 k
=====================  ===========  ==================================  ==========

The one-patch column is the present lsx build with the ingress round RAMs of the area revision. The list depths stay at 512 and 768, because a two-patch window at d = 11 holds 2,904 detectors against 4,896 at d = 17.

Cells. These are budgets for the two-patch logic over the lsx build of today, not measurements:

=====================  ======  ===================================================================
unit                   budget  for
=====================  ======  ===================================================================
mq_merge_ctrl          600     state, two rounds, four clamped differences, sequence compares
neighbour rule users   600     modes and two strides in four places
ingress                1,200   pass B offsets, seam pass, three-field M rows, strip, two parities
history                200     second stride
weight table           300     fold, role ranges
growth engine          1,500   two row tables in the locate, half bits, load stride and masks
peeler                 300     second row conversion
commit filter          400     two-patch qubit index, two cuts, CORR terms
window manager, frame  300     two states, second accumulator, MERGED header
registers              100     TWO_PATCHES, role ranges
total                  5,500
=====================  ======  ===================================================================

The wider words cost more than this logic. The lsx build's layers of 132 detectors, rows of 11 entries and 12-bit addresses come close to the mem build's 144, 8 and 13, so its shared units come close to the mem build's sizes.

``make synth`` measured the lsx build at d = 11 twice, first with the two-patch ports of every unit in place and only the merge controller built, and then with every unit's two-patch logic built. The flow's flat synthesis of the built design gives 58,701 standard cells with 7,218 flip-flops, and 48 regfile macros (16 of 128 x 64, 12 of 64 x 64 and 20 of 32 x 46, 209.7 kbit of capacity). The first run gave 51,394 standard cells, 6,751 flip-flops and 45 macros. The mem build at d = 17 has 54,072 standard cells, 7,138 flip-flops and 44 macros (`Cycle budgets and area`_). With the hierarchy kept, the units compare as follows, next to the mem build's figures of that section:

================  =========  ===========  =========  =========  ======
unit              mem cells  lsx, ports   lsx cells  lsx flops  budget
================  =========  ===========  =========  =========  ======
ingress           1,958      1,797        2,408      287        1,200
weight table      3,194      3,229        3,352      131        300
growth engine     21,580     20,124       24,101     3,272      1,500
union-find        12,718     11,750       11,561     1,312
peeler            5,786      6,244        7,215      743        300
frame             3,017      3,068        3,021      524        300
window manager    3,493      3,531        4,145      502
history           1,274      979          1,503      83         200
registers         2,235      2,447        2,352      353        100
merge controller               1,158        1,158      78         600
top glue          168        167          167        0
total             55,423     54,494       60,983                5,500
================  =========  ===========  =========  =========  ======

The budget column is the two-patch logic over the first run, from the table above (the frame and the window manager share 300). The two-patch logic came to 6,489 cells with the hierarchy kept and 7,307 flat, against 5,500. The growth engine (3,977 against 1,500), the peeler (971 against 300), the history (524 against 200), the window manager (614) and the merge controller (1,158 against 600) are over, and the ingress and the weight table are within theirs. Per-unit figures of this flow move by up to about 4 % from run to run.

Cycles. A two-patch window at d = 11 holds 2,904 detectors, 2.2 times a one-patch window at the same d and 0.59 times a window at d = 17. At the same noise a job has about 2.2 times the defects of a one-patch job, and the load, the frontier streams of each pass, the peel and the clear grow with them. The number of passes depends on the largest cluster and changes little. A stabilizer round takes about 200 ingress cycles against about 90, and the union-find sweep grows with the bank depth by 2.2 times.

Work items
~~~~~~~~~~

The units were built in this order, and every item is now in the RTL. Each item ended with ``make lint elab`` and its tests. Each was also meant to keep the mem build's generic gate count per unit, with the hierarchy kept, exactly as it was. After ABC these counts moved by a few gates, also in units that the item did not touch, while the counts before ABC stayed the same, so the changed units were checked against their earlier versions with Yosys equivalence at LSX = 0 instead (:doc:`known_issues`).

#. Constants and the LSX parameter. ``mq_defs.vh`` as above and LSX on every module. Each use of MQ_SLOTS and MQ_ROWS that means the one-patch shape (the row stride, the ingress walk, HALF_ROWS of the weight table, the rows per radius bank) moves to MQ_PATCH_SLOTS or MQ_PATCH_ROWS. The lsx build then has the two-patch RAM shapes and decodes one patch with the layer stride of 132 and the results of today. Tests: all of ``make test``, and ``make sram`` for both builds.
#. Geometry functions. ``mq_layer_modes``, mq_neighbour with modes, ``merge`` and ``job_measured``, mq_vaddr and mq_far_offset by stride, mq_data_qubit by role. Tests: a unit test that compares every function at d = 3 to 11 with the model's ``neighbour_kind``, ``data_qubit`` and ``raster`` for every mode of three layers, every row, slot and direction, and with open top and bottom. It also checks that the far erased bit is taken in exactly the directions where the model's edge replaces a detector, the space merge-boundary edges of layer t_m included.
#. mq_csr. Tests: TWO_PATCHES written and read in the lsx build, refused in the mem build and while BUSY, WEIGHT_ADDR ranges of both roles.
#. mq_merge_ctrl with a bound checker, wired in mq_decoder under LSX and listed in ``mq_lsx.f`` only. Tests: a unit test of the header table in every state, BAD_MERGE at R - 1, the clamped layers at lines around t_m and t_s, CORR pulses, the due window against ``job_commit_layers``, clear by abort, soft reset and FIRST. The checker asserts the state moves only on ``hd_accept``, CORR moves only on ``cf_corr``, one MERGED record per experiment and RAW taken before it.
#. Ingress. Tests: the ingress unit test against the model's history layers of both graphs for XX and ZZ at d = 3 to 11, MERGE and SPLIT on consecutive rounds, a random strip readout, the FINAL parities of both patches, every BAD_MERGE case, and MERGE and SPLIT refused with BAD_KIND in the mem build and in one-patch mode.
#. History. Tests: rows and toggles of both strides in the history unit test, both types in one experiment.
#. Weight table. Tests: APB write and read of every entry of both roles, lane reads against the model's weights on folded and unfolded rows.
#. Growth engine. Tests: the growth unit tests on two-patch windows from the model, with t_m and t_s at every layer of the window and on the commit line, erased eventless detectors, and an overflow that runs the scan. For the merge boundary, a seam ancilla erased in the MERGE packet with uneven weights as in the example under Layer modes, for XX and ZZ, with the defect on either side of the seam. For the fold, windows at d = 7 and d = 11 with defects in rows u and u + 12 of one layer issued back to back, in the first pass and in a later pass, and every radius compared with the model after each pass. The checker that every radius row is zero at the next load runs on the same windows, and a new assertion checks that no radius write of an O job in two-patch mode has mask bits in both halves.
#. Peeler. Tests: the peeler unit test on the same windows against the model's correction, with ``nb_erased`` compared per direction on the erased seam ancillas.
#. Commit filter, window manager and frame. Tests: the commit filter unit test for merge-boundary edges and CORR, then the top-level tests below.
#. Top level, every record bit-exact against the model: ZZ and XX merges at d = 3, 5, 7 and 11, merge and split on consecutive rounds, merge and split at every phase of the window and on the commit line, a pre-merge error on a seam column, an erased seam ancilla in the MERGE packet with the defect on either side, a split with random strip readout, abort and soft reset while merged, and MERGE and SPLIT rejected in the mem build.

Open points. The timing of mq_neighbour with the mode terms is not known, because ``make pnr`` lays out the mem build, where those terms are constants. The design assumes four area revisions of the shared units: masked radius banks with the even and odd entry select, the load's row register, the ingress round RAMs and the history in one RAM. The fold needs the first two, because it relies on writes of one entry or one half and on forwarding by row and entry, and the other two only change the counts above.

Cycle budgets and area
----------------------

The customer's targets at d = 17 and p = 0.1 % are a window's two jobs within 9,061 cycles of the window becoming ready, the logical record within 2,665 cycles of the last readout beat at the 99th percentile, and under 200 kbit of SRAM and 45,000 cells. The phase budgets are estimates for an average job (about 70 defects, 300 touched detectors, 600 frontier visits and ten passes), not targets. ``make perf`` runs the customer's case (10,011 rounds in 108 shots, one round every 533 cycles, noise-derived weights) and measures every phase of every committed job.

The budgets below are those of the second revision, as mean and 99th percentile, and ``make perf`` prints them beside its figures. The figures are those of ``make perf`` on the design with the skipped status parts, the pipelined peeler, the union-find unit of one lane and the settling marks.

=======  ============  =====  ===============  =====================================================
phase    budget        mean   99th percentile  what sets it
=======  ============  =====  ===============  =====================================================
load     150 / 150     104    133              one layer word per read, one flagged detector per
                                               cycle
grow     700 / 1,200   803    1,514            6.0 passes per job at 135.1 cycles each, of which
                                               43.5 are grow visits, and a status part in 3,242 of
                                               the 5,387 passes after a first pass
peel     400 / 750     661    994              about 38 clusters of 3 detectors per job, searched one
                                               after another at about 17 cycles each
clear    100 / 150     84     118              the defect list after a peel
=======  ============  =====  ===============  =====================================================

The same run measured a worst window of 7,293 cycles (mean 3,612), so the throughput target of 9,061 cycles is met, and the largest backlog was 5 layers. The reaction times were 1,437, 2,728 and 2,940 cycles at the 50th, 99th and 100th percentile, so the reaction target of 2,665 cycles at the 99th percentile is missed by 63 cycles. Before the settling marks the same run gave a grow phase of 821 cycles (1,539 at the 99th percentile), passes of 138.1 cycles and reaction times of 1,478, 2,763 and 3,015 cycles. Before the pipelined peeler, with the skipped status parts and the two union lanes, the same run gave a worst window of 11,484 cycles and a reaction time of 5,038 cycles at the 99th percentile, with a peel of 1,744 cycles per job (2,798 at the 99th percentile). The one union lane costs the grow phase about 6 % (773 cycles per job with two lanes).

The slowest grow phase of the run took 2,116 cycles in 9 passes, with 6 status parts, 482 grow visits and a frontier of up to 94 detectors, and its peel took 987 cycles. The ten slowest took 1,531 to 2,116 cycles with 356 to 482 grow visits each, so no job comes near the 47 passes and 7,634 visits measured before the revision, and the grow visits alone use about a quarter of the slowest grow phase. The rest is the status part (one probe per frontier entry and cycle) and the drain, rewake and settle parts (48.0 cycles per pass together: drain 39.6, rewake 7.4 and settle 1.0).

Reaction time. ``make perf`` splits every reaction time at the phases of the basis type's last job: the wait for the jobs ahead of it, its load, its grow phase (from load done), its peel (from grow done), and the time from its peel to the LOGICAL record.

==========================  =====  ===============  ============================
part                        mean   99th percentile  in the 99th-percentile shot
==========================  =====  ===============  ============================
wait for the jobs ahead     232    1,540            51
load                        83     120              127
grow                        653    1,532            1,596
peel                        522    896              947
to the LOGICAL record       7      7                7
reaction                                            2,728
==========================  =====  ===============  ============================

With the pipelined peel the wait is no longer the largest part. The 99th-percentile shot waits 51 cycles and then spends 1,596 cycles in the grow phase of its last job (1,631 before the settling marks), so the grow phase sets the reaction time, and a grow phase within its budget of 1,200 cycles at the 99th percentile would meet the target.

The tables above are those of the design before the growth engine's area work was merged in (`Growth engine area`_). On the merged design the same run gives a grow phase of 807 cycles per job on average and 1,518 at the 99th percentile, passes of 135.8 cycles (drain 35.8, rewake 7.4 and settle 1.0), a worst window of 7,295 cycles (mean 3,621), a largest backlog of 4 layers and reaction times of 1,442, 2,726 and 2,948 cycles at the 50th, 99th and 100th percentile. The 99th-percentile shot waits 51 cycles and spends 1,594 cycles in the grow phase of its last job. The load, peel and clear figures do not change.

The peeler's request register (`Search pipeline`_), which the clock needs, adds a cycle to every level of a search. ``make perf`` on the design as it is now gives a peel of 706.7 cycles per job on average and 1,060 at the 99th percentile, a worst window of 7,380 cycles (mean 3,719), a largest backlog of 5 layers and reaction times of 1,505, 2,783 and 3,018 cycles at the 50th, 99th and 100th percentile. The load, grow and clear figures do not change. The 99th-percentile shot is now one that waits 1,597 cycles for the jobs ahead and spends 587 cycles in its grow phase and 523 in its peel.

``make synth`` reports the standard cells of every unit of the mem build at d = 17 with the hierarchy kept, after the flow's own flat synthesis. The second column is the last report before the area revision.

==============  =======  ======  ======  ======
unit            budget   before  cells   flops
==============  =======  ======  ======  ======
ingress         3,000    4,127   1,958   243
weight table    3,000    3,526   3,194   131
growth engine   18,000   34,654  21,580  3,284
union-find      6,000    12,901  12,718  1,371
peeler          4,500    7,482   5,786   732
frame           2,500    3,125   3,017   529
window manager           3,650   3,493   483
history                  1,912   1,274   81
registers                2,233   2,235   352
top glue                 168     168     0
total           42,000   73,778  55,423
==============  =======  ======  ======  ======

The flow's flat synthesis of the same design gives 54,116 cells, of which 44 are regfile macros (30 of 128 x 64, 12 of 64 x 64 and 2 of 32 x 46, 297.9 kbit of capacity for 198.7 kbit of logical RAM), so 54,072 standard cells with 7,138 flip-flops. Before the revision it gave 72,265 standard cells and 83 macros (589.8 kbit). The window manager, the history and the registers share a budget of 5,000 cells and use 7,002. Only the ingress meets its budget. The growth engine came down most, from its radius memory (one masked entry per write and eleven entries per read instead of nine row words) and its load. The union-find unit hardly moved, because the folded banks removed its macro multiplexers but the decide stage added 61 flip-flops per lane, and its walkers, about 1,400 gates per slot, are most of it. In the registers most of the logic is the seven 32-bit saturating counters and the read multiplexer, both of which the interface fixes.

After the Pauli frame reader and the area work on the frame, the history and the registers, ``make synth-mem`` gave the following for those units (the other units were unchanged, and their figures moved within the flow's run-to-run spread). The budget of the window manager, the history and the registers together is 6,500 cells.

==============  =======  ======  ======  ======
unit            budget   before  cells   flops
==============  =======  ======  ======  ======
frame           2,500    3,017   2,141   229
history                  1,274   1,131   81
registers                2,235   2,290   357
window manager           3,493   3,584   483
==============  =======  ======  ======  ======

The frame includes the reader and its 19-word RAM, and it meets its budget. The three units that share 6,500 cells come to 7,005, so that budget is missed by 505 cells. The registers grew by the reader's decode and the FRAME_DATA path, and the ripple chains and the shared clear did not win back in the flow what they won in a synthesis of the unit alone (2,153 cells there). The flat synthesis gave 53,371 standard cells, 6,843 flip-flops and 45 macros (30 of 128 x 64, 12 of 64 x 64 and 3 of 32 x 46, 299.3 kbit of capacity).

The union-find unit was then rebuilt with one union lane (see "Revised units"). ``make synth-mem`` of that design gives the union-find unit 7,781 cells with 861 flip-flops, 781 over its budget of 7,000 in the second revision, on the design before the frame reader and the work on the frame, the history and the registers above. The flat synthesis of that run gives 49,485 standard cells with 6,642 flip-flops and the same 44 macros.

``make synth-mem`` of the design as it is now, with the skipped status parts, the pipelined peeler, the union-find unit of one lane and the frame reader, gives 54,131 standard cells with 7,618 flip-flops after the flow's flat synthesis and 45 regfile macros, and by unit with the hierarchy kept, against the budgets of the second revision:

==============  =======  ======  ======
unit            budget   cells   flops
==============  =======  ======  ======
ingress         2,000    2,018   243
weight table    3,000    3,161   131
growth engine   17,000   21,452  3,286
union-find      7,000    7,879   861
peeler          4,500    11,503  2,054
frame           2,500    2,141   229
window manager  3,000    3,648   483
history         1,500    1,085   81
registers       2,000    2,290   357
top glue                 168     0
total           42,500   55,345
==============  =======  ======  ======

The budgets leave about 2,500 cells of the 45,000 for the flow's buffers. Only the frame and the history meet theirs. The pipelined peeler holds about 2,000 flip-flops of entries in flight and takes back most of what the union-find unit gave up.

Area of the control units. ``make synth-unit UNIT=<instance>`` maps one unit of the mem build at d = 17 as ``make synth`` maps it, with the macros as black boxes, but without the flow's flat synthesis of the whole block. On the RTL before this work its figures were within 2 % of those of ``make synth``, either way. The work below changed the window manager, the registers and the weight table, and left the ingress, the history and the frame as they were, so their figures show the spread between runs.

==============  =======  ======  ======  ============  ===========
unit            budget   before  after   flops before  flops after
==============  =======  ======  ======  ============  ===========
window manager           3,642   3,070   483           419
registers                2,330   2,298   357           357
history                  1,105   1,137   81            81
three together  6,500    7,077   6,505
weight table    3,000    3,147   2,778   131           111
ingress         2,000    2,003   2,020   243           243
frame           2,500    2,189   2,148   229           229
==============  =======  ======  ======  ============  ===========

With ``UNIT_FLAT=0`` the window manager splits into its own logic (917 cells with 138 flip-flops before, 692 with 99 after), the job queue (2,094 with 294, then 1,655 with 269) and the commit filter (793 with 51, then 754 with 51). The window latency of MAX_WINDOW_CYCLES is about 950 cells of the job queue, measured by tying its value to zero, and the interface fixes it (see `Window manager`_). The ingress splits into its own logic (1,195 cells with 182 flip-flops), the walk (558 with 49), the round RAMs' row logic (252) and the header checks (217), 2,222 in all, because kept instances are not optimized across their ports. Most of the registers are the counters, about 1,430 cells by the same method. In the lsx build at D_MAX = 11, ``make synth-unit SYNTH_BUILD=lsx`` gives the window manager 4,182 cells before and 3,663 after, the registers 2,374 and 2,357, and the weight table 3,341 and 3,167.

The cuts that held up are the ripple chains and down counters of the job queue and the sequencer, the held layers taken from the commit lines, one SEQ register, the abort code and round read from the ingress, the fast path of ``mq_data_qubit_role`` in one patch, and in the weight table the word address by row at d = 17, the accessed field alone held and the lane addresses shared by parity pair. Other rewrites that keep the logic the same moved the count by up to 100 cells either way, for example a ripple compare of the round in the ingress header (+102) or a ripple defect count in the ingress (+72), so they were not kept. The three units that share 6,500 cells reach it only within that spread, and the ingress stays at its budget, as :doc:`known_issues` lists.

Area of the design as it is now. ``make synth-mem`` on the design with the tree walk, the settling marks and the area cuts of the growth engine, the peeler and the control units gives 50,930 standard cells with 6,974 flip-flops after the flow's flat synthesis, and 45 regfile macros of 299.3 kbit. By unit with the hierarchy kept, against the budgets of the second revision:

==============  =======  ======  ======  ======
unit            budget   before  cells   flops
==============  =======  ======  ======  ======
ingress         2,000    2,018   1,982   243
weight table    3,000    3,161   2,765   111
growth engine   17,000   21,452  19,042  2,853
union-find      7,000    7,879   7,955   861
peeler          4,500    11,503  11,969  1,925
frame           2,500    2,141   2,052   229
window manager  3,000    3,648   3,056   419
history         1,500    1,085   1,208   81
registers       2,000    2,290   2,304   357
top glue                 168     168     0
total           42,500   55,345  52,501
==============  =======  ======  ======  ======

The second column is the run before this work. The total of 45,000 cells is missed by 5,930 cells after the flat synthesis. The ingress, the weight table and the frame meet their budgets. The window manager, the history and the registers come to 6,568 against their shared 6,500, and the union-find unit did not change (its figure moves by about 80 cells between runs). The growth engine came down by 2,410 cells and is 2,042 over its budget. The peeler holds the tree walk (about 1,100 cells) and the cuts of its pipelines, and it is 7,469 over, the largest single miss. The history's RTL did not change, so its 123 more cells are the spread of the flow.

The request register of the peeler's neighbourhood reads and the peeler's own locate in the growth issue (`Search pipeline`_ and `Growth engine area`_) were added after this table for the clock. On the design as it is now ``make synth-mem`` gives 51,709 standard cells with 7,051 flip-flops after the flat synthesis, and by unit the peeler 12,120 (1,999 flip-flops), the growth engine 19,320, the union-find unit 7,854 and 52,922 in all, and ``make timing-mem`` meets setup before placement with 319.6 ps of slack.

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
