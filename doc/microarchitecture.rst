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
DMA landing writes, quantizer reads and writes, and one read port per core.

Each client has a request queue of ``GBUF_REQ_DEPTH`` (2) entries in front of
the bank arbitration. Its ready is a flop that is high while the queue has
room, so no path runs from a request input to a ready output. A request that
is accepted competes for its bank from the next cycle on, at the head of its
queue. A client that is granted every cycle keeps one entry queued and sees
its ready stay high.

* The quantizer's read head always wins its bank, so its data returns exactly
  ``GBUF_RD_LATENCY`` (5) cycles after the request handshake: one cycle in the
  queue and four from the grant. Its ready drops for one cycle when the head of
  another client has lost its bank to the quantizer's read in two cycles in a
  row.
* The quantizer's write head wins its bank over the DMA and the cores, except
  that it yields the bank once to a head of the DMA or of a core that lost its
  bank to the quantizer's read or write in the cycle before.
* The DMA and the four cores share each bank by round robin. Reads of one word
  by several cores in one cycle share one bank access. A cycle that a write
  head yields is granted by this round robin, among all DMA and core heads
  that request the bank, and the grant moves the pointer like any other.
* A core's data returns in request order, marked by ``gbuf_core_rdata_valid``,
  no earlier than ``GBUF_RD_LATENCY`` cycles after the handshake and later when
  its head waits for the bank. The intake keeps the slot offset of each read
  in flight in a return FIFO of ``GBUF_REQ_DEPTH + GBUF_RD_LATENCY + 1`` (8)
  entries and issues a read only while that FIFO has room.

The quantizer reads a staging tile in address order, and every staging slot
starts at bank 0, so two consecutive read heads of the quantizer are never on
the same bank. A head that loses its bank to the quantizer's read therefore
does not lose it again in the next cycle, and the read's ready stays high
through a stream of reads. A core that copies a slot in step with the
quantizer loses one cycle and then trails it by one bank. The quantizer's
writes also run in address order, so the yield only comes into play where a
head has just lost to the quantizer, mostly where the quantizer's read and
write meet on one bank.

The quantizer needs both shares. A KV tile takes 1,024 reads, and while a K
item reads, the quantizer writes the K item's 272 words and drains the 160
words of the V item before it from the corner turn. If those writes fall
behind, the next V item waits for the corner turn before it reads. The rule
this replaces dropped the read's ready after every contested grant, so a core
reading banks in order caught up with the quantizer each time and the two
locked into a three-cycle pattern in which the quantizer read two words. Its
writes shared the round robin with the DMA and the cores, and fell behind
while four cores copied slots.

``make test-kvq`` runs the quantizer joined to the global buffer with four
cores copying KV slots, and fails when the tiles that landed ahead take more
than the 1,024-cycle budget on average, or the tiles landing just in time
more than 1,088 cycles (Quantizer, Write-out). The DMA's beats share the
banks as well, so the landing cannot stay a tile ahead of the reads for a
whole stream.

Because the drop needs two losses to the read in a row and the ready is a
flop, a head can lose its bank to the read in at most three cycles in a row,
and the read then leaves the bank for two cycles. A write head yields at most
once and otherwise loses only to the read, so it is granted by its 6th cycle
at the head. A DMA head shares the round robin with the four cores, which win
at most once each before it, and loses to the quantizer's read and write in
the cycles between. The k-th grant to the DMA and the cores on a bank comes
by cycle 5k, so the DMA head is granted by cycle ``5 (NUM_CORES + 1)`` (25)
at the head, counted from 0, for any number of cores. The worst case is
reached as follows, with the DMA head and four core heads on the bank from
cycle 0 and the DMA last in the round robin:

=========== ==========================================================
cycles      bank goes to
=========== ==========================================================
0           a quantizer read
1           a quantizer write head that yielded before cycle 0
2 to 4      quantizer reads
5           the round robin (core 0)
6           a new quantizer write head, which does not yield
7 to 9      quantizer reads
10 to 24    cycles 5 to 9 three more times (cores 1 to 3)
25          the round robin (DMA)
=========== ==========================================================

The reads in cycles 2 to 4 are allowed because in cycle 1 the heads lost to
the write, not to the read, so the read's ready is first low in cycle 4. The
write heads of cycles 6, 11, 16 and 21 do not yield, because the cycle before
each of them went to a core, so no head lost to the quantizer in it. Cycles 0 to 4 go to the quantizer in a row, so its share is
bounded only in total, not as four cycles of every five.

The write order never holds back the DMA or the quantizer's writes, so these
bounds hold for any requests of the other clients. ``make
formal-gbuf_xbar_wait`` proves both bounds on a crossbar cut to 2 banks of 2
words with the four cores kept, together with the round-robin grant of every
yielded cycle. Its cover run (``make formal-gbuf_xbar_cover``) reaches both
bounds, so neither is loose, and a yield to the DMA past a core read that
waits on the bank. The cover trace for cycle 25 is the solver's own and need
not be the one above. ``make test-gbuf`` plays this case at full size and
checks the owner of the bank in every cycle. The buffer's checker asserts the
bounds and the round robin in every simulation.

Requests that meet on one word follow these rules:

