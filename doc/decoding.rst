Lattice and decoding rules
==========================

This chapter fixes the lattice conventions, the detector graphs and the
union-find algorithm with every tie-break, so that the reference model and the
hardware produce the same corrections bit for bit. The figures are for the
largest distance, 13. Everything scales with the run-time distance d, which is
odd and lies between 3 and 13.

Patch coordinates
-----------------

A tile holds one rotated surface-code patch of d x d data qubits. Data qubit
(i, j) sits in row i (0 at the north edge) and column j (0 at the west edge).

Stabilizers sit on the corners between data qubits. The corner P(r, c), with r
and c from 0 to d, acts on the data qubits (r-1, c-1), (r-1, c), (r, c-1) and
(r, c) that exist. The type of P(r, c) is X when r + c is even and Z when r + c
is odd. The patch uses these corners:

* every bulk corner with 1 <= r <= d-1 and 1 <= c <= d-1 (weight 4);
* the weight-2 X corners on the west edge (c = 0, r even, 2 <= r <= d-1) and on
  the east edge (c = d, r odd, 1 <= r <= d-2);
* the weight-2 Z corners on the north edge (r = 0, c odd, 1 <= c <= d-2) and on
  the south edge (r = d, c even, 2 <= c <= d-1).

There are (d*d - 1) / 2 stabilizers of each type. The logical operators are:

* Z_L: Z on the west column, data qubits (i, 0) for every i;
* X_L: X on the north row, data qubits (0, j) for every j.

The tile orientation never changes. The west and east edges carry X
stabilizers, so a ZZ merge joins two horizontal neighbours and an XX merge two
vertical neighbours.

Graph coordinates
-----------------

Each tile has two detector graphs. The Z graph has one node per Z stabilizer
and one edge per data qubit, and it decodes X errors. The X graph has one node
per X stabilizer and decodes Z errors. Both graphs use the same coordinates,
{plaquette row, half-column}, so one adjacency rule serves both:

.. list-table::
   :header-rows: 1

   * - graph
     - node (row, h) is the corner
     - data qubit of lattice position (a, b)
   * - Z (g = 0)
     - P(row, 2h + 1 + ((row + 0) mod 2))
     - (i, j) = (a, b)
   * - X (g = 1)
     - P(2h + 1 + ((row + 1) mod 2), row)
     - (i, j) = (b, a)

The X graph is therefore the Z graph transposed, with the column parity
flipped. A graph has d + 1 plaquette rows (0 to d) of (d - 1) / 2 nodes each
(h from 0 to (d - 3) / 2). Let pos(row, h) = 2h + 1 + ((row + g) mod 2) be the
lattice position of a node along its row.

A node address in a window is 12 bits: {layer (5 bits), plaquette row (4
bits), h (3 bits)}. Layer 0 is the first round of the window. Addresses
compare as unsigned numbers, so layer is the most significant field. Row
values above d and h values above (d - 3) / 2 are never used.

Edges of a node
---------------

Every data qubit is one spacelike edge of each graph, between a node in
plaquette row a and a node in row a + 1 of the same layer, where a is the
qubit's lattice row (i for the Z graph, j for the X graph). A node has at most
six incident edges. Their canonical order, used by every rule below, is:

.. list-table::
   :header-rows: 1

   * - index
     - name
     - far end
     - data qubit (lattice position)
   * - 0
     - TD, time down
     - same row and h, layer - 1
     - none
   * - 1
     - UL, up left
     - row - 1, h - 1 + (row mod 2 xor g)
     - (row - 1, pos - 1)
   * - 2
     - UR, up right
     - row - 1, h + (row mod 2 xor g)
     - (row - 1, pos)
   * - 3
     - DL, down left
     - row + 1, h - 1 + (row mod 2 xor g)
     - (row, pos - 1)
   * - 4
     - DR, down right
     - row + 1, h + (row mod 2 xor g)
     - (row, pos)
   * - 5
     - TU, time up
     - same row and h, layer + 1
     - none

Here "row mod 2 xor g" is the parity term of pos. A spacelike edge whose far
row is outside 0 to d does not exist: row 0 has no UL or UR edge and row d has
no DL or DR edge. A spacelike edge whose far h is -1 or (d - 1) / 2 ends on the
spatial boundary. The boundary at far h = -1 is the low boundary and the one at
(d - 1) / 2 the high boundary. For the Z graph these are the west and east
edges, and for the X graph the north and south edges.

Timelike edges model measurement errors. The edge between layers L and L + 1 of
a node exists when both layers are present in that graph and in the window. The
layer tag of a round (see the interface specification, section Layer tag) can
change this:

* a layer whose graph is absent (the round has no detector of that type) has no
  nodes in that graph;
* the TD edge of a layer with the bottom flag of the graph set, or whose layer
  below is absent, ends on a time boundary;
* the TU edge of a layer with the top flag set, or whose layer above is absent,
  ends on a time boundary;
* the TD edges of window layer 0 do not exist, unless the bottom flag is set;
* the TU edges of the last layer of a window end on the open top boundary when
  the window is not final, and do not exist when it is final, unless the top
  flag is set.

The timelike edge between layers L and L + 1 therefore joins two nodes only
when both layers are present, L has no top flag and L + 1 has no bottom flag.
Otherwise the TU edge of L and the TD edge of L + 1 each end on a time boundary
of their own. Time-boundary and open-top edges are boundary edges in every rule
below, like the spatial ones. The builder sets a top or bottom flag only on a
present layer whose neighbour in that direction is absent, so that the flag
still marks the boundary when the absent layer lies outside the window.

