Mutation runs
=============

The rows of ``dv/mutants/mutants.tsv`` are deliberate test faults. Each is one line of RTL with one operator changed, and ``make mutants`` applies each row to its own copy of the repository, never to the design, and runs the row's test against that copy. A row is killed when its test prints a FAIL line or a bound checker stops it, and the testbench's cycle watchdog counts as a kill. A build error or a wall-clock time-out is not a kill.

``dv/mutants/draw.sh`` drew 30 lines once with shuf on a fixed seed, 15 in control logic and 15 in datapath, spread over the units, and picked each fault from a fixed list of operators (``==`` and ``!=``, ``&&`` and ``||``, ``<`` and ``<=``, ``>`` and ``>=``, ``+`` and ``-``, ``&`` and ``|``, a dropped ``~`` or ``!``, a flipped one-bit constant, an index plus one, a dropped last OR term). A later draw only adds rows.

Results of the last ``make mutants`` (about eight minutes on eight cores):

==========  =====  ======================================================================================
outcome     rows   rows
==========  =====  ======================================================================================
killed      22     m01, m02, m04, m05, m06, m07, m08, m10, m11, m12, m13, m14, m15, m16, m18, m19, m20,
                   m21, m22, m24, m25, m28
waived      2      m03 and m09, both proved equivalent to the design by ``dv/mutants/equiv.sh``
survived    5      m17, m23, m26, m27, m29
removed     1      m30, whose index is out of range, so the file no longer passes slang in ``make lint``
==========  =====  ======================================================================================

Row m24 first named peeler_sl512, whose search list never overflows, and now names peeler_sl4, which kills it. Rows m01 and m07 survived the first run and got new tests: top_watchdog, which drives both jobs of a window past the minimum watchdog limit, kills m01, and the growth checker's a_verdict_after_pass, which allows a tracker verdict only after a pass has ended, kills m07 under growth_random_d3. These two rows were each rerun on their own, not in a full run of the table. Five rows follow lines that moved when the growth engine was fixed after the draw, with their text unchanged.

The survivors need tests that do not exist yet. m26 and m27 are probably invisible at the ports (a register reloaded before use and an extra RAM read), but neither is proved. m17, m23 and m29 are not analysed. Until they are killed or proved equivalent, ``make mutants`` fails and is not part of CI.
