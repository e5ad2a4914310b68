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
basis value for the deterministic type. The other type has no reference until
the first round of the patch that is not erased. If rounds A to F - 1 are
erased and round F is not, the other type has no detector in rounds A + 1 to
F, and its bottom boundary lies at F + 1. With round A alone erased, F is
A + 1 and the bottom boundary moves to A + 2.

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
   order, if it has one. Tile windows during a merge rank seam edges first
   (see section Tile windows during a merge). The tree then starts at that
   edge's node, and the boundary edge is the root node's parent edge. A
   cluster without a boundary edge is rooted at its lowest defect, which has
   no parent edge.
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

Windows of a patch with merges
------------------------------

A tile's commit regions must end exactly at every split round E of the tile,
so the windows of a patch are planned in spans. The first span starts at the
allocation round A and each later span at E + 1 of the split before it. A span
that ends at a split round E is covered by windows planned from its start. Let
s be the start of the next window and n = E - s + 1 the rounds left in the
span. The window at s has a commit region of

* d rounds when n >= 2d;
* n rounds when n < 2d and n <= 32 - d, which makes it the last window of
  the span;
* n - d rounds otherwise, which leaves exactly d rounds for the last window.

Every window has a buffer of d rounds, so the window at s spans s to
s + c + d - 1, and the next window starts at s + c. The span after the last
split of a patch follows the rule for a static patch. The rule gives c = d
whenever n >= 2d, so a window that the scheduler fixes before it learns of a
merge is the same window that the rule gives after it: ``CMD_LEAD`` of at
least ``AHEAD_ROUNDS`` + 2 keeps E at least 2d + 3 rounds after the start of
every window that has been fixed. A span has at least d + 1 rounds, because a
merge lasts at least d rounds and starts after the tile's previous command.
A window whose buffer would reach past the readout round M is final: it spans
s to M and commits all its layers.

Seam region
-----------

A merge of length L starts at round S and splits at E = S + L. The merge
joins the facing edges of its two tiles: the east edge of the west tile and
the west edge of the east tile for a ZZ merge, the south edge of the north
tile and the north edge of the south tile for an XX merge. The measured graph
is the Z graph of a ZZ merge and the X graph of an XX merge. The other graph
is the X graph of a ZZ merge and the Z graph of an XX merge. The facing row of
a tile's other graph is plaquette row d when the tile merges on its east or
south edge and row 0 when it merges on its west or north edge. Position p
along the seam is the lattice row of a ZZ seam and the lattice column of an
XX seam.

The seam region of a merge holds these nodes, which tile windows exclude:

* in the measured graph, seam node k (k from 0 to d) for each round S + 1 to
  E - 1. Its detector is the seam-stabilizer detector of the round, which the
  builder writes into the seam owner's detector row;
* in the other graph, the facing-row nodes of both tiles for each round S to
  E. The facing node at position p along the seam gets chain index
  k' = p - 1, so the nodes of the two tiles alternate along the seam, k' from
  0 to d - 2. A node with even k' belongs to the west tile of a ZZ merge and
  to the south tile of an XX merge, and its h is k' / 2 rounded down. The
  same holds for odd k' with the east and the north tile.

Seam qubit q (q from 0 to d - 1) is one spacelike edge of each seam graph. In
the measured graph it joins seam nodes q and q + 1. In the other graph it
joins chain nodes q - 1 and q, and q = 0 and q = d - 1 end on the low and the
high boundary. A seam-qubit edge weighs zero in a round whose seam erasure
flag for q is set.

A tile data qubit on the merged edge at position p lies on the facing edge of
its tile. In the measured graph of rounds S + 1 to E - 1 its edge joins the
tile node to seam node k = p + ((p + t) mod 2), where t is 0 for the west
tile of a ZZ merge and the south tile of an XX merge and 1 for the other tile
of the pair. Seam stabilizer k therefore covers the tile qubits at positions
k - 1 and k of one tile, as the interface specification states.

Tile windows during a merge
---------------------------

In a tile window an edge whose far end lies in the seam region is a seam
edge. It behaves as a boundary edge in growth and peeling, and a committed
flip of it is a crossing: an artificial defect on the far seam node, which the
tile decoder XORs into the seam store. These edges are seam edges:

* in the measured graph, the spacelike edges of a round from S + 1 to E - 1
  that would end on the boundary of the merged edge (far h = (d - 1) / 2 for
  an east or south edge, far h = -1 for a west or north edge). Their seam node
  is k of the tile qubit, as above;
* in the other graph, the spacelike edges of a round from S to E from the row
  next to the facing row (row d - 1 or row 1) into a facing-row node that
  exists, the TU edges of facing-row nodes of round S - 1 and the TD edges of
  facing-row nodes of round E + 1. The far node is the facing node of the same
  h in round S, or E.

