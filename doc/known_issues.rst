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
     - make formal proves the FIFO, the root lock table, the job queue's order and the history occupancy. The three invariants of the block (the boundary of the committed correction equals the committed defects, each round committed once and in order, an acyclic forest with correct root sizes and parities) are checked in simulation by the bound checkers and the testbenches, but not yet proved on a d = 3 lattice with 4-round windows.
   * - mutation survivors
     - make mutants kills 22 of 29 rows and waives 2 proved equivalent. Five survive (m17, m23, m26, m27, m29, see :doc:`mutation`), so the target fails and is not in CI yet.
   * - short clear after a peel
     - Built in the growth engine and enabled by its parameter PEEL_RETIRES, which stays 0 until the peeler retires every cluster through the raw ports and the radius clear. Until then the clear walks the whole touched list.
   * - top_watchdog input
     - The test's first window is made dense enough that both of its jobs overrun the minimum watchdog limit of 1024 cycles. If the growth engine becomes more than about twice as fast, the input must be made denser.
   * - circuit-level weights
     - The sampler's weight derivation leaves out weight-two hook errors and has no idle noise.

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
     - Missed. make perf measured 13,134 to 16,573 cycles against 2,665. After the peeler change it measured 6,645 to 9,983 cycles (mean 7,901), and the peels took 2,644 cycles a job on average (48 jobs, at most 15,787) against a budget of 500. With the overlapped search and walk, make perf measured a peel of 1,952.5 cycles a job on average (6,888 at the 99th percentile, 1,080 jobs) and a reaction time of 6,495 cycles at the 99th percentile. In peeler_sl512, d = 17 windows of 70 defects and 366 cluster detectors took 4,976 cycles on average (6,140 before), about 14 cycles a detector. The search still waits for the next detector's search list entry, coordinates, neighbour table and weights (about eight cycles), and the walk for the neighbourhood read of every detector it enters. Meeting the budget needs several detectors in flight at once. Review finding 21 is not fixed.
   * - accuracy at d = 9
     - Missed in the Z basis. make accuracy measured a 4-bit to real-weight ratio of 1.265 per round at d = 9 (80,000 shots, circuit noise at p = 0.3 %) against 1.25. Every other case passes, and the rate falls with distance in both bases. The ratio grows with distance, from about 1.1 at d = 5, and the cause is not known yet. The coarse weight steps (excited edges use only 0 to about 8) and the radius limit of 15 are the first suspects.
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
     - A measurement error in round 0 of the non-basis type leaves a lone defect in layer 1, because layer 0 carries no events and the window bottom is closed. The cluster then reaches a space boundary and writes spurious flips into that type's FRAME records. The logical outcome is not affected. An open time boundary below the other type's layer 0 would fix it.
   * - erasure rule
     - An erased detector gives weight 0 to its space edges too. That helps only when the erasure also hits the plaquette's data qubits. With outcome-only erasures the sampler measured higher logical error rates with the flags than without them.
