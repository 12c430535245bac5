Known issues
============

Each line is a feature not yet built, a target not yet met or measured, a test that fails, or a weakness found by reasoning or by a probe. Work may land with them. A release has every feature and no known data corruption or hang.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - patch merge controller (lsx)
     - Not built. The lsx build decodes one patch of d up to 11 and rejects MERGE and SPLIT headers with BAD_KIND. The merged-parity and split rules of :doc:`decoder` are specified but not implemented.
   * - proofs of the three invariants
     - The three invariants are proved at d = 3 only to a bounded depth (:doc:`formal`): the union-find forest for 18 cycles, which holds one finished union and no path halving, the round commits for 27 cycles, which hold one short experiment, and the commit filter for 8 cycles in a 4-layer window. The peeler's own result (the boundary of its edges equals the window's defects) is taken as an assumption there and checked in simulation only.
   * - mutation survivors
     - make mutants kills 27 of 29 rows and waives 2 proved equivalent, so it passes, but it is not in CI yet. Rows m26 and m33 have no effect at the decoder's ports and are killed only by bound checker rules (:doc:`mutation`).
   * - short clear after a peel
     - Built in the growth engine and enabled by its parameter PEEL_RETIRES, which stays 0 until the peeler retires every cluster through the raw ports and the radius clear. Until then the clear walks the whole touched list.
   * - top_watchdog input
     - The test's first window is made dense enough that both of its jobs overrun the minimum watchdog limit of 1024 cycles. If the growth engine becomes more than about twice as fast, the input must be made denser.
   * - circuit-level weights
     - The sampler's weight derivation leaves out weight-two hook errors. Placing them on their two-edge chains did not improve decoding (:doc:`accuracy`). The sampler has no idle noise.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state
   * - throughput at d = 17, p = 0.1 %
     - Missed. make perf measured a worst window of 226,044 cycles against 9,061, and the history filled (a backlog of 18 layers against 17). The growth lanes complete 0.35 to 0.56 frontier visits per cycle where one is planned, because each union lane handles one union at a time (about ten cycles a union) and each pass has about 60 cycles of sequencing.
     - Missed. make perf measured a worst window of 85,999 cycles against 9,061, with no job on the slow path. The grow parts wait on the union-find unit, whose lanes handle one union at a time (about ten cycles a union), so the growth lanes complete well under one frontier visit per cycle where one is planned. The status part of each pass streams the frontier through the status finds at no more than one entry per cycle.
   * - reaction time at d = 17
     - Missed. make perf measured 24,112 cycles at the 99th percentile (13,898 at the 50th) against 2,665, with a peel of 6,256 cycles per job on average. The peeler's address-order scan reads every detector (4,896 cycles a job at d = 17), and a peel at d = 17 and p = 1 % took 26,000 to 31,000 cycles in a unit run. Review finding 21 is not fixed.
     - Missed. make perf measured a worst window of 120,332 cycles against 9,061, and one list overflow took the slow path in that run. Before the union lanes were pipelined the same run gave 164,271 cycles, and the growth lanes completed 0.35 to 0.56 frontier visits per cycle where one is planned, because each union lane handled one union at a time (about ten cycles a union). With two slots per lane the union-find bench (make unit-uf-d17) takes 0.50 joins and 0.32 root-to-root merges per cycle, against 0.12 and 0.11 before. Each pass still has about 60 cycles of sequencing.
   * - reaction time at d = 17
     - Missed. make perf measured 12,624 to 15,558 cycles against 2,665 (13,134 to 16,573 before the union lanes were pipelined). The peeler's address-order scan reads every detector (4,896 cycles a job at d = 17), and a peel at d = 17 and p = 1 % took 26,000 to 31,000 cycles in a unit run. Review finding 21 is not fixed.
     - Missed. make perf measured 13,134 to 16,573 cycles against 2,665. After the peeler change it measured 6,645 to 9,983 cycles (mean 7,901), and the peels took 2,644 cycles a job on average (48 jobs, at most 15,787) against a budget of 500. In peeler_sl512, d = 17 windows of 70 defects and 366 cluster detectors took 6,140 cycles on average. The peeler no longer scans the window, but each detector still waits on chains of dependent reads of two or three cycles (neighbourhood, coordinates, vertex word and probes in the search, vertex word and neighbourhood in the walk), about 17 cycles a detector in all. Meeting the budget needs several detectors in flight at once. Review finding 21 is not fixed.
   * - accuracy at d = 9
     - Missed in the Z basis. make accuracy measured a 4-bit to real-weight ratio of 1.265 per round at d = 9 (80,000 shots, circuit noise at p = 0.3 %) against 1.25. Every other case passes, and the rate falls with distance in both bases. The split mode of make accuracy puts about two thirds of the extra errors at d = 9 on growth in whole radius steps, which the specification fixes, and one third on rounding. A finer scale and the hook errors did not lower the ratio, and the radius limit plays no part (:doc:`accuracy`). On disjoint shots the ratio at d = 9 is 1.17 (Z) and 1.19 (X), so the measured chunks sit at the upper end of the spread.
   * - 533 MHz in ASAP7
     - No layout has been run. make floorplan gives +235 ps of setup slack at the slow corner before placement, with an ideal clock and no wires, which is not a sign-off.
   * - area (45,000 cells)
     - Missed. make synth gives 66,170 standard cells, 8,600 of them flip-flops. No unit-by-unit breakdown has been made yet.
   * - union-find unit area (budget 6,000 cells)
     - Missed. A Yosys generic synthesis of mq_union_find at D_MAX = 17 with the RAM wrapper as a black box gives 8,750 cells, against 4,507 before the union lanes were pipelined. Each lane has about 2,900 cells, most of them in its four walkers, which compare every granted write with their address, and in the decision and forwarding logic of the oldest slot.
     - Missed. make synth gives 66,170 standard cells, 8,600 of them flip-flops. make synth also prints the standard cells of every unit, with the hierarchy kept.
   * - SRAM macro capacity
     - The 197.5 kbit of logical RAM map onto 675 kbit of fakeregfile macros, because the narrow union-find banks (16 bits) and row words use a fraction of each 64-bit macro. The logical figure meets the target, and folding words into the macro width is not done.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - effect
   * - slow path cost
     - The frontier now holds only detectors with an edge left to grow, and make perf ran its d = 17 windows without a fallback. A burst that still overflows the frontier or the touched list costs about 15,000 cycles per pass at d = 17 on the slow path, and such a job can come close to the default watchdog of 262,144 cycles.
   * - radius clear queue
     - A radius clear waits for a cycle without a neighbourhood read. The queue holds eight clears, so a peeler that reads every cycle while it sends more than eight clears overflows it, which the growth checker reports.
   * - other type's first layer
     - A measurement error in round 0 of the non-basis type leaves a lone defect in layer 1, because layer 0 carries no events and the RTL closes the window bottom. The cluster then reaches a space boundary and writes spurious flips into that type's FRAME records. The logical outcome is not affected. :doc:`decoder` now opens the bottom of that window and the reference model follows it, but the RTL does not yet. top_first_layer_other_x and top_first_layer_other_z fail until it does, and so do the random top-level tests whose shots put a defect in that type's layer 1 (top_random_d5_x_phen, top_random_d5_x_bp90, top_weighted_random_d3, top_weighted_noise, top_preempt, top_reset, top_lsx_random_d5).
   * - erasure rule
     - An erased detector gives weight 0 to its space edges too. That helps only when the erasure also hits the plaquette's data qubits. With outcome-only erasures the sampler measured higher logical error rates with the flags than without them.