In the measured graph of round S, the same edges of the merged edge end on
the outcome cut instead, because the seam stabilizers have no detector in
round S. They are boundary edges, and the parity of their committed flips is
the window's facing parity. In round E they are boundary edges again.

Facing-row nodes of rounds S to E do not exist in tile windows, and the edges
between them belong to the seam window. The TD edge of a layer that follows a
facing-row node which does not exist therefore ends on that seam node, and
not on a time boundary.

Crossings are committed by the commit rules above, with one addition. The
window whose commit region ends at a split round E also commits each flipped
TD seam edge of round E + 1, its first buffer layer. Such an edge raises both
the artificial defect of the facing node of round E and a carry bit on the
node of round E + 1, because no later tile window may change a seam row that
the seam window has read.

The cut parity counts every committed spacelike flip whose data qubit lies on
the tile's west column (Z graph) or north row (X graph), also where the edge
now ends on a seam node or on the outcome cut. The high cut parity counts the
same on the east column (Z graph) or south row (X graph). A commit region that
contains a merge start S gives each of them twice per graph: once for its
layers below round S and once for round S and later. This lets the frame unit
sample the frame through round S - 1.

A defect next to both a seam edge and another boundary edge can come from the
data qubit of either edge, and the tile window does not decode the seam node.
A wrong choice leaves the seam window a lone defect, which it matches to the
opposite boundary: at d = 3 that is a logical error from a single fault. The
tile window therefore ranks the fully grown boundary edges of a cluster in
three classes, and roots the cluster at the edge of the lowest class that
comes first in canonical order:

.. list-table::
   :header-rows: 1

   * - class
     - boundary edges
   * - 0
     - spacelike seam edges of the other graph whose facing node has its
       facing detector set
   * - 1
     - every boundary edge that is not a spacelike seam edge of the other
       graph
   * - 2
     - spacelike seam edges of the other graph whose facing node has its
       facing detector clear

The facing detector of a node is the detector bit of the tile's own detector
row for that facing-row node and round. In round E it is closed with the seam
readouts k' and k' + 1 of its chain index k', taken from the seam owner's word
15 of round E, as the seam window closes it. The facing detector of a round
erased in the tile's stream is 0, and word 15 of a split round erased in the
owner's stream reads as zero. Artificial defects in the seam store do not enter the rank, so the
rank does not depend on which tile decodes first. The TD and TU seam edges
and the seam edges of the measured graph are in class 1.

Where rules meet, the TD edge of a facing-row node of round E + 1 in layer 0
of a window does not exist, as every TD edge of layer 0, because the window
that ended at E has committed it. The TU edge of a facing-row node of round
S - 1 in the last layer of a window stays an open top, because the window is
decoded before round S is built. It lies in the buffer, so it is never
committed, and it grows and peels as a seam edge would.

A tile window that is aborted, or ended by the scheduler without a decode,
while one of its rounds lies in S - 1 to E + 1 of a merge loses crossings that
the seam window needs, so it marks the frames of both tiles of that merge
untrusted.

Seam windows
------------

The seam windows of a merge are planned as the windows of a static patch of
distance d that starts at round S and is read out at round E. The merge
enters the seam job queue by round S and leaves it when its last seam window
has ended, so sliding seam windows of a long merge run
before E. For the usual
merge of length d this is one final window of d + 1 layers, S to E. Layer 0
of a seam window is its first round. A seam window is ready when both tiles
have built, and committed or aborted, every round through its last layer, so
its rows are written and every crossing into its rounds is in the seam store.

Both seam graphs of a window are decoded at once by a seam decoder, with the
rules of this chapter and these graphs:

* The measured graph has seam nodes in rounds S + 1 to E - 1 only. The TD
  edges of round S + 1 end on the outcome cut, a time boundary. The TU edges
  of round E - 1 end on a time boundary. Tile-qubit edges of the seam nodes do
  not exist here, because the tile windows own them.
* The other graph has the chain nodes in rounds S to E. The first chain node
  (k' = 0) also has a low-boundary edge and the last (k' = d - 2) a
  high-boundary edge, each over a tile qubit of its own tile: qubit (0, d - 1)
  of the west tile and (d - 1, 0) of the east tile of a ZZ merge, qubit (0, 0)
  of the south tile and (d - 1, d - 1) of the north tile of an XX merge. Such
  an edge weighs zero in a round whose tile marks that qubit erased. The TD
  edges of round S and the TU edges of round E do not exist, because tile
  windows own the timelike edges to rounds S - 1 and E + 1.

A node's detector is its detector bit XOR the artificial defect in the seam
store, and in layer 0 also the carry bit of the previous seam window of the
merge, whichever seam decoder ran it. In round E, the detector of chain node
k' is the facing detector of its tile XOR the seam readouts k' and k' + 1,
which close the weight-4 facing stabilizers. A timelike edge weighs zero when one of its rounds is erased in
the stream of either tile of the merge.