* A read returns every write of its word that was accepted in an earlier
  cycle. A write accepted in the same cycle as the read or later, before the
  read data returns, may or may not be seen.
* A core read waits at the head of its queue while an older write of its word
  is still queued. It counts the writes queued ahead of it when it is
  accepted, so later writes never hold it back. A waiting read does not
  request its bank. It is never granted, never counts as a head that lost to
  the quantizer (for the read's ready or for a write's yield), and never
  takes a yield or a round-robin turn, so the write it waits for, the DMA's
  or the quantizer's, is never held back by it.
* The quantizer's read cannot wait, so the youngest queued write of its word
  is forwarded to its read data instead of the bank word.
* Writes of one word by the DMA and by the quantizer may land in either order
  while both are queued. They never meet in a job, because the DMA writes
  only staging slots and the quantizer only Q and KV slots.

The landing snoop of the quantizer counts a DMA beat when the buffer accepts
it, which can be before the beat is written to its bank. A quantizer read of
that word is still served correctly by the forwarding rule above.

The buffer is cut into slots:

=========== ====== ===== ==========================================================
class       count  words contents
=========== ====== ===== ==========================================================
staging     4      512   64 token rows of 128 BF16 lanes, 8 words per row
Q           4      288   128 rows of INT4 (2 words per row), then 32 words of scales
KV          30     432   K rows (4 words each), V lane-major (128 words), K and V scales,
                         V middles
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
  ``384 + r/4``, V scales field ``(l%8)*2 + K`` of word ``400 + l/8`` and V
  middles field ``(l%8)*2 + K`` of word ``416 + l/8``.

Slots are reference counted. A grant holds the slot with a count of zero and
increments its generation. The tile manager adds the number of readers and
later releases its hold. The quantizer and the cores decrement the count when
their reads retire. A slot is free when it is not held and its count is zero,
and any operation that carries an old generation is dropped.

The allocator registers the decrements as they enter, because the decrement
ports arrive late in the cycle, and applies them one cycle later. The
readies of the decrement ports and of the op port are high whenever the unit
is out of reset, so they never depend on a valid. For a KV slot the idle flag
(``gbuf_stmu_kv_idle``) is decoded from the count register with no register
after it:

* An add taken in cycle n raises the count at the end of n, so the slot is
  not idle from cycle n+1.
* A decrement taken in cycle n waits in the input register in cycle n+1 and
  lowers the count at the end of n+1. A slot whose count it takes to zero is
  idle, and free if it is released, from cycle n+2, one cycle later than
  without the register. The allocation ready can rise in that cycle.
* A decrement of the current generation in the input register means that
  the count is at least one, so the slot is neither free nor idle while it
  waits. Its generation is compared when it is applied.

The count keeps ``REF_W`` bits. With the decrements in the input register it
can hold more than the readers still owe for one cycle, but never more than
the adds since the slot was last idle, and the tile manager keeps those
within ``REF_W`` bits (Tile manager).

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
* The residency stage (``cit_stmu_resid``) keeps ``RESID_ENTRIES`` (28)
  entries, ``KV_RESERVE`` (2) fewer than there are KV slots. An entry holds a
  KV tile with its job tag, the group ranges that use it, its slot and
  generation, the number of its posts not yet counted at the slot, and its
  posted count (below). A visit whose tile is resident (tag compare over the
  entries) goes on as a hit without a fetch, once the slot count has room for
  it. A miss takes a free entry, or else evicts the resident entry whose next
  use is latest. The next-use key of each entry is computed from the group
  ranges stored with the entry and the current visit, and a comparator tree
  of two levels per stage picks the victim in four cycles. The miss waits
  until the tree has seen the current visit, the victim's own slot has been
  granted, and a release record is free with none open on the victim's
  entry. It waits neither for the victim's posts to be counted nor for the
  cores to read them, so the choice stays the latest next use even when the
  cores lag behind the fetches. A victim is always of the visit's own job.
* The victim's slot and its number of uncounted posts move to one of
  ``RELEASE_RECORDS`` (2) release records, and the miss takes the entry at
  once. The victim's posts were emitted before the miss, so the post stage
  counts them before any post of the new tile. Each count that names the
  entry goes to the entry's open record first, and the entry's own number of
  uncounted posts includes them until they are counted. A record whose posts
  have all been counted sends its release to the slot port, ahead of the
  releases of retiring entries.
* The issue stage allocates a new slot for the miss. The global buffer frees
  a released slot only when its count reaches zero, so the cores read the
  victim to the end while the miss lands in another slot, normally one of the
  reserve. A windowed job therefore holds at most 28 slots in its entries and
  2 in release records, plus released slots that are still being read. When
  no KV slot is free, the fetch waits at allocation until the cores finish a
  released slot. Every post of a released slot was counted before its
  release and sits in a core queue or at a core ahead of the waiting fetch,
  so the wait always ends.
