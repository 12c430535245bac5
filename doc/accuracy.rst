Decoding accuracy
=================

The weight table holds 4-bit integers, which are the log-likelihood weights ln((1 - p) / p) of the edges scaled and rounded as described in :doc:`verification`. We measure what the rounding costs by decoding the same shots twice with the reference model, once with the 4-bit table and once with the real weights of ``decode_window_float()``. The target is that at d = 5, 7 and 9 the logical error per round with 4-bit weights is at most 1.25 times that with real weights, and that it falls with each step of distance.

Method
------

``make accuracy`` builds ``dv/model/tests/accuracy.cpp`` with the model and sampler sources and runs it on eight threads. The run below took 828 s on a shared eight-core machine. ``make accuracy ACCURACY_ARGS="--scale 0.1"`` runs a tenth of the shots for a quick check.

===========  =====================================================================================
item         setting
===========  =====================================================================================
noise        circuit-level depolarizing noise of the sampler (``Noise::Circuit``), p = 0.3 %
weights      ``edge_probabilities()`` of the same noise, then ``integer_weights()`` for the 4-bit
             table and ``float_weights()`` for the real weights
experiment   memory experiment of R = 3d rounds (15, 21 and 27) and a final readout, X and Z basis
shots        50,000 per basis at d = 5 and 7, 80,000 per basis at d = 9
seeds        chunks of 1,000 shots, chunk k at distance d in basis b (0 X, 1 Z) is drawn by a
             ``Sampler`` with seed 1,000,000 d + 100,000 b + k + 1
===========  =====================================================================================

The same ``Model`` decodes each shot first with the 4-bit table and then with the real weights, so both rates are measured on exactly the same syndromes. A shot fails when the outcome of its LOGICAL record differs from the prepared value. The shot error rate p_shot is converted to the logical error per round with p_round = (1 - (1 - 2 p_shot)^(1/R)) / 2.

We chose p = 0.3 % to stay well below threshold. In a short trial of 200 shots at p = 0.5 %, the rate per round did not fall from d = 5 to d = 7.

The interval of each rate is the 95 % Wilson interval of the shot rate, converted to a rate per round. The two decoders see the same shots, so the interval of their ratio is taken from the paired counts. With a shots failed by both decoders, b by the 4-bit decoder only and c by the real one only, the logarithm of the ratio has the variance (b + c) / ((a + b)(a + c)). This interval is much narrower than the one of two independent rates. A criterion passes on the measured value, and the interval shows how firm the result is.

Results
-------

Rates are logical errors per round in units of 1e-4.

=  =====  ======  ============  ===========  =================  =========  ===================  =============
d  basis  shots   4-bit errors  real errors  4-bit rate (95 %)  real rate  ratio (95 %)         ratio <= 1.25
=  =====  ======  ============  ===========  =================  =========  ===================  =============
5  X      50,000  679           625          9.17 (8.50-9.89)   8.43       1.088 (1.036-1.142)  pass
5  Z      50,000  643           564          8.68 (8.03-9.38)   7.60       1.142 (1.086-1.201)  pass
7  X      50,000  342           311          3.28 (2.95-3.65)   2.98       1.100 (1.026-1.180)  pass
7  Z      50,000  391           333          3.75 (3.40-4.14)   3.19       1.175 (1.099-1.258)  pass
9  X      80,000  304           254          1.41 (1.26-1.58)   1.18       1.198 (1.104-1.299)  pass
9  Z      80,000  292           231          1.36 (1.21-1.52)   1.07       1.265 (1.158-1.382)  fail
=  =====  ======  ============  ===========  =================  =========  ===================  =============

The 4-bit rate per round falls with each step of distance in both bases, from 9.17 to 3.28 to 1.41 (X) and from 8.68 to 3.75 to 1.36 (Z), and the intervals do not overlap.

The ratio target is met at d = 5 and 7 and missed at d = 9 in the Z basis. In the X basis at d = 9 it passes on the measured value, but its interval reaches 1.30. The ratio grows with distance in both bases, from about 1.1 at d = 5 to about 1.2 at d = 9, so the 4-bit table costs more as the error chains get longer. We have not found the cause yet. Two candidates are the coarse steps of the table (excited edges use only the values 0 to about 8) and the radius limit of 15.

Confirmation on the RTL
-----------------------

The RTL is bit-exact with the model, so on the same shots it must report the same logical errors. The top-level testbench draws its shots from a ``Sampler`` with the seed given on its command line, so its shots are the first shots of chunk 0 above. It loads the same 4-bit table with ``--weights noise``. For example, the d = 5 X-basis run is::

    dv/harness/run_top.sh mem --name acc_d5 --test random --seed 5000001 --d 5 --basis 0 \
        --noise circuit --p 0.003 --shots 300 --rounds 15 --bp 0 --gap 0 --weights noise

The STAT line of the testbench gives the logical errors, and ``accuracy`` prints the model's count for the first 300 shots of every chunk 0.

===  =====  =========  ======  =====  ============  ===========
d    basis  seed       rounds  shots  model errors  RTL errors
===  =====  =========  ======  =====  ============  ===========
5    X      5000001    15      300    3             3
5    Z      5100001    15      300    3             3
7    X      7000001    21      300    3             3
9    X      9000001    27      300    2             2
===  =====  =========  ======  =====  ============  ===========

Every run passed the testbench's record-by-record comparison with the model as well.
