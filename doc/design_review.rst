Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete cases through it and reported only the faults they could show. Every finding below changed the design. The last column names the test or run that covers it, and "planned" means that the test or run is written down in :doc:`test_plan` but does not pass yet, or cannot run yet. The state of each is kept in :doc:`known_issues`.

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
     - growth_dense (unit test of the slow path), top_watchdog (both jobs of a window end by the watchdog, with empty FRAME records and ERROR records). Planned: top_burst_overflow
   * - 4
     - A window completed by the final layer was decoded as an ordinary window plus a d-layer job (about 2,460 cycles), and a final readout just after an other-type job started waited a whole job.
     - serious
     - The window holding the final layer is the last window. An other-type job that has not begun its peel is preempted and requeued. The logical record goes out before the last job's FRAME records.
     - top_preempt, top_final_phase. Planned: the reaction-time run over all final phases at d = 17 (make perf)
   * - 5
     - One union-find read port for both lanes had to serve 1,100 to 2,600 reads per job inside an 800-cycle grow budget.
     - serious
     - Two banks by address parity, a last-root hint per frontier entry, grow budget of 1,100 cycles.
     - uf_d17 and uf_d11 (both lanes and status finds colliding). Planned: per-phase cycle counts from make perf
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
     - model_random_windows (the pass rule against unit steps). Planned: pass counts from make perf
   * - 10
     - 300 touched entries through one port take at least 300 cycles, not 200.
     - minor
     - Clear budget of 300 cycles.
     - growth_clear (clear leaves nothing behind). Planned: per-phase cycle counts from make perf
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
     - planned: lsx merge test with a pre-merge error on the seam (merge controller not built)
   * - 17
     - lsx split. The weight-two seam plaquettes were weight four while merged. Their strip qubits are read out at random at the split, and XOR with the previous raw round alone gives false defects, about five per split at d = 11. A Pauli-frame sampler shows zeros there and hides it.
     - serious
     - The strip readout travels in the split round and enters the seam plaquettes' events and the logical operators that crossed the strip. The sampler draws random values for such outcomes.
     - planned: lsx split test with random strip readout (merge controller not built)
   * - 18
     - An abort during a stalled six-beat record: stopping at once drops TVALID before its handshake or ends the record without TLAST, and flips of the aborted job stay in the commit buffer for the next experiment.
     - serious
     - On abort the record in progress ends at its TLAST, queued records are dropped, the commit buffer is emptied and then the ABORT record is sent (:doc:`interface`, errors and abort).
     - top_abort_stalled_record
   * - 19
     - At d = 17 a burst joins 2,000 detectors into one cluster, and the peeler had no memory for its search order within the SRAM budget.
     - serious
     - The peeler borrows the frontier RAM as its search list (1,024 detectors). A cluster that overflows it is searched again with links kept in the vertex words.
     - peeler_sl4 (search list cut to four words, so every cluster overflows it). Planned: top_burst_overflow at d = 17
   * - 20
     - A FIRST header 533 cycles after a final readout, while the last jobs still run. Clearing the one frame and accumulator at the header corrupts the old outcome, and clearing later mixes a short new experiment into the old accumulators.
     - serious
     - The ingress holds TREADY low at a FIRST header until every record of the previous experiment has been sent (:doc:`interface`, ingress stream).
     - top_back_to_back
   * - 21
     - At d = 17 a final readout one round after a window became ready meets a running observable job with about 1,400 cycles left, and with defect-count spread more than 1% of shots miss the 2,665-cycle reaction target.
     - serious
     - Not built yet: the peel should clear each detector's work-memory entries as it retires it, which removes most of the clear before the last job. The case is in the reaction-time budget.
     - not fixed. Planned: reaction-time run at d = 17 with this phase forced (make perf)
