Microarchitecture
=================

The block has one shared tile pipeline and four attention cores. The command
processor (``cit_cmd``) fetches descriptors and hands jobs to the tile manager
(``cit_stmu``). The tile manager allocates global-buffer slots, asks the
quantizer (``cit_kvq``) for work and the DMA (``cit_dma``) for data, and posts
query blocks and KV tiles to the cores. Each core (``cit_core``) copies its
slots into local buffers and runs QK, the online softmax, P quantization and PV,
and its ``cit_post`` writes the normalized rows back through the DMA.

.. code-block:: text

   AXI4-Lite --> cit_cmd --job--> cit_stmu --requests--> cit_dma <--> AXI4 manager
   irq <---------'  ^                 |  \                  |  landing beats
                    |                 |   work --> cit_kvq <-+--> cit_gbuf (16 banks)
                    |                 |                         |
                    |                 '--posts--> cit_core x4 <-' slot reads
                    |                                 |
                    '------ job end, counters --------+--> rows --> cit_dma writes

Every stream between units is valid/ready with a packed struct from
``cit_pkg``. A payload is transferred when both are high, and valid and the
payload are held while ready is low. Streams marked "valid only" have no
ready, and their receiver always accepts. Signals are named after their source
and destination (``stmu_kvq_work_valid`` runs from the tile manager to the
quantizer).

Global buffer
-------------

The global buffer holds 16,384 words of 256 bits in 16 single-port banks,
interleaved by word (bank = address bits [3:0]). Seven clients request words:
DMA landing writes, quantizer reads and writes, and one read port per core. A
request is granted when it wins its bank, and read data returns exactly
``GBUF_RD_LATENCY`` (4) cycles after the grant, so each client sees its
responses in order. Arbitration per bank is round robin, and reads of one word
by several cores in one cycle share one bank access.

The buffer is cut into slots:

=========== ====== ===== ==========================================================
class       count  words contents
=========== ====== ===== ==========================================================
staging     4      512   64 token rows of 128 BF16 lanes, 8 words per row
Q           4      288   128 rows of INT4 (2 words per row), then 32 words of scales
KV          31     416   K rows (4 words each), V lane-major (128 words), K and V scales
=========== ====== ===== ==========================================================

Slot layouts, with field ``f`` of a word at bits ``16f+15:16f``:

* Staging: lane ``l`` of row ``r`` is at word ``8r + l/16``, bits
  ``16(l%16)+15:16(l%16)``.
* Q: lane ``l`` of row ``r`` is INT4 at word ``2r + l/64``, bits
  ``4(l%64)+3:4(l%64)``. The scale of row ``r``, group ``G`` is field
  ``(r%4)*4 + G`` of word ``256 + r/4``.
* KV: lane ``l`` of K row ``r`` is INT8 at word ``4r + l/32``, bits
  ``8(l%32)+7:8(l%32)``. Lane ``l`` of V is word ``256 + l``, with key ``k`` as
  INT4 at bits ``4k+3:4k``. K scales are field ``(r%4)*4 + G`` of word
  ``384 + r/4``, V scales field ``(l%8)*2 + K`` of word ``400 + l/8``.

Slots are reference counted. A grant holds the slot with a count of zero and
increments its generation. The tile manager adds the number of readers and
later releases its hold. The quantizer and the cores decrement the count when
their reads retire. A slot is free when it is not held and its count is zero,
and any operation that carries an old generation is dropped.

Job flow
--------

* The tile manager walks each job as described in Traversal. For a query
  block half or a K or V tile it allocates a staging slot, sends the quantizer
  its work item, and then sends the DMA a 3D strided read whose beats land in
  the staging slot at ``row * 8 + offset + beat``.
* The quantizer counts the beats that land in each staging slot and starts a
  work item when its count is complete. V key-group maxima are gathered from
  the landing stream as beats arrive, so staging is read once. The quantized
  tile and its scales are written to the Q or KV slot, the staging slot is
  released and the tile manager is told.
* The tile manager posts the query block or KV tile to each core of the pass.
  After a job's last post it sends a job-end marker to every core.
* A core's Post passes the job-end marker after every row of the job was
  accepted by the DMA. The command processor completes a job once all four
  markers have arrived and the DMA reports no write of that job without its
  response.

Tile manager
------------

