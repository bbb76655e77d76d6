Verification
============

We verify the block at its ports against a bit-exact transaction model. The
model and the top-level tests are written from the Interface, Traversal and
Numerics sections alone, and expected values come only from the model or from
an independent implementation (softfloat for FP32 rounding, onnxruntime for
FP32 attention). Where the specification left a point open, the reading we
took is listed at the end of this section.

Reference model
---------------

The model lives in ``dv/model`` and has two layers.

* ``cit_numerics`` holds every arithmetic function of the Numerics section on
  FP32 and BF16 bit patterns: ``mul``, ``add``, ``sub`` with flush below
  2^-126 and the canonical NaN, ``i2f``, ``bf16``, ``rint``, the reciprocal
  (seed table and two Newton steps), ``E(t)`` with the zero detector and the
  correction table, group quantization for Q, K, V and P, the group terms and
  their combine order, the pairwise row sum, one online-softmax tile step, the
  output update and the normalization. Unit testbenches link it directly.
* ``cit_model`` runs a whole job from a memory image and a descriptor. It
  checks the descriptor, walks units, query blocks and KV tiles as the
  Traversal section orders them, and returns the output rows (address and
  BF16 values of every valid row of every active head), the non-finite flag
  and the completion record. It also returns the byte ranges a job may read
  and write, which the scoreboard uses.

A product of two floats is exact in a double, and a sum rounded to double and
then to float equals the direct rounding (53 >= 2 x 24 + 2), so ``mul`` and
``add`` evaluate in double and then apply the flush rule on the exact value.

``cit_cli`` exposes the model to scripts: ``cit_cli fp`` evaluates primitive
operations read from standard input, and ``cit_cli job`` runs one dense job on
raw BF16 tensors.

Testbench
---------

The testbench is a C++ harness around the Verilated ``cit_top``
(``dv/tb``). One simulation runs many jobs through one descriptor ring.

================== =========================================================================
component          function
================== =========================================================================
AXI4-Lite driver   register reads and writes with independent address and data start cycles
                   and random ``bready`` and ``rready`` stalls
AXI4 memory        sparse 40-bit memory, read and write latency (200 cycles by default) plus
                   random jitter, a bandwidth cap per direction, random ready stalls on AR,
                   AW and W, random gaps on R and B, read responses out of order across IDs
                   with beat interleaving, SLVERR, DECERR or EXOKAY injection by address
                   range and count, on a whole burst or on single read beats
protocol checks    size 5, INCR, at most 8 beats, no 4 KB crossing, ``cache`` 0011,
                   ``prot`` 000, aligned addresses, all write strobes set, ``wlast`` on the
                   last beat, at most 32 reads and 16 writes outstanding, descriptors
                   fetched as one 2-beat burst and records written as one beat
scoreboard         every output byte against the model, every row written exactly once,
                   no write outside the output rows of a job in flight, no read outside the
                   ring and the input rows of a job in flight, records in ring order, every
                   record word against the model, no record before every output write of
                   its job has its response
reset checks       every ``valid``, ``ready`` and ``irq`` output low while ``rst_n`` is low
checker failures   assertion failures of the bound checkers are counted, printed and fail
                   the test, without stopping the simulation
watchdog           a test fails when jobs are pending and no AXI handshake happens for
                   200,000 cycles
counter monitor    bytes read and written on the manager port, and bounds on busy cycles
stream monitor     a bound module (``dv/tb/cit_stream_monitor.sv``) that passes every accepted
                   job, DMA read request, quantizer work item and done, landing beat, slot count
                   add, core post and the drain vector to C++ through DPI, for the key-set
                   check, the drain check and the quantizer's throughput
job watchdog       a test may bound the cycles from a job's submission to its record
output fill        the output tensor is filled with a byte pattern before the job, and after it
                   every byte outside the job's rows must still hold the pattern
================== =========================================================================

The stream monitor is bound into the testbench build only (``dv/tb/top.mk``),
never into the product's file lists. It rebuilds, for every query token and
head, the keys its core received:

* a quantizer work item names its staging slot and its destination (a Q slot
  and query half, or a KV slot for K or V), and the DMA reads into that
  staging slot carry the token addresses of its rows, matched to the work item
  by their beat count;
* a query block post binds a core to the tokens of both query halves of its Q
  slot, and each KV tile post adds the valid keys of its slot to every row of
  each query half whose serve bit is set, with that half's first and last
  flags.

At the record of a job that ran to its end, each query token must have
received each key of its window exactly once (a key count and a sum of 64-bit
key hashes), with one first and one last tile. The expected sets come from
the model (per query tile, from its window tiles, and per token where the job
is small enough to list them) and from ``window_keysets.py``, which computes
them with NumPy from the window rule alone. The two must agree, and a dense
job is checked against all keys. The monitor also checks that K and V rows of
a KV slot hold the same tokens, that the rows fetched are the rows a work item
marks valid, that the first flag of a query half is on its first served tile
only, and that no read, work item or post of a tag is issued while its drain
bit is set.

The drain check follows the drain rule of Microarchitecture, Tile manager.
At each rising edge the monitor samples the drain vector that the units saw
in the cycle before the edge, and it takes the vector ahead of that edge's
handshakes. A read, work item or slot count add of a draining tag passes only
if its valid was held from before the cycle in which the bit rose, because
its sender holds it until the handshake. A handshake at the edge that first
shows a bit high is judged the same way. The tag of a Q or KV slot is that of
the last work item written to it.

Query block and KV tile posts are judged by their slot counts, because the
monitor sees the core queues' outputs but not their pushes. The monitor keeps,
per slot and generation, the count added minus the posts taken. When a tag's
drain begins it copies these open counts, and it adds to the copy every add of
the tag that was offered before the drain and taken during it (a committed
hand-over). Every post of that tag taken during the drain must be paid from
the copy, so posts already queued, held in an output register or pushed by a
committed hand-over pass, and a fifth post on a count of four or a post on a
count first offered in the drain fails. A job-end marker carries no count and
passes at any time in the drain. No post of any kind may be taken for a tag
while ``stmu_cmd_drained`` is high for it, or between the fall of its drain
bit and the next job of that tag.

For every drain the monitor prints the posts it took on counts raised before
it, the adds offered before it and taken in it, and the job-end markers first
offered in it, with the cycles from the tag's last add to the drain.

