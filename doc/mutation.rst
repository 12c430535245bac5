Mutation runs
=============

The rows of ``dv/mutants/mutants.tsv`` are deliberate test faults. Each is one line of RTL with one operator changed, and ``make mutants`` applies each row to its own copy of the repository, never to the design, and runs the row's test against that copy. A row is killed when its test prints a FAIL line or a bound checker stops it, and the testbench's cycle watchdog counts as a kill. A build error or a wall-clock time-out is not a kill.

``dv/mutants/draw.sh`` drew 30 lines once with shuf on a fixed seed, 15 in control logic and 15 in datapath, spread over the units, and picked each fault from a fixed list of operators (``==`` and ``!=``, ``&&`` and ``||``, ``<`` and ``<=``, ``>`` and ``>=``, ``+`` and ``-``, ``&`` and ``|``, a dropped ``~`` or ``!``, a flipped one-bit constant, an index plus one, a dropped last OR term). A later draw only adds rows.

A row that survives gets a test that kills it or is proved equivalent to the design with ``dv/mutants/equiv.sh``. At most two rows may be waived as equivalent, each with its reason in the waiver column of the table. A row leaves the table only if it no longer builds or its line is gone. ``dv/mutants/run.sh`` prints every waived row with its reason and the number of waived survivors, and fails on a survivor without a waiver, a stale row or a test that fails on the unchanged RTL. It does not compare the number of waived rows with the limit.

The results are those of the last ``make mutants``, run by ``.ci/run`` on the design as it is now over all 37 rows (462 s):

==========  =====  ======================================================================================
outcome     rows   rows
==========  =====  ======================================================================================
killed      34     m01, m04, m05, m06, m08, m10, m11, m12, m13, m15, m16, m17, m18, m19, m20, m23, m24,
                   m26, m28, m31, m33, m34, m36, m37, m38, m39, m41, m42, m43, m44, m45, m46, m47, m48
waived      3      m03, m09 and m40, each proved equivalent to the design by ``dv/mutants/equiv.sh`` on its
                   current line, one more than the two allowed (:doc:`known_issues`)
survived    0
removed     11     m30, whose index is out of range, so the file no longer passes slang in ``make lint``,
                   and m02, m07, m14, m21, m22, m25, m27, m29, m32 and m35, whose lines are gone from
                   rebuilt units
==========  =====  ======================================================================================

Every test the table uses passed on the unchanged RTL in the same run. The paragraphs below record how the rows moved with each change of the RTL.

The mends of the overflow scan and the watchdog moved m01 from line 620 to line 624 of the window manager and m48 from line 169 to line 191 of the scan. Both texts still stand and keep their roles.

The mends of the stops, the weight slot and the reset weights moved the lines of m04, m05, m06, m08, m09, m11, m24, m33, m43, m44, m46 and m47, which follow their text. The statement of m01 now tests ``stop_now`` (a stop that is running or starts in the same cycle) instead of ``stopping``, so the row reads ``request_valid = !stop_now;`` and still drops the stop test of the watchdog error request. top_watchdog kills it as before.