* Each entry keeps a posted count. It is raised by the number of cores a
  visit serves when the visit leaves the residency stage (a miss starts it
  at that number), and it is cleared only when the entry has no uncounted
  post and its slot shows a count of zero (``gbuf_stmu_kv_idle``). A post
  stays uncounted until the cycle after the slot port takes its add. The
  global buffer lowers the idle flag in that cycle already, so the clear
  never acts on an idle flag from before the add, and one register on the
  flag would still be safe. The posted count is therefore never below the
  slot count. A hit goes on only while the posted count plus the number of
  cores it serves is at most 7, the largest value of the ``REF_W``-bit slot
  count (``REF_W`` = 3), and waits otherwise. The slot count therefore
  cannot overflow, whatever the depth of the queues between the residency
  stage and the cores. The wait matters only when a tile comes back for a
  later group before the cores have read its earlier posts (see Lookahead).
  A waiting hit holds the visits behind it.
* The zero test reads the slot recorded in the entry, which issue writes
  when the fetch of a miss is granted. Until then the entry has an uncounted
  post, so the test never reads the slot of the entry's previous tile. Issue
  looks up the slot of a hit in fetch order, before it writes the grant of
  any later miss, so a hit emitted before its entry was reused still takes
  the slot of its own tile.
* A visit that waits for room or for its victim is dropped like any other
  visit when its tag starts to drain. Release records carry the job tag and
  are emptied with the tag's entries once the tag is settled. Their slots
  are still recorded as held, so the drain releases them. A slot released
  before the drain is no longer recorded, and the cores drop its posts and
  return their decrements.
* At the end of a unit every resident entry retires. A retiring entry is
  released once all of its posts have been counted, and only then can a miss
  reuse the entry. The end of a unit is its unit-end visit at the residency
  stage. The unit's last fetches (up to about six, in the traversal's output
  register, the address pipeline, the fetch queue and one fetch waiting for a
  staging slot) may still be ahead of issue then, so a slot of the unit can be
  released before its last K and V work is issued.
* The address pipeline (``cit_stmu_agen``, five stages) computes the tile
  start as ``t * plane stride + h * row stride + w * token stride`` with one
  stage for the products. It also gives the row-0 output address of both
  query halves, in dense mode as well.
* Issue allocates the fetch's slots and sends the quantizer work and 3D DMA
  reads. A hit needs no allocation and takes its slot from the residency
  entry. Post raises the slot count by the number of cores served, pushes one
  queue entry per core with that core's flags, and keeps the hold of a
  windowed KV slot (the residency stage releases it).
* Post keeps up to ``PENDING_DEPTH`` (32) issued fetches in order, and
  starts a fetched item once the quantizer has sent its two done
  messages. Done messages carry the job tag and are counted per tag, because
  the quantizer sends none for the work of a draining tag.
* Every slot granted to the tile manager is recorded with its job tag and
  generation until the tile manager releases it.

While ``cmd_unit_drain[t]`` is high the tile manager takes nothing new of
tag ``t`` and drops what it holds. Every stage reads the bit in every cycle,
so the drain begins in the cycle the bit rises and ends in the cycle it falls,
when the tag can be given to a new job at once. An item offered before the
bit rose is held until it is taken, as on every stream:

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
  their slots held. It clears the tag's count of done messages in every cycle
  the bit is high, because the quantizer sends none for a draining tag, so the
  tag's next job starts with none. A hand-over is committed once it offers its
  count on the slot port. The add is then held until the port takes it, as on
  every stream, and the hand-over pushes its posts in the cycles after that,
  even when the port takes the add after the drain began. A hand-over that has not offered
  its add when the drain begins offers none and pushes nothing. Every count
  added to a slot is therefore matched by exactly one post per core served.
  The global buffer's slot port is ready in every cycle from the second
  cycle after its reset, and the bound checker asserts this, so in this
  design each add is taken in the cycle it is offered. An add offered before
  the drain is therefore taken before it, and only the pushes of its posts
  can fall in the drain. The rule above keeps the tile manager correct if
  the port ever waits.
* The posts of committed hand-overs can enter the core queues in the first
  cycles of the drain. They, and the posts already in the core queues and
  output registers, go on to the cores, which drop them and return their
  decrements, because their counts have already been added to the slots.
* A job-end marker carries no count. Post may push the marker of a draining
  tag, for example behind a hand-over that finishes in the drain, or drop
  it. A pushed marker is counted with the tag's posts until its core has
  taken it, and the core drops it without a decrement and reports no job
  end. No marker of the tag is then left in a queue when the tag settles, so
  none can reach the next job that gets the tag.

Once the tag is settled (see Abort drain), every slot still recorded for it
is released with its generation, one per cycle at the lowest priority of the
slot port, and its residency entries are emptied.

Lookahead
~~~~~~~~~

How far fetches run ahead of the cores is set by three limits:

* A fetch takes two staging slots and the quantizer frees them as it reads,
  so at most two fetches are landing or queued at the quantizer. Issue stops
  at the next miss until a staging slot is free, and the hits behind that
  miss wait with it.
* A group's union box is larger than the residency on the target shape (70
  tiles for the 1x4x2 group against 28 entries), so optimal replacement keeps
  evicting tiles of the current group, mostly one that was posted a few
  visits earlier and is not yet read. Each such victim keeps its slot until
  the cores have read it, and the misses that follow take the reserve. Once
  every KV slot is held by an entry, a release record or a victim still
  being read, the next miss waits at allocation for the cores to finish a
  victim. The reserve is therefore the number of victims that can be read
  while their replacements land.