A job-end marker counts as pushed in the drain when its core took it after a
post whose add was taken in the drain or in the cycle before the bit rose,
because a core queue is in order and a hand-over pushes in the cycles after
its add. The monitor also counts, for the windowed tests, the KV slots held at
once (named by a work item and not released) and the KV slots held or unread
at once (held, or released with posts that no core has read), the adds on a
KV slot whose earlier posts no core has read (from the cores' decrements),
the most such posts on one slot, the adds that the slot port kept waiting,
the tiles fetched again and the KV slots released before a later K item of
their job and unit.

The monitor cannot see the residency entries or the release records, so the
windowed tests aim at them through these counts. A tile fetched again in its
unit was evicted while still in use, which a miss does only when no entry is
free, so every residency entry was held. All 30 KV slots held or unread at
once means every slot was held by an entry, a release record or a victim that
the cores still read, so the misses had taken the reserve (Microarchitecture,
Lookahead). The held count alone peaks at 30 only while both release records
are open, which window_reuse does not reach (29 at most).

On this release's RTL (seed 1, both builds) every drain of the abort and
windowed tests passes the rule (the tests of ``make test-top`` and ``make
test-top-minimal``). abort_handover does not reach its case, and it is listed
under Known issues.

* The slot port took every add on a Q or KV slot in the cycle it was offered:
  0 of 243 adds in window_reuse, 0 of 87 in window_cover, 0 of 159 in
  window_abort_misses and none in the eight rounds of abort_handover, whose
  drains took 28 to 96 posts each on counts raised before them. A committed
  hand-over whose add is taken after the rise therefore does not occur at the
  ports of this design, and abort_handover fails on it.
* abort_job_end and abort_handover_posts predict the add from the K item's
  done and the V item's last beat. The V item's done comes 2 cycles ahead of
  the add and the drain bit rises 3 cycles after the edge that takes the
  abort write, so the V done itself is too late to aim from. The aims are at
  the cycle after the predicted add and 1 to 3 cycles either side of it. In
  abort_job_end 2 of the 12 drains rose in the cycle after the last add, and
  each took the 4 posts of the last hand-over and the 4 job-end markers
  behind them, pushed in the drain. In abort_handover_posts 3 of the 8
  drains rose in the cycle after the add of tile 3, and each took the one
  post of that hand-over pushed in the drain.
* The aims one cycle earlier make the drain bit rise in the cycle the
  hand-over first offers its add. On the RTL before this release the post
  stage offered the add in that cycle and the slot port took it, so the
  cores took its posts 3 to 380 cycles into the drain, against the rule that
  a hand-over that has not offered its add when the drain begins offers none
  (2 drains of abort_job_end, 1 of abort_handover_posts; records and outputs
  stayed correct). The post stage now reads the drain bit of the item's tag
  in the cycle of its first offer and lets the item go without an add, as a
  dropped fetch, and both tests pass.
* window_queued_hits reaches its hit with 27 adds on a KV slot whose earlier
  posts were unread and at most 4 posts of one slot unread, against a count
  that holds 7. All of them come from its lines with windows of 5 and 6
  tiles and groups of four query tiles. Its lines with windows of 2 and 3
  tiles reach none (at most 2 posts unread), because the next group's query
  blocks are quantized before its first KV visit. window_reuse and
  window_cover reach the case as well, with 59 and 37 such hits and at most
  4 and 6 posts unread.
* window_reuse had all 30 KV slots held or unread at once and at most 29
  held, and fetched 10 tiles again against 6 in the model's optimal replay
  through 30 slots, because 2 of the slots are kept out of residency.
* window_abort_misses aborts its first job with 24 KV slots held and no tile
  fetched again, and its second once one tile has been fetched again, with
  27 held, 29 held or unread, one K or V item in the quantizer and 30 reads
  outstanding. Both abort points wait for a KV item of the job in the
  quantizer and a read outstanding, not for a cycle count.
* The monitor files each KV slot release under the job and head of the K
  tile in the slot, and counts it as ahead of its unit's end when a later K
  item of the same job and head is issued after it. In window_queued_hits,
  whose jobs have 16 to 24 tiles (fewer than the 28 residency entries), 59
  releases counted so, with at most 18 slots held, and no released tile was
  fetched again. These are retirements at the end of the unit: the unit ends
  when its unit-end visit reaches the residency stage, and the unit's last
  misses can still be on their way to issue then (Microarchitecture, Tile
  manager). With no eviction in these jobs, every release is a retirement.
  The monitor sees only the slot port, so it does not tell a retirement from
  an eviction, and this count is reported and not checked.

The scoreboard also fails a record written while a read of its job is
outstanding on the port.

In the power-up reset the output check starts at the first rising clock
edge. A flop reset from a synchronizer output that starts low sees no reset
edge in simulation and is only reset at that clock edge. A reset in
mid-traffic is checked from the cycle ``rst_n`` falls.

The busy monitor cannot know the block's internal start and end of a job, so
it checks ``PERF_BUSY`` against two unions of intervals. The lower bound runs
from each job's first input read to its last output response, and the upper
bound from its descriptor read to its record response plus 16 cycles.

Tests
-----

Each test is one simulation with a fixed seed (``+seed``, default 1), random
initial state (``+verilator+rand+reset+2``) and stalls on every channel.

==================== ======================================================== ============================================
test                 stimulus                                                 cover points
==================== ======================================================== ============================================
smoke                ID, BUILD, STATUS, ZERO_THRESHOLD, unmapped offsets,     register reset values, strobes, W1C, enable,
                     byte strobes, two jobs held back by CTRL.enable, W1C of  irq, counters
                     IRQ_STATUS
shapes_d128          eight d = 128 jobs in one ring, g = 32, 64 and 128, Lq   partial query blocks, masked last tiles, one
                     and Lk from 64 to 1,000, 1 to 3 heads                    to several passes
shapes_d64           six d = 64 jobs in a ring of four entries, odd head      odd last head pair, 64 heads, token stride
                     counts, 64 heads, padded token stride                    above 2d, ring wrap
lengths              Lq and Lk independent from 64 to 4,096                   64 tiles per block, 32 blocks per unit
corners              all-equal and all-zero groups, zero rows, BF16           scale 0, equal codes, subnormal inputs, max
                     subnormals, a row max that jumps in the last tile, d =   jump, r per head half
                     64 heads whose maxima move differently (g = 32, 64, 128)
cross_inf            a job with Inf and values of 1e30 in its last K and V    non-finite flag and ERR_STATUS[4], no stale
                     tile, then cross-attention with Lk = 226 whose memory    staging data, no fetch past the tensor end
                     past key 226 holds Inf
overflow             as cross_inf with values near the FP32 maximum, so       scores and PV terms at infinity, NaN row
                     scores overflow                                          maximum
multipass            Lk = 226 and 130 with Lq of 640 to 1,536                 blocks ending every 3 to 4 tiles across
                                                                              passes
reorder_d64          d = 64 jobs with latency jitter of 400 cycles and a      responses of the two requests of a d = 64
                     bandwidth cap of 8 bytes per cycle                       tile out of order
errors               twelve invalid descriptors (one per rule) between valid  status invalid, ring continues, status bus
                     jobs, then SLVERR on one K burst                         error, ring continues
threshold            ZERO_THRESHOLD 0, 2^-6, 2^-9 and 2^-11 between jobs      detector off and on
random_jobs          ten jobs with random d, g, heads, lengths up to 400,     softmax scale field, fences, bandwidth caps,
                     padded strides, softmax scales and fences, and random    no read interleaving
                     memory latency, caps and stalls per job
fence                a fenced job whose Q is the output of the job before it  fence ordering
ring_halt            SLVERR on a descriptor fetch, restart, SLVERR on a       halt, RING_HEAD, FAILED_RECORD and its per-
                     record write, restart                                    tag entry, FAILED_JOB_ID, resume
record_errors        two jobs in flight whose completion writes both fail,    one failed-record entry per job tag, none
                     then restart                                             lost, resume after the halt
record_burst         six invalid descriptors behind one doorbell at a write   several records waiting for their write
                     latency of 400 cycles, then a valid job                  responses at once
reset                reset with reads in flight, a read from the first cycle  outputs low in reset, first access, register
                     after reset, a write from the first cycle after a second reset, clean job after reset
                     reset, then two jobs
generator            heads 0 and 1 of the d = 64 video-like error-bound       RTL bit-exact on the error-bound inputs
                     inputs (1,536 tokens, g = 32)
window_tiles         windowed jobs of (1,8,8), (2,4,8), (4,4,4), (8,8,1) and  tile shape families, windows of 1 and 8 tiles,
                     (64,1,1) tiles, windows of 1 to 8 tiles, group shapes    partial tiles, key sets
window_244           window (2,4,4) of (4,4,4) tiles on a grid of 2x4x5       Sliding and Edge tiles, clamping, model's
                     tiles, group from the model's best member                best member
window_edges         partial tiles in every dimension, grids smaller than     center-shift clamping, N < w, (1,1,64)
                     the window, two heads                                    tiles
window_d64           d = 64 with three heads, g = 32, 64 and 128              odd last head pair in windowed mode
window_mixed         windowed and dense jobs with fences in a ring of eight,  mode changes between jobs, fences, stalls
                     latency, jitter, bandwidth caps and stalls
window_whole         a window of (8,8,8) over 32 tiles of (4,4,4), one more   residency and eviction with every tile in
                     than the KV slots, under a job watchdog                  use; ``CIT_WHOLE_GRID=1`` runs 32x32x32
window_queued_hits   lines of (1,8,8) tiles along T, windows of 2 and 3 tiles hit on a tile whose earlier posts are queued
                     with groups of 8 query tiles and of 5 and 6 tiles with
                     groups of 4, d = 128 and d = 64 with two heads (both
                     builds)
window_reuse         3x3x6 tiles of (4,4,4), window (2,2,2), group from the   every KV slot held or unread (the reserve
                     model's best member (both builds)                        taken), evicted tiles visited and fetched
                                                                              again
window_cover         windows of (8,8,8) over 2x2x4 tiles of (4,4,4) with a    every visit after the first group a hit
                     half tile in T, and over 3x1x2 tiles of (2,8,4) at
                     d = 64 with two heads (both builds)
window_abort_misses  two aborts of a windowed job of 3x3x6 tiles with KV      drain with misses in flight, once with
                     items in the quantizer and reads outstanding, one while  misses that evict, next windowed and dense
                     the residency fills and one once a tile has been         jobs bit-exact
                     fetched again, read latency 250 (both builds)
int8_output          INT8 rows at d = 64 (odd heads) and 128, every group     codes, scales and zero padding, zero rows,
                     size, all-zero rows, one large lane, partial blocks, a   large values, bytes between rows untouched
                     padded token stride, BF16 jobs between them
int8_window          windowed jobs with INT8 output beside a windowed BF16    INT8 rows of packed tile rows
                     job
abort_inflight       abort with reads and writes in flight under latency and  drain with traffic, abort in the last tile,
                     stalls, then abort once every query half has its last    next jobs bit-exact
                     tile and nothing is left to fetch
abort_queue          three queued jobs (one invalid) aborted before any is    status 3 without data, ignored indices, the
                     fetched, an index past the tail and one already          pending bit cleared by the record
                     recorded, then those indices reused
abort_start          aborts written from 0 to 9 cycles after a job's fetch    abort at the start of a job
                     and after its arrival at the tile manager
abort_race           aborts written 0 to 70 cycles after a job's last output  abort racing completion, either record
                     write                                                    status
abort_fence          abort of a job a fenced job waits on, abort of a job     fence behind an aborted record, status 3
                     with a data bus error                                    over bus error
abort_reset          reset in the middle of an abort drain, then clean jobs   reset during a drain
abort_window         abort of a windowed job of (4,4,4) tiles on an 8x8x16    drain with shared KV tiles resident, next
                     grid once two query halves have their last tile, then a  windowed and dense jobs bit-exact
                     windowed and a dense job
rotation_outliers    one lane at 2^100 beside lanes of 1.0 in a Q row and in  rotation of huge lanes, truncated alignment,
                     a K row of the other head, at d = 128 and in a d = 64    heads of a pair rotated apart
                     pair, g = 32 and 128, and a lane at 1,000 in four Q rows
vmid_skew            V lanes at 64 and -300 with a small spread, d = 64 and   middles of skewed groups, u and c in PV
                     128, every group size, partial last tiles
vmid_partial         key length 100 at g = 32, 64 and 128 with Inf past the   key groups of 32 and 4 valid keys, invalid
                     last key, and (default build) a windowed job of (1,8,8)  keys coded 0, edge tiles
                     tiles with 48 valid tokens each
rotation_d64_odd     d = 64 with 3 and 5 heads, g = 32, 64 and 128, outlier   masked half of the last pair, g = 64 and
                     lanes in the lone head, Inf in the head past the count   128 alike at d = 64
nonfinite_flags      Inf in a Q lane, NaN in a K lane, -Inf in a V element,   non-finite bit per record, rotation
                     rows of 3.0e38 whose rotation overflows at d = 64 and    overflow, ERR_STATUS[4], the 2^120 rule
                     128, a V group at -3.4e38 beside zeros, a clean job
rotation_zero        Q, K and V all zero, then an all-zero KV tile with 64    rows without a non-zero lane, scale 0 with
                     zero Q rows at d = 64, g = 32 and 128                    middle 0
options_invalid      (minimal build) windowed and INT8-output descriptors     status invalid, no data moved
                     between valid jobs
registers            reset value of every register, writes to RO fields and   register access rules, ``irq`` level
                     unmapped offsets, byte strobes, unlisted bits, address
                     bits [1:0], RING_SIZE and RING_TAIL reductions, a ring
                     of size 0, ``irq`` against each ``IRQ_ENABLE`` bit, W1C
                     with strobes
ring_control         ring and completion bases above 4 GB, ``CTRL.enable``    fetch stop, ignored writes, head and tail
                     cleared with descriptors queued, RING_SIZE written while reset by RING_SIZE
                     busy and while the ring is not empty, a restart while
                     running, RING_SIZE written while idle, a ring of four
                     that wraps
bus_errors           SLVERR and DECERR on output writes, DECERR on a Q read   write errors give status 2,
                     and on one beat of a V burst, DECERR on the second beat  ``STATUS.draining``, halt, FAILED_RECORD
                     of a descriptor fetch with ``CTRL.enable`` cleared       with status 2
                     during the drain, DECERR on the record write of a job
                     with a K read error
bus_exokay           EXOKAY on a Q read, an output write, a descriptor fetch  EXOKAY counted as an error
                     and a record write
descriptor_fields    invalid Q and V bases, Q head stride, lengths of 32,769  every descriptor rule, ignored bits and
                     and 65,536, 127 heads, token strides of 0 and 2d + 32,   fields, scale field used as given
                     windowed base and stride rules, then valid jobs with
                     every unlisted bit and the dense window fields set,
                     softmax scales of 8.0 and 2^-7, and a windowed job whose
                     length fields read 65,536
scale_corners        softmax scales of -0, 2^-149, the largest subnormal,     negative, subnormal and non-finite
                     -0.04, -4.0, +inf and NaN, then 2^-126 and 4.0, at       scales invalid, the smallest normal
                     d = 64 and 128                                           scale used as given
reset_writes         reset with output writes and records in flight, a write  reset under write traffic, first access
                     in the first cycle after it, a one-cycle reset with a
                     read waiting, then two jobs
address_wrap         Q and O of a second head, then K rows within one head,   tensors ending at 2^40 - 1, addresses of a
                     ending right below the top of the 40-bit address space.  second head
                     Its tensors used to cross 2^40 and wrap to address 0,
                     which now makes the descriptor invalid (address_range)
address_range        Q, K, V and O in turn at d = 64 (3 heads) and d = 128,   last byte at 2^40 - 1 bit-exact, status 1
                     each ending at 2^40 - 1 alone, then one step past it by  with ``ERR_STATUS[2]`` and
                     its base, by its head stride alone and by one more       ``IRQ_STATUS[2]``, no data moved, next job
                     token alone, followed by a valid job. A windowed O of    bit-exact, T * H * W as the windowed length
                     T * H * W tokens ending at 2^40 - 1 and 256 bytes past
                     it, with length fields that disagree, and the two
                     tensors that address_wrap used to wrap
abort_edges          abort of an invalid descriptor after its start, two      status 1 kept, tail excluded, pending bit
                     aborts of one queued job, an abort of the tail index,    cleared
                     then eight jobs that wrap the ring
abort_quantizing     six aborts of a d = 128 job with Lk = 320, swept from    abort of an item landed, being read or in
                     the landing of the K item of tile 1, 2 or 3 to the done  the corner turn, items of later tags behind
                     of its V item as timed in a run without an abort, each   it, hang caught by a 50,000-cycle watchdog,
                     with a job queued behind and one after it (both builds)  next jobs bit-exact
abort_quantizing_d64 the same sweep on a job of two heads with d = 64 and     as abort_quantizing
                     Lk = 320 (both builds)
abort_half_landed    aborts with a K or V staging fetch landed from one beat  landing count and V lane maxima of a
                     to all but one, once the job queued behind has its Q     staging slot granted again after a drain,
                     items, read data at 16 bytes per cycle and held at the   next jobs bit-exact
                     memory over most aborts, V of the aborted jobs with
                     sigma 300, for 6 to 10 rounds until a V item has twice
                     taken a slot that an aborted V item left partly landed
                     (both builds)
abort_landing        ten aborts of a d = 128 job with Lk = 320, swept from    abort while a staging fetch lands and while
                     the work of the K item of tile 1, 2 or 3 to the done of  its items are read, next jobs bit-exact
                     its V item as timed in a run without an abort, each with
                     the jobs behind and after it of abort_quantizing (both
                     builds)
abort_job_end        twelve aborts of a d = 128 job with Lq = 512 and Lk =    job-end marker pushed in a drain
                     128 (four cores), four aimed so that the drain bit rises
                     in the cycle after its last slot count add and eight at
                     1 to 3 cycles either side of that cycle. The add is
                     predicted from the done of the last K item and the last
                     beat of the last V item, and the abort is written
                     without a start delay, with no random stalls on the
                     memory and register ports (both builds)
abort_handover_posts eight aborts of a d = 64 job with Lq = 128 and Lk = 512, posts of a committed hand-over pushed in a
                     aimed in the same way at the add of the hand-over of     drain
                     tile 3, three of them at the cycle after it (both
                     builds)
abort_handover       up to eight aborts of a windowed job whose window of     slot count add offered before the drain and
                     (8,8,8) covers 2x2x4 tiles of (4,4,4), each at another   taken in it
                     point among its hits, until two drains have taken an
                     add offered before them
long_query           Lq = 32,768 against Lk = 100                             256 query blocks
long_key             Lk = 32,768 against one query block                      512 tiles in one block
perf                 d = 128, 4,096 tokens, 8 heads, 200-cycle memory, no     target 1
                     stalls
perf_window          16x32x32 grid, (4,4,4) tiles, window (2,4,4), d = 128,   target 2: utilization, ``PERF_RD`` against
                     8 heads, 200-cycle memory, group from the model's best   the minimum and the compulsory bytes, and
                     member                                                   the quantizer's cycles per KV tile
==================== ======================================================== ============================================

``make test-top`` builds the model self-test, the softfloat comparison and the
simulation, and runs every test above except ``long_query``, ``long_key``,
``perf`` and ``perf_window``, which ``make perf`` runs outside CI, and
``options_invalid``. ``make test-top-minimal`` runs smoke, shapes_d64,
corners, errors, threshold, multipass, options_invalid, registers,
descriptor_fields, address_range, the abort and windowed tests marked "both
builds" and the six rotation and V middle tests (rotation_outliers to
rotation_zero) on the build with every option removed,
where the model has no zero detector and address_range and vmid_partial leave
out their windowed jobs. There window_queued_hits, window_reuse, window_cover
and window_abort_misses only check that their windowed jobs complete invalid
and move no data.

Requirements against the tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We checked the tests against the requirements and the Interface section by
reading each test's source. For every behaviour that the two ask the top
level to show, the table names the tests that exercise it and the check they
make.

============================== ========================== ========================================================
behaviour                      tests                      check
============================== ========================== ========================================================
ready and valid stalls on      every test                 AXI protocol checks and the scoreboard run with stalls
every channel, bready and                                 of 15% on AR, AW and W, gaps of 10% on R and B, and 20%
rready stalls                                             on the AXI4-Lite responses
memory latency, jitter and     reorder_d64, random_jobs,  bit-exact output at caps of 8 to 32 bytes per cycle and
bandwidth caps                 lengths, window_mixed      latencies of 20 to 700 cycles
read responses out of order    every test, random_jobs    interleaving is off in some jobs of random_jobs
and interleaved
random initial state           every test                 ``+verilator+rand+reset+2``, and smoke and registers
                                                          fail on a checker firing from the first edge
outputs low in reset, first    reset, reset_writes,       every ``valid``, ``ready`` and ``irq`` checked low in
access on the fourth edge      abort_reset                every reset cycle, edge count of the first read
reset with reads, writes and   reset, reset_writes,       register values after reset, then jobs bit-exact
records in flight              abort_reset
read bus error on Q, K or V    errors, bus_errors,        record status 2, ``ERR_STATUS[3]``, ``IRQ_STATUS[3]``,
                               abort_fence                ring keeps running
write bus error on output rows bus_errors                 as for reads, with SLVERR and DECERR
EXOKAY counted as an error     bus_exokay                 status 2, fetch and record halts
descriptor fetch error on      ring_halt, bus_errors      halt, ``RING_HEAD`` on the failed descriptor,
either beat                                               ``ERR_STATUS[0]``, restart
record write error and         ring_halt, record_errors,  ``FAILED_RECORD``, per-tag entries, W1C, ``RING_HEAD``,
failed-record registers        bus_errors                 restart without a rerun
drain state and                bus_errors                 ``STATUS.draining`` seen, then ``STATUS`` reads 2 at the
``CTRL.enable`` cleared in a                              halt
drain
ring wrap                      shapes_d64, random_jobs,   records of every index in ring order
                               ring_control, abort_edges
fences                         fence, random_jobs,        the fenced job reads its Q from the output of the job
                               window_mixed, abort_fence  before it
invalid value of every         errors, descriptor_fields, record status 1, no data moved, ``ERR_STATUS[2]``, model
descriptor field               options_invalid            agrees on each rule
unlisted bits and dense-mode   descriptor_fields          jobs run bit-exact
window fields ignored
softmax scale field            random_jobs,               large and small scales bit-exact, -0, subnormal,
                               descriptor_fields,         negative and non-finite scales invalid
                               scale_corners
register reset values, RO      smoke, registers           read back against the Registers table
fields, strobes, unlisted bits
ring registers and ``CTRL``    smoke, registers,          size limits, tail modulo, idle-only size writes, size 0,
                               ring_control               fetch stop, restart ignored
interrupt level                smoke, registers           a rise of ``irq`` for each enabled status bit, none for
                                                          a disabled one
performance counters           most tests                 ``PERF_RD``, ``PERF_WR`` and ``PERF_BUSY`` against the
                                                          monitor
non-finite inputs and overflow cross_inf, overflow        record bit 8, ``ERR_STATUS[4]``, NaN rows
requirement corner cases       corners, shapes_d64,       all-equal group, max jump in the last tile, odd head
                               window_edges,              count at d = 64, grid below the window, abort with DMA
                               abort_inflight             in flight
windowed shapes and key sets   window tests, int8_window, bit-exact output and every query row's key set against
                               abort_window               the model and NumPy
INT8 output                    int8_output, int8_window   codes, scales, padding and untouched bytes
abort                          abort tests, abort_edges   status 3 or the job's own status, drain, ignored
                                                          indices, tag reuse
tensors at the top of the      address_wrap,              a tensor ending at 2^40 - 1 runs bit-exact, and one a
40-bit address space           address_range              step past by its base, head stride or length completes
                                                          with status 1, ``ERR_STATUS[2]`` and ``IRQ_STATUS[2]``,
                                                          moves no data and lets the next job run bit-exact
minimal build rejects the      options_invalid, errors,   status 1 without data, ``BUILD`` and ``ZERO_THRESHOLD``
options                        smoke                      values
============================== ========================== ========================================================

The audit added registers, ring_control, bus_errors, bus_exokay,
descriptor_fields, scale_corners, reset_writes, address_wrap and abort_edges.
Before them no test gave an error response to an output write, a DECERR or
EXOKAY response, or an error on the second beat of a descriptor fetch. No test
used an invalid Q or V base, a length above 32,768, unlisted descriptor bits,
a negative or -0 softmax scale, a reset with writes in flight or a tensor past
the top of the address space, and the register rules were checked for a few
registers only.

Some rules of the Interface section are not exercised at the ports:

* a W1C write and a new set of the same bit in one cycle, which the ports
  cannot force;
* a second AXI4-Lite write offered while a ``B`` response waits, and the
  two-cycle minimum read latency, because the driver makes one access at a
  time and does not time its reads;
* ``RING_BASE`` or ``COMP_BASE`` written while busy and ``RING_TAIL`` moved
  backwards, whose outcome depends on which fetches were already issued;
* a bus error or non-finite report for a tag with no job, which no port
  stimulus can produce;
* a register access presented while ``rst_n`` is low, because the driver
  starts its accesses after reset.

Faults found by the audit
~~~~~~~~~~~~~~~~~~~~~~~~~

Three of the new tests failed on the first run, and each was fixed.

* bus_exokay. An EXOKAY response (``rresp`` or ``bresp`` of 1) on a Q read
  beat, an output write, both beats of the descriptor fetch at ring index 2
  and the record write of ring index 4. The Interface section counts any
  response other than ``OKAY`` as an error, but the DMA took only
  ``resp[1]`` as an error, so both records had status 0 and the ring never
  halted. The DMA now compares the response with ``OKAY``.
* scale_corners. Softmax scale fields of -0, 0x00000001, -0.04 and -4.0 were
  used as given. Every output row and record matched the model, but the RFU
  checker's ``a_rescale_at_most_one`` fired 1,839 times. With -0 or a
  subnormal scale ``alpha`` is 0, so the first tile's factor ``E(-inf)`` is
  NaN, and a negative scale gives factors above 1 whenever the row maximum
  rises. The Descriptor section now makes a scale other than 0 that is
  negative, subnormal, infinite or NaN invalid, and the test checks that
  these descriptors complete with status 1 and that 2^-126 and 4.0 run
  bit-exact.
* address_wrap. Q and O bases whose second head starts at 0x8000 and 0 after
  the wrap, and a K tensor whose rows from 64 on wrap to address 0. The
  output and the key sets matched the model, but the tile manager checker's
  ``a_read_in_tensor`` fired 4 times, because it compared addresses without
  the modulo 2^40 of the Descriptor section. The checker now takes the
  offset modulo 2^40.

The quantizer's throughput in ``perf_window`` is its service time per KV
tile: for each K or V work item in done order, the cycles from the later of
its last landed beat and the previous item's done to its own done, summed
over the job and divided by the number of KV tiles. Time spent waiting for
data is not counted. The test fails when it is above 1,024 cycles, when the
utilization is below 80%, or when ``PERF_RD`` (less the descriptor fetch) is
above 1.15 times the model's minimum.

Error bound
-----------

``make error-bound`` runs the input generator of the Error bound section
(and i.i.d. Gaussian inputs beside it) through the bit-exact model, and
compares each head with FP32 attention in onnxruntime (Transpose, MatMul, Mul
by ``1/sqrt(d)``, Softmax, MatMul) on the same BF16 inputs. The error of a
head is ``||model - ref||_2 / ||ref||_2``. The top-level ``generator`` test
runs two heads of the same inputs through the RTL bit-exact, which ties the
figures below to the design.

Results
-------

Model
~~~~~

``make test-model`` (part of ``make test-top``) passes. The self-test checks
the primitives on edge operands, the reciprocal against division (at most 4
ulp over [1, 2)), and ``E`` on every BF16 argument in [-64, 0], whose worst
error is 0.195% against the 0.5% target (target 4). The softfloat comparison
runs 931,077 ``mul``, ``add``, ``sub``, ``bf16`` and ``rint`` cases, edge
operands and random ones aimed at cancellation and at the 2^-126 boundary,
with no mismatch.

Top level
~~~~~~~~~

``make test-top`` on the default build, seed 1. Every test passes, and no
checker assertion fires.

============== ========= ============ ==============================================
test           cycles    cycles/s     note
============== ========= ============ ==============================================
smoke          12,190    6,319
shapes_d128    142,603   6,435
shapes_d64     156,901   6,041
corners        82,081    6,628
cross_inf      114,248   6,994
overflow       114,244   7,325        NaN rows as the Numerics section defines them
multipass      88,949    7,167
reorder_d64    94,658    8,494
errors         87,739    7,348
threshold      78,003    8,178
fence          52,922    7,969
ring_halt      72,932    8,290
reset          31,815    7,207        first transfer on the fourth rising edge
lengths        311,590   8,156
generator      198,393   7,611        bit-exact on the error-bound inputs
random_jobs    266,613   8,215
============== ========= ============ ==============================================

The tests take about four minutes and the Verilator build about six on two
cores. The rate includes the harness and the model, which computes each
job's expected output when it is submitted. Every test with traffic
cross-checked ``PERF_RD``, ``PERF_WR`` and ``PERF_BUSY`` against the monitor.
Seeds 2 and 3 of shapes_d128, shapes_d64, reorder_d64, multipass, errors,
ring_halt and corners pass as well.

Earlier runs failed three tests, and each was settled in the specification:
``BUILD`` reads 0x47 because bits [7:4] hold the number of job tags, the
first AXI4-Lite transfer after reset completes on the fourth rising edge,
and ``E`` of a NaN argument is the canonical NaN (the overflow test had
shown zeros and a firing RFU checker before the RTL followed).

``make test-top-minimal`` passes smoke, shapes_d64, corners, errors,
threshold and multipass on the build with every option removed, where the
model has no zero detector.

The tests added by the audit ran in ``make test-top`` (seed 1) on a machine
shared at a load average of about 22, where the simulation ran at about 1,000
cycles per second instead of the 6,000 to 8,000 above. Every one stays under
140,000 cycles, so under 30 seconds on a quiet machine.

================= ========= ======== =========================================
test              cycles    time (s) result
================= ========= ======== =========================================
registers         2,196     2.9      pass
ring_control      77,938    78.7     pass
bus_errors        95,598    99.3     pass
bus_exokay        30,211    76.5     pass (failed before the DMA fix)
descriptor_fields 81,879    84.7     pass
scale_corners     37,404    81.0     pass (failed before the scale rule)
reset_writes      29,399    24.9     pass
address_wrap      26,422    65.1     pass (failed before the checker fix)
abort_edges       71,482    38.6     pass
================= ========= ======== =========================================

The bus_exokay, scale_corners and address_wrap rows come from the rerun after
their fixes, on the test build with coverage at a load average of about 30.

``make test-top-minimal`` also passes registers (2,196 cycles) and
descriptor_fields (76,486 cycles), and ``make test-top`` passes every other
test of its list.

The windowed, INT8-output and abort tests were written from the
specification before the RTL of these features. On the integrated RTL the
six windowed tests and the two INT8-output tests pass bit-exact, with the
key set of every query row checked against the model and NumPy. The seven
abort tests pass (``make test-top``), including abort_window and the tests
that abort a started job with reads and writes in flight. Two of their
first failures were settled in the testbench. The stream monitor flagged a
read or post of a draining tag that had been offered before the drain began
and was taken afterwards, which the drain protocol allows because an item is
held by its sender until its handshake, so the monitor now accepts such an
item. The command checker's fence assertion counted only completed jobs, and
it now also accepts a job whose drain has ended.

Every abort test also makes the checks below, and ``cit_drain_checker``
asserts the drain at the unit boundaries in every top-level test.

* Each job of the test has a record, and its output tensor is the same at the
  end of the test as at its record's write response.
* After the last record, ``STATUS`` reads 0, ``RING_HEAD`` equals
  ``RING_TAIL`` and the manager port has no read or write outstanding. Slot,
  refcount and DMA tracker occupancy have no register, so they are checked
  only through the jobs that follow.
* Four dense jobs run bit-exact after every drain has ended, so each job tag
  and its slots are used again.
* Once a unit reports a tag drained, and while ``cmd_unit_drain`` holds it,
  the tile manager hands over no read, work item or post of the tag, a core
  hands over no write beat or job end of it, and the quantizer reports no
  non-finite input of it.
* In the same window the quantizer writes no Q or KV slot last named by work
  of the tag, and the DMA lands no beat in a staging slot last named by a read
  of the tag, because neither stream carries a tag.
* While ``dma_cmd_rd_idle`` or ``dma_cmd_wr_idle`` of a draining tag has been
  high for two cycles, the DMA reports no read or write bus error of it.
* ``stmu_cmd_drained`` of a draining tag is high only while the quantizer, the
  DMA reads and every core report the tag drained.
* A record of a draining tag is handed to the DMA only after
  ``stmu_cmd_drained`` and ``dma_cmd_wr_idle`` were high together, with
  ``dma_cmd_wr_idle`` still high, and it carries status 3.
* From that record until the tag is given to a new job, no write beat, read,
  work item or post of the tag is handed over, so no write of the job can
  reach the manager port after its record. The AXI IDs carry no specified job
  tag, so this is checked at the DMA's inputs.
* Cover points record that a drain started, met outstanding reads and writes,
  reached ``stmu_cmd_drained``, wrote its record and saw its tag reused.

``make perf`` runs the long tests and targets 1 and 2. On this release the
target-1 test measured 97.02% (8,646,648 busy cycles, bit-exact, 2,439 cycles per second with the stream monitor), and the
long tests were not rerun. The figures below were measured before this
release's changes to the cores and the tile manager:

============== ========= ============ ==============================================
test           cycles    cycles/s     note
============== ========= ============ ==============================================
long_query     491,020   6,542        Lq = 32,768, Lk = 100
long_key       1,054,360 8,110        Lk = 32,768, one query block
perf           8,648,481 5,995        utilization 97.00% (target 90%)
============== ========= ============ ==============================================

In the perf run ``PERF_MAC`` is 33,554,432, exactly 8 heads x 8 passes x 4
cores x 64 tiles x 2,048 MAC cycles per tile, and ``PERF_BUSY`` is
8,648,347, so the utilization ``PERF_MAC / (4 x PERF_BUSY)`` is 97.00%. A
job of one pass alone (one head, 512 queries, 4,096 keys) takes 144,859 busy
cycles (90.5%, as its start and drain are not hidden behind other passes)
and simulates at about 6,600 cycles per second.

Target 2
~~~~~~~~

Target 2 is measured with 8 heads (``make perf``, test ``perf_window``) and,
for quicker runs, with one head (``CIT_PERF_HEADS=1``). The model's best
member is the 1x4x2 group, with 844 KV misses per unit. The 8-head run on
the RTL of 4b3b0a5 took 18,676,862 busy cycles in 77 minutes (4,065 cycles
per second on a machine shared with other runs):

=========================== ================ ============================================
figure                      8 heads          target
=========================== ================ ============================================
utilization                 89.83%           at least 80%
``PERF_RD`` less descriptor 272,629,760      at most 1.15 times the minimum (260,046,848),
                            bytes, 1.0484    compulsory 100,663,296
quantizer service           1,205.7 cycles   at most 1,024 cycles per KV tile
=========================== ================ ============================================

It is bit-exact and the key sets of its 131,072 query rows match. Of its K
and V items 8,370 queued behind the one ahead at 532.0 cycles each and 6,222
started cold at 698.1 cycles each. The one-head figures follow.

=========================== ================ ============================================
figure                      one head         target
=========================== ================ ============================================
utilization                 89.52%           at least 80%
``PERF_RD`` less descriptor 34,078,720 bytes at most 1.15 times the minimum (32,505,856),
                                             compulsory 12,582,912
quantizer service           1,206.1 cycles   at most 1,024 cycles per KV tile
=========================== ================ ============================================

The run took 2,342,683 busy cycles on the RTL with the KV reserve, the
quantizer's share of the buffer banks and 32 issued fetches in the post
stage. It is bit-exact and the key sets of its 16,384 query rows match. The
bytes are 1.0484 times the minimum, which is what the reserve costs in the
tile manager's timed model as well. The test fails on the quantizer's
service alone. In the job, 1,032 K and V items queued behind the one ahead
took 528.8 cycles each and 792 items started cold at 699.8 cycles each. The
figures before this round were 73.48%, the bytes at the minimum and 1,243.7
cycles per KV tile (73.00% and 1,349.3 before the quantizer rework).

A cold item is charged from its last landed beat, and it issues its first read
only then, because an item reads its staging tile after the whole tile has
landed (Microarchitecture, Quantizer). It therefore costs its 512 reads and
its pipeline tail, at least 512 cycles, and with 792 cold items no change
inside the quantizer meets the budget: at 512 cycles for every item the floor
is 1,024.0 cycles per tile, and with the measured 528.8 per queued item it is
1,043. The items start cold because the quantizer has slack: the service of
the job's items adds up to 1,099,964 cycles, 47% of the busy cycles, and in
the rest it waits for the landing of the next tile. Reading behind the landing
count would overlap a cold item's reads with its landing, but a tile's bursts
may return in any order across AXI IDs (Interface), so its beats may not land
in row order, and the quantizer's drops rely on an item issuing no read before
its tile has landed (Drops by job tag), so it changes the landing and drain
protocol and was not made.

The quantizer's service time per KV tile is, for each K or V work item in
done order, the cycles from the later of its last landed beat and the
previous item's done to its own done, summed over the job and divided by the
number of KV tiles. Time spent waiting for data is not counted. The test
fails when it is above 1,024 cycles, when the utilization is below 80%, or
when ``PERF_RD`` (less the descriptor fetch) is above 1.15 times the model's
minimum.

Quantizer
^^^^^^^^^

Before the rework a queued item took 698 cycles for its 512 reads, because a
V item prepared its scales one lane per cycle before its reads and drained
the corner turn after them, and the next item waited for both. The quantizer
now prepares V scales four lanes per step into one of two scale stores while
the item ahead reads, and the next item takes the read sequencer in the cycle
of the last read (Microarchitecture, Quantizer). ``make test-kvq`` streams
K and V items at d = 64 and 128 with every group size and masked rows and
lanes, at read latencies of 4, 5 and 6, and fails on these service times:

===================================== ============ ================= =========
stream                                new RTL      RTL before rework limit
===================================== ============ ================= =========
every tile landed ahead (per KV tile) 1,023.5      1,023.5           1,024
per queued item                       511.8        not measured      528
tile landing while the item ahead     1,061.3      1,272.0 (fails)   1,088
reads (per KV tile)
===================================== ============ ================= =========

The second stream is the one the job sees, because tiles land just in time.
A V item whose tile lands after its K item is done costs its start and the K
item's pipeline tail, and its reads cannot start before its tile has landed,
so the quantizer alone stays above 1,024 cycles per tile in that case.

Tile manager
^^^^^^^^^^^^

On a 4x32x32 grid (member 1x2x4, all four cores) utilization was 89.41% and
each core lost about 31,000 cycles, about 20,000 of them with no post queued,
mostly while the oldest post waited for its quantizer done messages. We took
the fetch queue of the post stage as the limit and deepened it from four to
32 issued fetches. That gave 90.05% on the 4x32x32 grid with the bytes at the
minimum, but on the full pattern of ``window_244`` a resident tile was posted
again for the next group before the cores had read its earlier posts, so the
slot count (at most 7) overflowed and the output was wrong. The residency
stage now holds such a hit back until the slot count has room
(Microarchitecture, Tile manager), and the queue is at 32. The tile
manager's checker asserts that the counts added to a KV slot since it was
last at zero never exceed 7 (``a_count_room``), which bounds the slot count
whatever the cores do. It also asserts that the idle flag of a KV slot is
low in the cycle after an add (``a_idle_after_add``), which the residency
stage's zero test relies on.

The timed cases of the tile manager's unit testbench (``tb_stmu.cpp``) model
the quantizer, memory and cores by their service times. ``timed_4x32x32``
runs in ``make test-stmu``, and ``timed_16x32x32`` only when named
(``make test-stmu STMU_CASE=timed_16x32x32``). Like every case, each fails
above 1.15 times the byte minimum, and each prints the utilization, the DRAM bytes over
the optimal replay through all 30 KV slots, and the cycles in which the
residency stage waits for a victim or for count room and issue waits for a
KV slot. Before the reserve it gave 75.87% on the target grid against 73.48%
measured at top level, and the residency stage waited for a victim in about
90% of the cycles, until every core had copied it. With 28 entries over the
30 KV slots and two release records (Microarchitecture, Lookahead):

============ =========== ========== ===================== ==================
grid         utilization byte ratio residency waits for   issue waits for a
                                    a victim              KV slot
============ =========== ========== ===================== ==================
16x32x32     91.38%      1.0484     1,458,245 of          1,455,817 cycles
                                    2,294,900 cycles
4x32x32      97.08%      1.0404     70,158 of 270,024     102,621 cycles
                                    cycles
============ =========== ========== ===================== ==================

The victim waits now follow the allocation waits. Every KV slot is held by
an entry, a release record or a victim that the cores still read, and in
1,214,014 of the 1,458,245 waiting cycles on the target grid the chosen
victim is a tile just missed whose own slot is not yet granted. The
top-level figure of this RTL is not yet measured.

Error bound
~~~~~~~~~~~

``make error-bound``, per-head relative RMS error in percent over 8 heads of
1,536 tokens, with the built scheme (rotation of Q and K, V group middles).
The plain scheme of earlier releases is given beside it, measured by the same
run (Error bound, Measurement):

=========== ==== ==== ============ ============
inputs      d    g    built max    plain max
=========== ==== ==== ============ ============
video-like  64   32   5.16         7.18
video-like  64   64   5.65         8.06
video-like  64   128  5.65         8.06
video-like  128  32   4.38         5.99
video-like  128  64   4.83         6.75
video-like  128  128  4.99         7.40
=========== ==== ==== ============ ============

**Target 3 (at most 3% per head) is missed in every configuration on the
video-like inputs**, with the worst head at 5.65%. The built figures equal
those of the fixed-point NumPy pre-check of the Error bound section, which is
an independent check of the model's rotation, middles and combine order.

Mutants
-------

``dv/mutants.tsv`` holds the deliberate test bugs, one line each, drawn with
``shuf`` by ``scripts/mutants.py draw``. Each row takes the first matching
fault of a fixed operator list and names the test that must catch it. Each is
applied to a copy of the RTL, never to the product. A mutant counts as killed
only when its test fails, and the testbench's watchdog is a failure. A build
error or a wall-clock time-out is not a kill. ``make mutants`` runs every row
in CI and writes each verdict to ``dv/mutant_results.tsv``. Rows are only
added, and a row leaves the table only when it does not build or its line is
gone.

The first draw took 30 lines across the units, 15 in control logic and 15 in
the datapath. Units that arrived later get rows from a draw over their own
files (``draw --unit --files``, with ``--match`` to keep only the lines of one
function in a shared file). Such a draw takes only lines whose text is unique
in their file, because some of these files are still being edited, and a
row whose line moves is planted at the nearest line of the same text.
The later draw added eight rows, four in control logic and four in the
datapath:

==================== ============================================== ====== ========== ==================
unit                 files                                          rows   logic      catching test
==================== ============================================== ====== ========== ==================
windowed traversal   ``cit_stmu_wtrav.sv``                          M31,   control    ``test-stmu``
                                                                    M32
abort drain          ``cit_cmd_abort.sv``, and the lines of         M33,   control    ``top:smoke``
                     ``cit_cmd_track.sv`` that name a drain or an   M34
                     abort
INT8 output          ``cit_post_quant.sv``, ``cit_post_scale.sv``   M35 to datapath   ``test-post``
                                                                    M38
quantizer rework,    ``cit_kvq_rotate*.sv``, ``cit_kvq_vmid.sv``,   M39 to datapath   ``test-kvq``
rotation, V middles  ``cit_kvq_read.sv``, ``cit_kvq_work.sv``,      M44
                     ``cit_kvq_write.sv``, ``cit_kvq_land.sv``
PV middle terms      ``cit_fmcu_mid.sv``                            M45    datapath   ``test-fmcu``
P code sums          the lines of ``cit_pquant.sv`` that name a     M46    datapath   ``test-pquant``
                     sum
==================== ============================================== ====== ========== ==================

How a row runs:

* A row of a unit with its own testbench (DMA, FP32 primitives, RFU, tile
  manager, Post) runs its unit test (``test-dma``, ``test-fp``, ``test-rfu``,
  ``test-stmu``, ``test-post``) in a copy of the repository. The build check
  before it elaborates the mutated module alone with Verilator, which takes
  about 2 seconds instead of 30 for the whole block.
* A row of a unit tested only at the top level runs one top-level CI test,
  named in the table as ``top:<test>``, with ``+seed=1`` and
  ``+verilator+rand+reset+2``. ``scripts/mutants.py choose`` picks it as the
  quickest test that kills the row, trying the tests in the order of their
  run time on the unmutated model (or in an order given with ``--order``).

A top-level row needs its own Verilator model. The script verilates the
mutated RTL with the options of the test build with coverage (read from
``dv/tb/top.mk``), copies only the C++ files whose text changed into a copy
of that build's object folder, and lets make recompile those. The test build
compiles every split file on its own (no output groups) for this reason, and
``make mutants`` reuses its object folder instead of building a third
top-level model. A fault that changes the model's members, such as an
inverted reset, changes its header and so recompiles every fast-path file.
Run with ``MUTANT_UNITS``, the script builds the same model itself. The
harness never clears a failure, so a top-level test is stopped at its first
``FAIL`` line instead of running on to its watchdog.

Results
~~~~~~~

The verdicts of M01 to M30 in ``dv/mutant_results.tsv`` were written by the
``make mutants`` run of the last CI rehearsal, before the mutants reused the
test build. It killed all 29 rows:

* the 11 unit-test rows: M05, M07, M09, M11, M14 and M15 by ``test-dma``,
  M17 and M20 by ``test-fp``, M18, M23 and M29 by ``test-rfu``.
* the 18 top-level rows, each by ``smoke``, in 63 to 365 seconds with its
  build.

M09's statement was rewritten when the DMA gained its drain, so the row was
re-pointed at the new read-step statement with the same fault (``&&`` to
``||`` between the AR queue's ready and a free read ID). M03 was removed,
because its line no longer exists.

The eight rows of the later draw ran against their catching tests on the
shared machine, two at a time:

* M31 and M32 (windowed traversal) are killed by ``test-stmu``, where the
  tile manager's checker fires (a windowed read outside its tensor for M31,
  a job end posted inside a query block for M32).
* M35, M36 and M37 (INT8 output) are killed by ``test-post`` with write data
  mismatches.
* M33 and M34 (abort drain) are killed by ``smoke``, the first test that
  ``choose`` tried: the fault aborts every live job, so the smoke jobs end
  with the wrong record status. Each changes the numbering of Verilator's
  temporaries and the model's header, so 44 and 46 C++ files changed and the
  whole model was recompiled.
* M38 is killed by ``test-post`` in its reset case (141 s for the row). It
  resets ``round_valid_q`` of the scale path to 1, so one scale completion
  with the side fields left in ``round_side_q`` reaches the scale tables a
  reciprocal latency after the reset. Its table write is overwritten before
  any read. When it names chunk 3 of a buffer whose fill has started in
  those first cycles, though, that buffer's row count runs one ahead and the
  last row's scales are read before they are written. No top-level job
  reaches Post that early. The reset case of the Post unit test runs an INT8
  block for 1 to 16 row groups, resets Post 0, 3 or 20 cycles after the last
  write, offers the next INT8 block 0 to 12 cycles after the reset and checks
  every row of it against the model (336 cases). Under M38, 141 cases fail
  with write data mismatches, every one with an odd count of row groups
  before the reset and the next block offered at most 8 cycles after it.
* M26 (the quantizer's inverse-RAM read enable widened from V words taken to
  every word) survived ``top:smoke`` in the last rehearsal. Since the V
  middles, the lanes take the inverse entry in the cycle after its read, so
  the extra reads change no result. The checker now asserts that the
  inverse and middle RAMs are read only for a V word taken, which holds
  their read power to V words and fails on the first Q or K word under M26.
  The row has not been run again since.
* M41 (a quantizer drop allowed in the cycle that another item pushes its
  staging decrement) is killed by the drop sweep stream of ``test-kvq`` in
  429 seconds. At read latency 4 the drain whose first allowed drop meets
  the decrement push of the item ahead loses that decrement.

A waived row names ``waived`` as its test and is not run, and the run script
refuses a table with more than two waived rows.

Formal proofs
-------------

``make formal`` runs the proofs of ``dv/formal/README.rst``, which gives
their environments, properties and limits. The scheduler proofs read the
assertions of the bound checker ``cit_sas_order_checker``, the same ones
that every top-level build runs, on a staged package with 2 DPUs, one row
group per query half, 2 beats per operation and an FMCU latency of 2, with
abort drains as free inputs.

======================= ============== ========================== ====== ========
make target             properties     mode                       result time (s)
======================= ============== ========================== ====== ========
``formal-sas_issue``    7              unbounded (abc pdr)        pass   6
``formal-sas_dispatch`` 8              unbounded (abc pdr)        pass   22
``formal-sas_buffers``  13, and 13     unbounded (k-induction,    pass   211
                        invariants     depth 12)
``formal-sas_cover``    8 covers       cover, depth 28            pass   54
======================= ============== ========================== ====== ========

* Beats leave in dispatch order, and every beat multiplies the stationary
  rows and scales loaded for its own operation, for any operation stream.
* QK and PV row groups of each tile issue in tile-tag order over the halves
  the tile serves, drops under a drain included, for any credit, buffer and
  issue timing.
* The reuse of Q, K, V and P buffers, the operand buffers read by each
  operation and the block-end mark hold for every trace length at the
  reduced size, by k-induction with invariants that the bound checker also
  runs in every top-level simulation. The cover task reaches PV passes and
  drops before, during and after a pass, and a PV retirement that frees V
  and P at step 27.

The times are wall-clock at a load average of about 27 to 31. At the full
size these properties are checked only in simulation.

The second numerics invariant is asserted by the RFU checker in every
top-level build: the running maximum never falls (``a_max_never_falls``) and
every rescale factor that is not from a NaN maximum is at most 1 and not
negative. The cover points ``max_rises_c`` and ``rescale_below_one_c`` count
the cases where the maximum rises and the factor is below 1, so ``make
coverage`` fails if the tests stop exercising them.

CI step times
-------------

``.ci/run`` runs every check in one ``make -j 8`` on the CI machine (8 cores,
24 GB), so that no step waits for another that has cores to spare. Make stops
at the first failure, and ``.ci/run`` prints the time of the whole pass.

What waits for what
~~~~~~~~~~~~~~~~~~~

The make graph has three long chains and a set of short independent steps:

* the top-level build with coverage (Verilator on one core, then 130 split
  files), then the 53 top-level tests six at a time, then the coverage merge.
  The tests also wait for the Python venv and the generator case, which finish
  well before the build.
* the same build, then the 45 mutant rows, six at a time.
  Only the top-level rows use the build, but the script starts after it.
* the minimal build, then its 20 tests six at a time.
* lint, elaboration, the unit tests and their coverage builds, the proofs and
  the error bound, each a few minutes at most (the longest proof,
  ``formal-sas_buffers``, about 210 seconds).

The first chain is the critical one. Its length on an idle machine is about
750 seconds: about 250 for the build on 5 cores (60 seconds of Verilator on
one core, 680 seconds of compilation), about 450 for window_edges, the
longest test (546,000 cycles with its key-set script), and the merge. The
pass as a whole is longer, because the three chains and the short steps need
more processor time than 8 cores give in 750 seconds. It is therefore bound
by processor time, and the changes below reduce that time first.

Measured figures
~~~~~~~~~~~~~~~~

Wall-clock times on the shared machine are several times those of CI, so we
compare processor time (user plus system) wherever we have it. Cycle counts
do not depend on the load at all. ``make test-top`` and ``make
test-top-minimal`` now print each test's wall-clock and processor seconds
and the processor total of the list.

==================== ========== ==========================================================
value                kind       figure
==================== ========== ==========================================================
2,793 s              wall       last CI rehearsal (``.ci/run`` on the shared machine)
16,801 s             CPU        the same run (16,357 s user, 444 s system)
743 s                CPU        top-level build with coverage, 2 compile jobs (Verilator
                                61 s)
2,253 s              wall       the same build at a load average of about 27
6,753,207            cycles     the 52 top-level tests of the build with coverage
1,908,428            cycles     the 19 tests of the minimal build
1,127 to 1,297       cycles per abort_queue, abort_fence, abort_edges and abort_half_landed
                     CPU second on the build with coverage
95 s                 CPU        ``make test-kvq KVQ_LATENCIES=4`` from a clean build
30 s                 CPU        ``make test-pquant`` from a clean build
174 s                CPU        ``make test-stmu`` from a clean build
25 s                 CPU        the Verilator runtime files, which every top-level mutant
                                row recompiled
17 s and 5.7 s       CPU        one 1.7 MB split file at -O1 and at -O0
==================== ========== ==========================================================

In the rehearsal, eight top-level mutant rows (M04, M16, M19, M21, M25, M27,
M28 and M30) ran smoke to its 200,000-cycle watchdog, because the fault hangs
the block, and took 600 to 750 seconds each. Three rows (M02, M33 and M34)
change the model's header and recompiled all 130 files, and M33 and M34 took
about 1,000 seconds each. Both started last, since the rows ran in table
order. The three long abort tests took 191,000 to 315,000 cycles in each build.

Changes
~~~~~~~

* abort_quantizing is split into one test per target shape
  (abort_quantizing and abort_quantizing_d64), so the two sweeps run side by
  side. abort_landing sweeps a job of five KV tiles instead of twelve, with
  the smaller jobs behind and after it of abort_quantizing. The sweeps still
  cover the K and V items of tiles 1 to 3, and every test of both lists is
  kept. In the rehearsal below every one of them passed in both builds, and
  M33 and M34 were killed.
* The tests start longest first by their processor time, window_edges first.
* The two top-level builds compile on cores of their own in CI, 5 for the
  build with coverage and 3 for the minimal build.
* Mutant rows start longest first by their last recorded time.
* Eleven rows that ran smoke now run their unit's test, which kills each of
  them: M08 with ``test-stmu``, M16 and M22 with ``test-pquant``, and M19,
  M21, M24 to M28 and M30 with ``test-kvq`` at the shipped read latency alone
  (``KVQ_LATENCIES=4``). M39, M40 and M42 to M44 also run ``test-kvq`` at that
  latency alone, which builds one model instead of three. M26, which survived
  smoke in the rehearsal, is killed by the checker of ``test-kvq``.
* A top-level row keeps the top makefile of the test build. The copy made in
  the row's folder names the source folders by another relative path, so it
  always differed and made every row recompile the Verilator runtime.
* A row whose fault changes the model's header compiles its evaluation code at
  -O0. Such rows fail smoke at its first jobs, where the slower model costs
  little. The rehearsal below ran both on every top-level row. The eleven re-pointed rows, M39, M40 and M42 to M44 were run with the
  new script and every one was killed.

Estimate
~~~~~~~~

The estimate below was made before the new ``.ci/run`` ran. It takes the
earlier rehearsal's 16,800 CPU seconds and removes what the changes save, row by row:

================ =================================================================
CPU saved (s)    change
================ =================================================================
about 1,580      eleven top-level rows to unit tests (about 2,640 before, 1,060
                 after)
about 800        M39, M40 and M42 to M44 on one kvq model instead of three
about 225        runtime not recompiled in the nine remaining top-level rows
about 1,050      -O0 evaluation code in M02, M33 and M34
about 125        shorter abort_landing in both builds (not yet measured)
================ =================================================================

That leaves about 13,000 CPU seconds, or 1,630 seconds on 8 cores if they
never idle. If the last CI run (2,404 seconds on an idle machine) used the
rehearsal's processor time, it kept its cores about 87% busy, with M33 and M34
running nearly alone at the end. With the longest rows and tests started
first we expect 87% to 90%, so the pass should take about 1,800 to 1,900
seconds, about half an hour. The critical chain (about 750 seconds) is not
the limit. A new test or mutant row adds about its own processor time divided
by eight.

The new ``.ci/run`` was then rehearsed on a clean clone, on the shared machine
at a load average of 9 to 35 with layout and synthesis runs beside it. It
passed every step in 3,298 seconds of wall time and used 12,671 processor
seconds (12,210 user, 460 system), against the 16,800 of the rehearsal
before the changes. The 53 top-level tests of the build with coverage took
3,845 processor seconds and the 20 of the minimal build 678, all 45 mutant
rows were killed, and coverage stayed at 99.1% of lines and 98.1% of
branches. At the estimate's 87% to 90% busy cores, 12,671 processor seconds
take 1,760 to 1,820 seconds on 8 idle cores. That figure is an estimate, and
the CI run on an idle machine gives the measured one.

Open questions on the specification
-----------------------------------

We took the following readings where the specification is silent.

* ``rint`` of an infinity is not defined, but it is never reached: the
  Numerics section codes every masked or non-finite element to 0, P included
  (a P value could only be +inf with a negative softmax scale, which makes
  the descriptor invalid).
* The non-finite bit of a record with status bus error is not checked,
  because the data of the failed burst is not defined. The output rows of
  such a job are checked only for staying inside the job's output rows.
* ``PERF_BUSY`` follows ``STATUS.busy``, whose start and end the testbench
  cannot see exactly, so the test checks it between bounds.
* Clearing ``CTRL.enable`` stops the fetch of new descriptors, but no bound is
  given for a fetch the block had already requested. In ring_control the
  third descriptor's read reached the port 325 cycles after the write's
  response, so the test checks the number fetched (at most two ahead of the
  job being handed over) and not the time.
* The error-bound generator leaves the kernel radius and the order of the
  random draws open. We truncate at three sigma and draw per head the shared
  field, the V field, then noise, gain and offset for Q, K and V in turn.
  With these choices the figures match the float pre-check to the second
  decimal.
