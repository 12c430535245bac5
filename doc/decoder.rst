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

The lsx build decodes two patches of distance d side by side with a strip of d data qubits between them, and measures the product of one logical operator of each patch by merging the patches across the strip for some rounds and splitting them again. MERGE_CFG.TWO_PATCHES turns this on. With it cleared the lsx build decodes one patch exactly as the sections above describe, and so does the mem build always. MERGE_CFG.XX selects an XX merge (1) or a ZZ merge (0) for the whole experiment.

We call the measured type M (X for an XX merge, Z for a ZZ merge) and the other type O. Everything below is written in terms of M and O, so an XX and a ZZ experiment differ only in which Pauli each role stands for.

Patches and strip
~~~~~~~~~~~~~~~~~

Data qubits sit at (r, c) with r from 0 to d - 1 and c from 0 to 2d. Patch A holds columns 0 to d - 1, the strip is column d, and patch B holds columns d + 1 to 2d. Plaquettes sit at (i, j) with i from 0 to d and j from 0 to 2d + 1, with the corners of the one-patch lattice. Plaquette (i, j) is an M plaquette when i + j is even and an O plaquette when i + j is odd.

Patch A has the plaquettes of the one-patch lattice with X read as M and Z read as O. Its weight-two M plaquettes lie on the top and bottom edges and its weight-two O plaquettes on the left and right edges, so O faces the strip. Patch B is patch A moved right by d + 1 columns: its own plaquette (i, j') is the global plaquette (i, j' + d + 1), and because d + 1 is even the roles agree. For an XX merge the lattice is therefore the one-patch lattice twice. For a ZZ merge the X and Z labels are swapped, which turns each patch so that its X edges face the strip.

Two kinds of plaquette change when the patches merge:

* The seam M plaquettes are the M plaquettes at j = d (odd i) and j = d + 1 (even i), one for each i from 0 to d. They are measured only while the patches are merged. Each strip qubit is a corner of two of them, so their product is M on columns d - 1 and d + 1. That is the product of the M logical operators of A and B.
* The seam O plaquettes are the right edge of A (j = d, even i) and the left edge of B (j = d + 1, odd i). They have weight two while the patches are split and take their two strip qubits as corners while merged.

The strip qubits are prepared in the eigenbasis of O at the start of the first merged round, and read out in the basis of O at the start of the first split round. Note that the basis is O, not M. With the strip in an M eigenstate the seam M plaquettes at j = d alone would multiply to M_A times a known value, so the merge would measure M_A and M_B one by one and destroy the product of the O logical operators.

The circuit runs every present plaquette each round with four CNOT layers. An M ancilla visits its corners in the order NW, NE, SW, SE and an O ancilla in the order NW, SW, NE, SE. For an XX merge these are the orders of the one-patch circuit, and for a ZZ merge the whole circuit is the Hadamard dual of the XX one.

Modes
~~~~~

An experiment of the two-patch mode has at most one merge. A MERGE packet carries round t_m, the first merged round, and a SPLIT packet carries round t_s, the first split round after it, with 1 <= t_m < t_s <= R - 1. Each layer L has one of four modes:

==============  =========================  ==========================================================
mode            layers                     plaquettes measured
==============  =========================  ==========================================================
SPLIT           L < t_m, L > t_s           A and B, seam O plaquettes of weight two
FIRST MERGED    L = t_m                    all, seam O plaquettes of weight four
MERGED          t_m < L < t_s              all, seam O plaquettes of weight four
FIRST SPLIT     L = t_s                    as SPLIT
==============  =========================  ==========================================================

Without a merge every layer is SPLIT, and the basis type's final layer is always SPLIT. A merge and split on consecutive rounds (t_s = t_m + 1) give one FIRST MERGED layer and no MERGED layer.

Local frames and graph shape
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each role has the local frame of the one-patch type that it replaces, applied to the global coordinates:

======  ===========================  ===========================  ====================  ==================
role    plaquette (u, v)             data qubit (a, b)            rows u                slots per row
======  ===========================  ===========================  ====================  ==================
M       (i, j)                       (r, c)                       0 to d                d
O       (j, d - i)                   (c, d - 1 - r)               0 to 2d + 1           (d - 1) / 2
======  ===========================  ===========================  ====================  ==================