* A hit waits while its slot count has no room (Tile manager). On the target
  shape a tile comes back about one group later, which is some 65,000 core
  cycles, and its earlier posts have long been read by then. The wait binds
  only when a small union box brings a tile back within a few visits.

The post stage holds ``PENDING_DEPTH`` (32) issued fetches that wait for
their done messages, and the fetch queue in front of issue holds four. The
number of posts that can be outstanding on one slot is bounded by the queues
rather than by the traversal: each core queue holds 48 posts, and a resident
tile is posted once per group. A count wide enough for every post the queues
can hold would need at least 8 bits in each slot of the global buffer, on
the decrement path that already limits its timing after placement. The
residency stage bounds the count instead (Tile manager), so ``REF_W`` stays
at 3 and the queues can be made as deep as they pay.

The release records must not outnumber the reserve. While a miss waits for
its slot, the other entries and the records then hold at most 29 of the 30
KV slots. The remaining slot is free, released and being read, or held by an
earlier dense fetch, so it frees without waiting for any later fetch. With
more records than the reserve, every slot could be held by entries and
records whose posts are queued behind the waiting miss.

We chose the reserve with the timed cases of the tile manager's unit
testbench. ``make test-stmu`` runs ``timed_4x32x32`` with the other cases,
and ``timed_16x32x32`` runs with ``STMU_CASE=timed_16x32x32``. There the
quantizer takes 675 cycles per K or V item, memory 200 cycles plus one beat
per cycle, and each core 1,024 cycles per query half served, with two local
K and V buffers. The byte ratio is the DRAM read bytes over the optimal
replay through all 30 KV slots, which is the model's minimum. Every case
fails above 1.15, and the ``long_t_tiles`` case, whose union boxes are long
rows of tiles, reaches that bound first. Two release records were used, or
one with a reserve of one.

======= ======= ================== ================== ==================
reserve entries 16x32x32 (ratio)   4x32x32 (ratio)    ``long_t_tiles``
======= ======= ================== ================== ==================
0       30      75.87% (1.0000)    94.70% (1.0000)    1.0000
1       29      88.64% (1.0242)    96.54% (1.0202)    1.0629
2       28      91.38% (1.0484)    97.08% (1.0404)    1.1136
3       27      93.07% (1.0726)    97.33% (1.0606)    1.1521 (fails)
4       26      94.36% (1.0968)    97.39% (1.0808)    1.1784 (fails)
======= ======= ================== ================== ==================

The first row is the RTL before this change, where a miss waited for the
cores to read its victim. A reserve of 2 is the largest that keeps every
case of the unit test inside 1.15. Without the release records, a miss
waited for its victim's posts to be counted, and a reserve of 2 gave 87.63%
on the target grid at the same bytes. The depth of the post stage queue
makes little difference in the timed case (91.26% with four entries against
91.38% with 32), because issue waits for a KV slot in most cycles
(Verification, Target 2) and a deeper queue has nothing more to hold. On the
4x32x32 grid at top level a queue of 32 gave 90.05% against 89.41% with
four, before the reserve, so we keep 32. The timed case estimates above the
top-level runs (75.87% against 73.48% on the target grid before this
change), because its quantizer has a fixed service time and its cores never
contend for the global buffer.

Quantizer
---------

The quantizer (``cit_kvq``) reads each staging tile once, 512 words in row
order, and writes the quantized tile and its scales to the Q or KV slot.
Work items run in order. The next item takes over the read sequencer in the
cycle of the last read of the one before it, so a queued item costs its 512
reads and the write-out of one item runs under the reads of the next.

=================== ==========================================================
unit                contents
=================== ==========================================================
``cit_kvq_work``    work queue, landing snoop (``cit_kvq_land``), preparation
                    stage, drops by job tag, staging release, drained flags
``cit_kvq_vscale``  V scales and inverse scales, two scale stores
``cit_kvq_read``    read sequencer, item table, read return and masking
``cit_kvq_match``   row max-abs path (``cit_kvq_rowmax``), its scale queue
                    (``cit_fifo_ram``) and the input queue (``cit_kvq_wordq``)
``cit_kvq_quant``   quantizer lanes (``cit_kvq_lane``), Q and K packing
                    (``cit_kvq_pack``)
``cit_kvq_write``   V corner turn (``cit_kvq_turn``), write arbiter, done
=================== ==========================================================

Q and K words wait in the input queue while the row max-abs path computes
their group scale. The queue is sized from ``GBUF_RD_LATENCY``: the reads in
flight, 19 cycles of the max-abs path, one group of 8 words and 17 words for
V words read ahead of their scales (48 words at a latency of 4, 49 at the
built latency of 5). The read
credit counts the queue and the reads in flight, so the quantizer reads one
word per cycle at any read latency from 4 to 6.

The scales wait in the scale queue, a ``cit_fifo_ram`` of ``SCALE_DEPTH``
entries (half the input queue plus 8, 44 at the built latency) on one
register-file macro. Its head registers show a scale pushed into an empty
queue in the next cycle, as a flop FIFO does, so the words waiting for it
leave in the same cycles. The read credit bounds the queue, and the checker
of ``cit_kvq_match`` asserts that every scale push is taken.

