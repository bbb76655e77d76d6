Traversal
=========

A job is cut into passes. Each pass gives each of the four cores at most one
query block of 128 queries and streams KV tiles of 64 keys past all of them.
This section fixes the order, the tiles and the masks, which the reference
model reproduces.

Dense mode
----------

Let ``d`` be the head dimension, ``H`` the head count, ``Lq`` and ``Lk`` the
query and key lengths.

* Work units. At d = 128 a unit is one head. At d = 64 a unit is the head pair
  ``(2u, 2u + 1)``: head ``2u`` in lanes 0..63 and head ``2u + 1`` in lanes
  64..127. With an odd ``H`` the last pair has only its lower half active.
  There are ``NU = H`` or ``ceil(H / 2)`` units.
* Query blocks. ``NQB = ceil(Lq / 128)``. Block ``b`` holds queries
  ``128b .. 128b + 127``. Rows at or past ``Lq`` are invalid.
* KV tiles. ``NKT = ceil(Lk / 64)``. Tile ``j`` holds keys ``64j .. 64j + 63``.
  Keys at or past ``Lk`` are masked.
* Passes. Unit ``u`` has ``NP = ceil(NQB / 4)`` passes. Pass ``p`` gives core
  ``c`` block ``4p + c`` when that block exists. Units run in order, passes
  in order within a unit.
* Tiles of a pass. Tiles ``0 .. NKT - 1`` go in order to every core that has a
  block in the pass. Tile 0 is first and tile ``NKT - 1`` is last for every
  block.

Fetches never address a token outside the tensor. A query block is fetched as
two halves of 64 rows, and a KV tile as K and V of 64 rows, each only up to
the last valid row. At d = 64 every fetch is made once per active head. Masked
rows and lanes are zeros for quantization (see Numerics).

Each valid query row of a block is written once, after the last tile, to the
output tensor at the row's own token and head. Invalid rows and inactive head
halves are never written.

Windowed mode
-------------

Windowed mode (QR-STA) is built when the windowing option is set. Q, K, V and
O hold the same ``N = T * H * W`` tokens of a latent grid, T-major
(``token = (t * H + h) * W + w``), and every query attends to the keys of a
3D window of KV tiles around its own tile.

Tiles
~~~~~

A tile has the shape ``(St, Sh, Sw)``, powers of two with product 64, taken
from the descriptor. The grid has ``NT = ceil(T / St)``, ``NH = ceil(H / Sh)``
and ``NW = ceil(W / Sw)`` tiles per dimension. Tile ``(i, j, k)`` starts at
token ``(i * St, j * Sh, k * Sw)``, and its valid extents are
``vt = min(St, T - i * St)``, ``vh = min(Sh, H - j * Sh)`` and
``vw = min(Sw, W - k * Sw)``. Query tiles and KV tiles are the same tiles.

The valid tokens of a tile are packed into its rows in T-major order: row
``n < vt * vh * vw`` of the tile is the token at offset
``(n / (vh * vw), (n / vw) % vh, n % vw)`` from the tile's start, and rows
from ``vt * vh * vw`` on are masked. So a partial tile is masked like the
last tile of a dense job, its keys are numbered by row, and its K, V and Q
rows are fetched by one 3D read per head: ``vw`` tokens ``token_stride``
apart, ``vh`` times ``W * token_stride`` apart, ``vt`` times
``H * W * token_stride`` apart, landing in rows 0, 1, 2 and so on.

Windows
~~~~~~~

Per dimension with ``N`` tiles and a window of ``w`` tiles, the window of tile
``i`` starts at ``clamp(i - floor((w - 1) / 2), 0, N - w)`` and is ``w`` tiles
wide when ``N >= w``. When ``N < w`` it starts at 0 and is ``N`` tiles wide
(center-shift clamping: a window is shifted to stay inside the grid, never
shrunk, unless the grid itself is smaller). A query tile is Edge when its
window start differs from ``i - floor((w - 1) / 2)`` in any dimension, and
Sliding otherwise. Edge tiles near one border share the same window.

Every valid query row attends to exactly the valid keys of the KV tiles of
its tile's window, and to no other key. For one query row the KV tiles of
its window are processed in T-major order of their tile coordinates, and the
first and last of them are the row's first and last tile in the sense of
Numerics (online softmax and output update). The keys of one KV tile are in
row order as above. These rules and Numerics fix every output bit, whatever
the order in which the cores run.

Units, groups and cores
~~~~~~~~~~~~~~~~~~~~~~~

Heads are taken in units as in dense mode (one head at d = 128, a head pair at
d = 64), and units run in order. Within a unit, query tiles are processed in
groups. A group is a box of ``Gt x Gh x Gw`` query tiles, powers of two with
product 8 from the descriptor. Group ``(a, b, c)`` holds the query tiles
``(i, j, k)`` with ``i / Gt = a``, ``j / Gh = b`` and ``k / Gw = c`` (integer
division), so groups at the far edges of the grid are clipped. Groups run in
T-major order (``a`` outermost, ``c`` innermost).

