Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete cases through it and reported only the faults they could show. Every finding below changed the design. The last column names the test or run that covers it, or says why it cannot run yet. A run that measures a missed target is listed in :doc:`known_issues` with its figure.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A lone defect a with w(a, b) = 2, w(b, c) = 1 and a boundary edge of weight 4 at c. Unit steps absorb b at step 2 and c at step 3, but a next step taken from a's edges alone (s = 4) let c join late with radius 0, and a's weight-10 edges grew. Erased neighbours failed the same way.
     - serious
     - Settle part: every detector that joined or woke in a pass offers its shares with the final radii. Shares are halved only toward detectors of a cluster.
     - top_pass_step, top_pass_step_erased, top_weighted_random (RTL against the model's unit steps)
   * - 2
     - A final readout one round after window k became ready makes a last window of d + 1 layers at d = 17, all committed, but the commit buffer held d rounds and a round record was lost.
     - serious
     - Commit buffer of 2d rounds.
     - top_final_phase (the final round at every phase of the window, every FRAME record checked)
   * - 3
     - A burst grows one odd cluster past the touched list. Its outer detectors are on no list, so it stays odd with nothing to grow and passes repeat forever.
     - serious
     - After a touched-list overflow, the status part and the clear sweep the radius memory's flag bits. A job watchdog ends any job past its limit with an error record.
     - growth_dense (unit test of the slow path), top_watchdog (both jobs of a window end by the watchdog, with empty FRAME records and ERROR records), top_touched_overflow_d17 (a burst of 1,022 cluster detectors overflows the touched list). No top-level test aims at a frontier overflow.
   * - 4
     - A window completed by the final layer was decoded as an ordinary window plus a d-layer job (about 2,460 cycles), and a final readout just after an other-type job started waited a whole job.
     - serious
     - The window holding the final layer is the last window. An other-type job that has not begun its peel is preempted and requeued. The logical record goes out before the last job's FRAME records.
     - top_preempt, top_final_phase, make perf (the final readout at every phase of the window at d = 17)
   * - 5
     - One union-find read port for both lanes had to serve 1,100 to 2,600 reads per job inside an 800-cycle grow budget.
     - serious
     - Two banks by address parity, a last-root hint per frontier entry, grow budget of 1,100 cycles.
     - uf_d17 and uf_d11 (both lanes and status finds colliding), make perf (cycles per phase)
   * - 6
     - A soft reset during a stalled five-beat record dropped TVALID without TLAST, and one during an incoming round made the ingress read a data beat as a header.
     - serious
     - Soft reset waits for packet boundaries on both streams and reports completion in a status bit.
     - top_soft_reset_ingress, top_soft_reset_output (then an access in the first cycle after)
   * - 7
     - Mapped onto the fixed fakeram shapes, the memories come to 204 to 220 kbit, and the plan left out the larger commit buffer, tags and queues.
     - serious
     - The target counts the logical bits of the RAM wrappers, and the README reports the macro capacity beside it. Every memory has a budget.
     - make sram on the elaborated mem build
   * - 8
     - A closed top for the other type's last window turns one measurement error in the last round into a top-layer defect that must reach a space boundary, writing spurious flips.
     - minor
     - Only the basis type's last window is closed.
     - top_last_window_open (a measurement error in the last round, RTL against the model)
   * - 9
     - Shares halved for boundary edges and edges to free detectors made passes of 4, 2, 1, 1 where one pass of 8 would do.
     - minor
     - Full remaining weight where the far side cannot grow.
     - model_random_windows (the pass rule against unit steps), make perf with ``PERF_ARGS=+growth_stats`` (passes per job)
   * - 10
     - 300 touched entries through one port take at least 300 cycles, not 200.
     - minor
     - Clear budget of 300 cycles.
     - growth_clear (clear leaves nothing behind), make perf (cycles per phase)
   * - 11
     - An erased detector that no cluster reaches kept its flag into the next job at the same address.
     - minor
     - Every entry the load writes goes into the touched list.
     - top_erasure_leak (erasure in one type, then a job of the other type at the same address)
   * - 12
     - Letting the peel finish after an abort would flip the frame and toggle history bits of a history being emptied.
     - minor
     - The commit filter and the records stop at once, the job goes to its clear, and the ingress waits for the clear.
     - top_abort_phases (abort in every phase under traffic)
   * - 13
     - A backlog limit above d + 1 can never trigger.
     - minor
     - Limits above d are refused with PSLVERR, and a history-full status bit shows a stall.
     - top_registers
   * - 14
     - Corner detectors have three boundary edges (two space edges and the open time boundary), one more than the plan allowed.
     - minor
     - The bound is three.
     - top_corners (defects at the four corners in the top layer of a non-final window)
   * - 15
     - After a truncated round the rest of an over-long round was read as headers, and an abort after a truncated round counted twice.
     - minor
     - After any error the ingress discards beats through TLAST.
     - top_truncated_round, top_overlong_round (each followed by an ABORT and a new experiment)

Second review
-------------

A second reading of the plan found six more cases. Each held for the plan as it then stood.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 16
     - lsx, ZZ merge at round m. An X error on a qubit of patch A's column d - 1, five rounds earlier, was matched to the seam-side boundary and recorded in the frame. The qubit stays flipped, so the raw merged parity is inverted, and the controller added only corrections crossing into the merged layer.
     - serious
     - The merged parity also adds the measured type's flips committed before the merge on the seam columns d - 1 and d + 1 (:doc:`decoder`, lattice-surgery build).
     - top_lsx_seam_error_xx_d3 and top_lsx_seam_error_zz_d5 (a flip on column d - 1 or d + 1 before the merge, every record bit-exact and the MERGED record equal to the sampler's truth), and model_surgery_corr, which checks the commit rules of CORR at d = 7.
   * - 17
     - lsx split. The weight-two seam plaquettes were weight four while merged. Their strip qubits are read out at random at the split, and XOR with the previous raw round alone gives false defects, about five per split at d = 11. A Pauli-frame sampler shows zeros there and hides it.
     - serious
     - The strip readout travels in the split round and enters the seam plaquettes' events and the logical operators that crossed the strip. The sampler draws random values for such outcomes.
     - top_lsx_split_strip (random strip readout at the split, with a flipped strip readout or strip preparation in some shots, in both bases, every record bit-exact and the results equal to the sampler's truth).
   * - 18
     - An abort during a stalled six-beat record: stopping at once drops TVALID before its handshake or ends the record without TLAST, and flips of the aborted job stay in the commit buffer for the next experiment.
     - serious
     - On abort the record in progress ends at its TLAST, queued records are dropped, the commit buffer is emptied and then the ABORT record is sent (:doc:`interface`, errors and abort).
     - top_abort_stalled_record
   * - 19
     - At d = 17 a burst joins 2,000 detectors into one cluster, and the peeler had no memory for its search order within the SRAM budget.
     - serious
     - The peeler borrows the frontier RAM as its search list (1,024 detectors). A cluster that overflows it is searched again with links kept in the vertex words.
     - peeler_sl4 (search list cut to four words, so every cluster overflows it), top_touched_overflow_d17 (a cluster of 1,022 detectors at d = 17)
   * - 20
     - A FIRST header 533 cycles after a final readout, while the last jobs still run. Clearing the one frame and accumulator at the header corrupts the old outcome, and clearing later mixes a short new experiment into the old accumulators.
     - serious
     - The ingress holds TREADY low at a FIRST header until every record of the previous experiment has been sent (:doc:`interface`, ingress stream).
     - top_back_to_back
   * - 21
     - At d = 17 a final readout one round after a window became ready meets a running observable job with about 1,400 cycles left, and with defect-count spread more than 1% of shots miss the 2,665-cycle reaction target.
     - serious
     - The peel clears each detector's work-memory entries as it retires it, and the clear after a peel walks only the defect list (:doc:`microarchitecture`, revised units).
     - make perf, whose shots put the final readout at every phase of the window (the target is still missed, see :doc:`known_issues`)

Review of the revision for throughput
-------------------------------------

After the first build missed its cycle and area targets, a reviewer read the requirements and the revised budgets and changes, and showed five more faults. Each changed the revision.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 22
     - A lone defect a grows into a, b and c with the boundary edge at c. A walk that clears as it retires has already cleared c and b when a turns out odd, so the path c, b, a would be read from cleared words. Clearing also erases the reached mark, so a second defect of a peeled cluster would start a new search.
     - serious
     - The search counts the cluster's defects, and an odd cluster flips the parity of its boundary detector before the walk. A defect whose radius word is already cleared starts no search.
     - top_lone_boundary_d5 and top_lone_boundary_d17 (a space boundary through three or four detectors, the open top through 7 or 19), the peeler unit cases for both and for a second defect met after the first cluster's clearing started
   * - 23
     - Every lane visit reads seven of the nine radius banks, so two visits go together only when they read the same rows, and the weight table takes one request per cycle. The grow budget had assumed two visits per cycle.
     - serious
     - Grow budget of 800 cycles with at least one visit per cycle. The reaction case was recomputed with the last window of d + j layers.
     - make perf (cycles per phase). One visit per cycle is built, two are not.
   * - 24
     - The area budget named a mechanism only for the ingress, which left about 57 k cells.
     - serious
     - A mechanism and a budget per unit, 42 k in all.
     - make synth (cells by unit)
   * - 25
     - About 300 detectors each need a tree write, a walk read and a clear write through one raw port, so a 300-cycle peel with clearing is out of reach.
     - minor
     - The peeler uses both union-find banks, and the peel budget is 500 cycles.
     - make perf (peel cycles per job)
   * - 26
     - A burst that overflows the touched list leaves later defects off the defect list, and a peel that starts only from the list never corrects them.
     - serious
     - After a touched-list overflow during the load, that job's peel takes its start points from a scan of the radius memory's defect bits.
     - top_touched_overflow_d17 (1,022 cluster detectors and a later pair), the peeler unit windows marked as overflowed

Review of the revised units
---------------------------

The revised organization of every changed unit was written into :doc:`microarchitecture` and read, together with the requirements, by a reviewer who had no part in it. Six cases were shown.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 27
     - Dense first pass at d = 17 with every slot of rows 4 and 5 in layers 10 and 11 loaded: two visits of one lane queue ten rechecks for eight places, so a dropped recheck leaves a complete detector growing, and a held lane deadlocks.
     - serious
     - Not a fault of the design as built. The lane's edge emitter fills the recheck queue, one entry with each edge, and holds the edge while the queue is full. The queue drains through the issue, which needs no credit for it.
     - growth_block (the dense block, weights 1 and 2, radii and grown edges against the model), growth_recheck_hold (a queue of two entries, which must hold a recheck), the lane checker's assertions
   * - 28
     - Both lanes join root 40 (size 5). If the lock were released with the last write and the other lane decided from a word that missed that write, the root would end at size 6 with 7 members.
     - serious
     - The commit stage's new root word is forwarded into the oldest slot's decision in the cycle it is written, so the next grant builds on it.
     - uf_d17 and uf_d11 (joins into one cluster from both lanes in the same cycle and in consecutive cycles), the union-find checker (root sizes never shrink, links land on roots), the forest checker
   * - 29
     - After a touched-list overflow, the scan takes every free neighbourhood-read cycle, so queued radius clears never get their read, and a lost clear leaves a peeled defect that starts a second search.
     - serious
     - The scan holds while any queued clear has not had its free cycle.
     - peeler_sl512 (a cluster cleared while the overflow scan runs), the growth checker's queue-overflow assertion
   * - 30
     - The last root r and an erased detector e outside every cluster share a radius row. The clear phase zeroes the row while the write-back of rc(r) is in flight, and the write-back restores e's erased bit for the next job.
     - serious
     - peel_done waits for ``rc_idle`` (the clear queue is empty and its last write-back has landed). A clear after an abort also waits for peel_done.
     - peeler_sl512 (windows with a delayed ``rc_idle``, and the last root in the row of an erased detector), the peeler checker, and a checker in every top-level test that every radius row is zero when a load starts. No test times an abort into the walk.
   * - 31
     - X basis at d = 3, first experiment after reset: the final walk takes data row -1 from a shift register that was never cleared.
     - serious
     - Not a fault of the design as built. Every walk start clears the shift register and the kept columns. The text was fixed.
     - top_reset_state_d3_x, top_reset_state_d5_x, top_truncated_final, the ingress checker's assertion that row -1 reads zero
   * - 32
     - The 2d boundary DIAG entries of a type at d = 17 do not fit in the north fields of row 0.
     - minor
     - Not a fault of the layout as built. Only d entries per type go to row 0, because a detector owns the other d in its DNW or DNE field.
     - top_weight_table and top_lsx_weight_table (every WEIGHT_ADDR entry written and read back at d = 17 and d = 11)

Review of the area revision
---------------------------

The area revision (radius memory and lanes, load, status answers, list RAMs, union-find banks and lanes, peeler, history, ingress rounds, weight table, frame) was written into :doc:`microarchitecture` before its RTL and read by a reviewer who had only the requirements and that text. A second reviewer read the changes made after the first review.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 33
     - The grow visit of y is issued in cycle t and a recheck of y, queued by an earlier visit of its neighbour, in cycle t + 1. The recheck reads y's entry before the grow visit's write lands, finds y complete and writes the radius from before the step.
     - minor
     - The issue holds a recheck for one cycle when the visit one stage ahead is a grow visit of the same detector. The memory then merges the step.
     - The growth checker's assertion that no lane write lowers a radius and the radius comparison with the model in every growth unit test. No test is known to produce this timing: a run of 40 seeds of dense random windows at d = 5, 7 and 9 (9.9 million cycles, not in the suite) found no lowered radius before the change either.
   * - 34
     - At d = 5 after a run at d = 17, slots 2 to 7 of the ingress's Z round RAM keep old outcomes, and a FIRST round with Z as the basis would send them as events and count them in CNT_DEFECTS.
     - minor
     - Not a fault of the RTL as built, which masks Z events to the live slots as well as erasures. The text said only erasures and was fixed.
     - Every top-level test compares CNT_DEFECTS with the model at the end of its run, and the tests start from random RAM contents.
   * - 35
     - At d = 17 the last X row and the last Z row read word 18 of an 18-word round RAM.
     - minor
     - Not a fault of the RTL as built. The X read stops at the last row and the Z read at the wrap, so no read leaves the RAM.
     - The reads are gated in mq_ingress. No assertion checks the address range of the RAM wrappers.
   * - 36
     - The area and macro figures in the text predate the revision, and the missed cell target is not listed.
     - minor
     - make sram and make synth were run on the revised RTL, the figures replaced and the cell target listed in :doc:`known_issues`.
     - make sram, make synth
   * - 37
     - Two unions of one lane from detector a. U1 merges root R into S and its slot is freed at cycle g. U2 arrives at g + 4, and its walker starts from U1's start hint, which still shows R as a root, and misses the write of R at g + 2, so U2 could write R back as a root.
     - serious
     - Not a fault of the RTL as built. A start hint carries a word only while its source slot is still occupied and its walker is live, and a walker placed from a freed slot reads its address again. The text left out that condition and was fixed.
     - uf_d17 and uf_d11 replay the case 276 times in three shapes with the forest and union-find checkers bound, and fail unless hints after a freed slot and a moved root were taken. With the condition removed by hand, uf_d17 failed at its first replay.
   * - 38
     - The text counts 80 macros (66 of 128 x 64) for the mem build, while its own memory organization gives 44.
     - minor
     - The count predated the folded union-find and list RAMs. make sram on the revised RTL gives 44 macros (30 of 128 x 64, 12 of 64 x 64, 2 of 32 x 46, 297.9 kbit), and the text was fixed.
     - make sram

Review of the two-patch specification
-------------------------------------

The two-patch mode of the lsx build was specified in :doc:`decoder` and :doc:`interface` and read by a reviewer who had only the requirements and that text. The rules were fixed in the specification and in the reference model. No RTL implements the mode yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 39
     - d = 3, XX merge, X basis, R = 9, t_m = 2, t_s = 6: a Z error on (2, 2) after the first CNOT step of round 5, the last merged round. Only A's plaquette (2, 2) sees it, because the seam plaquette that shares the qubit is not measured in round 6. The diagonal that stands for the fault ends on that missing detector, so the defect has no edge of its own, and the peel flips (0, 0) and (1, 1), which is a logical error of A.
     - serious
     - Seam-end diagonal: a diagonal from the last merged layer whose far end is a seam plaquette not measured in the split round is a boundary edge of the lower detector, with the BULK DIAG weight of its data qubit, committed like a space-boundary edge and never toggling CORR. A detector still has at most five boundary edges.
     - model_surgery (the case and its mirror on B), model_surgery_faults (every single circuit fault at d = 3 and 5, both merge types and bases, merges of 1 to 4 rounds). top_lsx_seam_error_xx_d3 and top_lsx_seam_error_zz_d5 wait for the RTL.
   * - 40
     - With a merge of one round (t_s = t_m + 1) a seam measurement error in round t_m gives no event at all, and with two rounds it looks like one in round t_m + 1, so the merged parity cannot be right. The text promised it was.
     - minor
     - :doc:`decoder` states the limit: k faults at the seam need t_s - t_m >= 2k + 1. Tests that expect the true merged parity under seam faults use longer merges, and short merges are checked against the model only.
     - model_surgery (the three cases against the model), the two-patch testbench's truth check
   * - 41
     - At d = 11, two patches, XX: WEIGHT_ADDR with b = 20 is accepted, then MERGE_CFG or DISTANCE is changed, and a WEIGHT_DATA access would use an address that is now out of range.
     - minor
     - Every WEIGHT_DATA access checks WEIGHT_ADDR again against the current DISTANCE and MERGE_CFG. An out-of-range access answers PSLVERR, stores nothing and reads 0.
     - top_registers and top_lsx_registers (the DISTANCE case). The MERGE_CFG case has no test.

Review of the two-patch hardware design
---------------------------------------

The hardware design of the two-patch mode (:doc:`microarchitecture`, two-patch mode) was read by a reviewer who had only the requirements, the specification and that text.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 42
     - d = 3, XX merge: the MERGE packet erases seam ancilla (1, 3) and a defect in layer t_m has merge-boundary NE and SE edges. The design applied the far erased bit only to the downward directions, so NE kept weight 4 instead of 0 and the peel flipped the wrong qubit.
     - serious
     - The far erased bit applies to every merge-boundary edge in every direction, in the lanes, the peel neighbour mask and ``nb_erased``.
     - growth_lsx_merge_boundary and peeler_lsx_sl512 (the erased seam ancilla with uneven weights, the defect on either side, XX and ZZ), and top_lsx_erased_seam_xx_d3 and top_lsx_erased_seam_zz_d5 at the top level.
   * - 43
     - d = 11, an O job with defects in rows 2 and 14 of one layer, which share a folded radius word. Lane 0 writes the word, lane 1 reads it before the write lands, and forwarding matched on the unfolded row misses it, so lane 1's whole-word write-back restores the old radius.
     - serious
     - Every write of a folded word carries the mask of its own entries, and forwarding and snooping match on the folded word.
     - growth_lsx_fold (defects in rows u and u + 12 issued back to back at d = 7 and 11, in the first and in later passes, every radius compared after each pass) and the growth checker's assertion that no O radius write has mask bits in both halves.

Review of the two-patch mode as built
-------------------------------------

After the two-patch units were built, the section of :doc:`microarchitecture` on the two-patch mode, with the details added while building it, was read by a reviewer who had only the requirements and that text. The three findings were each checked against the specification, the model and the RTL. None is a fault of the design as built, and two showed gaps in the text, which were closed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 44
     - d = 3, MERGE on the last round that a window commits, a seam ancilla misread in rounds t_m and t_m + 2. The job that commits t_m pairs the detector of layer t_m + 1 upward, so it sends the MERGED record without that edge, and the next job was taken to commit the merge-boundary DN from its layer 0 and toggle CORR after the record.
     - serious as reported, not a fault
     - None in the RTL. Every merge-boundary edge has its lower layer at t_m, and the window that commits t_m holds t_m + 1 (:doc:`decoder`, lattice-surgery build), so that job decides every edge that enters CORR. A later job's layer 0 has no downward edges. Which way a tie of two equal matchings goes with two faults at d = 3 is a decoding choice that the model makes the same way. The text now says why CORR is complete at the record.
     - The new assertion a_no_corr_after_merged in the merge controller's checker (no CORR pulse after the MERGED record) in every two-patch test, model_surgery_corr (merge rounds on the commit line and one to three rounds below it at d = 7), and top_lsx_merge_phases_d3 and top_lsx_merge_phases_d5.
   * - 45
     - d = 3, MERGE at round 5, SPLIT at round 6, line 3, seam ancilla erased. The text let only a merge-boundary DN toggle its detector on the commit line, so the event under a committed merge-boundary DNW or DNE would stay in the history and be corrected twice.
     - serious as reported, a gap in the text
     - The RTL and the model already toggle the detector for all three downward merge-boundary directions, as the commit table of :doc:`decoder` gives. The text now names DNW and DNE too.
     - commit_filter (merge-boundary edges from the model's windows against the commit rules), top_lsx_erased_seam_xx_d3 and top_lsx_erased_seam_zz_d5, every record bit-exact.
   * - 46
     - The example of the text (d = 3, t_m = 4, t_s = 7) at line 9: both layer values clamp to -1, so layer -1 reads as FIRST MERGED although it is split, and layer 0 was taken to get diagonal merge-boundary edges.
     - serious as reported, not a fault
     - None in the RTL. Layer 0 of a window has no downward edges, so no edge takes the mode of layer -1. The text now says so.
     - top_lsx_merge_phases_d3 and top_lsx_merge_phases_d5 (windows after the split), top_lsx_merge_consecutive, bit-exact against the model, which takes the modes from absolute rounds.

Review of the second revision
-----------------------------

The second revision of the architecture (pipelined peel, cheaper passes, area) was read by a reviewer who had the requirements and the plan, with this specification for the facts of the built design.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 47
     - Search list r, a (parent r), b (parent r), c (parent a), defects r and c. The pass emits (c, a), moves the pending-parent register to r at b and writes a's toggle, but a's read went out a cycle earlier and returns the old parity, so (a, r) is lost and r is left odd in an even cluster.
     - serious
     - Every pending-parent write marks the entries of the pass window with the same address, and an entry whose read goes out while such a write waits in the write buffer marks itself. The toggle has a bit of its own in the vertex word, and the boundary flip is a compare of the list index, so no write can overwrite it.
     - peeler_sl512, peeler_sl128 and peeler_lsx_sl512 (the shape "search list r, a, b, c with parents -, r, r, a and defects r and c" at d = 5 and d = 17, the bench fails unless some toggle and some claim were forwarded to a read in flight, and the checker asserts that every root ends even), every correction against the model, and top_peel_pending_parent (the same cluster at the top level, both types, with c beside a by a space edge and by a diagonal, the correction (c, a) and (a, r) with no boundary path).
   * - 48
     - The slowest job measured before the revision ran 47 passes and 7,634 grow visits. At one visit per cycle that is 7,634 cycles plus sequencing and a peel of at least one cycle per detector, which leaves almost nothing of the 9,061-cycle window for the other job.
     - serious
     - ``make perf`` prints the ten slowest grow phases with their passes, status parts, grow visits, frontier peak and cycles by part, so the worst window can be explained by figures. A pass skips its status part after a pass that stopped no cluster and cleared no flag, and the grow part hands over to the drain as soon as its stream is empty. Visiting fewer detectors per pass or two neighbouring entries per read was not built.
     - ``make perf``, worst window and the slowest grow phases. It measured a worst window of 11,484 cycles, set by the peel, and a slowest grow phase of 1,995 cycles with 9 passes and 509 grow visits (:doc:`microarchitecture`, cycle budgets and area). The window target is still missed (:doc:`known_issues`).
   * - 49
     - Searching one cluster while the previous one's pass runs needs an issue read, an append, a pass read and a parity write on a one-read one-write list RAM, and a 13-bit address with a parent index, a direction and a parity bit does not fit two to a 52-bit row. A second list RAM would take the SRAM over 200 kbit.
     - serious
     - The search issues from a four-entry issue queue in flip-flops that the claim stage fills, and the list takes only the append (or the defect-bit rewrite) and the pass read in a cycle, through a read port of its own during the peel. The entry holds the coordinates, the parent direction and the defect bit (19 bits), and the toggles live in the vertex words. The list keeps all 512 entries, and a larger cluster takes the slow path.
     - make perf (peel cycles per job and the INFO peeler line with the cluster sizes and the clusters over the list), peeler_sl128 (slow path on the unit bench), top_touched_overflow_d17 (bursts of 955 and 1,037 cluster detectors on the slow path at the top level), top_peel_large_cluster (clusters of more than 1,100 detectors in both types, two of them over the list).
   * - 50
     - The union-find unit's budget of 7,000 cells is below the logic outside its walkers. Of its 12,718 cells about 5,600 are the four walker slots, so the lock table, the decide and commit stages, the forwarding and the bank ports alone come to more than 7,000, and one slot per lane drops the joins to 0.12 per cycle.
     - serious
     - The unit was broken down by part before the organization was chosen (:doc:`microarchitecture`, union-find unit). One union lane of two slots now serves both union ports, so the second lane, its walkers and the lock table are gone, and the status engines issue a new find's first read on arrival and keep three slots instead of four. One slot would have met the budget but cost the grow phase 21 %, so the unit stays over 7,000 (:doc:`known_issues`).
     - The union-find row of ``make synth``, the joins and merges per cycle on the summary line of ``make unit-uf-d17``, and the grow phase and union-port waits of ``make perf PERF_ARGS="--total-rounds 500 +growth_stats"``.
   * - 51
     - A frame read of 32 data qubits needs their X-graph and Z-graph flips, 64 bits, which takes two APB accesses. A FRAME record sent between the two would give one read from two states of the frame.
     - minor
     - FRAME_DATA returns 16 qubits, the X-graph flips in bits 15:0 and the Z-graph flips in bits 31:16 (:doc:`interface`, registers). The frame unit keeps both halves of a group in one RAM word, so a read is one RAM read (:doc:`microarchitecture`, frame unit).
     - top_frame_reader (frame reads while a window's FRAME records are sent, at the top level) and the frame unit test, which reads the frame at random cycles during FRAME runs with a stalling stream and checks every read against the records taken before it.

Review of the skipped status parts
----------------------------------

The text on skipped status parts and on the grow-to-drain hand-over (:doc:`microarchitecture`, growth engine) was read by one reviewer who had only the requirements and that text. Each finding was checked against the RTL. None is a fault of the RTL as built, and each changed the text.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 52
     - A free detector y joins an odd cluster with a delta of 0 and is complete as soon as it joins, and its join is listed last, so only the settle part after the drain retires it. The text took the verdict after the drain, so that retirement would fall outside the counted events, the next status part would be skipped and y would grow with its flag clear.
     - serious as reported, a gap in the text
     - None in the RTL. The verdict is taken at the end of the settle part, once the settle stream is done and the lanes are empty, and a retirement in the verdict cycle counts too. The text now says so.
     - ``a_status_skip_safe`` in the growth checker, in every growth and top-level test, and every radius compared with the model. No directed test builds this join.
   * - 53
     - The status part writes its answers back in the order they arrive from the two banks, so a find from an older root can swap two entries. A skipped status part keeps the old order, which the text claimed was the same, and the reviewer took the grow order to change which root survives a tie and so the peeler's corrections.
     - serious as reported, not a fault
     - None in the RTL. The step is never larger than the pass rule's, so every step reaches the radii of unit steps whatever the order, and the peeler searches from each cluster's lowest-address defect, never from a union-find root. The text now says that the order can differ and why it does not matter.
     - Every growth test and every top-level test, whose radii, grown edges and records are compared bit-exactly with the model.
   * - 54
     - The lane's need, the weight less the far radius, is negative when the far end has grown past this edge's weight. Built at the radius width, it would wrap and leave an edge that is grown looking ungrown.
     - serious as reported, a gap in the text
     - None in the RTL, where the need is signed and two bits wider than a radius. The text now says so.
     - growth_random_d5, growth_random_d7 and growth_dense (random weights up to 15, every radius compared with the model).
   * - 55
     - The figures of the grow phase in the text came from three designs and two ways of counting, for example a worst grow phase of 8,059 cycles and one of 1,676 cycles for the same command.
     - minor
     - The older figures are now labelled with the design they belong to, and the figures of the design as built come from one ``make perf`` run.
     - ``make perf``
   * - 56
     - ``growth_block`` was said to give every first-pass visit five edges to active far ends, and the recheck queue was said never to fill because one emitter and one issue each move one entry per cycle. In fact only the visits of one row and layer grow five such edges, and two emitters feed one issue.
     - minor
     - The text now describes the test as it is and no longer claims that the queue never fills. The hold is covered by its own test.
     - growth_recheck_hold (a queue of two entries, at least one hold required) and the lane checker.
   * - 57
     - The radius-clear paragraph named ``rc_full``, which the port table does not list, and did not give the exact cycles in which a read sees a clear.
     - minor
     - The text now says the port has no full signal and gives the cycles in which a neighbourhood read sees a clear.
     - peeler and growth unit tests (radius clears), the radius memory checker

Review of the pipelined peeler
------------------------------

The organization of the pipelined peeler (:doc:`microarchitecture`, revised units, peeler) was read by a reviewer who had only the requirements and that text, while the RTL was being built. Each finding was checked against the RTL as built. Rows 59 to 64 and 67 describe choices that the text did not state and the RTL already made, and the text now states them. Row 58 stands.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 58
     - A fully grown window at d = 17 with its root in layer 19 next to a space boundary. The breadth-first frontier reaches about 620 entries, above the 496 that the slow path's circular list can hold, so the append waits forever and the peel hangs.
     - serious
     - The frontier of a search cannot be stored outside the list within the SRAM budget. A cluster whose frontier reaches 488 entries in its first run is now peeled by the tree walk, which keeps the tree in the vertex words (rows 74 to 78). A later run of the chunked path still waits at 504 entries, and the checker asserts that it never does.
     - peeler_sl512, where the fully grown d = 17 window with the model's widest search (514 entries) enters the walk with the full list, and peeler_sl32 and peeler_lsx_sl64, whose short lists send 167 and 84 clusters into the walk. A top-level test of the case is not part of this change.
   * - 59
     - A cluster of 400 entries followed by two of 2. The second's search ends while the first is still in its pass, a third search starts and overwrites the parity and boundary registers that the second's pass needs, and a fourth cluster can append into the second's entries.
     - serious as reported, not a fault of the RTL
     - A cluster whose search has ended stays the current search until its pass starts, and the pass copies the cluster's registers at its start, so no new search starts before the handover. The text now says so.
     - peeler_sl512 and peeler_sl128 (random windows and d = 17 windows with clusters of every size, correct against the model), make perf.
   * - 60
     - A cluster of 600 entries on the slow path and a next cluster B. B's start point is checked after run 0's search, B starts between the runs, and the two searches share registers and the circular list.
     - serious as reported, not a fault of the RTL
     - No new cluster starts until the pass of the chunk that holds the root has begun. Start points are evaluated meanwhile with the rule of a first run, so a retired detector reads as claimed. The text now says so.
     - peeler_sl128 (33 clusters over the list among others), peeler_lsx_sl512 (63 clusters over the list), top_touched_overflow_d17.
   * - 61
     - N = 600, entries 88 to 90 the children of entry 40, entry 88 a defect leaf. Run 0's pass ends with entry 40 in the pending-parent register, and the toggle is lost.
     - serious as reported, not a fault of the RTL
     - The register keeps its parent and toggle into the next chunk's pass, and no run touches it. A parent whose children straddle two chunks therefore gets one write at most, or none.
     - peeler_sl128, peeler_lsx_sl512 and the cluster of 4,222 detectors in peeler_sl512, correct against the model.
   * - 62
     - N = 600, entry 40 with children 87 and 88, both defect leaves. A toggle written at the end of run 0's chunk and another from run 1's chunk are both taken as 1, so entry 40 is odd and a chain runs to the root.
     - serious as reported, not a fault of the RTL
     - With the register kept across chunks (row 61), a parent's toggles meet in the register, and a toggle is written to a vertex word only after the parent's last child, so a word never gets a second toggle.
     - as row 61
   * - 63
     - N = 1,200, odd, defects at entries 200, 700 and 900, first boundary detector at entry 50. If later runs rebuild the parity and boundary registers, run 2 finds even parity and the boundary edge is lost.
     - serious as reported, not a fault of the RTL
     - The parity and the boundary registers come from run 0 only. The text now says so.
     - as row 61
   * - 64
     - N = 1,200, first boundary detector at entry 100. Entries 612 and 1,124 share its list index, so a compare of list indices flips them too.
     - serious as reported, not a fault of the RTL
     - The compare uses the entry number within the cluster (13 bits). The text now says so.
     - as row 61
   * - 65
     - A pass window of four entries against an entry that is in flight for six cycles runs the pass at two thirds of an entry per cycle.
     - minor
     - The window has eight entries, for the seven cycles from the list read to the retire. peeler_sl512 measures 1.07 cycles per cluster detector in the pass.
     - peeler_sl512 (cycles per cluster detector of the pass)
   * - 66
     - The entry with a 9-bit parent index and a toggle bit is 29 bits, not 28.
     - minor
     - Text corrected.
     - none needed
   * - 67
     - A claim that waits for its append behind the previous cluster's pass keeps requesting its bank at priority 2, and the pass's toggle read on that bank never wins, so the pass never ends.
     - serious as reported, not a fault of the RTL
     - A claim requests its bank only in a cycle in which its append can go too. The text now says so.
     - peeler_sl512 and peeler_sl128 (appends that wait for the previous pass), make perf.
   * - 68
     - A reset during the peel leaves union-find words, claimed words and radius words behind for the next experiment.
     - minor
     - A reset ends the peel, and the sweep after every reset initializes the work memories before the first round. The text now says so.
     - the peeler testbench's peels cut by a reset and run again (17 to 26 per run), and the top-level reset tests.

Review of the union-find unit with one lane
-------------------------------------------

The union-find unit of :doc:`microarchitecture` with one shared lane was read before its RTL was final by a reviewer who had only the requirements and that text. Each finding was checked against the RTL. None is a fault of the RTL as built, and each showed a gap in the text, which was closed. One of them got a case of its own in the unit testbench.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 69
     - The text's own perf table gives a worst window of 9,228 cycles for the chosen organization, over the customer's 9,061, and the text did not say so. The old unit gave 9,066.
     - serious as reported, a gap in the text
     - The text now gives the worst window of every organization against 9,061. The full run already missed that target before this change, and :doc:`known_issues` lists it with the cost of one lane. With the growth engine that skips status parts, the short run gives 8,649 cycles with one lane and 8,435 with two.
     - ``make perf PERF_ARGS="--total-rounds 500 +growth_stats"`` (worst window and grow phase per organization)
   * - 70
     - A hint taken while the previous walker of a is still walking would leave the new walker stopped on a child word, and decide would link a free detector under a child.
     - serious as reported, a gap in the text
     - None in the RTL. The new walker takes the word and counts as stopped only if the previous walker has stopped and its slot still holds its union, and otherwise reads the address reached. The text now says so.
     - The hint replays of ``uf_d17`` and ``uf_d11`` (second union 1 to 12 cycles after the first), with the forest checker's size check at idle
   * - 71
     - A hint copy, or a take one cycle after the parent write, would miss the write of the cycle before and hand on the old size of the root.
     - serious as reported, a gap in the text
     - None in the RTL. The take and the hint copy both pass the walker's word through the snoop compare of their own cycle, and the commit stage writes the parent word last when both words sit in one bank. The text now says so.
     - The join streams of ``uf_d17`` and ``uf_d11`` (back-to-back joins to one root from both ports), ``a_link_root_size_kept`` and the forest checker's size check at idle
   * - 72
     - Two clusters join one free detector f on consecutive takes. The text's one-cycle wait named only roots as the commit stage's other target, so the second union would take f's free word and overwrite its link.
     - serious as reported, a gap in the text
     - None in the RTL. The wait compares the commit stage's child address with both walkers of the slot, whatever the old word was. The text now names the free detector, and the unit testbench got this case.
     - The shared free far end case of ``uf_d17`` and ``uf_d11`` (28 runs each)
   * - 73
     - A pending path-halving write could land after an abort's clear or a raw write had rewritten its word.
     - serious as reported, a gap in the text
     - None in the RTL. A pending halving write is dropped when the lane goes idle, and the load, the raw ports and the sweep write only while no union is in flight. The text now says so.
     - ``a_raw_while_idle`` and ``a_halve_over_child`` in every simulation, ``top_abort_phases``

Review of the peeler's tree walk
--------------------------------

The sections Peeler, Slow path and Tree walk of :doc:`microarchitecture` were read by a reviewer who had only the requirements and that text, while the walk was being built. Each finding was checked against the RTL. None is a fault of the RTL as built, and each showed a gap in the text, which was closed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 74
     - The last cluster of a job enters the walk after every other candidate has been dropped. The end-of-peel rule names no walk, so ``peel_done`` could rise while the walk still writes vertex words and edges. The same gap would sit between two runs of the chunked slow path.
     - serious as reported, a gap in the text
     - None in the RTL. The search flag of the cluster stays set through the walk and the restart flag between runs, and ``peel_done`` waits for both. The text now says so.
     - ``a_walk_takes_over`` and ``a_done_words_clear`` in peeler_sl32 (167 walks) and peeler_lsx_sl64 (84 walks), and the chunked clusters of peeler_sl128
   * - 75
     - A later run of the chunked path meets a retired detector (word 0) before or at its stop. Read one way the claim waits forever, read another it claims the detector again, and a third reading ends the run before the defect bits of its frontier are rewritten.
     - serious as reported, a gap in the text
     - None in the RTL. From the stop on, a later run drops every far end without a claim write or an append and still issues every entry it appended. The text now states this rule with the case N = 513.
     - ``a_retire_once``, ``a_claim_once_per_run`` and ``a_done_words_clear`` with the 33 chunked clusters of peeler_sl128 and the d = 17 cluster of 4,222 detectors in peeler_sl512, all bit-exact
   * - 76
     - A cluster enters the walk after its first run has counted an odd prefix of its defects. If the walk used those registers, an even cluster would emit a boundary edge it never found, or an odd one would end with an odd root.
     - serious as reported, a gap in the text
     - None in the RTL. The walk keeps its own parity and boundary registers, cleared when it starts. The text now says so.
     - ``a_root_even`` and ``a_walk_odd_has_boundary`` on every walk of peeler_sl32 and peeler_lsx_sl64, with every correction against the model
   * - 77
     - The walk could start while the previous pass still has a retire clear in its write buffer, and the walk had no row in the bank priorities.
     - minor
     - None in the RTL. The walk waits for the pass to be idle, write buffer included. The text now says so and explains why the walk has no row.
     - ``a_walk_runs_alone`` in peeler_sl32 and peeler_lsx_sl64
   * - 78
     - The cost figures did not follow from the text's own step costs (about 18 cycles per visit, not 14), and the worst case named a path-shaped cluster, which never enters the walk.
     - minor
     - The text now gives the measured 17.8 cycles per detector and level, the checked bound of 128 (N + 1)(D + 1) cycles, and the worst case for a cluster that enters the walk (D at most N - 244), with the wait it means for an abort.
     - the walk figures of peeler_sl32 and peeler_lsx_sl64, ``a_walk_level_bounded``

Review of the pass sequencing
-----------------------------

The text on the step rule of the growth engine (pass rule as built) and on the settling marks and the end of the pass in :doc:`microarchitecture` was read by a reviewer who had only the requirements and that text, while the RTL was being built. Each finding was checked against the RTL and the growth testbench. None showed a fault of the RTL, two showed gaps in the text, one corrected an argument, and one is a budget that stays missed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 90
     - The last union of a pass reports a delta of -2, or a wake, in the last cycle of the drain. The verdict taken in that cycle would miss it, so the next pass would skip its status part or its rewake part.
     - serious as reported, a gap in the text
     - None in the RTL. The drain ends only after two cycles in a row with the union-find unit idle and no delta or join presented, and the unit holds ``uf_idle`` low while it presents a delta, so every event of the pass is registered before the verdict. The text now says so, and two assertions check it.
     - ``a_drain_end_no_wake`` and ``a_drain_end_quiet`` in every growth test and top-level test, and ``a_status_skip_safe``, which now also covers a pass that goes from its drain to the next grow part
   * - 91
     - In scan mode the pass would end in the drain without the scan settle part, so a detector completed by a later scan grow visit keeps its flag and grows again in the next pass.
     - serious as reported, a gap in the text
     - None in the RTL. In scan mode, and after an overflow in the pass, the drain goes to the scan settle part as before. The text now says that only a pass outside scan mode ends in the drain.
     - The step rule check after every pass in growth_dense, growth_frontier_full and growth_lsx_scan, which take the slow path, and top_touched_overflow_d17
   * - 92
     - The grow budget of 700 cycles per job on average and 1,200 at the 99th percentile is still missed, and the text gave no figure after the change.
     - serious, not fixed
     - ``make perf PERF_ARGS="--total-rounds 500 +growth_stats"`` gives a grow phase of 793.1 cycles on average and 1,570 at the 99th percentile after the change (811.0 and 1,593 before), and the drain, rewake and settle parts take 48.8 cycles per pass (51.9 before). The text and :doc:`known_issues` give the figures and the miss. The faster options the reviewer lists were not built.
     - ``make perf``
   * - 93
     - The text said that a grow visit which sees a later-visited far end's old radius offers a smaller share, but with a growing far end it offers a larger one (u and v across a weight of 8 after a step of 2, 3 offered where the rule gives 2).
     - minor
     - The text now states what holds: the later visit of an edge sees both ends as they stand after the pass and offers at most the rule's share, and the tracker keeps the smallest share. No check per edge was added.
     - The step rule check after every pass of every growth test, which fails when a step exceeds the rule's smallest share
   * - 94
     - The testbench check as written would fail the first pass of every job, whose step is 0.
     - minor, a gap in the text
     - None in the testbench, which already requires every radius to stay 0 after the first pass. The text now says so.
     - Every growth test


Review of the growth engine's area
----------------------------------

The area work on the growth engine (:doc:`microarchitecture`, growth engine area) was read by a reviewer who had only the requirements and that text, while the RTL was being built. Each finding was checked against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 100
     - With union queues of four, both lanes' queues full and each emitter holding an entry with five or more rechecks, the recheck queues fill. If a recheck needed a union credit, the issue could not send one, the emitters could not pop, and the grow phase would hang.
     - serious as reported, a gap in the text
     - None in the RTL. Marks and rechecks take no union credit and never bring grown edges, so a full recheck queue drains through the issue whatever the union queues hold. The text now says so, and the lane checker asserts it. ``growth_recheck_hold`` now runs recheck queues of two beside union queues of four. A directed case with an erased region in which one visit finishes five or more edges with rechecks in both lanes at once was not added.
     - ``a_uncounted_no_edges`` in every growth and top-level simulation, ``growth_recheck_hold`` (a recheck held in 1 cycle), the testbench's cycle watchdog
   * - 101
     - The union queues of four leave a reaction time of 2,663 cycles at the 99th percentile in a run of 500 rounds, 2 cycles under the 2,665 of the target, and the tail grows with the length of the run. Taking that cut back alone would leave the growth engine about 1,200 cells over its area budget by a flat estimate (the 21,452 cells of make synth less the cells saved by make area).
     - minor as reported
     - The full ``make perf`` run (10,000 rounds) was made with and without the cut. With it the reaction time at the 99th percentile is 2,762 cycles against 2,763 without, the grow phase 825.2 cycles on average against 820.6 and 1,546 at the 99th percentile against 1,539. Both miss the reaction target by about 100 cycles, as the design before this work did, and the text gives both. The cut stays, and :doc:`known_issues` lists its cost. The flat count (``make area AREA_FLAT=1``) later showed that the unit misses its area budget with the cut as well, by about 1,650 cells, because the shared visit pipeline saves far less there than the text first gave.
     - ``make perf PERF_ARGS=+growth_stats``

Review of the control units' area
---------------------------------

The text on the area work of the window manager, the weight table and the register block (:doc:`microarchitecture`, window manager, weight table and register block) was read by a reviewer who had only the requirements and that text. Each finding was checked against the RTL. None is a fault of the RTL as built. Each showed a gap in the text, which was closed, and rows 114 and 115 also concern text that was there before this work.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 110
     - Held layers taken as the rounds accepted less the commit line go wrong if the two counts clear in different cycles, or if a commit of experiment A lands after B's FIRST has cleared them. A spurious backlog interrupt follows, and a hang if the backlog held the ingress.
     - serious as reported, a gap in the text
     - None in the RTL. Both counts clear in one cycle (rst_n, the FIRST handshake, the end of an abort or soft reset), as the removed held counter did, and ``ing_hold`` keeps B's FIRST out until A's last job has committed. The text now says so.
     - The job queue's checker (its own round and line counts), ``top_back_to_back``, ``top_backlog_burst_d7`` and ``top_backlog_burst_d17``
   * - 111
     - The abort's ERROR record reads the ingress's code and round live. A FIRST taken before ``ing_hold`` rises, a hold released before the records leave, or an abort the window manager starts itself would give a wrong record or change TDATA under TVALID.
     - serious as reported, a gap in the text
     - None in the RTL. The ingress opens TREADY for a header only after two idle cycles, when the hold is up, and the hold lasts until the frame is idle after both records. The frame takes a record's fields at the request handshake. A watchdog end sends its own ERROR record. The text now says so, and a_abort_error_held asserts both fields stable from the cycle after ``ing_abort`` to the end of the abort.
     - a_abort_error_held in every simulation, ``top_abort_phases``, ``top_abort_stalled_record``, ``top_malformed``, ``top_truncated_round``, ``top_lsx_merged_abort``
   * - 112
     - The down-counting watchdog idles at zero, its expired value, so an expiry check in the ``load_start`` cycle would end the first job after reset or after an expired job.
     - serious as reported, a gap in the text
     - None in the RTL. The load at ``load_start`` takes priority over the expiry check, as the clear of the earlier count did, so a job expires in the same cycle as before. The text now says so.
     - ``top_watchdog``, ``top_lsx_merged_watchdog``, ``top_lsx_merged_watchdog_seam``, and every other top-level test, in which no job may expire
   * - 113
     - If the readiness count were loaded with 2d in the same convention as the reload with d, a window would become ready one round later than before.
     - minor, a gap in the text
     - None in the RTL. A round counts at ``ing_round_done``, long after the FIRST handshake that loads 2d, so every window is ready with the same round as before. The text now gives the convention.
     - The job queue checker's a_offer_due and its other offer assertions against its own round count, in every top-level test
   * - 114
     - The text said c' equals c in every bulk layer, which is false for the bulk layer below FINAL. A design built from that sentence would read BULK weights for the edges into the final round.
     - minor, text before this work
     - None in the RTL, where the growth engine gives c' from the class of layer t + 1. The text now names the exception.
     - ``weight_table`` (lane reads against the model's weights), ``top_weighted_random``, ``top_weighted_random_d3``
   * - 115
     - In the lsx build the 18-cycle sweep would write the 12-word odd-slot banks past their end, and the sweep length was given per d rather than per build.
     - minor, text before this work
     - None in the RTL, which enables a bank's sweep write only below its own depth. The text now says so and gives 36 cycles for the mem build and 18 for the lsx build, whatever DISTANCE is.
     - The RAM checker's address range assertion, ``top_lsx_weight_table``, ``weight_table``

Review of the peeler's area
---------------------------

The sections Search pipeline and Tree walk of :doc:`microarchitecture`, with the two area cuts that change them (direction flags formed in the answers stage, and a walk with no neighbour logic of its own), were read by a reviewer who had only the requirements and that text. Each finding was checked against the RTL. None is a fault of the RTL as built, and each showed a gap in the text, which was closed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 120
     - The walk scans all ten directions, and the shared far-offset add forms an address for a direction that does not exist. A word there whose parent direction happens to point back would be taken as a child, and the walk would skip the rest of the real detector's subtree.
     - serious as reported, a gap in the text
     - None in the RTL. The shared mq_neighbour_modes also returns the existence and boundary flags of the walk's direction, and the scan reads a word only where the direction exists and is not a boundary, as the walk did with its own instance before. The text now says so.
     - every walk of peeler_sl32 (167 walks) and peeler_lsx_sl64 (84 walks), bit-exact against the model, with ``a_walk_done_words_clear``
   * - 121
     - The text let a walked cluster stop counting as searched when its last edge was emitted, which would let a new cluster start, and drive the shared neighbour logic, while the walk still retires the root.
     - serious as reported, a gap in the text
     - None in the RTL. The search flag is cleared by the walk's done, which comes after the root's retire and once the last edge has left, and the walk is idle in the next cycle. The text now states that end and that no new cluster starts before it.
     - ``a_walk_runs_alone`` and ``a_walk_takes_over`` in peeler_sl32 and peeler_lsx_sl64
   * - 122
     - The text named the claim stage for the shared logic, while the stage table puts it in the stream stage, and the stream's path through it gains a multiplexer.
     - minor
     - The text names the stream stage in mq_peeler_claim, and :doc:`known_issues` lists the longer path among those that synthesis timing must check.
     - ``make timing``, in which no end of the mem build lies within a tenth of the period on the release design
   * - 123
     - The cell and flip-flop figures were two counts for one design and did not show the flag cut, and a d = 17 frontier was given as about 620 in one place and 514 in another.
     - minor
     - Cycles and area now gives one table of the peeler's cells and flip-flops by sub-module before and after the cuts from one script, and the frontier is the model's 514 entries.
     - ``dv/unit/peeler/area.sh``

Review of the peeler's request register
---------------------------------------

The request register in front of the neighbourhood port, with the search pipeline, start points and tree walk sections of :doc:`microarchitecture` around it, was read by a reviewer who had only the requirements, the port's interface and that text. No case gave a wrong correction or claim order. Each finding was checked against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 124
     - A cluster starts with one candidate left in the two-entry start FIFO, and three start points issue in the first cycles, while the issue queue is still empty. The text held no start point for room in the start FIFO, so the second would meet a full FIFO and a defect would be lost.
     - serious as reported, a gap in the text before this work
     - None in the RTL, which issues a start point only while the FIFO can take it and every start point in the front, now five stages. The text states that rule and that the vertex word is read in the issue cycle. A new assertion fails on a push into a full start FIFO, and it fires in peeler_sl512 when the room check allows two more start points.
     - ``a_start_fifo_room`` in every peeler test and top-level test
   * - 125
     - Read literally, "every detector in the front" left out the one in the evaluate stage, so a fifth detector could issue into a full evaluation FIFO.
     - minor, wording before this work
     - None in the RTL, whose count of the front includes the evaluate stage. The text now says so.
     - the FIFO checker (no push into a full FIFO) on the evaluation FIFO in every top-level test
   * - 126
     - The slow path's margin and frontier bound still counted four front stages: five more detectors issued while one waits for its rewrite, at most nine in flight, later runs below 497.
     - minor
     - The counts are now six, ten and 498, still within the 8-entry margin and the 504-entry limit.
     - ``a_later_run_below_limit`` in peeler_sl128 and peeler_sl32
   * - 127
     - A root whose ten grown edges lead to leaves fills the issue queue at one claim per cycle, so the issue, at four detectors in six cycles, sets the pace there. The text said the stream always does.
     - minor, performance only
     - The text now names that case. The peel cost of the register is measured, not argued.
     - peeler testbench cycles and ``make perf`` (:doc:`microarchitecture`, cycles and area)
   * - 128
     - If the choice between the front and the scan were made after the register, a scan tag could advance for a read that the port did not take, and the scan's answer would be lost.
     - none in the design
     - The choice is made in front of the register, as the text now says, and the scan's tags are one stage longer.
     - the peels after a touched-list overflow in peeler_sl512 and top_touched_overflow_d17

Review of the peeler's own locate
---------------------------------

The paragraph that gives the peeler's neighbourhood reads a locate of their own again, with the radius memory's read and clear paragraphs around it, was read by a reviewer who had only the requirements, the port's interface and that text. Each finding was checked against the RTL. None is a fault of the change.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 129
     - If the radius memory routed the nine bank words by first-stage remainders of the issue, a peeler read after a visit at other remainders would get the wrong radii.
     - serious as reported, a gap in the text
     - None in the RTL. The remainders go to the radius memory with the read, from the peeler's locate, and its stages carry them. The text now says so.
     - every peeler read of the top-level tests, bit-exact against the model
   * - 130
     - A visit still in the issue pipeline when ``peel_active`` rises would take the peeler's geometry and meet a radius clear on the write port.
     - serious as reported, not a fault of the change
     - None. The grow phase ends at a pass verdict, after the pass has drained, and the growth checker asserts that no visit is offered during the peel and that no lane writes outside the grow phase.
     - ``a_no_issue_in_peel`` and ``a_lane_write_in_grow`` in every top-level test
   * - 131
     - A radius clear in the last peel cycle could meet the clear phase's first row write.
     - minor, not a fault of the change
     - None. ``rc_idle`` falls in the cycle of the clear's write, and the peeler's checker asserts that ``peel_done`` comes only after its clears.
     - ``a_done_after_clears`` in every peeler and top-level test
   * - 132
     - An abort that dropped ``peel_active`` with a registered request still at the port would give an answer with the issue's geometry.
     - minor, not a fault of the change
     - None. An abort waits for ``peel_done``, so the peel phase never ends with a request in flight.
     - top_abort_peel_sweep
   * - 133
     - A radius clear zeroes the erased and defect bits of a retired detector, so a later read of its neighbour sees the edge at its table weight instead of 0.
     - minor, not a fault of the change
     - None. The clear can only remove grown edges, because the radius and the erased bit both go to 0, and an edge to a retired detector of another cluster was not grown before the clear either.
     - the peeler tests that search the next cluster during the pass of the one before, bit-exact against the model
   * - 134
     - The text did not say whether the read cycles of the port count from the peeler's issue or from ``nb_valid`` at the port.
     - minor
     - The text now counts from ``nb_valid`` at the port.
     - none needed

Review of the stops, the soft-reset discard and the weight slot
---------------------------------------------------------------

The paragraphs on the soft reset inside a packet (ingress), the stop window of the record master (frame unit), the stop that starts in the cycle a phase ends (window manager) and the read slot of the weight table, with the sections around them, were read by a reviewer who had only the requirements and that text. Each finding was checked against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 135
     - A soft reset in the cycle the ingress takes a packet's TLAST beat would send it to the discard state, which would then take and drop the next packet.
     - none in the design
     - None. A payload step on the TLAST beat goes to S_IDLE, and S_DISCARD ends on the TLAST beat already in its beat register. The text now says so.
     - top_stop_soft_reset_in_packet and its lsx form, with the last beat taken before, in and after the write cycle
   * - 136
     - A packet with a header error is discarded with its abort pending. If a soft reset comes and ends before TLAST, the abort fires after the clean reset and sends ERROR and ABORT records.
     - wrong record
     - The soft reset clears the pending abort, so the packet is discarded silently, also after the soft reset has ended. Headers are not taken while the soft reset runs, so no later packet is taken for the rest of the interrupted one.
     - top_stop_soft_reset_bad_header
   * - 137
     - A record request that waits behind a stalled record while the stop starts would be taken after the drop and sent.
     - wrong record
     - The window manager withdraws its request in the cycle the stop starts (``request_valid`` tests ``start_abort`` and ``start_soft``), and leaves the state for the clear. A request taken in that cycle reaches the frame's drop with the stage.
     - top_stop_abort_request_waiting and top_stop_soft_reset_request_waiting (a request waits at every stop), top_stop_abort_records, top_stop_soft_reset_records and top_stop_abort_sweep
   * - 138
     - "While a drop is pending" was not defined. Read as the window manager's ``stopping``, it would hold the ERROR and ABORT headers for ever.
     - hang if built that way
     - None in the RTL, which holds on the frame's ``dropping`` (from ``fr_drop`` to the end of the drop state), before ERROR and ABORT requests are taken. The text names it, and a_drop_in_stop_window asserts that ``fr_drop`` comes inside the three-cycle window or with the frame idle.
     - a_drop_in_stop_window in every top-level test
   * - 139
     - The tree walk was not held by ``wt_gap``, so a walk read could take the slot after the search reads and stretch the wait beyond the three cycles the bound of 16 wait states was computed from.
     - documentation, performance
     - The tree walk is held too, so the slot comes two cycles after ``wt_gap`` rises and an access costs at most three bubbles.
     - top_port_weight_read_busy and its lsx form, a_wait_bounded of the register checker
   * - 140
     - A window that becomes ready in the cycle a soft reset starts would load and abandon its job, and a watchdog expiry in the commit cycle would give a commit and an ERROR record.
     - none in the design
     - None. The idle state tests the stop of the same cycle before it starts a load. The watchdog ends a job only at the end of its load or grow phase, and such a job commits no flips and sends ERROR WATCHDOG as the interface specifies.
     - top_port_stop_at_load_end, top_port_abort_at_load_end, top_watchdog
   * - 141
     - The stop request is combinational from s_axis_tvalid, s_axis_tlast and the APB access phase into the output register's load and the beat stage's issue, which also sets the commit-buffer address.
     - timing
     - Kept, because registering it would let a record start one cycle after the request. make timing measures the path before placement and make pnr after routing.
     - make timing, make pnr
   * - 142
     - The text said that a packet end delays a waiting header by at most four cycles, but packet ends closer than four cycles apart restart the window.
     - documentation
     - The text now gives four cycles after the last packet end.
     - none needed

Review of the overflow scan and the watchdog boundary
------------------------------------------------------

The paragraphs on the peeler's overflow scan (search pipeline and the lsx peeler) and on the job watchdog (window manager), with the sections around them, were read by a reviewer who had only the requirements and that text. Each finding was checked against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 143
     - The text did not say where the scan ends. With the jump, an O or one-patch scan never reaches the last address of the window, so an end test on that address would never fire and the scan would run on.
     - documentation
     - None in the RTL, whose end test is the last detector of the top layer. The text now says so.
     - top_lsx_scan_overflow_zz, _xx and _merged, top_port_watchdog_load_end_lsx (a one-patch window over the touched list), a_nb_addr_in_graph
   * - 144
     - In the lsx build at D_MAX = 7, MQ_PATCH_ROWS = 8 is not a multiple of 3, so the fold's quotient compares (MQ_PATCH_ROWS / 3) take patch rows 6 and 7 for folded rows.
     - wrong result at that size
     - None in this change. The lsx build is specified at D_MAX = 11. A Verilator build of the lsx top at D_MAX = 7 decoded a one-patch experiment at d = 7 wrongly (d = 3 and 5 passed), so the lsx layout at D_MAX = 7 stands for size and timing only. :doc:`known_issues` lists it.
     - none, no test runs the lsx build at D_MAX = 7
   * - 145
     - The reason given for the jump, that an offset above the last row reads a detector of the last row, would not hold if the locate sent such offsets to empty entries.
     - documentation
     - None. The locate's row table ends at the role's last row, so offset 131 of an O layer at D_MAX = 11 reads row 23 with slot 0 from the low bits, which is a detector. The fault's own run showed that read.
     - top_lsx_scan_overflow_zz before the mend
   * - 146
     - The text did not say when the expiry clears or whether the count runs after the grow phase. Read as running on, a job whose peel passed the limit would raise ``grow_abandon`` after its grow phase and could be committed as a watchdog end.
     - documentation
     - None in the RTL. The count runs in the load and grow phases only, the expiry clears at ``load_start``, and ``grow_abandon`` is high only in STATE_GROW. The text now says so.
     - top_port_watchdog_load_end and its lsx form, top_watchdog
   * - 147
     - ``grow_error`` was described as reporting a watchdog end, but a load that expires has no grow phase and a grow that ends in the expiry cycle cannot know of it.
     - documentation
     - None in the RTL. The growth engine holds ``grow_error`` low and the window manager's own count ends jobs. The text now says so.
     - top_port_watchdog_load_end and its lsx form
   * - 148
     - A preemption in the cycle of an expired load end could either clear and requeue the job or end it by the watchdog, and the text gave no order.
     - documentation
     - None in the RTL. The load and grow ends test the stop, then the preemption, then the expiry. A preempted job runs again with a new count. The text now says so.
     - top_preempt for preemption at the phase ends. No test meets a preemption with an expiry in one cycle.
   * - 149
     - "Ran past WATCHDOG cycles" did not say from which event the cycles count.
     - documentation
     - The text gives the boundary as a load or grow end WATCHDOG + 1 or more cycles after ``load_start``.
     - top_port_watchdog_load_end and its lsx form
