Code coverage
=============

We measure line and branch coverage of the RTL with Verilator over the unit and top-level tests of ``dv/tests.list``. ``make coverage`` builds every testbench again with ``--coverage-line --coverage-user`` in ``build/coverage``, so the normal test builds are left alone. It runs the tests ``COVERAGE_JOBS`` at a time (eight by default, ``BUILD_JOBS`` caps the compile jobs of each build), merges the data files with ``verilator_coverage`` and prints one line per ``rtl/*.v`` file, then the totals and a last line such as ``coverage: lines 99.3 %, branches 99.1 %``. Testbenches, checkers and ``rtl/mq_defs.vh`` are not counted.

A line is a source line inside a procedural block that Verilator instruments, and it counts as covered when any test executes it. A branch is one arm of an ``if``, ``else`` or ``case`` item that shares its line with another arm, or one side of a ``?:`` operator, as ``verilator_coverage --write-info`` exports them in lcov form. Continuous assignments carry no line point, only the branches of their ``?:`` operators.

The target fails when either total is below 90 %, which is the figure the customer asks for, or when any step fails. A step fails when a build fails, when a test fails and is not listed in ``dv/known_failures.txt``, when a test writes no data file, or when an exclusion no longer matches a coverage point or its named text. The model self-tests are left out because they run no RTL.

Running it
----------

A clean run took just over two minutes on eight cores, most of it in the builds, and a second run reuses the builds. The outputs are placed in ``build/coverage``:

=====================  ==========================================================================
output                 contents
=====================  ==========================================================================
``tests/NAME.log``     log of each test, with its ``STAT`` and ``COVER`` lines
``data/NAME/``         the test's own Verilator data file
``merged.dat``         all data files merged, for ``verilator_coverage --annotate``
``merged.info``        the same in lcov form, for ``genhtml``
``annotated/``         every source with its counts, uncovered lines marked with ``%``
=====================  ==========================================================================

The build scripts take three environment variables, which ``dv/coverage/run.sh`` sets and which change nothing when they are unset:

======================  ================================================================================
variable                effect
======================  ================================================================================
``MQ_VERILATOR_FLAGS``  extra Verilator options for the unit builds (Makefile, growth and peeler
                        ``run.sh``) and the top-level build (``dv/harness/build.sh``)
``MQ_HARNESS_DIR``      folder of the top-level builds instead of ``build/harness``
``MQ_COVERAGE_DIR``     folder for the data file of a coverage build, named after the test and the
                        process, instead of Verilator's ``coverage.dat`` in the working folder
======================  ================================================================================

``--output-split-cfuncs 1000`` is added to the coverage builds. Without it, the coverage set-up of the mem build is one function of about 17,000 calls and gcc takes over ten minutes on it.

Measured figures
----------------

``make coverage`` was last run on 2026-12-22 by ``.ci/run`` on the design as it is now, with 159 tests passing, none failing and none listed as known failures. The model self-tests run no RTL and are left out. The totals after the exclusions below were:

==========  ===============  =========
measure     covered / total  coverage
==========  ===============  =========
lines       3792 / 3811      99.5 %
branches    4723 / 4749      99.5 %
==========  ===============  =========

The least covered files were:

============================  ======  ========
file                          lines   branches
============================  ======  ========
``mq_window_manager.v``       95.3 %  95.3 %
``mq_radius_mem.v``           97.7 %  97.6 %
``mq_peeler_walk.v``          99.3 %  98.9 %
``mq_frame.v``                99.1 %  99.2 %
``mq_csr.v``                  100 %   99.3 %
============================  ======  ========

Among the window manager's uncovered lines are an abort or soft reset that arrives while the MERGED request waits, and the mem build's exit from STATE_MERGED, a state that build never enters. In the frame unit, no test reaches a drop while a taken request waits in STATE_START for its flips, or the last payload beat of a FRAME record issued while a drop is pending, which needs a record of two or more payload beats (d of 9 or more) in flight at the stop. The other uncovered lines were not analysed one by one. The report lists the ``.v`` files of ``rtl/``, so the body of the 1R1W RAM wrappers (``mq_ram_1r1w_body.vh``) and the functions of ``mq_defs.vh``, which are included into other files, are not in these totals.

Exclusions
----------

``dv/coverage_exclusions.txt`` holds one range of lines per entry, with the text of its first line in backquotes (and of its last line for a range) and its reason, for example::

    rtl/mq_ingress.v  127-132  `function integer stab_beats;` `endfunction`  stab_beats only sets ...

The report fails when a named line no longer holds its text, because the RTL has moved under the exclusion. The message names the entry, the file and line, what the line holds now and where the text is found now, for example ``rtl/mq_frame.v:396 should hold `default: state_reg <= STATE_SWEEP;` but holds `endcase`, and `default: state_reg <= STATE_SWEEP;` is now on line 395``. Such an entry is not applied, so its lines count again until it is moved. Only code that no build can reach by design may be listed, never code that the tests miss. Two kinds are listed today:

* constant functions that only set parameters and localparams (``address_width`` in the FIFO and RAM wrappers, four functions of the ingress, one of mq_ingress_merge and two of the peeler's address conversion), which run at elaboration and never in simulation,
* the ``default`` arm of the state machines of the frame unit and the window manager, whose state registers are reset and only loaded with named states.

The lsx and mem builds share their sources, and both are measured, so no register path of either build needs an exclusion.

Cover points
------------

The target also prints the cover counts that the tests write to their logs. Of the cover points in :doc:`test_plan`, the harness prints four:

==================================  ===================================================  =====================
cover point                         where it is counted                                  last run
==================================  ===================================================  =====================
FIRST header waits for records      ``first_waits`` in the ``STAT`` line                 891, in 25 of 117 tests
logical errors at the higher noise  ``logical_errors`` in the ``STAT`` line              356, in 28 of 117 tests
LOGICAL ahead of other-type FRAME   ``COVER logical_ahead_of_other_type`` (top_preempt)  3
abort taken while the sink stalls   ``COVER abort_taken_during_stall``                   1
==================================  ===================================================  =====================

A LOGICAL record for every R from 1 to 3d and last windows of every height from 2 to 2d layers are not printed by the harness, so they are not collected. The sweeps of ``top_final_phase`` and ``top_final_phase_d5`` are built to reach them. No peel fallback was seen at the top level (``fallback`` is 0 in all 19 tests that read it), and the peeler unit tests with search lists of 128 and 32 entries are where it is exercised. The checkers contain no ``cover property``, so the coverage data holds no user points.
