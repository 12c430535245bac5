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
     - Missed. make perf measured a worst window of 164,271 cycles against 9,061. The growth lanes complete 0.35 to 0.56 frontier visits per cycle where one is planned, because each union lane handles one union at a time (about ten cycles a union) and each pass has about 60 cycles of sequencing.
   * - reaction time at d = 17
     - Missed. make perf measured 13,134 to 16,573 cycles against 2,665. The peeler's address-order scan reads every detector (4,896 cycles a job at d = 17), and a peel at d = 17 and p = 1 % took 26,000 to 31,000 cycles in a unit run. Review finding 21 is not fixed.
   * - accuracy at d = 9
     - Missed in the Z basis. make accuracy measured a 4-bit to real-weight ratio of 1.265 per round at d = 9 (80,000 shots, circuit noise at p = 0.3 %) against 1.25. Every other case passes, and the rate falls with distance in both bases. The split mode of make accuracy puts about two thirds of the extra errors at d = 9 on growth in whole radius steps, which the specification fixes, and one third on rounding. A finer scale and the hook errors did not lower the ratio, and the radius limit plays no part (:doc:`accuracy`). On disjoint shots the ratio at d = 9 is 1.17 (Z) and 1.19 (X), so the measured chunks sit at the upper end of the spread.
   * - 533 MHz in ASAP7
     - No layout has been run. make floorplan gives +235 ps of setup slack at the slow corner before placement, with an ideal clock and no wires, which is not a sign-off. s_axis_tready depends on apb_write_active and the header kind through logic, not from a register.
   * - area (45,000 cells)
     - Missed. make synth gives 66,170 standard cells, 8,600 of them flip-flops. No unit-by-unit breakdown has been made yet.
   * - SRAM macro capacity
     - The 197.5 kbit of logical RAM map onto 675 kbit of fakeregfile macros, because the narrow union-find banks (16 bits) and row words use a fraction of each 64-bit macro. The logical figure meets the target, and folding words into the macro width is not done.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - effect
   * - frontier list at d 13 and above
     - The frontier holds every member of a growing cluster, so its 512 entries overflow often in weighted windows at d = 13 and above. The slow path is correct but costs about 15,000 cycles per pass at d = 17, and dense jobs come close to the default watchdog of 262,144 cycles.
   * - other type's first layer
     - A measurement error in round 0 of the non-basis type leaves a lone defect in layer 1, because layer 0 carries no events and the RTL closes the window bottom. The cluster then reaches a space boundary and writes spurious flips into that type's FRAME records. The logical outcome is not affected. :doc:`decoder` now opens the bottom of that window and the reference model follows it, but the RTL does not yet. top_first_layer_other_x and top_first_layer_other_z fail until it does, and so do the random top-level tests whose shots put a defect in that type's layer 1 (top_random_d5_x_phen, top_random_d5_x_bp90, top_weighted_random_d3, top_weighted_noise, top_preempt, top_reset, top_lsx_random_d5).
   * - erasure rule
     - An erased detector gives weight 0 to its space edges too. That helps only when the erasure also hits the plaquette's data qubits. With outcome-only erasures the sampler measured higher logical error rates with the flags than without them.