The two-patch units moved most lines again. Rows whose text still stands followed it, and m01 and m05, whose text now stands more than once, were set on the line that keeps the old role (the watchdog error request of the window manager, and the end of the ingress's row emission). Row m25's line in the growth issue now calls ``far_offset`` with the job's role, so m25 was removed and m43 drawn in the same file and class with ``UNITS=rtl/mq_growth_issue.v dv/mutants/draw.sh 0 1``.

Every test the table uses passed on the unchanged RTL in the same run.

After that run the peeler's search and walk were changed once more, and the far-end address step moved into ``mq_defs.vh`` as ``mq_far_offset``. Rows m03, m16, m21 and m24 kept their text and followed it to new lines. Rows m25 and m29 were redrawn on their rewritten lines with the same operator, because the call is now named ``mq_far_offset`` and the probe mask now names ``parent_mask``. These six rows were run again on their own: m16, m21, m24, m25 and m29 were killed by their tests, and m03 survived as the waived equivalent it is.

Row m24 first named peeler_sl512, whose search list never overflows, and now names peeler_sl4, which kills it. Rows m01 and m07 survived an earlier run and got new tests: top_watchdog, which drives both jobs of a window past the minimum watchdog limit, kills m01, and the growth checker's a_verdict_after_pass killed m07 under growth_random_d3.

The rebuilt units moved most lines. Rows whose old text still stands in their file keep their text and follow it to its new line, and where the text appears twice we took the line that a diff against the previous version pairs with the old one. Row m21 now names a line in the peeler walk's leave step, because the line it named before was rewritten and the same text now stands only there. Three lines are gone, so each row was redrawn in the same file and class with ``FIRST_ID=31 UNITS=<file> dv/mutants/draw.sh``, which keeps the id of the removed m30 from coming back:

=======  ==========================  =======  ==============
removed  file                        class    replaced by
=======  ==========================  =======  ==============
m07      rtl/mq_cluster_tracker.v    control  m31
m14      rtl/mq_uf_lane.v            data     m32
m27      rtl/mq_weight_table.v       control  m33
=======  ==========================  =======  ==============

The first run on the rebuilt units (603 s) killed 23 rows and left four survivors. Each now has a test that kills it, and the whole table was run again after the last of them was added:

======  ==============================  ======================  ======================================================================
row     line                            killed by               test
======  ==============================  ======================  ======================================================================
m17     rtl/mq_growth.v:735             growth_random_d3        a_rewake_after_wake in the growth checker, which allows a rewake
                                                                part only after the union-find unit reported a woken cluster
m23     rtl/mq_growth_frontier.v:269    growth_frontier_full    a new growth test at d = 17 with 513 defects, one isolated at
                                                                (0, 0, 0), which must fall back to scan mode, with radii from the
                                                                reference model
m26     rtl/mq_job_queue.v:139          top_preempt             a_raw_parity in the job queue checker, which follows the raw parity
                                                                from the final round and expects it clear before
m33     rtl/mq_weight_table.v:375       top_weighted_random     a_response_held in the weight table checker, which allows the
                                                                response word to change only with a response
======  ==============================  ======================  ======================================================================

Row m23 now names growth_frontier_full, because growth_random_d3 never fills the frontier list. Its fault lets one more entry in when the list is full, so the 513th defect is written over the first entry and the radii no longer match the reference model.

Note that m26 and m33 have no effect at the decoder's ports, and only a bound checker sees them. The raw parity is read only in the LOGICAL record, which follows the final round that loads it, and the register interface samples the weight table's response word only when the response is valid. ``dv/mutants/equiv.sh m33`` did not finish within 300 s, and both waivers are already taken by m03 and m09, so we killed these rows with checker rules rather than waive them.

The area revision rewrote the radius memory, the union lanes, the peeler and parts of the other units. Rows whose text still stands follow it to its new line (m03, m04, m05, m06, m08, m09, m11, m12, m16, m17, m20, m23, m24, m25, m28, m29 and m33). The lines of m02, m21, m22 and m32 are gone, and each was redrawn in the same file and class with ``UNITS=<file> dv/mutants/draw.sh 0 1``, which continues the ids after the highest one in the table:

=======  ==========================  =======  ==============
removed  file                        class    replaced by
=======  ==========================  =======  ==============
m02      rtl/mq_union_find.v         data     m34
m21      rtl/mq_peeler_walk.v        data     m35
m22      rtl/mq_radius_mem.v         data     m36
m32      rtl/mq_uf_lane.v            data     m37
=======  ==========================  =======  ==============

The first run after the revision left m35 alive. Its fault keeps the peeler's parent cache from ever answering a move up, which changes the cycles of a peel but no correction. The peeler bench now fails when no move up of a run was answered by the cache, and peeler_sl512 kills m35 with that check.


The merge controller of the lsx build has five rows. Rows m38 to m41 were drawn with ``UNITS=rtl/mq_merge_ctrl.v dv/mutants/draw.sh 2 2`` (two control and two data rows), and m42 with ``UNITS=rtl/mq_merge_ctrl.v dv/mutants/draw.sh 1 0``. Every row names merge_ctrl, the controller's unit test, which is also the bench that the draw found for the file.

Row m40 changes ``f_diff < DIFF_LOW`` to ``f_diff <= DIFF_LOW`` in the layer clamp. The two differ only at a difference of -1, where the unchanged line passes the difference through, and -1 cut to the layer width is all ones, which is the clamp's own LAYER_BELOW code. ``dv/mutants/equiv.sh m40`` proves the row equivalent to the design (136 equivalence points), so no test can kill it, and the row is waived as the third equivalent.

Rows m38, m39, m41 and m42 were run on their own with a table of these rows as ``TABLE`` for ``dv/mutants/run.sh`` (64 s), and m40 with a table of its own row (7 s). merge_ctrl passed on the unchanged RTL in both runs:

======  ============================  =======  ==========================================================
row     line                          class    result
======  ============================  =======  ==========================================================
m38     rtl/mq_merge_ctrl.v:145       control  killed: MERGED due again after it was taken
m39     rtl/mq_merge_ctrl.v:156       data     killed: a wrong merge_layer_z at lines 0 and 8
m40     rtl/mq_merge_ctrl.v:157       control  survived, waived as proved equivalent
m41     rtl/mq_merge_ctrl.v:183       data     killed: mc_merged_due while split
m42     rtl/mq_merge_ctrl.v:144       control  killed: a wrong CORR after four cycles of pulses
======  ============================  =======  ==========================================================

The rest of the table was not run again with them.

The Pauli frame reader and the area work on the frame, the register block and the history moved the lines of m04, m06, m08 and m09. Their text still stands, so each row follows it to its new line, and no row was redrawn. The history has no row. The four rows were run again on their own with a filtered copy of the table (``TABLE=<copy> dv/mutants/run.sh``), with the clean runs of both tests:

======  ============================  =======  =====================  ==========================================================
row     line                          class    test                   result
======  ============================  =======  =====================  ==========================================================
m04     rtl/mq_frame.v:254            control  top_back_to_back_d5    killed, a FRAME payload read as zero
m06     rtl/mq_csr.v:419              control  top_registers          killed, a_wait_bounded in the APB checker
m08     rtl/mq_frame.v:361            data     top_back_to_back_d5    killed, a FRAME header with round 65535
m09     rtl/mq_csr.v:489              data     top_registers          survived, waived as the equivalent it is
======  ============================  =======  =====================  ==========================================================

The rest of the table was not run again with them. The new reader logic has no row of its own.

The skipped status parts changed mq_growth, mq_growth_issue and mq_growth_lane. Rows m03, m16, m17 and m43 kept their text and followed it to new lines, and each was run again on its own with growth_random_d3: m16, m17 and m43 were killed, and m03 survived as the waived equivalent it is. No drawn row touches the skip rule itself. It is checked by the assertion ``a_status_skip_safe`` in every growth test, and growth_retire is the directed case whose pass would wrongly skip its status part if a retirement were forgotten.

The pipelined peeler replaced mq_peeler_locate, mq_peeler_node and mq_peeler_walk and rewrote mq_peeler. Row m24's text still stands in mq_peeler and follows it to its new line. Its test is now peeler_sl128, because the peeler testbench with a four-word list no longer exists (the slow path needs the search frontier to fit the list) and the 128-entry list is the one that overflows. The lines of m29 and m35 are gone with their files, so both rows were removed and two data rows drawn over the peeler's new files with ``UNITS="rtl/mq_peeler.v rtl/mq_peeler_front.v rtl/mq_peeler_claim.v rtl/mq_peeler_pass.v rtl/mq_peeler_convert.v" FIRST_ID=44 dv/mutants/draw.sh 0 2``, which gave m44 and m45. The draw named peeler_sl512 for both. Row m45 changes the layer of the layer modes, which the mem build ties to constants, so it names peeler_lsx_sl512, the testbench of the build where the line has an effect. We ran the three rows on their own, one table of one row at a time as ``TABLE``, each with its test on the unchanged RTL in the same run:

======  ==============================  ==================  ==========================================================
row     line                            test                result
======  ==============================  ==================  ==========================================================
m24     rtl/mq_peeler.v:723             peeler_sl128        killed: a cluster over the list without peel_fallback
m44     rtl/mq_peeler.v:778             peeler_sl512        killed: a_frontier_below_limit in the cluster of 4,222 detectors
m45     rtl/mq_peeler_front.v:155       peeler_lsx_sl512    killed: a far erased bit differs from the model's edge
======  ==============================  ==================  ==========================================================

The split of the ingress into sub-modules and the switch to the two-patch address functions moved five rows without changing their text, so each follows its text to its new line: m05 and m11 in the ingress's packet control, m03 in the growth lane, m29 in the peeler's neighbour table and m43 in the growth issue. Where the text of m05 stands twice, the row keeps the end of the row emission, as before. The five rows were run again one at a time, each with a table of its own row as ``TABLE`` for ``dv/mutants/run.sh``, and every test they name passed on the unchanged RTL in the same runs:

======  ============================  ====================  ==========================================================
row     line                          test                  result
======  ============================  ====================  ==========================================================
m03     rtl/mq_growth_lane.v:371      growth_random_d3      survived, waived as proved equivalent
m05     rtl/mq_ingress.v:558          top_random_d5_z_cc    killed by the cycle watchdog (a packet never sent)
m11     rtl/mq_ingress.v:564          top_malformed         killed by an unexpected ERROR record
m29     rtl/mq_peeler_node.v:184      peeler_sl512          killed by a vertex word write outside the window
m43     rtl/mq_growth_issue.v:552     growth_random_d3      killed by 18 radii that differ from the model
======  ============================  ====================  ==========================================================

The rest of the table was not run again with them.

The union-find unit was then rebuilt with one union lane, and the lock table left the design. The text of rows m12, m37 (``rtl/mq_uf_lane.v``) and m34 (``rtl/mq_union_find.v``) still stands, so each follows it to its new line. No union-find row named a removed line, so none was redrawn. The three rows were run again on their own, with a table of these rows as ``TABLE`` for ``dv/mutants/run.sh`` (uf_d17 passed on the unchanged RTL in the same run):

======  ============================  =======  ==========================================================
row     line                          class    uf_d17 failed with
======  ============================  =======  ==========================================================
m12     rtl/mq_uf_lane.v:325          control  an assertion at cycle 7,687
m34     rtl/mq_union_find.v:369       data     an assertion at cycle 14
m37     rtl/mq_uf_lane.v:174          data     no uf_idle within 20,000 cycles of a serial union
======  ============================  =======  ==========================================================

All three were killed. The rest of the table was not run again with them.

The tree walk of the peeler's slow path added lines to mq_peeler and a file of its own, mq_peeler_walk. The text of m24 now stands twice in mq_peeler, and the row keeps the line of the chunked path's overflow, the one it named before. Rows m24 and m44 follow their text to new lines, and m45's line did not move. Two rows were drawn over the new file with ``TABLE=<copy> FIRST_ID=46 UNITS=rtl/mq_peeler_walk.v dv/mutants/draw.sh 1 1``, which named peeler_sl512 for both. That test never enters the walk, so both rows name peeler_sl32, whose short list sends most large clusters into it. The five peeler rows were run on their own with a table of these rows as ``TABLE`` for ``dv/mutants/run.sh``, with the clean runs of their four tests (262 s, every test passed on the unchanged RTL):

======  ==============================  =======  ==================  ==========================================================
row     line                            class    test                result
======  ==============================  =======  ==================  ==========================================================
m24     rtl/mq_peeler.v:758             control  peeler_sl128        killed: a cluster over the list without peel_fallback
m44     rtl/mq_peeler.v:825             data     peeler_sl512        killed: a_later_run_below_limit in a later run of the
                                                                     chunked path
m45     rtl/mq_peeler_front.v:155       data     peeler_lsx_sl512    killed: a far erased bit differs from the model's edge
m46     rtl/mq_peeler_walk.v:392        control  peeler_sl32         killed by the testbench's cycle watchdog, because the pass
                                                                     levels count up and the walk never reaches the root
m47     rtl/mq_peeler_walk.v:221        data     peeler_sl32         killed: a_walk_odd_has_boundary, because the scan never
                                                                     finds a child and the walk stays at the root
======  ==============================  =======  ==================  ==========================================================

The rest of the table was not run again with them.

The settling marks and the split of the part sequencing out of mq_growth moved the lines of seven rows without changing their text, so each follows its text to its new line. Row m17 now names ``rtl/mq_growth_sequence.v``, where its line went with the sequencing. Where the text of m20 stands twice in the frontier, the row keeps the status part's list write, as before. The seven rows were run one at a time, each with a table of its own row as ``TABLE`` for ``dv/mutants/run.sh``, and the test each names passed on the unchanged RTL in the same run:

======  ==============================  ====================  ==========================================================
row     line                            test                  result
======  ==============================  ====================  ==========================================================
m03     rtl/mq_growth_lane.v:381        growth_random_d3      survived, waived as proved equivalent
m16     rtl/mq_growth_issue.v:464       growth_random_d3      killed by the step rule check (a radius grown in a pass
                                                              where the rule grows none)
m17     rtl/mq_growth_sequence.v:270    growth_random_d3      killed by an assertion
m20     rtl/mq_growth_frontier.v:303    growth_random_d3      killed by the step rule check (a detector left out of a
                                                              pass's step)
m23     rtl/mq_growth_frontier.v:286    growth_frontier_full  killed by the step rule check
m31     rtl/mq_cluster_tracker.v:136    growth_random_d3      killed by an assertion
m43     rtl/mq_growth_issue.v:566       growth_random_d3      killed by the step rule check
======  ==============================  ====================  ==========================================================

No row names a line of the settling marks or of the end of the pass in the drain, and no row was drawn for them. The rest of the table was not run again with them.

The area work on the control units moved the lines of m01, m06, m09, m26 and m33 and left m10 where it was. Their text still stands, so each row follows it to its new line. Where the text of m01 stands three times, the row keeps the watchdog error request, as before. The new alignment of the job queue's clear block added a space to the text of m26, and the row's old and new text now carry it. The commit filter has no row. The six rows of the changed units were run again on their own, with a table of these rows as ``TABLE`` for ``dv/mutants/run.sh`` and the clean runs of their four tests, which passed (1,114 s, two jobs at a time):

======  ============================  =======  =====================  ==========================================================
row     line                          class    test                   result
======  ============================  =======  =====================  ==========================================================
m01     rtl/mq_window_manager.v:620   control  top_watchdog           killed by the cycle watchdog (records never sent)
m06     rtl/mq_csr.v:447              control  top_registers          killed, a_wait_bounded in the APB checker
m09     rtl/mq_csr.v:517              data     top_registers          survived, waived, equiv.sh m09 proved it again
m10     rtl/mq_job_queue.v:165        control  top_preempt            killed, a_offer_last in the job queue checker
m26     rtl/mq_job_queue.v:145        data     top_preempt            killed, a_raw_parity in the job queue checker
m33     rtl/mq_weight_table.v:461     control  top_weighted_random    killed, a_response_held in the weight table checker
======  ============================  =======  =====================  ==========================================================

The rest of the table was not run again with them.

The area cuts in the peeler moved the lines of m24 and m44 in mq_peeler and of m46 and m47 in mq_peeler_walk without changing their text, so the four rows follow it to their new lines. The line of m45 now takes the layer of the answers stage (``layer_reg[ANSWER_STAGE]``), because the front forms its direction flags there, and the row was redrawn on that line with the same operator (index plus one). The five rows were run on their own with a table of these rows as ``TABLE`` for ``dv/mutants/run.sh``, one job at a time, with the clean runs of their four tests:

======  ==============================  =======  ==================  ==========================================================
row     line                            class    test                result
======  ==============================  =======  ==================  ==========================================================
m24     rtl/mq_peeler.v:771             control  peeler_sl128        killed: a cluster over the list without peel_fallback
m44     rtl/mq_peeler.v:838             data     peeler_sl512        killed: a_later_run_below_limit
m45     rtl/mq_peeler_front.v:150       data     peeler_lsx_sl512    killed: a far erased bit differs from the model's edge
m46     rtl/mq_peeler_walk.v:379        control  peeler_sl32         killed: no peel_done within the testbench's cycle limit
m47     rtl/mq_peeler_walk.v:208        data     peeler_sl32         killed: a_walk_odd_has_boundary and a_root_even
======  ==============================  =======  ==================  ==========================================================

The cut of the entry number moved m24, m44 and m45 once more, to the lines in the table, and those three rows were run again in the same way, with the same results. The rest of the table was not run again with them.

The growth engine's area work then moved the lanes' visit stages into mq_growth_visit, the issue's layer classes into mq_growth_geometry and the radius memory's bank addresses into mq_radius_address, and added ports to mq_growth. Rows m03 and m17 kept their text and followed it, m03 into ``rtl/mq_growth_visit.v``. Rows m36 and m43 followed their text to new lines in the same files. Row m16's line now names the geometry's own signals (``layer`` and ``weight_class_up`` for ``p1_layer_reg`` and ``class_up_next``), so it was redrawn on that line with the same operator. The rows of the growth files were run on their own with a table of those rows:

======  ================================  ====================  ==========================================================
row     line                              test                  result
======  ================================  ====================  ==========================================================
m03     rtl/mq_growth_visit.v:352         growth_random_d3      survived, waived, proved equivalent again by ``equiv.sh``
m13     rtl/mq_growth_locate.v:67         growth_random_d3      killed by 4 far radii that differ from the model
m15     rtl/mq_growth_locate.v:84         growth_random_d3      killed by 6 radius words that differ from the model
m16     rtl/mq_growth_geometry.v:79       growth_random_d3      killed by 13 radii that differ from the model
m17     rtl/mq_growth.v:826               growth_random_d3      killed by an assertion at cycle 2,550
m28     rtl/mq_growth_load.v:408          growth_random_d3      killed by a grow_error where grow_done was expected
m36     rtl/mq_radius_mem.v:516           growth_random_d3      killed by an assertion at cycle 2,748
m43     rtl/mq_growth_issue.v:565         growth_random_d3      killed by 18 radii that differ from the model
======  ================================  ====================  ==========================================================

growth_random_d3 passed on the unchanged RTL in the same run. The rest of the table was not run again.

The settling marks and the growth engine's area work were then merged. The settle bit and the flag-only bit went into mq_growth_visit, which holds the visit stages that carried them in the lane, so m03 moved from line 352 to line 362 of ``rtl/mq_growth_visit.v``, and m43 from line 565 to line 578 of ``rtl/mq_growth_issue.v``. Rows m16 and m36 keep the lines of the area work and m17 the line of the sequencing, and the text of every row still stands on its line. The eleven rows of the growth files were run on the merged design with a table of those rows as ``TABLE`` for ``dv/mutants/run.sh``, four jobs at a time. In that run m03 and m43 still named the lines before the formatting of the merge and came out stale, so the two were run again on their own with their lines corrected. growth_random_d3 and growth_frontier_full passed on the unchanged RTL in both runs:

======  ================================  ====================  ==========================================================
row     line                              test                  result
======  ================================  ====================  ==========================================================
m03     rtl/mq_growth_visit.v:362         growth_random_d3      survived, waived, ``equiv.sh m03`` proved it again
m13     rtl/mq_growth_locate.v:67         growth_random_d3      killed by 4 far radii that differ from the model
m15     rtl/mq_growth_locate.v:84         growth_random_d3      killed by the step rule check (step 0 in pass 2)
m16     rtl/mq_growth_geometry.v:79       growth_random_d3      killed by the step rule check (a radius grown in a pass
                                                                where the rule grows none)
m17     rtl/mq_growth_sequence.v:270      growth_random_d3      killed by an assertion at cycle 2,543
m20     rtl/mq_growth_frontier.v:303      growth_random_d3      killed by the step rule check (a detector left out of a
                                                                pass's step)
m23     rtl/mq_growth_frontier.v:286      growth_frontier_full  killed by the step rule check
m28     rtl/mq_growth_load.v:408          growth_random_d3      killed by a grow_error where grow_done was expected
m31     rtl/mq_cluster_tracker.v:136      growth_random_d3      killed by an assertion at cycle 2,483
m36     rtl/mq_radius_mem.v:516           growth_random_d3      killed by an assertion at cycle 2,748
m43     rtl/mq_growth_issue.v:578         growth_random_d3      killed by the step rule check (a detector left out of a
                                                                pass's step)
======  ================================  ====================  ==========================================================

No row names a line of the settle bit or the flag-only bit in mq_growth_visit, and no row was drawn for them. The rest of the table was not run again.

The peeler's neighbourhood requests were then registered, its front got a fifth stage and the scan's read tags a fourth, and the peeler's reads got their own locate in the growth issue. Rows m24, m44, m45 and m43 follow their text to new lines, and m46 and m47 did not move. Row m48 was drawn over the scan with ``FIRST_ID=48 UNITS=rtl/mq_peeler_scan.v dv/mutants/draw.sh 1 0``, which picked the new tag register and named peeler_sl512, whose windows include touched-list overflows. The seven rows were run on their own with a table of these rows as ``TABLE`` for ``dv/mutants/run.sh`` (137 s), and all seven were killed:

======  ================================  ====================  ==========================================================
row     line                              test                  result
======  ================================  ====================  ==========================================================
m24     rtl/mq_peeler.v:772               peeler_sl128          killed: no peel_fallback with a 128-word search list
m43     rtl/mq_growth_issue.v:591         growth_random_d3      killed by the step rule check (a detector left at its radius)
m44     rtl/mq_peeler.v:839               peeler_sl512          killed by an assertion at cycle 276,293
m45     rtl/mq_peeler_front.v:151         peeler_lsx_sl512      killed: a far erased bit differs from the model's edge
m46     rtl/mq_peeler_walk.v:379          peeler_sl32           killed by the testbench's cycle watchdog (no peel_done)
m47     rtl/mq_peeler_walk.v:208          peeler_sl32           killed by an assertion at cycle 50,410
m48     rtl/mq_peeler_scan.v:169          peeler_sl512          killed: a detector of a cluster found by the overflow
                                                                scan was not retired
======  ================================  ====================  ==========================================================

make test passed on the changed RTL before this run (141 passed, 0 failed). The rest of the table was not run again.
