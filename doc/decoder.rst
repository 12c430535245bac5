Decoder specification
=====================

Moulins-QEC decodes one rotated surface code patch of odd distance d (3 to 17 in the mem build, 3 to 11 in the lsx build) with weighted union-find. Each syndrome round gives one detection layer for each of the two stabilizer types. We decode the X and Z layers as two independent graphs in windows of 2d layers that slide by d. This document defines every result the block produces, so that a reference model written from it agrees with the RTL bit for bit. How the hardware reaches those results is described in :doc:`microarchitecture`.

Lattice
-------

Global coordinates
~~~~~~~~~~~~~~~~~~

Data qubits sit at (r, c) with row r and column c from 0 to d - 1. Their raster index is q = r * d + c.

Plaquettes sit at (i, j) with i and j from 0 to d. Plaquette (i, j) has the data qubits (i - 1, j - 1), (i - 1, j), (i, j - 1) and (i, j) as corners, where they exist. It is an X plaquette when i + j is even and a Z plaquette when i + j is odd. The following plaquettes exist:

* every plaquette with 1 <= i <= d - 1 and 1 <= j <= d - 1 (weight four),
* X plaquettes on the top and bottom edges (i = 0 or i = d, 1 <= j <= d - 1, weight two),
* Z plaquettes on the left and right edges (j = 0 or j = d, 1 <= i <= d - 1, weight two).

Each type has (d * d - 1) / 2 plaquettes. The controller numbers all d * d - 1 plaquettes in raster order of (i, j), i first, skipping the ones that do not exist. This ancilla index n is the order of the ingress payload.

For d = 3 the plaquettes in ancilla order are::

    n:      0      1      2      3      4      5      6      7
    (i,j):  (0,2)  (1,0)  (1,1)  (1,2)  (2,1)  (2,2)  (2,3)  (3,1)
    type:   X      Z      X      Z      Z      X      Z      X

Local frame
~~~~~~~~~~~

Both types are decoded by the same engine. To make their graphs identical in shape, each type has a local frame in which its plaquettes and data qubits are renamed:

======  ===========================  ===========================
type    plaquette (u, v)             data qubit (a, b)
======  ===========================  ===========================
X       (i, j)                       (r, c)
Z       (j, d - i)                   (c, d - 1 - r)
======  ===========================  ===========================

In its local frame, a type's plaquettes are exactly the points with u from 0 to d, v from 1 to d - 1 and u + v even. Plaquette (u, v) has the local data qubits (u - 1, v - 1), (u - 1, v), (u, v - 1) and (u, v) as corners, where 0 <= a, b <= d - 1. The boundary of the type's graph lies on the sides b = 0 and b = d - 1.

A row u holds (d - 1) / 2 plaquettes. We number them with the slot s from 0 to (d - 3) / 2, where v = 2s + 2 for even u and v = 2s + 1 for odd u. A detector is named by its type, layer L, row u and slot s.

Detection graph
---------------

Layers
~~~~~~

An experiment has R stabilizer rounds (0 to R - 1) and a final data readout. Layer L of a type holds the detection events of round L. The basis type (X for an X-basis experiment, Z for a Z-basis one) has one more layer, the final layer L = R, computed from the data readout. The other type has layers 0 to R - 1.

=================  ======================================================================
layer              detection event of detector (type, L, u, s) with outcome m_L
=================  ======================================================================
L = 0, basis type  m_0
L = 0, other type  0 (the first outcomes of the other type are random)
0 < L < R          m_L XOR m_(L-1)
L = R, basis type  m_(R-1) XOR the parity of the final readout over the plaquette's corners
=================  ======================================================================

Outcomes and erasure flags come from the ingress stream (:doc:`interface`). A detector is erased when its erasure flag is set in the round that gives its layer. The final layer has no erasures.

The layer class is FIRST for L = 0, FINAL for the basis type's final layer, and BULK otherwise.

Edges
~~~~~

Every detector has up to ten edges to other detectors, named by a direction code. Directions are given in the local frame from detector (L, u, v):

====  ======  ========================  =========================
code  name    far end                   data qubit (a, b)
====  ======  ========================  =========================
0     NW      (L, u - 1, v - 1)         (u - 1, v - 1)
1     NE      (L, u - 1, v + 1)         (u - 1, v)
2     SW      (L, u + 1, v - 1)         (u, v - 1)
3     SE      (L, u + 1, v + 1)         (u, v)
4     DN      (L - 1, u, v)             none
5     UP      (L + 1, u, v)             none
6     DNW     (L - 1, u - 1, v - 1)     as NW
7     DNE     (L - 1, u - 1, v + 1)     as NE
8     USW     (L + 1, u + 1, v - 1)     as SW
9     USE     (L + 1, u + 1, v + 1)     as SE
====  ======  ========================  =========================

