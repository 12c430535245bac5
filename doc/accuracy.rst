Decoding accuracy
=================

The weight table holds 4-bit integers, which are the log-likelihood weights ln((1 - p) / p) of the edges scaled and rounded as described in :doc:`verification`. We measure what the rounding costs by decoding the same shots twice with the reference model, once with the 4-bit table and once with the real weights of ``decode_window_float()``. The target is that at d = 5, 7 and 9 the logical error per round with 4-bit weights is at most 1.25 times that with real weights, and that it falls with each step of distance.

Method
------

``make accuracy`` builds ``dv/model/tests/accuracy.cpp`` with the model and sampler sources and runs it on four threads (``ACCURACY_ARGS="--threads N"`` changes that). ``ACCURACY_ARGS="--scale 0.1"`` runs a tenth of the shots of every point for a quick check.

===========  =====================================================================================
item         setting
===========  =====================================================================================
noise        circuit-level depolarizing noise of the sampler (``Noise::Circuit``), p = 0.3 %
weights      ``edge_probabilities()`` of the same noise, then ``integer_weights()`` for the 4-bit
             table and ``float_weights()`` for the real weights
experiment   memory experiment of R = 3d rounds (15, 21 and 27) and a final readout, X and Z basis
shots        175,000 (X) and 205,000 (Z) at d = 5, 370,000 and 390,000 at d = 7, 930,000 and
             1,230,000 at d = 9
seeds        chunks of 1,000 shots, chunk k at distance d in basis b (0 X, 1 Z) is drawn by a
             ``Sampler`` with seed 1,000,000 d + 100,000 b + k + 1
===========  =====================================================================================

The same ``Model`` decodes each shot first with the 4-bit table and then with the real weights, so both rates are measured on exactly the same syndromes. A shot fails when the outcome of its LOGICAL record differs from the prepared value. The shot error rate p_shot is converted to the logical error per round with p_round = (1 - (1 - 2 p_shot)^(1/R)) / 2.

We chose p = 0.3 % to stay well below threshold. In a short trial of 200 shots at p = 0.5 %, the rate per round did not fall from d = 5 to d = 7.

The interval of each rate is the 95 % Wilson interval of the shot rate, converted to a rate per round. The ratio is taken from the paired counts, because the two decoders see the same shots. Let a be the shots failed by both decoders, b those failed by the 4-bit decoder only and c those failed by the real one only. The shot ratio is (a + b) / (a + c), and the variance of its logarithm is (b + c) / ((a + b)(a + c)), which follows from the delta method for the two correlated counts. The interval is the shot ratio times exp(-1.96 sigma) and exp(+1.96 sigma), with sigma the square root of that variance, and both ends are converted to a ratio of rates per round. Only the discordant shots b + c widen it, so it is much narrower than the interval of two independent rates. For example, 300 and 240 errors with 180 shots failed by both give b + c = 180 and sigma = 0.050, which puts a shot ratio of 1.25 between 1.13 and 1.38. The run prints the half-width, half the distance between the two ends, beside each ratio.

The half-width falls with the square root of the shots. We sized each point from the counts of an earlier run of 50,000 shots (80,000 at d = 9), so that the half-width comes to at most 0.03 with about 10 % to spare. d = 9 needs the most shots, because its errors are the rarest. A criterion passes on the measured value of the whole run, and the interval shows how firm the result is.

The full run decodes about 3.3 million shots twice. From the CPU time of a short run we estimate about 30,000 CPU seconds, or two hours on four threads of an idle machine. ``--log FILE`` appends one line per finished chunk with its counts, and ``--resume FILE`` takes every chunk found in such a log instead of decoding it again. The chunks are run so that every point advances at the same pace, so a run that is stopped early holds a like share of each point, and ``--resume`` with a smaller ``--scale`` reports that share as a run of its own. The result is the same as a fresh run at that scale, because every chunk has its own seed.

Two options help to find where the difference comes from. ``--split 1`` decodes every shot a third time with the values of the 4-bit table as real weights, so the growth no longer moves in whole steps. ``--chunk-offset K`` draws chunk k with the seed of chunk k + K, which gives shots that were not part of the measurement.

Results
-------

The full run, ``make accuracy ACCURACY_ARGS="--threads 6 --log FILE"``, decoded all 3,300 chunks on six threads of the shared machine, next to other builds, in 5,972 s. Rates are logical errors per round in units of 1e-4, and the error columns count shots.

=  =====  =========  ======  ======  =====  =================  =========  ===================  ==========  =============
d  basis  shots      4-bit   real    both   4-bit rate (95 %)  real rate  ratio (95 %)         half-width  ratio <= 1.25
=  =====  =========  ======  ======  =====  =================  =========  ===================  ==========  =============
5  X        175,000  2383    2186    1888   9.20 (8.83-9.57)   8.43       1.091 (1.065-1.118)  0.027       pass
5  Z        205,000  2788    2495    2173   9.18 (8.85-9.53)   8.21       1.119 (1.093-1.145)  0.026       pass
7  X        370,000  2787    2399    2067   3.61 (3.48-3.75)   3.11       1.163 (1.134-1.192)  0.029       pass
7  Z        390,000  2854    2473    2114   3.51 (3.38-3.64)   3.04       1.155 (1.127-1.184)  0.028       pass
9  X        930,000  3479    2950    2478   1.39 (1.34-1.44)   1.18       1.180 (1.152-1.208)  0.028       pass
9  Z      1,230,000  4571    3816    3215   1.38 (1.34-1.42)   1.15       1.199 (1.174-1.224)  0.025       pass
=  =====  =========  ======  ======  =====  =================  =========  ===================  ==========  =============