Edge weights and erasures
-------------------------

Every edge weighs two half-edges, with two exceptions that weigh zero:

* a spacelike edge in layer L whose data qubit carries an erasure flag in the
  packet of that round (both graphs);
* a timelike edge, including a time-boundary edge, that touches a layer whose
  round is erased.

An open-top edge of an erased last layer also weighs zero.

The canonical key of an edge is the address of its lower-address endpoint
followed by the edge's index at that node. A boundary edge has one endpoint,
so its key is {node address, index}. The lower-address endpoint is always the
edge's owner, whose node word holds its growth state. Keys order edges wherever
this chapter says "canonical order", and a correction record names an edge by
its key.

Detectors and defects
---------------------

The detector of a stabilizer in round r is its raw value in r XOR its raw value
in r - 1, with the time boundaries that the architecture specification states
for allocation, merge, split, readout and erased rounds. A node is a defect
when its detector is 1. Window layer 0 also takes the carry row of the
previous window of the same tile: every carry bit is XORed into the detector of
the matching node. A carry bit of a graph that is absent in layer 0 is
ignored.

When the allocation round A itself is erased, the substitute row holds the
basis value for the deterministic type. The other type has no reference at A,
so it has no detector at A + 1 either, and its bottom boundary moves to A + 2.

Growth
------

Decoding runs on each graph of a window separately, with the same steps.

1. Every present node starts as a cluster of its own. Its parity is its defect
   bit and its boundary flag is clear.
2. Every zero-weight edge is fully grown. Its endpoints are joined, or, for a
   boundary edge, the node's cluster gets the boundary flag.
3. A cluster is odd when its parity is 1 and its boundary flag is clear.
   Decoding ends when no cluster is odd.
4. In each growth step the odd clusters are taken as they are at the start of
   the step. Every edge that is not fully grown gains one half-edge for each of
   its endpoints whose cluster is odd. An edge between two nodes of the same
   odd cluster therefore gains two. A boundary edge gains one when its node's
   cluster is odd. Growth saturates at two.
5. After all growth of the step, every edge that became fully grown in it joins
   its endpoint clusters, or sets the boundary flag of its node's cluster. The
   parity of a joined cluster is the XOR of its parts and its boundary flag is
   their OR. Then the next step starts at 3.

The set of fully grown edges when decoding ends depends only on these rules and
not on the order in which the hardware visits nodes or edges. Union by size and
path compression are the hardware's implementation choice; the proven bound on
the length of a parent chain is 12.

Peeling
-------

A cluster after growth is a connected set of nodes over fully grown spacelike
and timelike edges. Fully grown boundary edges attach it to the boundary. Only
clusters with at least one defect are peeled, in ascending order of their
lowest defect address.

1. The root of a cluster is its first fully grown boundary edge in canonical
   order, if it has one. The tree then starts at that edge's node, and the
   boundary edge is the root node's parent edge. A cluster without a boundary
   edge is rooted at its lowest defect, which has no parent edge.
2. The tree is built breadth first from the root node. A node visits its
   incident edges in canonical index order (TD, UL, UR, DL, DR, TU). A fully
   grown, non-boundary edge to a node not yet in the tree adds that node to
   the tree and to the end of the queue.
3. The tree is then walked in reverse breadth-first order. Every node holds a
   working parity, initially its defect bit (carry included). When a node's
   working parity is 1, its parent edge is flipped and the parent's working
   parity is inverted. The root's parent edge is flipped only when the root
   has a boundary edge and its working parity is 1.

A flipped edge is a correction. A flipped spacelike edge is an X correction on
its data qubit in the Z graph and a Z correction in the X graph. A flipped
timelike edge corrects a measurement error.

Commit rules
------------

A window of n layers has a commit region of its first c layers. A flipped edge
is committed when its lower endpoint's layer is below c. A spacelike edge and a
boundary edge have one layer, and a timelike edge between layers L and L + 1
counts as layer L. Flipped edges outside the commit region are discarded; the
next window decodes those rounds again. A final window has c = n.

The commit region of a window produces:

* the carry row: every committed TU edge of layer c - 1 that leads to a node of
  layer c (not to a boundary) becomes a carry bit of that node's row and h. The
  next window of the tile starts at that round and XORs the carry row into its
  layer 0. A window that is aborted clears the carry row. A window that is
  restarted keeps the carry row that it started with;
* the cut parity of each graph: the XOR of the committed flipped spacelike
  edges on the low boundary (far h = -1). For the Z graph these are X
  corrections on the west column, which flip Z_L. For the X graph they are Z
  corrections on the north row, which flip X_L. The cut parity of the Z graph
  updates the tile's X frame bit and that of the X graph its Z frame bit;
* the committed correction list, used for seam crossings when merges are built
  and by the testbench to compare the hardware with the model.

Nothing of a window leaves the decoder before every node word of the window has
been read without an uncorrectable error and peeling has finished. A window
that is restarted or aborted before that has released nothing, so no
correction, carry bit or cut parity is applied twice or in part.

Windows of a static patch
-------------------------

The first window of a tile starts at its allocation round A. A window that
starts at round s has a commit region of d rounds and a buffer of d rounds, so
it spans s to s + 2d - 1, and the next window starts at s + d. When a readout
round M lies in s to s + 2d - 1, the window is final: it spans s to M and
commits all its layers.