A space edge (codes 0 to 3) exists when its data qubit exists. It goes to the far end when 1 <= v +- 1 <= d - 1, and to the space boundary otherwise. Each data qubit has exactly one space edge per type, and the 2d data qubits with b = 0 or b = d - 1 have boundary edges.

A time edge (codes 4 and 5) joins the same detector in consecutive layers of the window.

A diagonal edge (codes 6 to 9) exists when the matching space edge goes to a detector (not to the boundary) and the far layer is in the window. It stands for a data-qubit error between the two CNOTs that touch the qubit, so it joins the plaquette whose CNOT comes later in layer L to the other plaquette in layer L + 1. With the CNOT orders below, the later plaquette is always the one with the smaller row u in the local frame, which gives the fixed shape of the table. The CNOT order of an X ancilla is NW, NE, SW, SE and that of a Z ancilla is NW, SW, NE, SE, both in global corners. The harness's circuit sampler uses the same orders.

In slot terms, the space neighbours of (u, s) in rows u - 1 and u + 1 are at slot s (west) and s + 1 (east) when u is even, and at s - 1 (west) and s (east) when u is odd. A neighbour slot outside 0 to (d - 3) / 2 is the space boundary.

The bottom layer of a window is closed: it has no DN, DNW or DNE edges. At the top layer of an open window every detector has a time-boundary edge in direction UP.

The other type's first window (the window whose layer 0 is experiment layer 0, for the type that is not the basis type) has an open bottom instead. Its layer 0 carries no events, so we use it as the time boundary. The DN, DNW and DNE edges of every layer-1 detector go to the boundary instead of to layer 0. They exist where they would exist in a closed window, so DNW and DNE still need their space edge to go to a detector. DN is then a time-boundary edge, and DNW and DNE are diagonal boundary edges with the data qubit of their direction. No edge joins layer 0 to layer 1 in that window, so the layer-0 detectors always stay free.

For example, a measurement error in round 0 of the other type gives a lone defect in layer 1. With the open bottom it is matched through its DN edge and no qubit is flipped. A closed bottom would let it grow until it reached a space boundary and commit flips for an error that never touched a data qubit.

A detector has at most five boundary edges: two space edges, DN, one diagonal and UP. All five occur only when the other type's first window is also its last and is two layers high.

Weights
~~~~~~~

Every edge has a 4-bit weight from the weight table, which holds one entry per type, class, kind and index (:doc:`interface`, weight table access):

=====================================  =================  ============================================
edge                                   class              table entry
=====================================  =================  ============================================
space edge in layer L                  class of L         SPACE, its data qubit (a, b)
time edge between L - 1 and L          class of L         TIME, detector (u, s)
diagonal edge between L - 1 and L      class of L         DIAG, its data qubit (a, b)
time boundary at the top layer         BULK               TIME, detector (u, s)
=====================================  =================  ============================================

The bottom-boundary edges of an open bottom keep the weights of the edges they replace, from the class of layer 1 with the TIME entry for DN and the DIAG entry for DNW and DNE.

An edge that touches an erased detector in the erased layer has weight 0. That covers the detector's space and space-boundary edges in that layer, both time edges, the time boundary and the four diagonal edges that end on it. A bottom-boundary edge also has weight 0 when the layer-0 detector it replaces is erased, as the edge to that detector would.

Growth
------

Growth is defined by unit steps. Every detector x of the window has a radius r(x) from 0 to 15, zero at the start. An edge (x, y) is grown when r(x) + r(y) >= max(w, 1), and a boundary edge of x is grown when r(x) >= max(w, 1).

The clusters are the connected components of the graph of grown edges, together with every defect that no grown edge touches. A detector in no cluster is free, and a free detector always has radius 0. A cluster's parity is the number of defects in it modulo two, and it touches the boundary when one of its detectors has a grown boundary edge.

A step works on the clusters and radii as they stand at its start. A cluster grows when it is odd and does not touch the boundary. A detector of a growing cluster increments its radius when at least one of its edges, boundary edges included, is not grown. A detector whose edges are all grown keeps its radius from then on, even while its cluster grows. This changes no grown edge, because every edge it could still widen is grown already, but it fixes the radii that the peeler reads and the testbenches compare. Steps repeat until no cluster grows. A detector at radius 15 has every edge grown, so no radius passes 15 and growth always ends.

The grown edges at the end define the result. The pass rule by which the hardware takes several steps at once is in :doc:`microarchitecture`. Its results equal those of unit steps.

Example. Take a lone defect a with w(a, b) = 2, w(b, c) = 1, a boundary edge of weight 4 at c and weight 10 on every other edge. Step 1 grows a to 1. Step 2 grows a to 2 and grows edge (a, b). Step 3 grows a to 3 and b to 1, which grows (b, c). Step 4 grows a, b and c to 4, 2 and 1. Steps 5 to 7 bring c to 4, which grows its boundary edge, and the cluster stops with radii 7, 5 and 4. Had a, b and c no other edges, a would have stopped at radius 2 after step 2, with both of its edges grown, and b at radius 1 after step 3, so the radii would end at 2, 1 and 4.

