Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported faults they could show.
A second reading of the plan against the requirements added four cases (D1 to
D4). The table keeps each finding, its severity, the fix in this design (or
the reason there is none), and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 30 23

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - R1
     - An abort or a data bus error in a dense job leaves KV slot counts at 4
       and staging slots half filled, so after two aborts no slot is free and
       the ring hangs. Forcing the counts to zero lets late returns free a
       slot that was given to the next job.
     - high
     - A data bus error does not stop the job: it runs to its end, every
       slot is drained normally, and the record says bus error. Slot grants
       carry a generation and stale operations are dropped. The abort drain
       by tag is specified (Microarchitecture, Abort drain) and built in
       every unit. The tile manager releases a drained job's slots with
       their generations.
     - Top-level test ``errors`` (a data bus error in the middle of a ring,
       then clean jobs), and ``abort_inflight`` and ``abort_window`` for the
       drain.
   * - R2
     - Windowed residency without a capacity bound hangs when every window is
       the whole grid.
     - high
     - Residency is bounded by 28 entries over the 30 KV slots, two of
       which are kept out of residency as a reserve, with replacement by
       next use over the resident tiles.
     - Top-level test ``window_whole`` (every window covers the whole grid),
       finished under the cycle watchdog.
   * - R3
     - At d = 64 one rescale factor per row applied to both heads gives tens of
       percent of error when their maxima move differently.
     - high
     - m, l and r are kept per row and head half, and the update uses the
       factor of the lane's half.
     - ``test-rfu`` and the top-level test ``corners`` (d = 64 heads whose
       maxima move differently).
   * - R4
     - Masked key rows of a partial tile fed stale staging contents (or an
       Inf of an earlier job) into V max-abs.
     - high
     - Rows outside the tensor are never fetched, V maxima come from the
       landing stream of the current slot only and are cleared with the
       slot, and masked rows and lanes are zeros.
     - Top-level test ``cross_inf`` (Lk = 226 after a job with Inf and large
       inputs).
   * - R5
     - An error on a descriptor fetch with two jobs in flight lost their
       records.
     - medium
     - Jobs already handed over finish and their records are written in
       order, then the ring halts with the head at the first descriptor not
       started, and restart resumes there.
     - Top-level test ``ring_halt``.
   * - R6
     - At a pass boundary QK of the next block overwrote l before Post read
       it.
     - high
     - m and l are banked by query-block parity, and Post keeps its own row
       sums per bank.
     - Top-level test ``multipass``.
   * - R7
     - At d = 64 a tile takes two requests, and the quantizer started on a
       half-landed slot.
     - high
     - Each work item carries the beat count of its staging slot, and the
       quantizer starts only when that count has landed.
     - Top-level test ``reorder_d64`` and the quantizer's bound checker.
   * - R8
     - P storage was halved at d = 64, so P of the next tile overwrote P in use.
     - high
     - Two P buffers of 16 KB per core, selected by tile tag.
     - Top-level tests ``shapes_d64`` and ``corners`` with interleaved
       dispatch.
   * - R9
     - Unsigned P of 255 read as -1 by signed INT4-by-INT8 multipliers.
     - high
     - 4-bit signed by 9-bit signed multipliers with operand muxes.
     - ``test-fmcu`` (P groups reaching 255, K at -128).
   * - R10
     - FIFO eviction of KV tiles gives 1.6 to 2.3 times the optimal fetch
       count, missing the windowed bytes bound.
     - high
     - Replacement by next use, from a closed form per slot and a
       pipelined comparator tree over the slots.
     - Target-2 run ``perf_window`` in ``make perf`` (DMA bytes against the
       model's minimum).
   * - R11
     - The error target depends on the input generator, and INT4 Q dominates
       the error.
     - high
     - The generator is fixed in Error bound before any RTL result, with a
       NumPy pre-check, and the i.i.d. Gaussian figure is reported beside it.
     - ``make error-bound`` and the top-level test ``generator``.
   * - R12
     - The windowed minimum was defined on the design's own traversal.
     - medium
     - The minimum is the best optimal-replacement figure over the ten
       group shapes of the traversal family.
     - ``make test-model-windowed`` (hand-checked minimum cases) and
       ``perf_window``.
   * - R13
     - The V path needed a second staging read or an unlisted 16 KB FIFO.
     - medium
     - V maxima are gathered from the landing stream and V is read once
       through a 4 KB corner-turn buffer.
     - ``perf_window`` measures the quantizer's cycles per KV tile at the
       top level.
   * - R14
     - The target runs are too slow for CI.
     - high
     - Each core is its own hierarchy, and the long runs are in ``make
       perf``, outside CI.
     - ``.ci/run`` on a clean clone, every per-landing check in 1,756 s on
       8 cores.
   * - D1
     - An aborted job's rows still in a core reach memory after its aborted
       record. A bus error would use the same drain.
     - high
     - The record waits for the tile manager's drained report, which
       follows every core's (Post included) and the DMA's (Microarchitecture,
       Abort drain). A bus error does not drain early, because the job runs
       to its end.
     - ``abort_inflight``.
   * - D2
     - In windowed mode, first and last flags per query block are wrong when
       the block's two query tiles have different windows, and a half whose
       first tile lacks the flag multiplies stale NaN by zero.
     - high
     - Serve, first and last flags per query half. A first tile never reads
       the accumulator (Numerics, Output update).
     - Top-level tests ``window_tiles`` and ``window_edges`` (windows of
       one pair that differ), with the scheduler checker's per-half
       assertions.
   * - D3
     - Two failed completion writes share one failed-record register, so one
       record is lost.
     - medium
     - One failed-record entry per job tag, readable until software clears
       it (Interface, Errors).
     - Top-level tests ``ring_halt`` (one failed record write) and
       ``record_errors`` (two jobs in flight whose record writes both
       fail).
   * - D4
     - A second abort of a queued job replaces the first.
     - medium
     - One pending-abort bit per ring entry (4,096 bits).
     - Top-level test ``abort_queue`` (three queued jobs aborted before any
       is reached).

Review of the windowed, INT8-output and abort sections
------------------------------------------------------

The specification sections of windowed mode, the descriptor, INT8 output and
abort were reviewed before their RTL was complete by a reviewer who got only
the requirements and those sections. The faults found, and what was done:

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 30 23

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - W1
     - The next use counted only groups after the current one, so a tile
       that the current group still had to visit looked unused and was
       evicted first (129 refetches in the target-2 job, 1.13 to 1.22 times
       the minimum).
     - high
     - A tile still ahead in the current group is next used there, and a
       victim is released only after its last post has been read
       (Traversal, Residency and replacement). The tile manager keys its
       comparator tree this way.
     - ``perf_window`` (bytes against the minimum).
   * - W2
     - The minimum assumes every KV slot holds a kept tile, which a
       pipelined tile manager cannot reach (1.05 times with two slots
       fewer).
     - low
     - The stricter figure, optimal replacement through all 30 KV slots, is
       kept as the reference, and the Traversal section says so.
     - ``perf_window`` (1.0484 times the minimum with one head).
   * - I1
     - A tensor running past 2^40 wrapped to address 0 with no rule.
     - medium
     - Every tensor must lie below 2^40, and a descriptor whose Q, K, V or O
       tensor has its last byte at 2^40 or above is invalid (Interface,
       Descriptor).
     - Top-level tests ``address_range`` (each tensor one step past 2^40 - 1
       by its base, head stride or length) and ``address_wrap``.
   * - A1
     - The abort window started at the oldest started job, so an abort of a
       job not yet fetched on an idle ring was ignored.
     - medium
     - The window starts at the oldest descriptor without a record, or
       ``RING_HEAD``.
     - ``abort_queue``.
   * - A2
     - Queued DMA reads of an aborted job were never retired, so the drain
       could hang, and queued writes could follow the record.
     - medium
     - The DMA drops queued reads and the rest of a 3D request, and its
       write-idle flag covers every accepted write.
     - DMA unit test drain set (``make test-dma``).
   * - A3
     - Post had no drained flag.
     - medium
     - Post is part of each core and its flag enters the core's.
     - ``make test-post`` aborts; ``abort_inflight``.
   * - A4
     - A post in transit when a core reported drained could return a
       decrement to a free slot.
     - medium
     - A post is held by its sender until its handshake, and the tile
       manager counts the posts of a tag before it reports the tag drained.
     - ``abort_inflight``.
   * - A5
     - An abort in the cycle of the job's last write response had no
       defined outcome.
     - low
     - A job end or response accepted in the abort's cycle counts as before
       it.
     - ``abort_race``.

Review of the rotation and V middles
------------------------------------

Numerics, Rotation and V middles, with its placement in Microarchitecture and
its pre-check in Error bound, was reviewed before any RTL by a reviewer who got
only the requirements and those sections. The scheme is built as the fix
column states.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 30 23

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - M1
     - ``u = mul(i2f(c), sp)`` cannot start once ``sp`` is rounded. The codes
       that make up ``c`` need ``inv`` from the 13-cycle reciprocal, and ``c``
       is complete only after the last chunk of the key group has passed the
       adder tree and the accumulator. P rows therefore leave later than
       stated, by at least that sum and an FP32 multiply, and a scheduler
       built on the stated latency reads the P word before ``u`` is in it.
     - medium
     - The P word of a row half keeps ``c`` of both key groups (14 bits
       each) in place of ``u``, so it grows from 544 to 572 bits and still
       fits the present nine macro columns. The FMCU forms ``u`` beside
       ``mul(sp, sv)``, which adds no cycle, and ``u`` is exact (below 65,
       and never subnormal), so its bits do not depend on where it is
       formed. The code sum takes one stage after the last chunk's codes, so
       a P row half leaves one cycle later than in the plain scheme. PV
       starts from the P buffer's count of finished row groups, so no
       scheduler latency changes, and the FMCU latency stays 14.
     - ``test-pquant`` (every row half's codes, scales and code sums
       against the model), ``test-fmcu`` (PV terms from the code sums and V
       middles), and the top-level rotation and V middle tests, bit-exact.
   * - M2
     - At ``kw = 64`` the quantizer text reads an empty key half as
       ``hi = lo = +0`` and then merges the halves. With a key length of 80
       at g = 64, keys 64 to 79 of one lane between 1.0 and 2.0 and key half
       1 empty, Numerics gives ``mid = 1.5`` and ``sv = 0.0713``, while the
       merge gives ``lo = +0``, ``mid = 1.0`` and ``sv = 0.1426``, so every
       code of the lane differs.
     - medium
     - At ``kw = 64`` the V preparation merges the two key halves as stored,
       the larger ``hi`` and the smaller ``lo``, so an empty half (-inf and
       +inf) takes no part. Only a merged group with ``hi`` below ``lo`` is
       read as ``hi = lo = +0``, which gives the group of Numerics.
     - Top-level tests ``shapes_d128`` (last tiles of 8 keys at g = 64 and
       1 key at g = 128), ``lengths`` (1 key at g = 64) and ``multipass``
       (2 keys at g = 128), bit-exact.
   * - M3
     - ``t`` and ``w`` can overflow with opposite signs although their sum is
       small. A lane of a 64-key group with key 0 at -0x7F7F and keys 1 to 63
       at +0, and a query with p = 1 on keys 1 to 63, gives ``mid =
       -1.69e38``, ``n = 112,014``, ``c = 16,002``, ``t = +inf``, ``w =
       -inf`` and a NaN output from finite inputs, with no non-finite flag.
       The plain scheme gives 0. It starts near 2^123 (at 2^122 both terms
       are still finite).
     - low
     - ``mid = +0`` when the larger of ``|hi|`` and ``|lo|`` is 2^120 or
       more (a BF16 exponent field of 247 or more). Such a group gets the
       scale and codes of the plain scheme and ``w = +0``. Below the bound,
       ``u`` below 65 keeps ``|t|`` and ``|w|`` at about ``u * 2^120`` at
       most and ``t + w`` near the weighted sum of the group, so all three
       stay below 2^127 and the sum of two groups is finite. The pre-check
       applies the bound, and its figures did not change.
     - The 2^120 case of ``make test-model``, and the top-level test
       ``nonfinite_flags`` (a V group at -3.4e38 beside zeros).
   * - M4
     - A key of an edge tile that lies outside the grid (W = 6 with (1,8,8)
       tiles, keys 6 and 7 of every tile row) is masked but not past the key
       length. V middles step 5 codes only valid keys and keys past the key
       length, and as a masked zero it would code ``rint(-mid * inv)`` (-7
       at ``mid = 1.5``), while the quantizer forces 0 from the row-valid bit.
       The output is unchanged because its P code is 0, but the slot contents
       differ in a bit-exact check.
     - low
     - Numerics calls a key of a V tile invalid when it is past the key
       length or, in a windowed job, at or past the tile's valid tokens. It
       takes no part in ``hi`` and ``lo`` and codes 0 whatever ``mid`` is,
       and the quantizer forces its codes to 0 from the row-valid bit in
       both modes. Valid tokens fill the first rows of a tile (Traversal,
       Tiles), so in the example the masked keys are rows 48 to 63.
     - ``make test-kvq`` (every slot word against the model, with masked
       rows and lanes), and the windowed edge tiles of 48 valid tokens in the
       top-level test ``vmid_partial``.
   * - M5
     - The input FIFO is said to grow by the rotation's 23 cycles, from 48
       to 72 entries, but 48 and 23 make 71. The cost table gives 24 entries
       against 23 cycles.
     - low
     - The read credit counts every beat from its read until it leaves the
       FIFO, so the rotation's 23 cycles add 23 entries, from 48 to 71. The
       text states this once, and the cost table gives the same 23 entries.
     - The quantizer's bound checker asserts at every push that the input
       FIFO holds fewer than ``DATA_DEPTH`` words, in ``make test-kvq`` and
       every top-level test.

Review of the crossbar request queues and the quantizer sequencing
-------------------------------------------------------------------

The Global buffer, Quantizer, Abort drain and Pipeline latencies sections of
Microarchitecture were reviewed after their RTL, by a reviewer who got only the
requirements and those sections. The reviewer read no RTL. Each row was then
checked against the RTL, as its fix column says.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 30 23

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - X1
     - A V item is dropped by a drain while its scale steps are still in the
       four scale pipelines, its store is freed, and the next V item starts
       in that store, so the late steps write the dropped item's inverse
       entries over the new item's.
     - high
     - None needed in the RTL. The scale unit stays busy until the last
       entry of its item is written, and no item starts its scales while it
       is busy. The Quantizer section now says so (Drops by job tag).
     - ``make test-kvq``, scale-step drain stream: a V item's tag drained 2
       to 48 cycles after its tile landed, while its scale steps run and
       another job's V item waits behind it with the read sequencer free, at
       read latencies 4, 5 and 6. The dropped item reads nothing and the next
       V item is bit-exact. A copy without the busy test at the scale start
       also passes at latency 4. The dropped item's steps in flight finish
       before the next item's first result, and the next item's first V
       word reaches the input queue head 51 cycles after its first read,
       after the entries it needs.
   * - X2
     - An item of a draining tag that has started reading is abandoned, so
       it never sends its done, and the write order and the corner turn wait
       for it forever.
     - high
     - Refuted against the RTL. Only an item with no read issued is dropped
       at the read sequencer. An item that has started reads to its end, the
       write port consumes its writes without writing them, and the write
       order advances with only its done suppressed.
     - ``make test-kvq``, drain-while-reading stream: V, Q and K items
       drained a quarter of the way or more through their reads, with another
       tag queued behind, at read latencies 4, 5 and 6.
   * - X3
     - The landing snoop's count and lane maxima of a staging slot are not
       said to be cleared when a drained job's slot is granted again, so a
       half-landed slot could count the next job's beats early.
     - medium
     - Refuted against the RTL. The count and the V bounds of a staging slot
       are cleared together when the quantizer takes the slot's decrement,
       which it does whether it reads or drops the item, and a clear wins
       over a beat in the same cycle. The slot is granted again only after
       that. The checker asserts that a work item finds its slot cleared.
       ``DROP_DELAY`` is derived from the last cycle in which the DMA can
       land a beat of the draining tag (Quantizer, Drops by job tag), the
       checker asserts that no beat lands on a slot after its decrement, and
       the late-beat abort stream of ``make test-kvq`` lands that beat in
       its last allowed cycle.
     - ``make test-kvq``, half-landed abort stream: four aborts of a V tile at
       half its beats, each followed by the next job's V item in the same
       slot, bit-exact.
   * - X4
     - The quantizer's one-cycle ready drop after a contested grant can lock
       with a core reading banks in order into a three-cycle pattern, so the
       quantizer reads two words in three cycles (about 768 cycles per item).
       A model of the text gives 0.906 of a word per cycle with four cores at
       random phases.
     - medium
     - The quantizer's read ready drops only after the head of another
       client has lost its bank to the quantizer's read in two cycles in a
       row, and the quantizer's write head wins its bank except for one
       yield (Microarchitecture, Global buffer).
     - ``make test-kvq``, the quantizer joined to the global buffer with
       four cores copying KV slots: 1,016.1 cycles per KV tile for the tiles
       that landed ahead (at most 1,024) and 1,070.7 landing just in time (at
       most 1,088). ``make formal-gbuf_xbar_wait`` bounds the wait of a DMA
       head and of the quantizer's write head.
   * - X5
     - A core read accepted in the cycle a queued write of its word is
       granted may count that write as still queued, so its count never
       reaches zero and the core waits forever.
     - medium
     - Refuted against the RTL. The crossbar subtracts a write granted in
       the same cycle when it counts the writes ahead of a core read. The
       checker now asserts that count exactly, and a planted copy of the
       fault fails both the assertion and the directed cases.
     - ``make test-gbuf``: 12 directed same-cycle cases, all reached.
   * - X6
     - The buffer's read latency is given as 4 in Pipeline latencies and 5
       in Global buffer.
     - low
     - The table now gives 5, and the quantizer's input queue is quoted at
       both latencies.
     - ``make test-kvq`` at latencies 4, 5 and 6.
   * - X7
     - A V scale step covers 4 lanes, a quarter of a scale word, not half, so
       each key-group RAM word takes two writes unless two steps are joined
       first.
     - low
     - Right about the step, and no RAM takes two writes: the RTL holds the
       first of two steps in a register and writes the key group's 8 fields
       as one word. Quantizer, V scales now says so.
     - ``make test-kvq`` with group size 32 and lane maxima that differ per
       lane and key group.

Review of the KV reserve, the quantizer's bank share and the drain rule
-----------------------------------------------------------------------

The changed sections Tile manager, Lookahead, Global buffer and Quantizer
(Drops by job tag) of Microarchitecture were reviewed before their RTL, by a
reviewer who got only the requirements and those sections. The reviewer
worked the bound on the quantizer's bank share by an exhaustive search over
the histories of its reads, and the other cases by hand. The first draft of
the bank share had the quantizer's writes in the round robin and a drop delay
of 17 cycles. The text that was built gives its writes precedence and a delay
of 27 cycles, so G1 is answered by a bound that no longer depends on the core
count. A second reviewer then read the text that was built, with the same
exhaustive search of one bank, and raised G4 to G6.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 30 23

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - S1
     - A hit counts an add, and in the next cycle the idle flag still shows
       the slot empty, so the tile manager clears the tile's posted count
       while four posts are unread. Two more hits then pass the room test and
       the slot count reaches 11.
     - medium
     - The global buffer decodes ``gbuf_stmu_kv_idle`` from its count
       register with no register on the way, so the flag is low from the
       cycle after an add, and the tile manager takes a counted post off its
       uncounted posts one cycle after the add. Both checkers assert the
       timing.
     - ``make test-gbuf`` (idle after add), ``make test-stmu``
       (``whole_grid_resident``), ``window_reuse`` and ``window_cover``
   * - S2
     - The posted count read as "counts added at the slot" lets two hits
       pass the room test while the first is still queued, which is the old
       ``window_244`` overflow.
     - low
     - The posted count is raised when a visit leaves the residency stage.
     - ``window_244``, ``window_cover``
   * - S3
     - Lookahead gave the staging slots as the reason why the post queue
       depth does not matter, while the timed case shows issue waiting for a
       KV slot in most cycles.
     - low
     - The reason is now the KV slot wait.
     - text only
   * - S4
     - Which timed cases ``make test-stmu`` runs was given three ways, and
       the target-shape case ran only by name.
     - low
     - Lookahead and Verification now name the cases the target runs and
       those that run by name.
     - text only
   * - S5
     - The two owners' copies of Tile manager contradicted each other on the
       residency and the drain list.
     - low
     - The section was joined from the residency text of one and the drain
       list of the other.
     - text only
   * - G1
     - The drop delay formula of the first draft is one cycle short when
       ``NUM_CORES + 2`` is odd.
     - low
     - The built bound holds for any core count: a DMA head is granted by
       its 25th cycle at the head and a quantizer write head by its 5th, and
       ``DROP_DELAY`` is ``5 (NUM_CORES + 1) + 2`` (27).
     - ``make formal-gbuf_xbar_wait`` (both bounds, reached exactly by the
       cover run), concurrent twins in ``cit_gbuf_checker``
   * - G2
     - A wider slot count is not needed under the tile manager's room rule,
       and it lengthens the decrement path.
     - low
     - The counts stay at ``REF_W`` (3) bits.
     - the overflow assertion of ``cit_gbuf_checker`` in every test
   * - G3
     - The idle flag's timing after an add was not stated.
     - low
     - Stated in Global buffer (low from the cycle after an add; idle and
       free two cycles after the last decrement).
     - ``make test-gbuf``
   * - G4
     - The worst case given for the DMA head (three reads, a write that has
       yielded, a yield, repeated) grants the fifth shared turn in cycle 24,
       not 25. The case that reaches 25 starts with a read, then a write head
       that yielded before cycle 0, then repeats three reads, a core grant and
       a new write head that needs no yield. Its cycles 0 to 4 all go to the
       quantizer, so "four of every five cycles" in Drops by job tag was
       false.
     - low
     - Global buffer gives this case as a table and bounds only the total
       (the k-th shared grant by cycle 5k). Drops by job tag says the same.
       The figures 25 and 27 stay.
     - ``make test-gbuf`` (directed case with the DMA granted in cycle 25
       and a held beat accepted in 26), ``make formal-gbuf_xbar_wait`` and
       its cover run
   * - G5
     - The late-beat abort stream of ``make test-kvq`` was said to land the
       beat in cycle 26. With the real quantizer's address-order reads the
       DMA head is granted by cycle 10 (the reviewer's search), so a DMA
       wait to cycle 25 is never run with the quantizer.
     - medium
     - The stream runs the quantizer without the buffer and drives its
       landing snoop directly, so the beat is taken in cycle 26 and the
       capture, drop and clear that follow are simulated. The drop pushes
       its decrement in cycle 27, the FIFO has no bypass, and the landed
       count is cleared from cycle 28 on, after the count of the beat in 27
       (``cit_kvq_work``, ``cit_kvq_land``). A clear in the same cycle as a
       beat would win. The wait to cycle 25 is reached in the proof's cover
       run and in the buffer's directed case, never with the real
       quantizer. Drops by job tag now says which part runs where.
     - ``make test-kvq`` (late-beat abort stream), ``make test-gbuf``,
       ``make formal-gbuf_xbar_cover``
   * - G6
     - It was not stated who receives a write head's yield, or whether a
       core read waiting for an older write of its word counts as a head
       that lost. A fixed-priority yield would starve the DMA head, and a
       waiting read that took the yield would read a stale word or, behind a
       DMA write of its word, deadlock.
     - low
     - Refuted against the RTL. In ``cit_gbuf_xbar`` a waiting read is taken
       out of the requests (``client_valid_s0``), so it neither requests,
       loses, nor takes a yield, and a yielded cycle is granted by the bank's
       round robin, which moves its pointer on every DMA or core grant. Both
       rules are now stated in Global buffer, and the checker asserts them
       with its own round-robin pointer and write tallies.
     - ``make test-gbuf`` (directed yield past a waiting read, older write
       from each client), ``make formal-gbuf_xbar_wait`` (yield by round
       robin) and its cover run
   * - V1
     - A tag's count of done messages survives an abort between the K and V
       done messages of a fetch, so the tag's next job starts a fetch before
       its V is written.
     - high
     - Refuted against the RTL: post clears the tag's count in every cycle
       the drain bit is high, and the quantizer sends no done message for a
       draining tag. The drain list now says so.
     - abort_quantizing aborts between the two done messages. No test
       reuses the tag at once after it
   * - V2
     - A tile manager that registers the drain bit sees it one cycle after it
       falls and stops the tag's next job.
     - medium
     - The permission to register the bit was taken out. Every stage reads
       it in every cycle, and the monitor's rule for the rise cycle is given
       in Verification as its own sampling rule.
     - abort tests with the final monitor
   * - V3
     - The one-cycle allowance at the rise contradicted Abort drain.
     - low
     - Taken out with V2.
     - text only
