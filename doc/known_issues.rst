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

No test is listed in dv/known_failures.txt. The four pass-rule tests came off it when the growth testbench began to check the step rule that the engine follows (:doc:`microarchitecture`, pass rule as built) instead of the exact pass rule.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state
   * - throughput at d = 17, p = 0.1 %
     - Met. make perf (10,011 rounds in 108 shots, one round every 533 cycles) measured a worst window of 7,380 cycles against 9,061 and a largest backlog of 5 layers. The grow phase stays over its budget (806.7 cycles per job on average and 1,518 at the 99th percentile, against 700 and 1,200), and so does the peel (706.7 and 1,060, against 400 and 750), as listed below.
   * - reaction time at d = 17
     - Missed after two attempts, by 118 cycles, and listed. make perf measured 1,505, 2,783 and 3,018 cycles at the 50th, 99th and 100th percentile against 2,665 at the 99th. The shot at the 99th percentile waited 1,597 cycles for the jobs ahead and spent 587 cycles in the grow phase of its last job and 523 in its peel. Over all shots the 99th percentile of the wait is 1,597 cycles, of the last job's grow phase 1,547 and of its peel 951. With 108 shots the 99th percentile is the second-slowest shot, so the part that sets it changes between runs: before the register below, that shot waited 51 cycles and spent 1,594 in its grow phase. The first attempt skipped status parts and handed the grow part over to the drain early (2,763 cycles), and the second made the marks of the drain settle their detectors and ended a pass in its drain (2,728 cycles, 2,726 with the area cuts of the growth engine, the best figure). The register in front of the peeler's neighbourhood reads, which the clock needs (:doc:`microarchitecture`, search pipeline), then added a cycle per level of every cluster's search and took the 99th percentile to 2,783 cycles. The drain, rewake and settle parts of a pass still take 44.2 cycles against the 20 of the budget (:doc:`microarchitecture`, settling marks and the end of the pass), and one union lane costs the grow phase about 6 %. Before the pipelined peeler the 99th percentile was 5,038 cycles. top_final_every_phase_d5 and top_final_every_phase_d7 land a final readout in every phase of both types' jobs, bit-exact against the model.
   * - 533 MHz in ASAP7
     - Met at D_MAX = 7 in both builds, and not measured at full size. make pnr routed the mem build with no DRC violation and no negative slack (WC setup 40.6 ps, minimum period 1,835.4 ps, hold 53.6 ps at WC and 21.5 ps at BC) and the lsx build the same way (WC setup 10.3 ps, minimum period 1,865.7 ps, hold 47.0 and 20.9 ps), as :doc:`verification` gives in full. Both have little in reserve, and the slack moves from layout to layout: a layout of the mem build on the design before the clear address select failed by 6.7 ps, on a path from s_apb_paddr into the registers' access_error_reg that hold buffers on the input lengthened, and none of that path's logic had changed. Detailed routing took 16.0 GB (mem) and 19.0 GB (lsx) of the build machine's 23 GB, so the full-size builds (D_MAX = 17 and 11, about 51,000 and 56,000 cells) were not laid out, and their clock after routing is known only from the timing before placement (make timing). The earlier attempts, on earlier designs, had stopped in detailed routing or before it, and the first run on this design failed in detailed placement until the placement search was widened (syn/pnr_place.tcl).
   * - area (45,000 cells)
     - Missed after two attempts, and listed. make synth-mem on the design as it is now gives 51,709 standard cells (7,051 flip-flops) after the flow's flat synthesis and 52,922 by unit with the hierarchy kept. The best flat figure, 50,771, was an earlier design before the peeler's neighbourhood reads got their own locate again, which the clock needs (:doc:`microarchitecture`, peeler reads located by the issue). The largest units and their budgets: peeler 12,120 (4,500), growth engine 19,320 (17,000), union-find 7,854 (7,000), window manager 3,064, registers 2,316 and history 1,193 (6,573 together against 6,500). The ingress (2,036), the weight table (2,751) and the frame (2,099) are within about 100 cells of theirs. The first attempt rebuilt the union-find unit with one lane, and the second cut the growth engine (one visit pipeline for both lanes, one-entry forwarding, shorter queues), the peeler's pipelines and the control units. The peeler's two pipelines and the tree walk hold most of what is left over (:doc:`microarchitecture`, cycle budgets and area).
   * - setup before placement, full-size netlist
     - Met before placement, after two attempts that missed it. make timing buffers each full-size netlist (mem at D_MAX = 17, lsx at D_MAX = 11) with the resizer's pre-placement buffering before it times it, and it times the paths from rst_n with the rest. No wire is counted before placement, so the figures are optimistic. On the design as it is now the worst setup slack at WC is 319.6 ps in the mem build (9,564 buffers, no failing end, no end within a tenth of the period, the worst into the union-find unit's forwarding register) and 36.0 ps in the lsx build (10,059 buffers, no failing end, 150 ends within a tenth of the period, the worst into the growth issue's first-stage slot). The lsx build has little in reserve, and small changes elsewhere move its paths: the mends of the overflow scan and the watchdog alone left it failing by 17.2 ps on a path from the commit filter's ``ce_ready`` into the radius clear locate, which the tree walk's running flag now keeps out (:doc:`verification`, timing before placement). The stop request of the record master, which comes from s_axis_tvalid, s_axis_tlast and the APB access phase without a register, is not among the ends within a tenth of the period. Before the fix of the earlier design the mem build failed by 345.7 ps at 80 ends, on a path from the peeler's issue choice (the tree walk's state register) through the window address, the growth engine's locate and the bank address arithmetic into the radius memory's read address and enable pins (27 to 32 logic cells). Registering the peeler's requests left a failure of 113.5 ps at 15 ends from the growth engine's status results through the locate that the peeler's reads shared with the visits, and a locate of the peeler's own removed it (:doc:`microarchitecture`, search pipeline and peeler reads located by the issue). The lsx build had failed by 480.2 ps at 167 ends on the design before the area cuts, mostly on the same read address and enable.
   * - CI time of about half an hour
     - Met. The last .ci/run, on a clean clone of the design as it is now with an empty HOME and nothing else running, took 27 minutes on eight cores: lint 11 s, elab 11 s, formal 218 s, coverage 547 s, mutants 462 s and test 372 s. Earlier runs took 29 minutes beside the end of a layout and 45 minutes beside six top-level runs, so the figure depends mostly on the load of the machine, and a run on a busy machine can take it over half an hour.
   * - mutation waivers (at most two)
     - Missed. Of the 37 rows of dv/mutants/mutants.tsv, 34 are killed and 3 (m03, m09 and m40) are waived as proved equivalent by dv/mutants/equiv.sh, one more than the two allowed. No test can kill an equivalent row (:doc:`mutation`).
   * - peel budget (400 cycles per job on average, 750 at the 99th percentile)
     - Missed after two attempts on the pipelined peeler. make perf measured 1,061.4 and 1,496 cycles with the pipelines alone, and 661.2 and 994 once start points were evaluated ahead (the best figure), against 1,744 and 2,798 for the peeler of the second build. The register in front of the neighbourhood reads, which the clock needs, adds a cycle to every level of a search, and make perf on the design as it is now gives 706.7 and 1,060 cycles. A job holds about 38 clusters of 3 entries, and clusters are searched one after another, so the per-cluster latency of about 18 cycles sets the peel.
   * - peeler area (4,500 cells)
     - Missed. make synth-mem gives the peeler 12,120 cells with 1,999 flip-flops on the design as it is now, against 11,503 and 2,054 before the tree walk. The tree walk added about 1,400 cells, the area cuts of the pipelines took back about 1,200 by the peeler's own count (``dv/unit/peeler/area.sh``, 14,078 cells before the cuts and 12,879 after), and the request register with the fifth front stage added about 300. Most of what is left is logic around the entries in flight: the 8:1 selects of the pass window, the address compares and the address arithmetic of each stage. The FIFO depths were not reduced, because on the peeler testbench the issue queue, the evaluation FIFO, the candidate FIFO and the start FIFO all reach their full depth.
   * - union-find area (7,000 cells)
     - Missed after two attempts. ``make synth-mem`` gives the union-find unit 7,854 cells with 861 flip-flops on the design as it is now (7,781 on the design it was built on), 854 over its budget, against 12,718 and 1,371 with two union lanes. The first attempt served both union ports with one lane of two slots and removed the lock table, and the second gave the status engines three slots with the first read on arrival and halved the join queue. One slot would meet the budget (about 6,600 cells by the count of :doc:`microarchitecture`) but costs the grow phase 21 %. The lane (about 3,800 cells), the two status engines (about 1,450) and the bank row selects (about 930) are the largest parts.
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
     - The frame's beat stage decides an issue from TREADY of the same cycle, which puts a path from the m_axis input through the issue to the commit-buffer address. The register counters and the history's ring pointers add through ripple chains up to 32 cells deep, and so do the job queue's window latency (a 4-to-1 stamp select and a 32-bit difference), its line and round counters and the window manager's watchdog and SEQ. make timing times them before placement, and none of them is within a tenth of the period there. The layouts at D_MAX = 7 meet timing with them after routing, and their timing with wires at full size is not known.
   * - slow path cost
     - A burst that overflows the frontier or the touched list costs about 15,000 cycles per pass at d = 17 on the slow path, and such a job can come close to the default watchdog of 262,144 cycles. make perf took no slow path.
   * - union rate of one lane
     - The union-find unit serves both union ports with one lane of two slots to save area. With the growth engine that skips status parts, ``make perf PERF_ARGS="--total-rounds 500 +growth_stats"`` gives a grow phase of 811.0 cycles on average (1,593 at the 99th percentile) against 764.7 (1,501) with the two lanes before, and a union port waits in 15.3 % of the grow-part cycles against 9.4 %. The worst window of that run went from 8,435 to 8,649 cycles, within the 9,061 of the target. The full run was not repeated.
   * - open bottom in the unit testbenches
     - The growth and peeler unit testbenches never use an open-bottom window, so only the top-level tests cover that rule.
   * - abort during the peel
     - top_abort_peel_sweep sends ABORT headers at offsets swept over both peels of window 0 at d = 7, under traffic and backpressure, and passes: the records stop as specified, the frame holds only the records sent, and the next experiment decodes bit-exactly. A job peels about ten clusters at d = 7, and the search of one cluster overlaps the pass of the one before, so the test does not tell an abort in a search from one in a pass. The peel runs to its end after an abort, and the bound checkers assert that every vertex word the peel wrote is zero at peel_done and that every radius row is zero at the next load.
   * - cost of the peeler's tree walk
     - A cluster whose search frontier reaches 488 entries is peeled by the tree walk, which re-walks the tree above every level. It takes about 17.8 cycles per detector and level on the peeler testbench, at most 128 (N + 1)(D + 1) cycles by the checker's bound, so a fully grown d = 17 window whose frontier passes the limit with the full list takes 5.5 x 10^5 cycles (3,046 detectors of depth 15), one of 4,222 detectors and depth 18 takes 1.27 x 10^6 cycles, and the deepest cluster that can enter the walk at d = 17 up to 4.1 x 10^8 cycles at the measured rate. No watchdog covers the peel phase, and an abort waits for ``peel_done``, so the engine is held that long. The walk adds 1,698 cells to a peeler already over its budget. A later run of the chunked path would wait on the frontier limit only if its frontier passed the first run's by more than the nine detectors that can be in flight (:doc:`microarchitecture`, slow path), which the checker's a_later_run_below_limit asserts in every simulation. The top-level tests top_peel_frontier_middle, top_peel_frontier_mixed and top_peel_frontier_back_to_back run windows at d = 17 whose widest search has a frontier of 640, 596, and 575 and 543 by the model, and each peel goes through the walk in 1.6 to 1.9 million cycles.
   * - grow phase of dense windows at d = 17
     - The dense windows of the peel frontier tests (every detector above a root a defect, weights 1 and 15) spend 315,999 cycles in the grow phase in top_peel_frontier_fit and 808,684 in top_peel_frontier_middle, far beyond the 15,000 cycles per pass given for the slow path. With WATCHDOG at its reset value of 262,144 such a window ends by the watchdog and commits no flips, so the peel frontier tests set it to 0xFFFFFF. No document bounds the grow phase, and the tests allow it 1,500,000 cycles.
   * - peeler slow path cost
     - A cluster of N entries over the list is searched about N / 512 times, so the cluster of 4,222 detectors at d = 17 took 175,792 cycles on the peeler testbench.
   * - timing of the peeler
     - make timing times the pipelined peeler and the tree walk before placement with the rest of the block. No end in or from the peeler is within a tenth of the period in the mem build, and in the lsx build some ends from the peeler into the growth engine and the union-find unit are. Their timing with wires is known from the layouts at D_MAX = 7 only.
   * - truth checks of the two-patch tests
     - Besides the bit-exact check against the model, the two-patch tests compare their LOGICAL and MERGED results with the sampler's truth and allow 10 % of them to differ. At d = 3 and p = 1 % an experiment decodes wrong often enough that a test of four to ten results can miss this limit by one result on some draws. top_lsx_merged_abort, top_lsx_merged_soft_reset and top_lsx_merge_xx_d5_phen each failed it in one of the runs of this work, while every record matched the model. The testbench now draws its port timing from a stream of its own, so a test's shots no longer change with the design's timing, and all three pass.
   * - erasure rule
     - An erased detector gives weight 0 to its space edges too. That helps only when the erasure also hits the plaquette's data qubits. With outcome-only erasures the sampler measured higher logical error rates with the flags than without them.
   * - proof run time
     - The prove and sums tasks of mq_union_find (d = 3, depths 16 and 17) took 370 s and 403 s on the unit's own runs. In the one make formal run with the tasks side by side, on a machine at a load of 15 to 26, both passed the wall-clock limit of 600 s per task and failed the run. The limit is now 600 s of CPU time per process of a task, with 1,800 s of wall-clock time against a hang, so waiting for a core no longer fails a task, but a task that needs more than 600 s of solver time still fails. Run again on their own under that limit on the same busy machine, prove passed in 388 s of CPU time (603 s of wall-clock time) and sums in 371 s (586 s), so they hold about a third of the limit in reserve.
   * - mem-build gate count of the two-patch work
     - The two-patch items were to leave the mem build's generic gate count per unit unchanged. After ABC the counts moved by a few gates, also in units that no item touched (for example one union lane by 36 gates while the other instance of the same module stayed), and before ABC they are the same except 3 cells of the unchanged union lane. The changed units (ingress, history, weight table, growth engine, peeler, commit filter, window manager with its job queue, frame) were each shown equivalent to their earlier versions at LSX = 0 with Yosys ``equiv_make``, ``equiv_simple`` and ``equiv_induct``. Those scripts are not in the repository, and no equivalence check of the whole mem build was run.
   * - timing of the two-patch paths
     - make timing-lsx times the two-patch paths before placement with the rest of the lsx build and finds no failing end (36.0 ps of slack at worst). The paths named in the earlier review are the mode terms of ``mq_neighbour_modes`` in the growth issue, the peel neighbour mask, the peeler's neighbour table and the commit filter, the fold compare in the radius memory's read address, and ``cf_corr``, which goes from the commit filter's edge register through the mode terms into the merge controller without a register. The lsx layout at D_MAX = 7 meets timing after routing with 10.3 ps of slack, and their timing with wires at full size is not known.
   * - area of the window manager, the history and the registers
     - ``make synth-unit`` gives 3,070, 1,137 and 2,298 cells, 6,505 together against the shared budget of 6,500. The history's RTL did not change and its figure moved from 1,105, and other unchanged units moved by up to 48 cells, so the three units are at their budget within the spread of the flow, not safely under it. The window latency of MAX_WINDOW_CYCLES (a 32-bit cycle count, four 32-bit stamps and a 32-bit difference, about 950 cells) and the seven 32-bit counters of the registers (about 1,430) are fixed by the interface.
   * - area of the ingress
     - Not cut. ``make synth-unit`` gives 2,003 and 2,020 cells on unchanged RTL against 2,000, and ``make synth`` gave 2,018. Ripple forms of its round compare and defect count made it larger, so no cut was kept.
   * - abort record fields from the ingress
     - The ERROR record of an abort takes its code and round from ``ing_error_code`` and ``ing_error_round`` instead of a copy in the window manager. This relies on the ingress taking no header while ``ing_hold`` is high, and the window manager's checker asserts with a_abort_error_held that both hold while the abort runs.
   * - window latency register without reset
     - The job queue's difference register of the window latency has no reset, because mq_csr takes it only with its valid bit. It holds X after reset until the first window's second commit, which the gate-level reset check from X would see on that internal net only. make gate-reset passes on the netlist of the design as it is now, because it checks only the control outputs.
   * - coverage exclusions by text
     - Each entry of dv/coverage_exclusions.txt names the text of its first line, and of its last line for a range, and the report fails when a named line no longer holds it. The lines between are not checked, so a body that grows inside its function keeps the old range until the last line moves too.
   * - gate-level check
     - make gate runs one top-level test (top_random_d3_x_cc, d = 3) on the synthesized mem netlist. The Verilator build is two-state, takes our own flip-flop models and has no bound checkers, so only the scoreboard checks it. The Icarus reset check holds every input idle and makes no APB access. The netlist is the synthesis result, before the layout's buffering and resizing, and the lsx netlist is not checked.
   * - layout report
     - syn/pnr_report.py has read five finished layouts. Four passed, and it failed the one with negative slack (WC setup -6.7 ps in the mem build), naming the three setup figures. Its other failing paths were checked on reports that were spoiled on purpose, not on a layout that failed. The max slew and max cap counts are printed but do not fail the report.
   * - back-to-back settling marks
     - Two neighbouring detectors that join in the drain and whose marks are issued in consecutive cycles would each see the other free and offer the whole weight as a share, where the pass rule gives half of it. The issue covers this with the far-end adjustment (the flag-only bit of a settling mark). With that bit removed, growth_random_d7, growth_dense and growth_mark_pairs still pass, and growth_mark_pairs runs the same number of cycles, so no test shows the case. The step only goes wrong when that half share is the smallest of the pass and the two detectors belong to clusters that stop when they meet, and no directed test builds it.
   * - recheck hold coverage
     - growth_recheck_hold must see a recheck held at a full queue of two entries. After the settling marks its two dense scenarios held none, so two more were added, and a recheck is now held in 3 of the test's 1.1 million cycles. A small change of issue timing can take that to 0 and fail the test without a fault.
   * - step rule check
     - The growth testbench checks after every pass that the step is between 1 and the rule's smallest share and is applied exactly, not which visit offered the smallest share. A share offered too large on one end of an edge is harmless while the other end offers the right one, and the check cannot tell these apart.
   * - growth union queues of four
     - Each growth lane's union queue holds four entries instead of eight to save 1,546 cells (make area). ``make perf PERF_ARGS="--total-rounds 500 +growth_stats"`` gives a grow phase of 815.6 cycles per job against 811.0 with eight, 1,619 at most against 1,593, and a reaction time of 2,663 cycles at the 99th percentile against 2,649. The full ``make perf PERF_ARGS=+growth_stats`` with the cut gives a grow phase of 825.2 cycles on average and 1,546 at the 99th percentile, and a reaction time of 2,762 cycles at the 99th percentile, against 820.6, 1,539 and 2,763 with union queues of eight, so the reaction target stays missed by about 100 cycles. With the settling marks merged in, the 500-round run gives 796.8 cycles on average and 1,587 at most, against 793.1 and 1,570 with the settling marks and union queues of eight. The full run on the merged design gives 806.7 and 1,518 at the 99th percentile, against 803 and 1,514, and a reaction time of 2,726 cycles at the 99th percentile, against 2,728. Without the cut the growth engine would be about 1,200 cells over its budget by the estimate of :doc:`design_review` (row 101).
   * - second share port of the cluster tracker
     - Every share now comes from the growth engine's one visit pipeline on the first share port, and the second port is tied off. The tracker still takes two ports, and only a flat synthesis removes the unused compare.
   * - register reads during a job
     - A WEIGHT_DATA access that waits for a read slot takes up to three issue cycles from the growth engine or the peeler (:doc:`microarchitecture`, weight table). A loop of back-to-back WEIGHT_DATA reads, one about every ten cycles, can therefore take up to a third of the issue cycles while it runs. top_port_weight_read_busy checks the wait and the data of each read, but no test measures what such a loop costs a job.
   * - headers held after a packet end
     - A record header that waits in the frame's beat stage leaves at the earliest four cycles after the last TLAST beat taken on s_axis or CTRL.SOFT_RESET write, so a stream of short packets can hold it longer. make perf gives the same window, backlog, reaction and phase figures as before the stop window. The request is combinational from the s_axis and APB inputs into the output register's load, and its timing with wires is known only from the layouts at D_MAX = 7.
   * - aimed stops
     - top_port_stop_at_load_end and top_port_abort_at_load_end aim their stops at the load ends of a clean run of the same syndrome, and top_port_stop_at_toggle_wait aims its soft resets at the cycles in which a history toggle waits. They run without backpressure and rely on the replay repeating its timing. Each has a cover point that fails the test when no aimed stop lands where it was aimed.
   * - lsx build at D_MAX = 7
     - The radius memory's fold of O rows, in the growth visit, the radius clears and the read address, compares row quotients against MQ_PATCH_ROWS / 3, which holds only where MQ_PATCH_ROWS is a multiple of 3, as at D_MAX = 11. A Verilator build of the lsx top at D_MAX = 7, the size that make pnr lays out, decoded a one-patch experiment at d = 7 wrongly (a FRAME record without its flip), while d = 3 and 5 passed. The lsx layout therefore stands for size and timing only, and no test runs the lsx build at D_MAX = 7.
   * - phase times of a cleared load
     - The phase monitor marks a job as abandoned only at ``grow_abandon``, so a load that a preemption clears at its end looks like a job of its own. job_cycles() in the two-patch tests keys jobs by their order and would then take the wrong window. top_lsx_merged_watchdog_seam checks that it sees six jobs and passes.
   * - forwarding in the radius memory
     - A read takes the first entry of every write that meets it in flight, which is right only because the lanes and the clears repeat one entry over the row and no read is in flight during the init and the load. ``a_forward_uniform`` in the radius memory's checker catches a write that breaks this in simulation, and nothing checks it formally.