Peeling
-------

Peeling works on the detectors of the window ordered by window address (window layer L - lo first, then row u, then slot s). It takes the defects in this order and starts a breadth-first search at every defect that no earlier search has reached. A search visits the neighbours of each detector over grown edges in direction order 0 to 9 and records each newly reached detector's search parent. While it runs, it remembers the first detector in search order that has a grown boundary edge, and that detector's grown boundary edge with the lowest direction code (the top time boundary counts as code 5, the bottom one as code 4). Note that a space-boundary edge wins a tie against DN, so a round-0 measurement error next to the space boundary can still be corrected with a flip when both edges grow in the same step.

Every detector starts with the parity of its defect bit. Detectors other than the root are then taken in reverse search order. A detector with odd parity adds the edge to its search parent to the correction and flips its parent's parity. If the root is left odd, the tree path from the remembered boundary detector to the root is added, and so is the remembered boundary edge. The correction is the sum modulo two of all added edges, so an edge added twice cancels. An odd root always has a remembered boundary detector.

Windows and commit
------------------

Window k of a type covers layers kd to kd + 2d - 1 and commits layers kd to kd + d - 1. It is an ordinary window when its top layer is at most R - 1, and it becomes ready when that round has been received. Both types have the same ordinary windows.

When the final readout arrives, each type decodes one last window from its commit line c (the first layer not committed) up to its last layer: R for the basis type and R - 1 for the other type. The last window commits all its layers. The basis type's last window is closed at the top, and the other type's keeps the open time boundary. A last window holds at most 2d layers. Every window is closed at the bottom except the other type's first, which has the open bottom described under "Edges". In an experiment of fewer than 2d rounds that window is also the other type's last, and it is open at both ends.

The observable (basis) type's job of a window runs before the other type's job. Both types' commit lines move independently, and each round of each type is committed exactly once, in order.

A correction edge is committed according to its layers, where L_lo is its lower layer and cm is the first layer above the commit region (kd + d for ordinary windows, the top layer plus one for the last window):

=========================================  ====================================================================
edge                                       action
=========================================  ====================================================================
space or space-boundary edge, L < cm       flip its data qubit in round L
diagonal edge, L_lo < cm                   flip its data qubit in round L_lo, and if L_lo + 1 = cm, toggle the
                                           event of its upper detector
diagonal bottom-boundary edge              flip its data qubit in round 0
time edge, L_lo < cm                       if L_lo + 1 = cm, toggle the event of the upper detector
time-boundary edge (UP or bottom DN)       none
any edge with L_lo >= cm                   dropped
=========================================  ====================================================================

A toggled event is part of the next window of that type, so a chain that crosses the commit line is finished there. A flip from the X graph is a Z flip of the data qubit, and a flip from the Z graph is an X flip.

Logical outcome
---------------

The observable is read on a cut of data qubits, the column c = 0 for an X-basis experiment and the row r = d - 1 for a Z-basis experiment. Both are the local side b = 0 of the basis type. The raw parity is the parity of the final readout on the cut. The correction parity is the parity of all flips that the basis type committed on the cut during the experiment. The logical outcome is their sum modulo two.

Per-round records
-----------------

After each job the block emits one frame-update record for every round that the job committed, in round order. It holds the flips committed for that type and round, one bit per data qubit in raster order. The basis type's final layer has a record too (round R). The logical record of an experiment goes out after the basis type's last job and before that job's frame-update records. The stream format is in :doc:`interface`.

A job that the watchdog ends commits its rounds with no flips and is followed by an error record, so every round still has exactly one frame-update record.

Lattice-surgery build
---------------------

The lsx build decodes patch A (data columns 0 to d - 1), the strip (column d) and patch B (columns d + 1 to 2d), with rows 0 to d - 1. A layer is split or merged according to the header of its round. Split layers use the two patches with their own boundaries, and merged layers use the whole d by 2d + 1 patch. Which boundary type faces the strip, and so whether a merge measures ZZ or XX, is set per experiment in a register.

Stabilizers measured for the first time in a merged layer have no detection event there, and those of the measured type multiply to the raw merged parity. The reported merged parity is the raw parity, plus the committed corrections that cross into the first merged layer's time boundary, plus the parity of the measured type's flips committed before the merge on the two seam columns d - 1 and d + 1. Without the last term a data-qubit flip corrected before the merge would invert the result.

On a split the strip qubits are read out in the split round, and their readout enters the events of the seam plaquettes in the first split layer and the logical operators that crossed the strip. Without it each seam plaquette would report a random defect.

The merge controller is not built yet, so none of the above is implemented.