The tile manager (``cit_stmu``) is a chain of stages joined by valid/ready
streams: traversal, residency (windowed jobs only), address pipeline, fetch
queue, issue and post. Dense and windowed jobs share every stage after the
traversal, and a job starts only when the other traversal has emitted all of
its fetches.

* The windowed traversal (``cit_stmu_wtrav``) runs each group in three
  steps. It lists the group's query tiles in T-major order with their window
  starts (one tile per cycle), pairs them (one tile per cycle for the
  identical-window step, then one per cycle for the leftovers), and loads the
  windows of the four cores' query halves and the union box. It then emits
  one query block per pair and one visit per KV tile of the box, with the
  cores served and the serve, first and last flags of each core's halves.
  The group's query tiles, the KV tiles of the union box and the groups of a
  unit are stepped by one T-major box walk.
* The residency stage (``cit_stmu_resid``) keeps 31 entries, one per KV slot.
  A visit whose tile is resident (tag compare over the entries) goes on as a
  hit without a fetch. A miss takes a free entry, or else evicts the
  resident entry whose next use is latest. The next-use key of each entry is
  computed from the group ranges stored with the entry and the current
  visit, and a comparator tree of two levels per stage picks the victim in
  four cycles. The miss waits until the tree has seen the current visit and
  until the victim has no pending reads: every post of it has been counted
  at the slot and the slot's count is zero (``gbuf_stmu_kv_idle``). Choosing
  among all resident tiles rather than among the idle ones keeps the
  replacement optimal while the cores lag behind the fetches, at the cost of
  a wait when the victim was posted recently. The release of the victim goes
  straight to the slot port, and the issue stage allocates a new slot for the
  fetch.
* Among resident tiles that the unit never uses again the victim is an idle
  one if there is one, else the first in T-major order. Any of them gives the
  same misses, so the choice only shortens the wait for the slot.
* At the end of a unit every resident entry retires. A retiring entry is
  released once all of its posts have been counted, and only then can a
  miss reuse it, so the job never holds more than 31 KV slots.
* The address pipeline (``cit_stmu_agen``, five stages) computes the tile
  start as ``t * plane stride + h * row stride + w * token stride`` with one
  stage for the products. It also gives the row-0 output address of both
  query halves, in dense mode as well.
* Issue allocates the fetch's slots and sends the quantizer work and 3D DMA
  reads. A hit needs no allocation and takes its slot from the residency
  entry. Post raises the slot count by the number of cores served, pushes one
  queue entry per core with that core's flags, and keeps the hold of a
  windowed KV slot (the residency stage releases it).
* Post starts a fetched item once the quantizer has sent its two done
  messages. Done messages carry the job tag and are counted per tag, because
  the quantizer sends none for the work of a draining tag.
* Every slot granted to the tile manager is recorded with its job tag and
  generation until the tile manager releases it.

While ``cmd_unit_drain[t]`` is high the tile manager takes nothing new of
tag ``t`` and drops what it holds:

* Both traversals stop a job of the tag. The residency stage drops its
  visits, and the tag's resident entries are no longer hit or evicted.
* Issue drops a fetch of the tag before it allocates. A fetch with some of
  its grants allocates no more and is dropped once its grants have been
  recorded. A fetch further on sends no more work, reads or pending entry,
  but a read or pending entry already offered is held until it is taken.
* Issue offers a work item only in a cycle where the quantizer can take it,
  and adds the staging slot's count of one in that cycle. The issue stage has
  the first claim on the slot port for this. A staging slot therefore has a
  count only if its work reached the quantizer, which drops it and returns
  the decrement.
* Post drops the tag's fetches at the head of its pending queue and keeps
  their slots held. Posts already in the core queues and output registers go
  on to the cores, which drop them and return their decrements, because
  their counts have already been added to the slots.

Once the tag is settled (see Abort drain), every slot still recorded for it
is released with its generation, one per cycle at the lowest priority of the
slot port, and its residency entries are emptied.

Lookahead
~~~~~~~~~

How far fetches run ahead of the cores is bounded by the KV slots and the
staging slots more than by the post stage's queue of four issued fetches. A fetch takes two staging slots and the
quantizer frees them as it reads, so at most two fetches are landing or
queued at the quantizer. The KV slots set the tighter bound. A group's union
box is larger than the 31 KV slots on the target shape (70 tiles for the
1x4x2 group), so optimal replacement keeps evicting tiles of the current
group, and the tile whose next use is latest is mostly one that was posted a
few visits earlier. The miss then waits until every core has copied that
tile, and the fetch only starts after that.

