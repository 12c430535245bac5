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
   * - coverage, formal and mutation runs
     - Not set up as make targets in CI yet, although every unit now runs at the top level. No SymbiYosys proof has been run. The bound checkers run in the unit testbenches, not yet in the top-level tests.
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