V scales
~~~~~~~~

V scales and middles come from the per-lane bounds gathered from the landing
stream (V middles in the quantizer). A V item starts its scales in the preparation stage once its tile has landed
and a scale store is free, normally while the item ahead of it is reading.
Four scale pipelines take four lanes per step. Key group 0 of all eight
blocks goes first (32 steps), then key group 1 (32 steps, left out when
``kw = 64``). A finished step fills a quarter of an inverse entry (the 16
lanes of one block and key group) and a quarter of a scale word (4 of its
16 fields). The first of two steps is held in a register, and the second
completes the 8 fields of its key group, which are written to that key
group's RAM as one word. The two key groups of a scale word are kept in
separate RAMs and joined when the word is read, so no RAM needs a write mask.
The middle words are stored the same way.

We keep two scale stores, so one item can prepare while the other is
quantized. A store is held from the start of its item's scales until the
corner turn has read the item's scale words. The V item moves on to the read
sequencer as soon as its scales have started. Each store counts the inverse
entries written, and a V word leaves the input queue only when the entry of
its block and key group is counted. So a V item whose tile lands late starts
reading at once, and only its first words wait, in the input queue, for the
first steps.

Write-out
~~~~~~~~~

Q and K rows are packed and written as they are quantized. The corner turn
holds one V item and drains it after its last row: 16 scale words, 16 middle
words, then 128 lane words. The packed queue has the write port first and the
corner turn takes the other cycles, and the last write of an item waits until
every earlier item is done, so done messages leave in work order. A V item starts reading only once the V item
before it has left the corner turn. The tile manager sends the K item of a
tile ahead of its V item, so this wait does not arise in a stream.

The quantizer unit test (``make test-kvq``) checks the output against the
model's group quantization and fails on these service times, counted as in
``perf_window``:

* at most 528 cycles per queued item and 1,024 per KV tile, when every tile
  has landed ahead;
* at most 1,088 per KV tile when each tile lands while the item ahead reads,
  because a V item that lands after its K is done adds its start and the K
  item's pipeline tail.

Drops by job tag
~~~~~~~~~~~~~~~~

An item of a draining tag that has issued no read is dropped
``DROP_DELAY`` cycles after ``cmd_unit_drain`` rises, and its staging
decrement clears the slot's landed count and V bounds when the buffer takes
it. A dropped V item gives back its scale store at once, but the scale unit
stays busy until the last inverse entry of the item is written, and no item
starts its scales while it is busy.

The delay is ``5 (NUM_CORES + 1) + 2`` (27) cycles. The DMA discards a
draining tag's beats before its landing queue and at the queue head, except
a head that it offered before the drain and still holds, so at most one beat
of the tag is accepted after the drain rises. At worst that beat waits
behind a full DMA request queue in the global buffer, and the buffer accepts
it in the cycle after the queue head is granted.

We count from the cycle the drain rises (cycle 0), with the DMA's queue head
already waiting for its bank. The head is granted by cycle
``5 (NUM_CORES + 1)`` (25) at the head (Global buffer): it needs one grant
of the bank to each core and then its own, and the k-th of these grants
comes by cycle 5k. The beat is accepted in cycle 26 and is held in the
landing capture register in cycle 27, when it is added to the slot's landed
count. The drop pushes its staging decrement in cycle 27 too, and the
decrement FIFO has no bypass, so the buffer takes the decrement and the
landed count is cleared in cycle 28 at the earliest, after the count of the
beat. If a clear and a captured beat of the slot ever fell in one cycle, the
clear would win for the count and for the V bounds, and the old beat would
be dropped with the rest of the tile.

The bound on the queue head is proved in ``make formal-gbuf_xbar_wait`` and
asserted in the global buffer's checker. The DMA's rule, at most one beat of
a tag accepted after its drain rises and only one offered since before the
rise, is proved in ``make formal-dma_rd_drain`` and asserted in the DMA read
engine's checker. The quantizer's checker
asserts that no beat lands on a staging slot between its decrement and the
next work item on it.

Simulation and the proof cover different parts of this timing:

* The late-beat abort stream of ``make test-kvq`` runs the quantizer without
  the global buffer and drives its landing snoop directly, so it lands the
  beat in cycle 26 of the drain. The capture in cycle 27, the drop in cycle
  27 and the clear from cycle 28 on are therefore run in simulation, at read
  latencies 4, 5 and 6.
* A DMA head that waits until cycle 25 is reached in the proof's cover run
  and in a directed case of ``make test-gbuf``, which plays the worst case of
  Global buffer on the quantizer's ports and sees a held beat accepted in
  cycle 26. The real quantizer does not reach it. Its address-order reads,
  which the buffer-level streams of ``make test-kvq`` run, come back to a
  bank at most once every 16 cycles, and under that limit the DMA head is
  granted by cycle 10 (an exhaustive search of one bank recorded in the
  Design review, G5, which no make target reruns). The late-beat stream does
  not run with the buffer, so no single run takes the beat from the buffer's
  arbitration to the drop.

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
* PV: each DPU holds one P row with its code sums. V lanes ``a`` and ``a + 64``
  stream together with their scales and middles for 64 cycles, giving 16
  outputs per cycle, and the RFU applies the update with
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
global buffer read             5
FMCU beat to result            14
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
  A dropped V item gives back its scale store.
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