The query tiles of a group are paired, and pair ``p`` goes to core ``p`` as
one query block: the first tile of the pair in rows 0..63 (query half 0), the
second in rows 64..127 (query half 1).

1. List the group's query tiles in T-major order.
2. Take each tile in list order that is not yet paired, and pair it with the
   first later unpaired tile whose window is identical, if there is one.
3. Pair the tiles left unpaired in list order, two at a time. An odd tile
   left at the end forms a pair alone, with query half 1 empty.
4. Pairs are numbered in the order they were formed (step 2 before step 3).

A group of eight tiles fills all four cores. A clipped group leaves the
higher cores idle for that group.

KV tiles of a group
~~~~~~~~~~~~~~~~~~~

Because window starts grow with the tile index in each dimension, the union
of the windows of a group's query tiles is a box of KV tiles, and every tile
in it lies in at least one of those windows. The group's KV tiles are the
tiles of this box in T-major order. Each is posted, in this order, to every
core whose query block has a tile whose window contains it, with one flag
triple per query half:

* serve: the KV tile lies in the window of the half's query tile;
* first: it is the first tile of that window in T-major order;
* last: it is the last tile of that window in T-major order.

A core runs QK and PV only for the row groups of the query halves that a
tile serves, so the rows of the other half are not touched. A query half
writes PV without reading the accumulator on its first tile and sends its
rows to Post after its last tile, whatever the other half does. An empty
query half is never served.

Each valid query row is written once, after its half's last tile, to the
output tensor at its own token and head. At d = 64 every fetch and write is
made once per active head, as in dense mode.

Traversal family
~~~~~~~~~~~~~~~~

The group shape ``(Gt, Gh, Gw)`` selects a member of the traversal family,
which has ten members, one for each shape with product 8. Software chooses
the member with the smallest minimum byte count defined below, with ties
going to the shape that comes first in ascending order of ``(Gt, Gh, Gw)``.
The reference model prints it for a job (``cit_cli`` in the testbench).

Minimum DRAM bytes
~~~~~~~~~~~~~~~~~~

The windowed byte target compares the DMA's read byte counter with a minimum
computed by the reference model:

1. For one family member, list the KV tile visits of every group of one
   unit, in order.
2. Replay the list through a cache of ``C`` tiles with optimal replacement:
   on a miss with a full cache, evict the resident tile whose next visit is
   latest (or that is never visited again). ``C`` is the number of KV slots
   of the global buffer (``NUM_KV_SLOTS``, 30).
3. The member's bytes are the sum over misses of the tile's valid tokens
   times ``2 * d`` bytes for K and again for V, plus every query tile's valid
   tokens times ``2 * d`` bytes once, multiplied by the number of heads.
   Bursts are not rounded, and descriptor fetches and records are not
   counted.
4. The minimum is the smallest figure over the ten members.

The compulsory figure, every valid K, V and Q byte read once, is reported
beside it.

Residency and replacement
~~~~~~~~~~~~~~~~~~~~~~~~~

The tile manager keeps KV tiles resident in their global-buffer slots from
one group to the next within a unit, so a sliding window fetches only the
tiles it has not got, and Edge tiles that share a window share its fetches.
On a miss it takes a free KV slot, or else evicts the resident tile that no
core still has to read and whose next use is latest. A tile that is not
used again in the unit is the first victim. Every resident slot is released
at the end of the unit. With a bounded number of slots in use at any time,
every configuration runs to its end, a window that covers the whole grid
included.

The next use of KV tile ``x`` in one dimension follows from the window rule
in closed form. With ``hw = floor((w - 1) / 2)`` and ``N >= w``, the query
tiles whose window contains ``x`` run from ``lo`` to ``hi``:

* ``lo = 0`` when ``x <= w - 1``, else ``x - w + 1 + hw``;
* ``hi = N - 1`` when ``x >= N - w``, else ``min(N - 1, x + hw)``.

When ``N < w`` every query tile uses ``x``. Shifted
right by ``log2 G`` these bounds give the range of groups that use ``x`` in
that dimension, so the groups that use a KV tile form a box. While the tile
manager visits the KV tiles of group ``(a, b, c)``, a resident tile that this
group still has to visit is next used in this group, at its own position.
Otherwise its next use is the first group of its box after ``(a, b, c)`` in
T-major order, found with comparators per dimension. Ties between tiles of
one group are broken by the tiles' own T-major order, in which the group
visits them. The victim is released only once its last post has been
read, so a core never loses a tile it still has to read, and a slot whose
tile is still landing is never a victim.

The minimum of the byte target assumes that all 30 KV slots hold kept tiles.
A pipelined tile manager always has some slots holding a tile that is
landing or being read, so its byte count stays somewhat above that minimum
even with ideal replacement. We keep the stricter figure as the reference.