We measured this with the timed case of the tile manager's unit testbench,
in which the quantizer takes 675 cycles per K or V item, memory 200 cycles
plus one beat per cycle, and each core 1,024 cycles per query half served,
with two local K and V buffers. On the 16x32x32 target grid (one head) the
residency stage waits for a victim in about 90% of the cycles, with a queue
of four issued fetches or of 32. The deeper queue alone does not change the
estimate, and the idle victim among never-used tiles raises it from 76.5% to
78.5% (79.3% to 81.4% with the quantizer at 512 cycles per item). Bytes stay
at the optimal replay in both.

The queue is kept at four. With 32 entries a resident tile can be posted
again for the next group before the cores have read its previous posts, and
the slot count, which holds at most 7, overflowed in the ``window_244`` test.
A deeper queue needs a hit to wait until its slot count is zero, or a wider
count in the global buffer. The victim waits were counted by a
probe bound into the residency stage for these runs, which is not kept.

The wait goes away only if the residency stage keeps fewer entries than there
are KV slots, so that a miss takes a free slot while its victim is still
being read. The release can then go out as soon as the victim's posts are
counted, because the global buffer frees a released slot only when its count
reaches zero. In the same timed case, 29 entries over the 31 slots give
88.2% (90.5% with the faster quantizer) at 1.045 times the byte minimum,
which is computed for 31 slots. This is not built, because the byte minimum
and the residency stage share ``NUM_KV_SLOTS`` and the bytes must stay at the
minimum.

Core
----

The scheduler (``cit_sas``) owns the local buffers: Q for two query blocks,
K and V for two tiles, P for two tiles (16 KB each) and the 64 KB FP32 output
accumulator. Work is dispatched by row groups of 8 query rows.

* QK: the eight DPUs of ``cit_fmcu`` each hold one Q row. K rows stream one per
  cycle for 64 cycles, giving 8 scores per cycle at d = 128 and 16 at d = 64.
* ``cit_rfu`` keeps the row group's scores until their row maximum is known,
  then computes P, the rescale factor r and the row sum, and ``cit_pquant``
  writes quantized P rows into the P buffer of the tile's tag.
* PV: each DPU holds one P row. V lanes ``a`` and ``a + 64`` stream together for
  64 cycles, giving 16 outputs per cycle, and the RFU applies the update with
  the old accumulator value read in step with the FMCU result. On the last
  tile of a block the results go to Post.

Tile tags (tile index modulo 4) follow every score, P row, scale and rescale
factor, and row state is banked by query-block parity, so QK of the next tile
or block may run ahead of PV of the current one. The scheduler issues a
QK row group only with a free RFU score buffer and a last-tile PV row group
only with a free Post buffer.

Query halves
~~~~~~~~~~~~

A query block holds two query halves, row groups 0..7 and 8..15. A KV tile
runs its QK and PV passes only over the row groups of the halves it serves,
and each row group takes the first and last flags of its own half. So the
first tile of a half skips the accumulator read and starts its row state, and
the last tile of a half sends that half's eight row groups to Post, whatever
the other half does. A dense tile serves both halves with equal flags, which
gives the same row groups and cycles as before.

* The P buffer of a tile counts finished row groups from the tile's first
  served row group (0 or 8), and PV of a row group waits until that count has
  passed it.
* A pass retires, freeing its K or V and P buffers, on its last served row
  group rather than on row group 15.
* The scheduler keeps the halves of the current block that have not yet had
  their last tile. The QK pass of the tile that closes the last of them
  carries a block-end mark, and its retirement frees the Q bank. A half can
  close many tiles before the other, and the Q bank stays held until both
  have closed.
* Row state, rescale factors and the accumulator are addressed by row group,
  so an unserved half is never read or written. Row state is banked by block
  parity and the next block's first tile can run ahead by one tile only, so
  it never meets a half of the current block that is still open.
* Final row groups reach Post in block order. Within a block each valid half
  arrives once as eight row groups in order, and the halves may arrive in
  either order. Post takes the valid halves from the block's ``qhalf_valid``
  and the half from bit 3 of the row group. Each final row group takes one
  Post credit.

Abort drain in the core
~~~~~~~~~~~~~~~~~~~~~~~