Rotation and V middles
----------------------

This section places the steps of Numerics, Rotation and V middles, in the
units.

Rotation in the quantizer
~~~~~~~~~~~~~~~~~~~~~~~~~

The rotation is a module of its own (``cit_kvq_rotate``) between the masking
register and the fork into the row max-abs path and the input FIFO. Q and K
beats are rotated. V beats pass through the same stages unchanged and with the
same latency, so items leave in work order. The quantizer reads a staging row
as eight consecutive words, with lanes ``16b .. 16b + 15`` in beat ``b``. Lane
bits 3..0 therefore pair lanes inside a beat, and lane bits 6..4 pair beats.
Of the seven butterfly stages at d = 128, three run across beats and four
inside a beat:

============================== ================== ====== =================================
stage                          pairs              cycles held
============================== ================== ====== =================================
row buffer, exponent maximum                      8      8 beats of BF16, ``E`` per half row
alignment                                         1
cross-beat, lane bit 6         beats b and b + 4  5      4 beats of 17-bit lanes
cross-beat, lane bit 5         beats b and b + 2  3      2 beats of 18-bit lanes
cross-beat, lane bit 4         beats b and b + 1  2      1 beat of 19-bit lanes
in-beat, lane bits 3..0        lanes i and i ^ 8  2
                               down to i ^ 1
rounding to BF16                                  2
total                                             23     15 beats
============================== ================== ====== =================================

* The row buffer writes each beat as it returns from the global buffer,
  which can leave gaps when a grant is withheld. A row leaves only when all
  eight beats are in, as eight consecutive beats, and by then its exponent
  maxima are known. The next row's beat ``b`` is written at the earliest in
  the cycle that the old beat ``b`` leaves, so one bank of eight beats is
  enough.
* The row buffer is a 1R1W register file (``cit_ram_1r1w``, 8 x 256 bits,
  ``FLOP_MAX_BITS`` 0, four ``fakeregfile_64x64`` in layout). Its registered
  read is the read-out register, so the stage keeps its eight cycles. A beat
  is never read in the cycle it is written, because that read returns X.
  The word fields of the eight beats stay in flops.
* The cross-beat stages are single-path delay feedback stages. A stage of
  distance ``D`` keeps beats ``0 .. D-1`` of each block of ``2D`` in a
  ``D``-beat delay line, sends out the sums as beats ``D .. 2D-1`` arrive and
  puts the differences into the line, which sends them out over the next
  ``D`` cycles. Rows arrive whole, so a beat always meets its partner exactly
  ``D`` cycles later, and a gap between rows only passes bubbles. A line
  advances in every cycle in which a valid beat enters or is held in its
  stage.
* The cross-beat stages come first, so that the delay lines hold the narrow
  lanes (17 to 19 bits) and the in-beat stages run at 20 to 23 bits.
* At d = 64 the lane-bit-6 stage would pair the two heads of a pair. It
  passes every beat through its delay line without adding, so the latency
  stays 23 cycles and each head is rotated on its own lanes. The exponent
  maximum is kept per half row (beats 0..3 and 4..7) and merged at d = 128.
* The datapath has 160 integer adders of 17 to 23 bits (an adder and a
  subtractor per lane in each cross-beat stage, 16 per in-beat stage) and no
  FP32 adder. Alignment is 16 shifters of an 8-bit significand by 0 to 15
  places with a negation. Rounding is 16 leading-one detectors over 22 bits,
  a shift and an 8-bit increment, with the exponent offset ``n`` taken from
  the item's kind and head dimension.
* The exponent-255 report stays at the masking register. A rounding
  overflow raises the same non-finite report, with the item's tag, when its
  beat leaves the rotation. The two sources can fire in one cycle for
  different tags, so the report to ``cit_cmd`` becomes one bit per job tag
  (``kvq_cmd_nonfinite[t]``) in place of a valid and a tag.

The rotation never stalls. It lies on the path from a read to its push into
the input FIFO, which the read credit covers, so beats of a draining tag flow
through it and are dropped at the write as before. The read credit counts
every beat from its read until it leaves the input FIFO, so at one read per
cycle the rotation's 23 cycles hold 23 more beats, and the FIFO
(``DATA_DEPTH``) grows by as many entries, from 48 to 71 at a read latency
of 4 and from 49 to 72 at the built latency of 5. Its RAM then maps to the
128-word macros (Implementation, RAM mapping). The row max-abs path, the
scale FIFO and the lane quantizers take rotated BF16 beats and are unchanged.

The rotation is built. ``cit_kvq_rotate`` holds the row buffer, the
alignment, the in-beat stages and a side pipeline that carries each beat's
word fields and alignment exponent through the fixed 15 cycles after the row
buffer. The three cross-beat stages are instances of
``cit_kvq_rotate_cross``, and the rounding is ``cit_kvq_rotate_round``. We
take the item's kind and tag from the item table, and its head dimension from
one bit per sequence number that the read sequencer keeps beside the table.
The staging slot is still released when the item's last word passes the
masking register. The rotation's checker asserts that the input is whole
rows, that a row completes only after the one before it has left, and that
each row-buffer beat is read once between two writes and never in its write
cycle.

