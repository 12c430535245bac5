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
     - make mutants kills 22 of 29 rows and waives 2 proved equivalent. Five survive (m17, m23, m26, m27, m29, see :doc:`mutation`), so the target fails and is not in CI yet.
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
     - Missed. make perf measured a worst window of 164,271 cycles against 9,061. The growth lanes complete 0.35 to 0.56 frontier visits per cycle where one is planned, because each union lane handles one union at a time (about ten cycles a union) and each pass has about 60 cycles of sequencing.
   * - reaction time at d = 17
     - Missed. make perf measured 13,134 to 16,573 cycles against 2,665. The peeler's address-order scan reads every detector (4,896 cycles a job at d = 17), and a peel at d = 17 and p = 1 % took 26,000 to 31,000 cycles in a unit run. Review finding 21 is not fixed.
   * - accuracy at d = 9
     - Missed in the Z basis. make accuracy measured a 4-bit to real-weight ratio of 1.265 per round at d = 9 (80,000 shots, circuit noise at p = 0.3 %) against 1.25. Every other case passes, and the rate falls with distance in both bases. The ratio grows with distance, from about 1.1 at d = 5, and the cause is not known yet. The coarse weight steps (excited edges use only 0 to about 8) and the radius limit of 15 are the first suspects.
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
     - A measurement error in round 0 of the non-basis type leaves a lone defect in layer 1, because layer 0 carries no events and the window bottom is closed. The cluster then reaches a space boundary and writes spurious flips into that type's FRAME records. The logical outcome is not affected. An open time boundary below the other type's layer 0 would fix it.
   * - erasure rule
     - An erased detector gives weight 0 to its space edges too. That helps only when the erasure also hits the plaquette's data qubits. With outcome-only erasures the sampler measured higher logical error rates with the flags than without them.
