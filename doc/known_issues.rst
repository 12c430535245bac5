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
   * - two-patch mode of the lsx build
     - Partly built, in the order of the work items of :doc:`microarchitecture` (two-patch mode). Built: the constants, so the lsx build's layers hold 132 detectors, its row words 11 entries and its window addresses 12 bits, and it decodes one patch with them; the two-patch geometry functions of ``mq_defs.vh`` (``mq_layer_modes``, ``mq_neighbour_modes``, ``mq_vaddr_stride``, ``mq_far_offset_stride``, ``mq_data_qubit_role``), checked against the model by ``geometry``; MERGE_CFG.TWO_PATCHES and the two-patch WEIGHT_ADDR ranges in mq_csr; mq_merge_ctrl with its bound checker and the unit test ``merge_ctrl``; and the ingress and history of two patches (the three-pass walk, both round RAMs, the header checks with BAD_MERGE, RAW and both raw parities, and the two row strides of the history), checked by the unit test ``ingress``; and the commit filter, window manager and frame parts, with the unit tests ``commit_filter`` and ``frame``. Not built: the weight table, growth engine and peeler parts. The overflow scan of the peeler has not been run in the lsx build since the layer stride grew to 132, and the positions 60 to 131 of each layer that it now reads hold no detector.
   * - weight entries in two-patch mode
     - With MERGE_CFG.TWO_PATCHES set, WEIGHT_ADDR accepts the two-patch ranges, but the weight table still stores entries in the one-patch layout, so an entry outside the one-patch range can land on the field of another entry. Nothing decodes in two-patch mode yet.
   * - two-patch top-level tests (lsx)
     - The 22 two-patch tests in dv/known_failures.txt fail, because the units after the history do not decode two patches yet. The ingress takes the two-patch packets, and in top_lsx_merge_headers, top_lsx_merge_zz_d3_phen and top_lsx_merge_xx_d5_phen the first FRAME record then differs from the model's, while top_lsx_split_strip waits for a MERGED record that the window manager cannot send.
   * - proofs of the three invariants
     - make formal proves each invariant on a d = 3 lattice, but only to a bound: the forest on the union-find unit to 13 cycles with both lanes driven (a first join is checked, a first link only one cycle later than the bound) and to 16 cycles with one lane driven (a link of two roots and the union after it are checked), the round commit order on the window manager to 27 cycles, and the commit boundary on the commit filter in a 4-layer window to 8 cycles, with the peeler's own result assumed. None of them is unbounded, and only the commit-filter proof uses a 4-layer window. The window-manager proof runs the d = 3 windows of six layers. :doc:`formal` says what each one leaves out. All three are also checked in every simulation.
   * - Pauli frame reader
     - The frame unit keeps the per-qubit Pauli frame in a small RAM, but nothing in the block reads it yet, so synthesis removes it.
   * - top_watchdog input
     - The test's first window is made dense enough that both of its jobs overrun the minimum watchdog limit of 1024 cycles. If the engine becomes more than about twice as fast, the input must be made denser.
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
     - Missed after two attempts on the grow phase and three on the peel. make perf (10,011 rounds in 108 shots, one round every 533 cycles) measured a worst window of 13,829 cycles against 9,061, with a mean of 6,406. The backlog stayed at 8 layers or below. A job takes about 104 cycles of load, 929 of grow (99th percentile 1,683), 1,744 of peel (99th percentile 2,798) and 84 of clear. Each pass streams the frontier twice at one entry per cycle (status, then grow), and the peeler waits on chains of dependent reads of two to three cycles for every detector. The grow phase needs a frontier walked at two entries per cycle or passes without a status stream, and the peel needs several detectors in flight with claims forwarded between them.
   * - reaction time at d = 17
     - Missed. The same run measured 2,903, 5,106 and 5,431 cycles at the 50th, 99th and 100th percentile against 2,665 at the 99th. The peel phase is the largest part.
   * - accuracy at d = 9
     - Missed in the Z basis after two attempts (a finer 4-bit scale and a split of the hook errors, neither kept). make accuracy measured a 4-bit to real-weight ratio of 1.265 per round at d = 9 (circuit noise at p = 0.3 %) against 1.25. On a disjoint set of shots (``ACCURACY_ARGS="--chunk-offset 1000"``) the same run gives 1.168, and every other case passes. About two thirds of the extra errors come from growth in whole radius steps and one third from rounding (:doc:`accuracy`).
   * - 533 MHz in ASAP7
     - Not met or not measured on the design as it stands. make pnr ran on the design before the area revision. Its floorplan found the union lane's path into the halving register about 1,000 ps over the clock, and after clock-tree synthesis the worst setup slack was -139 ps (496 MHz) on a path of the old radius memory, with hold met. That run was stopped during global routing, because the revision had replaced the design it was timing. Both paths were rebuilt by the revision (the lanes snoop a registered bank write, and the radius memory no longer forwards row words), and no timing has been run since. The union-find unit's longest paths left are the size order and the size add of the decide stage and the read issue through the lane and bank arbiters, about 29 gate levels.
   * - area (45,000 cells)
     - Missed after two attempts. make synth gives 54,072 standard cells (7,138 flip-flops) after the flow's flat synthesis, and 55,423 by unit with the hierarchy kept, against 72,265 and 73,778 before the second attempt (:doc:`microarchitecture`, cycle budgets and area). Over budget are the growth engine (21,580 against 18,000), the union-find unit (12,718 against 6,000), the peeler (5,786 against 4,500), the weight table (3,194 against 3,000), the frame (3,017 against 2,500) and the window manager, history and registers (7,002 against 5,000 together). The union-find unit's walkers, about 1,400 gates per slot, are its largest part, and fewer walkers would cost union throughput, which the grow phase already misses.
   * - SRAM macro capacity
     - The logical RAM meets the target (198.7 kbit). make sram counts 44 macros with 297.9 kbit of capacity that synthesis keeps, against 83 and 589.8 kbit before the narrow union-find words and list entries were folded into 64-bit rows. The radius memory's nine banks of 56-bit rows take nine 128 x 64 macros for 34.3 kbit, and the weight table's twelve banks of 36 words take twelve 64 x 64 macros for 20.7 kbit.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - effect
   * - slow path cost
     - A burst that overflows the frontier or the touched list costs about 15,000 cycles per pass at d = 17 on the slow path, and such a job can come close to the default watchdog of 262,144 cycles. make perf took no slow path.
   * - union lock fairness
     - A union lane that locks one root union after union keeps the lock, and a union of the other lane on that root waits until the run ends.
   * - open bottom in the unit testbenches
     - The growth and peeler unit testbenches never use an open-bottom window, so only the top-level tests cover that rule.
   * - abort during the walk
     - No test times an abort into the peeler's walk. The wait for ``rc_idle`` before peel_done is checked by the peeler testbench and by assertions only.
   * - erasure rule
     - An erased detector gives weight 0 to its space edges too. That helps only when the erasure also hits the plaquette's data qubits. With outcome-only erasures the sampler measured higher logical error rates with the flags than without them.
   * - proof run time
     - make formal took 12 minutes in the last .ci/run and 23 minutes on a machine busy with other builds, against the script's limit of 600 s per task. The one-lane forest proof (269 s) and, on a busy machine, the history proof's cover task come closest to the limit.