``make test-kvqrot`` drives the module alone with the worked rows of
Numerics, Rotation of Q and K, zero and masked rows, d = 64 with one head
masked, large, subnormal and non-finite lanes, exponents near 254 and near 1,
and random rows with bubbles between and inside rows. It checks every beat bit
for bit against the model's ``rotate_head``, its leaving cycle and the
non-finite bits.
``make test-kvq`` runs the quantizer with the rotation and checks its Q and K
codes against the model's rotation followed by group quantization.

V middles in the quantizer
~~~~~~~~~~~~~~~~~~~~~~~~~~

* The landing snoop (``cit_kvq_land``) keeps ``hi`` and ``lo`` per staging
  slot, key half and lane, as BF16 compared in sign-magnitude order. A
  non-finite element lands as +0 and a subnormal as a zero of its sign.
  ``hi`` and ``lo`` are cleared to ``0xFF80`` and ``0x7F80`` (-inf and +inf),
  which no landed element holds, so a half that saw no key keeps ``hi``
  below ``lo``. Invalid keys, past the key length or past the valid tokens
  of a windowed tile, are never fetched (Traversal), so they never enter.
* The count and the bounds of a staging slot are cleared together when the
  quantizer's decrement of that slot is taken. A slot only lands beats after
  its work item has reached the quantizer, and the quantizer decrements every
  such slot, whether it reads the tile or drops the item in a drain. The
  slot is freed, and can be granted again, only after that decrement, so a
  new tile always lands on a cleared slot. A clear wins over a beat of the
  old tile in the same cycle.
* The bounds of one block and key half (16 lanes, 512 bits) form a word, and
  the words are kept on register files behind ``cit_ram_1r1w``, in two
  copies because each RAM has one read port. The merge copy (64 words) is
  read by the landing and the read-port copy is one RAM of 32 words per key
  half, so the V preparation reads both halves of a block in one cycle. A
  beat reads its word in the cycle the buffer accepts it and is merged in
  the capture cycle, when both copies are written. The bounds therefore
  change in the same cycle as the landed count, and the snoop never stalls
  the landing.
* A valid bit per slot, key half and block is kept in flops. A word whose
  bit is low reads as the cleared bound, so a clear resets the slot's 16
  bits in one cycle and leaves its RAM words as they are.
* The register files return X for a read of the word being written, so two
  cases take a register instead. A beat on the block and key half of the
  beat just before it takes that beat's merged word. A port read of the word
  being merged takes the bound from before the merge, which the flop table
  returned. The port's data therefore comes the cycle after ``bound_slot``
  and ``bound_block`` and equals the flop table's in every cycle, the cycles
  right after a beat or a clear included. The snoop's checker keeps the flop
  table as a model, compares the merge and the port with it in every cycle,
  and asserts that each bypass is taken exactly after a read of the word
  being written.
* The V preparation runs 64 steps of four lanes, key group 0 of all eight
  blocks first. Each step takes the group's ``hi`` and ``lo``. At
  ``kw = 32`` they are those of the group's key half. At ``kw = 64`` the two
  halves merge as stored: ``hi`` is the larger of the two ``hi`` and ``lo``
  the smaller of the two ``lo``, so an empty half takes no part. Only then
  is a group with ``hi`` below ``lo``, which saw no key, read as
  ``hi = lo = +0``, and so is every lane of an inactive head half.
* Each of the four step lanes (``cit_kvq_vmid``) forms ``mid`` and ``amax``
  ahead of the scale and reciprocal pipeline. ``mid`` takes two exponent
  decrements (a result below 2^-126 becomes a zero of its sign), one FP32
  adder and a BF16 rounding, and is +0 when the exponent field of ``hi`` or
  ``lo`` is 247 or more. ``amax`` takes two FP32 subtractors and a magnitude
  compare. This adds 6 cycles to the preparation, and the scale multiplier
  takes the FP32 ``amax``.
* A middle RAM beside the inverse RAM (16 BF16 lanes per entry, the same
  address and write) feeds the lanes. The middle words for the write-out are
  kept as the scale words are, in a RAM per key group of 8-lane half words,
  and each key-group RAM word is written once per two steps.
* The lane stage has 16 FP32 subtractors for ``sub(x, mid)`` ahead of the
  multipliers. Q and K beats pass it as a 2-cycle delay, so the lanes keep
  one latency. The write credit counts the two extra beats, and the write
  queue has 16 entries (``WRITE_DEPTH``) to keep its slack for stalled
  writes. Every key row whose row-valid bit is clear has its codes forced to
  0 after the clamp. The work item clears that bit for each row past its
  valid rows, in dense and windowed jobs alike. Without it the masked zero
  would code ``rint(mul(sub(+0, mid), inv))``.
* The corner turn writes the 16 middle words after the 16 V scale words, so
  a V item writes 160 words. At the write port the packed queue goes first
  and the corner turn takes the other cycles. Strict alternation let the
  packed queue fill while a V item drained, because K writes arrive in 17 of
  32 cycles, and the full queue then stalled the reads of the next K item.

