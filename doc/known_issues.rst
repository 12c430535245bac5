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
   * - proofs of the three invariants
     - make formal proves each invariant on a d = 3 lattice, but only to a bound: the forest on the union-find unit to 16 cycles with both union ports driven (a link from each port is checked, and the sizes and parities at idle after both to 17 cycles) and to 16 cycles with one port driven (a link of two roots and the union after it are checked), the round commit order on the window manager to 27 cycles, and the commit boundary on the commit filter in a 4-layer window to 8 cycles, with the peeler's own result assumed. None of them is unbounded, and only the commit-filter proof uses a 4-layer window. The window-manager proof runs the d = 3 windows of six layers. :doc:`formal` says what each one leaves out. All three are also checked in every simulation.
   * - top_watchdog input
     - The test's first window is made dense enough that both of its jobs overrun the minimum watchdog limit of 1024 cycles. If the engine becomes more than about twice as fast, the input must be made denser.
   * - circuit-level weights
     - The sampler's weight derivation leaves out weight-two hook errors. Placing them on their two-edge chains did not improve decoding (:doc:`accuracy`). The sampler has no idle noise.

Tests that fail
---------------

These tests are listed in dv/known_failures.txt and run in every ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - state
   * - top_lsx_merged_abort
     - Every record matches the model, but the check against the sampler's truth fails. At d = 3 and p = 1 % two of the eight results of its four experiments decode wrong, both in LOGICAL records, and its limit of 10 % allows none. The testbench draws its TREADY backpressure and its merge rounds from one random stream, so when the frame unit's output timing changed with the Pauli frame reader, the test drew other shots. top_lsx_merged_soft_reset failed the same check in the same way before that change, and it now passes.
   * - growth_pass_rule_d3, growth_pass_rule_d5, growth_pass_rule_d7, growth_lsx_pass_rule
     - The random windows of the growth testbench, with the radii after every pass compared with the testbench's copy of the pass rule. The engine departs from the rule (:doc:`microarchitecture`, pass rule as built): a grow visit offers its shares with the radii it reads, so a share toward a detector visited later in the same pass, or from a cluster that a later union stops, is smaller than the rule's. The step is then smaller and the engine takes more passes, while every final radius and grown edge still matches the model. The first failure of each is job 31 at d = 3 (after pass 3, detector (0, 0, 0) at radius 3 where the rule gives 4), job 0 at d = 5, job 6 at d = 7, and job 11 of the one-patch jobs in the lsx build, which is the case (0, 0, 1) at radius 1 after pass 3 listed before. Exact shares would need them taken after the unions of each pass, which the skipped status parts rule out.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state
   * - throughput at d = 17, p = 0.1 %
     - Missed after three attempts on the grow phase and three on the peel. make perf (10,011 rounds in 108 shots, one round every 533 cycles) measured a worst window of 11,484 cycles against 9,061, with a mean of 6,005 (13,829 before the skipped status parts). The backlog stayed at 8 layers or below. A job takes about 104 cycles of load, 773 of grow (99th percentile 1,460, against budgets of 700 and 1,200), 1,744 of peel (99th percentile 2,798) and 84 of clear. The peel sets the worst window: the slowest grow phase took 1,995 cycles and its peel 2,807. In the grow phase 40 % of the status parts are now skipped, but the drain, rewake and settle parts still take 42.4 cycles per pass against about 20 cycles of sequencing in the budget, and the status part still walks the frontier at one entry per cycle. The peel needs several detectors in flight with claims forwarded between them.
   * - reaction time at d = 17
     - Missed. The same run measured 2,665, 5,038 and 6,408 cycles at the 50th, 99th and 100th percentile against 2,665 at the 99th (5,106 at the 99th before the skipped status parts). At the 99th percentile the wait for the jobs ahead takes 2,787 cycles, the last job's grow 1,462 and its peel 2,500. The wait is mostly the peel of the job in flight, which is not preempted because it has already sent corrections to the commit filter. The order of work at a final readout was not changed. top_final_every_phase_d5 and top_final_every_phase_d7 land a final readout in every phase of both types' jobs, bit-exact against the model.
   * - accuracy at d = 9
     - Missed in the Z basis after two attempts (a finer 4-bit scale and a split of the hook errors, neither kept). make accuracy measured a 4-bit to real-weight ratio of 1.265 per round at d = 9 (circuit noise at p = 0.3 %) against 1.25. On a disjoint set of shots (``ACCURACY_ARGS="--chunk-offset 1000"``) the same run gives 1.168, and every other case passes. About two thirds of the extra errors come from growth in whole radius steps and one third from rounding (:doc:`accuracy`).
   * - 533 MHz in ASAP7
     - Not shown. make pnr ran on the mem build as it stood before the two-patch units were built (the changes since were shown equivalent per unit at LSX = 0). After clock-tree synthesis the setup timing was met with a shortest period of 1,874 ps (533.6 MHz) and no hold violation, and after global routing the worst setup slack was -24.9 ps (526 MHz, total -49.3 ps) and there was still no hold violation. The worst path runs from the peeler's count register into the address of a radius memory macro. Detailed routing ended its first pass with 17,785 violations, and it was stopped in its second pass, because it had taken all of the machine's 23 GB and the other builds could not run. No timing after detailed routing, no hold figure after routing and no layout of the lsx build exist. The earlier run, on the design before the area revision, gave -139 ps after clock-tree synthesis.
   * - area (45,000 cells)
     - Missed after two attempts. make synth gives 54,072 standard cells (7,138 flip-flops) after the flow's flat synthesis, and 55,423 by unit with the hierarchy kept, against 72,265 and 73,778 before the second attempt (:doc:`microarchitecture`, cycle budgets and area). Over budget are the growth engine (21,580 against 18,000), the union-find unit (12,718 against 6,000), the peeler (5,786 against 4,500), the weight table (3,194 against 3,000), and the window manager, history and registers (7,005 against 6,500 together in the ``make synth-mem`` run after the Pauli frame reader was built, with the history at 1,131 and the registers at 2,290). In that run the frame met its budget with the reader included (2,141 against 2,500). The union-find unit has since been rebuilt with one union lane and is listed below.
   * - union-find area (7,000 cells)
     - Missed after two attempts. ``make synth-mem`` gives the union-find unit 7,781 cells with 861 flip-flops, 781 over its budget, against 12,718 and 1,371 with two union lanes. The first attempt served both union ports with one lane of two slots and removed the lock table, and the second gave the status engines three slots with the first read on arrival and halved the join queue. One slot would meet the budget (about 6,600 cells by the count of :doc:`microarchitecture`) but costs the grow phase 21 %. The lane (about 3,800 cells), the two status engines (about 1,450) and the bank row selects (about 930) are the largest parts.
   * - SRAM macro capacity
     - The logical RAM meets the target (198.7 kbit). make sram counts 44 macros with 297.9 kbit of capacity that synthesis keeps, against 83 and 589.8 kbit before the narrow union-find words and list entries were folded into 64-bit rows. The radius memory's nine banks of 56-bit rows take nine 128 x 64 macros for 34.3 kbit, and the weight table's twelve banks of 36 words take twelve 64 x 64 macros for 20.7 kbit.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - effect
   * - frame update holds the stream
     - A FRAME payload beat with flips stays in the output register until its quarters are folded into the Pauli frame, one cycle per quarter with a flip and one more, so a dense record at d = 17 holds m_axis for about 30 cycles instead of 6. A FRAME_DATA read delays the update by a cycle. No test measures the stream rate.
   * - untimed paths of the frame and the registers
     - The frame's beat stage decides an issue from TREADY of the same cycle, which puts a path from the m_axis input through the issue to the commit-buffer address. The register counters and the history's ring pointers add through ripple chains up to 32 cells deep. None of these paths has been timed, because no layout ran after the change.
   * - slow path cost
     - A burst that overflows the frontier or the touched list costs about 15,000 cycles per pass at d = 17 on the slow path, and such a job can come close to the default watchdog of 262,144 cycles. make perf took no slow path.
   * - union rate of one lane
     - The union-find unit serves both union ports with one lane of two slots to save area. With the growth engine that skips status parts, ``make perf PERF_ARGS="--total-rounds 500 +growth_stats"`` gives a grow phase of 811.0 cycles on average (1,593 at the 99th percentile) against 764.7 (1,501) with the two lanes before, and a union port waits in 15.3 % of the grow-part cycles against 9.4 %. The worst window of that run went from 8,435 to 8,649 cycles, within the 9,061 of the target. The full run was not repeated.
   * - open bottom in the unit testbenches
     - The growth and peeler unit testbenches never use an open-bottom window, so only the top-level tests cover that rule.
   * - abort during the walk
     - No test times an abort into the peeler's walk. The wait for ``rc_idle`` before peel_done is checked by the peeler testbench and by assertions only.
   * - erasure rule
     - An erased detector gives weight 0 to its space edges too. That helps only when the erasure also hits the plaquette's data qubits. With outcome-only erasures the sampler measured higher logical error rates with the flags than without them.
   * - proof run time
     - make formal took 12 minutes in the last .ci/run and 23 minutes on a machine busy with other builds, against the script's limit of 600 s per task. The one-lane forest proof (269 s) and, on a busy machine, the history proof's cover task come closest to the limit.
   * - mem-build gate count of the two-patch work
     - The two-patch items were to leave the mem build's generic gate count per unit unchanged. After ABC the counts moved by a few gates, also in units that no item touched (for example one union lane by 36 gates while the other instance of the same module stayed), and before ABC they are the same except 3 cells of the unchanged union lane. The changed units (ingress, history, weight table, growth engine, peeler, commit filter, window manager with its job queue, frame) were each shown equivalent to their earlier versions at LSX = 0 with Yosys ``equiv_make``, ``equiv_simple`` and ``equiv_induct``. Those scripts are not in the repository, and no equivalence check of the whole mem build was run.
   * - growth radii between passes
     - Only the fold and merge-boundary tests and the four pass-rule tests compare the radii after every pass. The other growth tests compare the final radii and grown edges, because the engine's steps depart from the pass rule as listed under the tests that fail.
   * - timing of the two-patch paths
     - No layout or timing of the lsx build was run. New paths there are the mode terms of ``mq_neighbour_modes`` in the growth issue, the peel neighbour mask, the peeler's neighbour table and the commit filter, the fold compare in the radius memory's read address, and ``cf_corr``, which goes from the commit filter's edge register through the mode terms into the merge controller without a register.
   * - coverage exclusions by line
     - dv/coverage_exclusions.txt names lines by number. The two-patch work moved four of its entries onto other lines, and they were set again by hand. Nothing checks that an excluded line still holds the code its reason describes.
   * - duplicated constant function
     - ``pair_stab_beats`` is written in both mq_ingress and mq_ingress_merge. mq_defs.vh still holds the one-patch geometry functions (mq_vaddr, mq_far_offset, mq_neighbour, mq_data_qubit) beside their two-patch versions, which give the same results in one-patch mode. The units call the one-patch versions in the mem build and the two-patch versions in the lsx build, behind generate blocks, so each caller carries both forms.