The canonical edge order of a seam node or chain node k is TD, the low
tile-qubit boundary edge, the seam-qubit edge to k - 1 (or the low boundary of
seam qubit 0), the seam-qubit edge to k + 1 (or the high boundary of seam
qubit d - 1), the high tile-qubit boundary edge and TU, in the index positions
of TD, UL, UR, DL, DR and TU. The edge to k - 1 sits at UR and the edge to
k + 1 at DL, so the two ends of an edge have indices that add up to 5, as in
tile graphs. A node address is {layer, row = k, h = 0}.

A seam decoder reads, for each layer, the header (word 0), word 15 and the
facing detector word of both tiles' detector rows and the seam store word. The
builder writes plain detectors for the facing-row nodes in round E. The seam
decoder alone closes them with the seam readouts. The tile rows of an erased
round hold zero detector bits, and the seam owner's word 15 of an erased round
is zero as well.

The seam windows of a merge report:

* the outcome-cut parity: the committed flips of the measured graph's TD
  edges of round S + 1;
* the byproduct parity: the committed flips of the other graph's low-boundary
  edges, over every seam window of the merge.

An aborted seam window reports both as 0 and marks both tiles' frames
untrusted. Every seam window of a merge is late and aborted by the deadline
rules, also while an earlier window of the merge still waits, counted
from the later of two rounds: on each tile, the last layer of the tile window
whose commit region holds the seam window's last layer. It cannot be ready
before those windows. It is also aborted when
the current round reaches its first round + 64 - ``AHEAD_ROUNDS`` - 1, before
the link can overwrite its first round. The seam store word of a merged
round is claimed by the first build of that round by either tile of the merge:
from then on it reads as zero until the first crossing into it, which writes
the word instead of XORing into it. The next merge in a slot therefore starts
from zero artificial defects, whichever tile builds a round first.

A merge ends at E = S + L whether or not its SPLIT command has been accepted.
The SPLIT gives the basis of the seam readouts, which the BAD_BASIS rule
already fixes, so a missing SPLIT changes no decoding.

Offsets
-------

A window also reports, for each graph, the parity of its committed flips of
TD edges that end on a time boundary in a layer whose BOTTOM flag is set. The
frame unit adds the parity of the graph other than the allocation basis to
that graph's offset bit, which makes the offset the corrected product of the
graph's stabilizers in round A. When rounds A to F - 1 are erased, the
builder sends the allocation event when it builds round F, with the
stabilizer products of round F, whose detectors the bottom boundary at F + 1
then corrects. The event always names round A. The windows that end before
round F is built commit without waiting for the event, and the frame unit
applies their parities after it.

When every round of the patch up to its first merge start S or its readout
round M is erased, no product of the other type is known. The builder then
sends the allocation event with its erased flag when it builds round S or M,
whichever comes first, and the frame unit marks the tile's frame untrusted and
logs ``FAULT_ALLOC_ERASED`` with the tile and round A.

A rebuild that erases round F later sends the allocation event again, with the
products of the new first round that is not erased, or with its erased flag.
The frame unit then takes the new products into the offset in place of the old
ones, or marks the frame untrusted and logs ``FAULT_ALLOC_ERASED``, as the
interface specification states in section Rebuilt windows.

A rebuild writes only the rows of its own window. When it erases every round of
the window from A on, the new first round that is not erased lies beyond the
window. The rows there were built by the lane with round F as the other
type's reference, and the rebuild does not rewrite them, because the lane may
still be building them. They neither leave the other type without a detector
in the new first round nor set BOTTOM after it, so the later windows do not
correct the products of the new first round, and the products of F belong to
a round that the rebuilt rows now mark erased. Neither gives the offset of
these rules, so the rebuild sends the allocation event with its erased flag
when it ends, and the frame unit marks the frame untrusted and logs
``FAULT_ALLOC_ERASED``.

A split changes the product of the other graph's stabilizers of both tiles,
because the seam readouts close the tiles' facing stabilizers in round E. The seam
windows of a merge therefore also report two closure flip parities: the committed
flips of the other graph's spacelike edges that touch a chain node with even k',
and those that touch one with odd k', over every seam window of the merge. A
seam-qubit edge between two chain nodes touches one node of each parity and counts
in both. A boundary edge, over a seam qubit or a tile qubit, counts for its one
chain node.

The closure parity of a tile is the closure flip parity of its chain nodes XOR the
seam readouts of round E that its chain nodes touch: readouts 0 to d - 2 for the
tile with even k' (the west tile of a ZZ merge, the south tile of an XX merge) and
readouts 1 to d - 1 for the other tile. When the split completes, the frame unit
adds each tile's closure parity to that tile's offset bit of the merge's other
graph, so the offset stays the corrected product of the graph's stabilizers after
the split. An aborted seam window or a split round E erased in the seam owner's
stream gives closure parities of 0, and both frames are untrusted then.