With ``cmd_unit_drain[t]`` high the core drops work of tag ``t`` at every
queue head:

* The intake takes a post of ``t`` that it has not started, returns its slot
  decrement and goes back to idle without a copy. A job-end post is dropped
  without a decrement.
* The dispatcher pops a block or job end of ``t`` without sending it to Post
  and frees the block's Q bank. A KV tile of ``t`` that has not started QK is
  popped and its K and V buffers are freed.
* A tile that has issued QK row groups, a PV pass of ``t`` and an open block
  of ``t`` stop all issue until the pipeline is quiet (no operation between
  dispatch and its FMCU result, and every issued QK row group has written its
  P rows), then free their buffers. These drops go one per cycle, the PV
  queue first. A block or job end already offered to Post stays valid, so
  Post drops it.
* Row groups in flight retire as usual. The accumulator does not write the
  updates of a draining job, and a final row group of a draining job is
  dropped whole before Post (decided at its first beat) and returns its Post
  credit to the scheduler.

The core reports ``core_stmu_drained[t]`` when the intake, the entry and PV
queues, the open block and the pipeline hold nothing of ``t`` and Post reports
the same through ``post_core_drained[t]``. The pipeline is tracked by tile
tag: each tag counts its operations from dispatch to the last P row of a QK
row group or the last update beat of a PV row group, and records the job tag
of its tile.

Pipeline latencies
------------------

============================== =======
path                           cycles
============================== =======
FP32 multiply                  2
FP32 add                       2
reciprocal                     13
global buffer read             4
FMCU beat to result            12
============================== =======

Abort drain
-----------

A running job is aborted by draining its job tag. The command processor
raises bit ``t`` of ``cmd_unit_drain`` for the job's tag and holds it until
the job's record has been written. Every unit sees the same vector.

=========================== ================ ==================================================
signal                      from, to         meaning
=========================== ================ ==================================================
``cmd_unit_drain[t]``       cmd, every unit  tag ``t`` is being drained; take nothing more of it
``core_stmu_drained[c][t]`` core, stmu       core ``c`` holds no post, tile, row or write of ``t``
``kvq_stmu_drained[t]``     kvq, stmu        no work of ``t`` is queued, running or writing
``dma_cmd_rd_idle[t]``      dma, stmu, cmd   no read of ``t`` is queued or outstanding
``dma_cmd_wr_idle[t]``      dma, cmd         no write of ``t`` is accepted and without its response
``stmu_cmd_drained[t]``     stmu, cmd        every unit is drained and the job's slots are released
=========================== ================ ==================================================

While a tag is drained:

* The tile manager issues no allocation, read, quantizer work or post for it
  and drops what it holds of it, returning every slot it holds for the job
  through a release once the cores, the quantizer and the DMA report the tag
  drained. Only then does it raise ``stmu_cmd_drained[t]``. The tile manager
  section lists where each item is dropped.
* A core drops every post of the tag it has not started, returning one slot
  decrement for each, stops issuing row groups of the tag, lets the row
  groups already in the pipeline retire without writing the accumulator or
  Post, drops Post rows and write beats of the tag that have not been handed
  to the DMA, and does not report a job end for it.
* The quantizer drops queued work of the tag, finishes or abandons the item
  it runs without writing further, and decrements each dropped staging slot.
* The DMA drops the tag's queued reads, including the unissued rest of a 3D
  request, lets issued reads complete and discards their data (no landing
  write). Every write beat it has accepted from a core is issued and
  completes, and the write-idle flag stays low until then.
* Post is part of each core, so a core reports the tag drained only when its
  Post holds no row or write beat of it either.

A drained flag says what the unit holds, so it stays high while the unit
holds nothing of the tag. An item is held by its sender until the handshake
that passes it on, so nothing is in transit between two units outside every
flag. The tile manager counts the fetches and posts of a tag in its own
stages. It releases the tag's slots only after that count has been zero for
two cycles and every other unit has reported the tag drained in both, and it
raises ``stmu_cmd_drained[t]`` once the last release has been taken. Slot
grants carry a generation, so a decrement that arrives after a slot has been
freed and granted again is dropped. The command
processor writes the aborted record once ``stmu_cmd_drained[t]`` and
``dma_cmd_wr_idle[t]`` are both high, then lowers ``cmd_unit_drain[t]`` and
frees the tag.