With these, ``make test-kvq`` measures 1,018 cycles per KV tile queued (worst
tile 1,024) and 1,066 just in time (worst 1,084) at read latencies 4, 5 and
6. Before the middles the figures were 1,023.5 (worst 1,030) and 1,061.3
(worst 1,082) at latency 5 with alternating writes.

Slot layout with middles
~~~~~~~~~~~~~~~~~~~~~~~~

The middle of lane ``l`` and key group ``K`` is field ``(l%8)*2 + K`` of word
``416 + l/8`` of the KV slot, the layout of the V scales. At ``kw = 64`` the
fields of key group 1 are 0. The KV slot has 432 words, and 31 of them do not
fit, because 2,048 staging, 1,152 Q and 13,392 KV words would make 16,592 of
the 16,384. The buffer therefore holds 30 KV slots (16,160 words used), as
in the table of Global buffer.

``NUM_KV_SLOTS``, the residency stage's entries and the cache size ``C`` of
Traversal, Minimum DRAM bytes, go from 31 to 30 with it. We keep the four
staging slots, because the fetch-ahead that they allow already limits
target 2.

Core
~~~~

The core's part is built as follows.

* The intake copies the middle words into the local V buffer beside the V
  scales, 16 more words per tile buffer and 432 slot reads per post. The
  middles have two RAMs of their own, split by lane half as the V scales
  are, so one read gives the middles of lanes ``a`` and ``a + 64``.
* ``cit_pquant`` adds a 16-code adder tree per chunk and a 14-bit accumulator
  per key group for ``c``. The codes need ``inv``, so ``c`` is complete only
  after the row's last chunk has been coded. The codes are registered, the
  tree and the accumulator take the stage after them, and a P row half
  leaves one cycle later than in the plain scheme, with ``c`` of both key
  groups in its word (``c`` of key group 1 is 0 at ``kw = 64``). PV of a
  row group starts from the P buffer's count of finished row groups (Query
  halves), so the scheduler needs no latency figure for it. The P buffer
  word of a row half grows from 544 to 572 bits (512 bits of codes, two BF16
  scales and two 14-bit sums), which still fits the nine 64-bit macro
  columns of the present P buffer.
* In ``cit_fmcu_dpu`` a PV operation takes ``c`` with the P row (beside
  ``sp``) and ``mid`` with the V lanes (beside ``sv``). Each group term gets
  a multiplier for ``u`` (14-bit by 8-bit significands, exact, no rounding)
  beside the one for ``mul(sp, sv)``, a multiplier for ``w`` (22-bit by 8-bit
  significands, rounded) beside the term multiplier, and an FP32 adder for
  ``add(t, w)`` ahead of the group adder tree, so 4 of each per DPU and 32
  per core. ``u`` is ready with ``mul(sp, sv)``, so forming it in PV adds no
  cycle. The adder makes the FMCU 2 cycles longer, from 12 to 14. QK
  passes that stage as a delay rather than through the adder, because
  ``add(-0, +0)`` would turn a -0 score into +0, and the scheduler takes 14
  as the FMCU latency of both operations.
* The group term stages sit in ``cit_fmcu_mid``, one per DPU: ``u`` in
  stages 3 and 4, ``w`` in stages 5 and 6 and the adder in stages 7 and 8.
  ``cit_fmcu`` carries the middles of a beat to stage 5 once for all eight
  DPUs. The ``u`` and ``w`` registers advance only for PV beats.
* Both multipliers keep every limit of ``mul`` (a NaN or infinite operand,
  overflow and the flush below 2^-126), although P quantization never gives
  ``u`` an infinite or tiny value. The FMCU then matches the model for any
  scale word, which the unit test relies on.

``make test-fmcu`` checks QK and PV against ``score_row`` and ``pv_lane_mid``
of the reference model, with random middles (+0, 2^118 and 2^119 among them),
``c = 0``, one and two key groups at both head dimensions and -0 scores. It
also checks in the model that a group term with ``mid = +0`` is the plain one
with -0 made +0. ``make test-pquant`` checks the P codes, scales and sums
against ``quantize_group``, and the P quantizer's checker asserts that the two
sums of a row half add up to its codes.

Cost
~~~~

================================ ============== ======================================
item                             unit           added
================================ ============== ======================================
rotation                         ``cit_kvq``    23 cycles from read to input FIFO,
                                                23 FIFO entries (48 to 71)
row buffer and delay lines       ``cit_kvq``    4 register-file macros,
                                                1,968 flops
V ``hi`` and ``lo``              ``cit_kvq``    32,768 flops in place of 15,360
V preparation                    ``cit_kvq``    6 cycles, 2 RAMs of 16 x 256 bits
lane stage                       ``cit_kvq``    2 cycles, 16 FP32 subtractors,
                                                2 write-queue entries
V item write-out                 ``cit_kvq``    16 words and cycles
KV slot                          ``cit_gbuf``   16 words, one KV slot fewer
local V buffer                   core           16 words per tile buffer
P buffer                         core           28 bits per row half, 14,336 bits,
                                                same macros
P code sums                      core           adder tree, 14-bit accumulators,
                                                P rows 1 cycle later
PV group terms                   core           32 ``u`` and 32 ``w`` multipliers,
                                                32 FP32 adders, FMCU latency 12 to 14
================================ ============== ======================================