In both frames the plaquettes are the points with u + v even, plaquette (u, v) has the corners (u - 1, v - 1), (u - 1, v), (u, v - 1) and (u, v) where they exist, and the slot rule is the one-patch rule (v = 2s + 2 for even u, v = 2s + 1 for odd u). The two graphs differ in shape:

* The M graph has rows 0 to d and v from 1 to 2d, so a row has d slots. Slots 0 to (d - 3) / 2 belong to A, slot (d - 1) / 2 is the seam M plaquette of the row (v = d + 1 for even u, v = d for odd u), and slots (d + 1) / 2 to d - 1 belong to B (B's own slot plus (d + 1) / 2). Its data qubits have b from 0 to 2d, and its boundary lies on the sides b = 0 and b = 2d.
* The O graph has rows 0 to 2d + 1 with (d - 1) / 2 slots each. Rows 0 to d belong to A and rows d + 1 to 2d + 1 to B (B's own row plus d + 1). Row d holds the seam O plaquettes of A and row d + 1 those of B. Its data qubits have a from 0 to 2d, the strip is a = d, and its boundary lies on the sides b = 0 and b = d - 1, as in one patch.

The local frame of a type follows its role: for an XX merge X keeps the identity frame and Z the turned one, as in one patch, and for a ZZ merge Z takes the identity frame and X the turned one. Window addresses keep the order of the one-patch rule (window layer, then row u, then slot s), so peeling visits A, the seam and B of each M row in turn, and all of A's O rows before B's.

With the strides of D_MAX = 11 each graph has its own row length, and both fit in the same layer size:

==============================  ===========  ===========
stride                          M graph      O graph
==============================  ===========  ===========
MQ_SLOTS (slots per row)        11           5
MQ_ROWS (rows per layer)        12           24
MQ_VPL (detectors per layer)    132          132
==============================  ===========  ===========

A window of 2d layers then holds 2,904 detectors. In one-patch mode both types keep the one-patch shape of d + 1 rows of (d - 1) / 2 slots.

Detectors and events
~~~~~~~~~~~~~~~~~~~~

A detector (type, L, u, s) exists when its plaquette is measured in round L, so the seam M detectors exist only in FIRST MERGED and MERGED layers. Events follow the one-patch table with three changes:

==================================  ====================================================================
detector                            detection event
==================================  ====================================================================
seam M detector, FIRST MERGED       none. Its outcome is random and goes into the raw merged parity
seam O detector, FIRST MERGED       m_L XOR m_(L-1), as usual. Its two new corners were prepared in
                                    O's basis, so its weight-four outcome equals its weight-two one
seam O detector, FIRST SPLIT        m_L XOR m_(L-1) XOR the strip readout of its two strip corners
==================================  ====================================================================

We call a seam M detector of the FIRST MERGED layer eventless. It has no detection event at all, which is not the same as an event of value 0. A seam slot of a layer in which its plaquette is not measured holds no detector, so it has no event and no edges. The final layer is computed as in one patch, from the SPLIT plaquettes and the corners inside each patch.

Edges
~~~~~

The ten directions and their far ends are those of the one-patch table, in each role's local frame. What changes is which far ends exist. A data qubit of a patch is live in every layer. A strip qubit is live in FIRST MERGED and MERGED layers, and in the O graph also in the FIRST SPLIT layer, where a flip of its readout shows up as a pair of events like a data error.

* A space edge exists when its data qubit is live in layer L. It goes to the far detector when that detector exists in layer L and is not eventless. It goes to the space boundary when the far plaquette lies outside the graph (v +- 1 outside 1 to 2d for M, 1 to d - 1 for O) or is not measured in round L. It is a merge-boundary edge when the far detector is eventless.
* A time edge joins the same plaquette in two consecutive window layers when both detectors exist. DN to an eventless detector is a merge-boundary edge. UP from a detector whose plaquette is not measured in round L + 1 (a seam M detector of the last merged layer) is a time-boundary edge, the seam time boundary.
* A diagonal edge between layers L and L + 1 exists when its data qubit takes part in the CNOTs of round L (a patch qubit, or a strip qubit in a FIRST MERGED or MERGED layer), both of its plaquettes are measured in round L, and the detector in layer L + 1 exists. When the detector in layer L is eventless, the diagonal is a merge-boundary edge of the detector in layer L + 1 with the data qubit of its direction.
* A diagonal from the last merged layer L = t_s - 1 whose far end would be a seam M plaquette is a seam-end edge. Its data qubit takes part in the CNOTs of round L and both plaquettes are measured in round L, but the seam plaquette is not measured in round L + 1. The edge then goes to the boundary, as a USW or USE boundary edge of the detector in layer L with the data qubit of its direction. It needs layer L + 1 in the window, like every diagonal.
* An eventless detector has no edges.

The seam-end edge stands for a data error between the two CNOTs of round t_s - 1, after the seam plaquette has touched the qubit and before the A, B or seam plaquette of the smaller row u does. Only the later plaquette sees the error, and the seam plaquette is never measured again to pair it up. Three kinds of detector have one: an A detector at v = d - 1 (even u, USE), a B detector at v = d + 2 (odd u, USW), and every seam detector but the one of row d. The seam detectors' edge crosses a strip qubit and leads toward the seam plaquette of the next row. The O graph needs no such edge, because every O plaquette is measured in every round and the strip readout gives the diagonals of the last merged layer their far ends in the FIRST SPLIT layer.

The window rules are unchanged. The bottom layer is closed, the top layer of an open window has UP boundary edges, and the other type's first window has an open bottom. A merge-boundary edge from layer t_m + 1 therefore exists only in windows that hold layer t_m. A merge-boundary edge keeps the direction code, the data qubit and the weight of the edge it replaces, and its weight is 0 when the eventless detector is erased, as for the bottom-boundary edges of an open bottom. The seam time boundary has the BULK TIME weight of its detector, and a seam-end edge has the BULK DIAG weight of its data qubit, the weight the diagonal would have had.

A detector still has at most five boundary edges. An A detector next to the seam in layer 1 of an open-bottom window with t_m = 1 and t_s = 2 has all five: its NE and SE merge-boundary edges, the bottom-boundary DN and DNW, and its seam-end USE. Its UP edge then goes to layer 2, because a seam-end edge needs that layer in the window. A seam detector has at most four: DN and one diagonal to the eventless layer t_m, the seam time boundary and one seam-end edge.

In one-patch mode every layer is SPLIT and there are neither strip qubits nor seam M plaquettes, so these rules give the graph of the one-patch sections bit for bit.

With SPLIT layers the M graph is the two patches' M graphs side by side with the seam slot empty, and the O graph is the two O graphs one above the other with no edge between rows d and d + 1. The space edges of A's column d - 1 and B's column d + 1 are space-boundary edges there, as in one patch.

Example at d = 3
~~~~~~~~~~~~~~~~

Take an XX merge at d = 3, so M is X and O is Z. The data columns are 0 to 2 (A), 3 (strip) and 4 to 6 (B). The M graph has four rows of three slots, with slot 1 the seam:

.. code-block:: text

   u   slot 0 (A)   slot 1 (seam)   slot 2 (B)
   0   (0,2)        (0,4)           (0,6)
   1   (1,1)        (1,3)           (1,5)
   2   (2,2)        (2,4)           (2,6)
   3   (3,1)        (3,3)           (3,5)

The O graph has eight rows of one slot. Row u is plaquette (2, u) for odd u and (1, u) for even u, so rows 0 to 3 are A's Z plaquettes (1,0), (2,1), (1,2) and (2,3), and rows 4 to 7 are B's (1,4), (2,5), (1,6) and (2,7). Rows 3 and 4 are the seam O plaquettes.

Let t_m = 4 and t_s = 7, in a window that holds layers 3 to 8. The A plaquette (2,2) is detector (u 2, slot 0), and its east neighbours are seam plaquettes. Its space edges are:

=====  ================  ===========================  ===========================  ===========================
dir    data qubit (a,b)  layer 3 (SPLIT)              layer 4 (FIRST MERGED)       layer 5 (MERGED)
=====  ================  ===========================  ===========================  ===========================
NW     (1, 1)            (1, slot 0)                  (1, slot 0)                  (1, slot 0)
NE     (1, 2)            space boundary               merge boundary               (1, slot 1)
SW     (2, 1)            (3, slot 0)                  (3, slot 0)                  (3, slot 0)
SE     (2, 2)            space boundary               merge boundary               (3, slot 1)
=====  ================  ===========================  ===========================  ===========================

The seam detector (u 1, slot 1), plaquette (1,3) with corners (0,2), (0,3), (1,2) and (1,3), has no edges in layer 4. In layer 5 its space edges go to (0, slot 0) in direction NW, (0, slot 1) in NE, (2, slot 0) in SW and (2, slot 1) in SE. Its DN edge is a merge-boundary edge, and so is its DNE edge toward the eventless (0, slot 1) of layer 4, which needs the space edge NE of layer 4 between two measured plaquettes. Its DNW edge goes to the live A detector (0, slot 0) of layer 4. In layer 6, the last merged layer, its UP edge is the seam time boundary, and its USW edge to the A detector (2, slot 0) of layer 7 remains. Its USE edge would end on the seam plaquette (2,4), which is not measured in round 7, so it is a seam-end edge with the strip qubit (1, 3).

The A detector (2, slot 0) has a seam-end edge in layer 6 too. Its SE qubit (2, 2) is the NW corner of the seam plaquette (3,3), which touches it in CNOT step 1, while A's plaquette (2,2) touches it in step 4. A Z error on (2, 2) between these steps of round 6 gives a lone event at (6, u 2, slot 0). Its USE edge (code 9) is a boundary edge of weight 1, so the defect reaches the boundary in the first growth step and the correction flips exactly (2, 2) in round 6. Without that edge the defect has no boundary edge of its own, and at d = 3 the correction it gets crosses A's logical column.

In the O graph the strip qubit (r, 3) is a = 3, b = 2 - r, between rows 3 and 4. In layer 3 the SW and SE edges of row 3 and the NW and NE edges of row 4 do not exist, so A and B are apart. In layers 4 to 7 the strip qubit (1, 3) joins rows 3 and 4, and the strip qubits (2, 3) and (0, 3) give space-boundary edges of rows 3 and 4. In layer 7 (FIRST SPLIT) these edges carry the strip's readout errors. Diagonals across a strip qubit exist from layers 4, 5 and 6 to the layer above, and not from layer 7, because the strip takes no part in round 7.

Merged parity
~~~~~~~~~~~~~

The raw merged parity RAW is the XOR of the outcomes of the d + 1 seam M plaquettes in the MERGE packet. It also counts every M-type error that reached those outcomes without a pair of events to show for it: errors on columns d - 1 and d + 1 before the merge, and errors of the seam plaquettes in round t_m. The correction parity CORR takes them out again. It sums:

* every committed merge-boundary edge, and
* every flip that the M graph commits in a round before t_m on a data qubit of column d - 1 or d + 1.

The merged parity is RAW XOR CORR. For example, take an XX merge and a Z error on data qubit (r, d - 1) of patch A in round t_m - 2. The A plaquette next to it has an event in layer t_m - 2, and the seam M plaquette that shares the qubit reads it in round t_m, so RAW is wrong. In layer t_m - 2 the qubit's space edge goes to the space boundary, and its flip falls under the second term. Had the error come between rounds t_m - 1 and t_m, the same event would appear first in layer t_m, where the edge is a merge-boundary edge. When t_s - t_m >= 2, a measurement error of a seam plaquette in round t_m gives one event in layer t_m + 1, matched through the merge-boundary DN edge.

The time-like distance of the merged parity is t_s - t_m. It can tolerate k faults only when t_s - t_m >= 2k + 1 and d >= 2k + 1, so single faults need t_s - t_m >= 3, and no decoder can do better. Three cases at d = 3 with an XX merge show the limit:

* With t_s = t_m + 1, a measurement error of a seam plaquette in round t_m flips RAW. Layer t_m + 1 is FIRST SPLIT and holds no seam detector, so no event shows it and CORR stays 0.
* With t_s = t_m + 1, a Z error on (0, 2) between CNOT steps 1 and 4 of round t_m and a Z error on (0, 2) just before round t_m give the same lone event at A's (0, slot 0) in layer t_m. Only the second one flips RAW, but the merge-boundary SE edge sets CORR in both cases.
* With t_s = t_m + 2, a measurement error of the seam plaquette (1,3) in round t_m + 1 gives the same lone event as one in round t_m. DN (code 4) wins the tie against the seam time boundary (code 5), so CORR is set and the merged parity is wrong.

A merge and split on consecutive rounds therefore give a merged parity with no protection against faults at the seam. A single fault never changes the outcome of A or B, whatever the merge length.

Both terms are fixed once the M type has committed layer t_m. The job of the M type that commits layer t_m sends the MERGED record (:doc:`interface`).

Commit rules
~~~~~~~~~~~~

Merge-boundary edges are committed by the rule of the edge they replace, with L_lo = t_m for those from layer t_m + 1, and each committed one toggles CORR of the merge:

=========================================  ====================================================================
edge                                       action
=========================================  ====================================================================
merge-boundary space edge in layer t_m     if t_m < cm, flip its data qubit in round t_m
merge-boundary DN                          if t_m < cm and t_m + 1 = cm, toggle the event of its upper detector
merge-boundary DNW or DNE                  if t_m < cm, flip its data qubit in round t_m, and if t_m + 1 = cm,
                                           toggle the event of its upper detector
seam time boundary                         none
=========================================  ====================================================================

A seam-end edge is committed like a space-boundary edge. If t_s - 1 < cm, it flips its data qubit in round t_s - 1. It never toggles an event, because its far detector does not exist, and it never toggles CORR, because the error it stands for came after the seam outcomes of round t_m.

The window that commits layer t_m always holds layer t_m + 1, so every merge-boundary edge is decided in exactly that window.

Split
~~~~~

In the split round the strip is read out in O's basis and the readout travels in the SPLIT packet. It enters two results:

* the events of the seam O detectors in the FIRST SPLIT layer, as in the table above, and
* the O logical operator that crossed the strip. While merged, the O logical operator is one row across A, the strip and B. After the split, the product of the O logical operators of A and B differs from it by the strip qubit of that row, so we count that qubit's readout and flips with B (below).

The seam M detectors end at the last merged layer t_s - 1, where they have the seam time boundary.

Logical outcomes
~~~~~~~~~~~~~~~~

Each patch has a cut in the basis type's local frame. For the M role it is column 0 for A and column d + 1 for B. For the O role it is row d - 1, columns 0 to d - 1 for A and d + 1 to 2d for B. When the basis type is O and the experiment had a merge, B's cut also holds the strip qubit (d - 1, d). Its readout is taken from the SPLIT packet, and its flips are the O graph's flips of that qubit in the merged and FIRST SPLIT layers.

The raw parity of a patch is the readout parity on its cut, its correction parity is the parity of the basis type's committed flips on its cut, and its outcome is their sum. With the basis type M, the outcomes of A and B are their prepared values and the merged parity is their sum. With the basis type O, each outcome alone is random after a merge, and the sum of the two is the sum of the prepared values.

Weights
~~~~~~~

The weight table keeps its one-patch indexing in each type's local frame, now over the whole lattice. SPACE and DIAG entries are indexed by the data qubit (a, b), TIME entries by the detector (u, s):

======  ==========================  ====================================  ============================
role    SPACE and DIAG entries      TIME entries                          entries per class at d = 11
======  ==========================  ====================================  ============================
M       d (2d + 1), a < d, b <= 2d  (d + 1) d, u <= d, s < d              638
O       (2d + 1) d, a <= 2d, b < d  (2d + 2) (d - 1) / 2, u <= 2d + 1     626
======  ==========================  ====================================  ============================

With three classes that is 3,792 entries, or 15.2 kbit as a dense table at d = 11, against 7.2 kbit for one patch. The entries of the strip qubits and the seam M detectors are used only where those exist.

Records
~~~~~~~

Each patch has its own LOGICAL record, A first. Within a job the records go in this order: MERGED, LOGICAL of A, LOGICAL of B, then the FRAME records of the job in round order. A FRAME record covers patch A, patch B and the strip, and the record layouts are in :doc:`interface`.