Every ratio is at most 1.25, and so is the upper end of every interval (1.224 at most, at d = 9 in the Z basis). Every half-width is at most 0.03, as the run was sized. The 4-bit rate per round falls with each step of distance in both bases, from 9.20 to 3.61 to 1.39 (X) and from 9.18 to 3.51 to 1.38 (Z), with intervals that do not overlap. So the target is met on the whole run, with the 4-bit weight derivation of :doc:`verification` unchanged.

An earlier run of the same chunks, stopped at about 25 % of every point, gave 1.210 at d = 9 in the Z basis with an interval up to 1.261, and an earlier run of 80,000 shots per basis at d = 9 measured 1.265 there, while a disjoint set of shots gave 1.168. All three lie inside the spread that the paired interval gives for their number of shots, and the full run contains the first of them as its chunks 0 to 79.

Where the 4-bit decoder loses
-----------------------------

An earlier run of 50,000 shots per basis (80,000 at d = 9) with ``--split 1`` separates the two ways in which the 4-bit decoder differs from the real one. The rounding of the weights is one, and growth in whole radius steps is the other, because a whole step can grow several edges at once where the real-weight decoder stops after the first.

=  =====  ============  ==========================  ===========
d  basis  4-bit errors  4-bit values, real growth   real errors
=  =====  ============  ==========================  ===========
5  X      679           711                         625
5  Z      643           619                         564
7  X      342           329                         311
7  Z      391           361                         333
9  X      304           271                         254
9  Z      292           252                         231
=  =====  ============  ==========================  ===========

At d = 9 about two thirds of the extra errors come from the whole steps and one third from the rounding. The growth rule is fixed by :doc:`decoder`, so we looked for the rest in the table and tried two changes.

The first was a finer scale. The table maps twice the largest excited weight to 15, to keep the entries that the noise never excites above every excited one, so the excited edges use only the values 5 to 8. Under circuit noise no edge that a cluster can reach reads a never-excited entry, once the other type's first window has an open bottom (:doc:`decoder`, "Edges"). We therefore mapped the most expensive reachable edge to 15 instead, which put the excited edges on 11 to 15 and halved the size of a growth step. ``make accuracy`` measured these ratios with the two scales, on the measured chunks and on disjoint shots (``ACCURACY_ARGS="--chunk-offset 1000"``):

=  =====  ==========  ==========  ================  ================
d  basis  5 to 8      11 to 15    5 to 8, offset    11 to 15, offset
=  =====  ==========  ==========  ================  ================
5  X      1.088       1.101       1.142             1.142
5  Z      1.142       1.158       1.111             1.125
7  X      1.100       1.201       1.082             1.152
7  Z      1.175       1.154       1.223             1.200
9  X      1.198       1.154       1.189             1.197
9  Z      1.265       1.269       1.168             1.176
=  =====  ==========  ==========  ================  ================

The finer scale did not improve the ratio anywhere beyond the spread of the runs, and it costs the growth engine more passes because fewer edges share a threshold. We kept the original scale.

The second was the weight-two hook errors, which the circuit derivation leaves out. We placed each on its two chains of two edges, half of its probability on each. On d = 9 Z-basis shots outside the measured chunks it raised the error count of both decoders and did not lower their ratio, so it was not kept either. The radius limit of 15 plays no part, because no weight exceeds 15 and a detector at radius 15 has grown every edge. The sampler has no idle noise, and the derivation already covers every fault location of the sampler's circuit.

On the disjoint shots every criterion passes, and the ratio at d = 9 is 1.17 (Z) and 1.19 (X) with intervals that reach up to 1.26 and 1.28. So both runs put the ratio at d = 9 close to the limit, and the measured chunks sit at the upper end in the Z basis. We did not find a change of the table that moves it reliably below 1.25, and the longer run under `Results`_ puts it at 1.210 without one.

Confirmation on the RTL
-----------------------

The RTL is bit-exact with the model, so on the same shots it must report the same logical errors. The top-level testbench draws its shots from a ``Sampler`` with the seed given on its command line, so its shots are the first shots of chunk 0 above. It loads the same 4-bit table with ``--weights noise``. For example, the d = 5 X-basis run is::

    dv/harness/run_top.sh mem --name acc_d5 --test random --seed 5000001 --d 5 --basis 0 \
        --noise circuit --p 0.003 --shots 300 --rounds 15 --bp 0 --gap 0 --weights noise

The STAT line of the testbench gives the logical errors, and ``accuracy`` prints the model's count for the first 300 shots of every chunk 0. The six runs were made on the design as it is now, with the model of the repository, and every run also passed the record-by-record comparison with the model.

===  =====  =========  ======  =====  ============  ===========
d    basis  seed       rounds  shots  model errors  RTL errors
===  =====  =========  ======  =====  ============  ===========
5    X      5000001    15      300    3             3
5    Z      5100001    15      300    3             3
7    X      7000001    21      300    3             3
7    Z      7100001    21      300    0             0
9    X      9000001    27      300    2             2
9    Z      9100001    27      300    1             1
===  =====  =========  ======  =====  ============  ===========

The full run of ``make accuracy`` printed the same model counts for these shots.
