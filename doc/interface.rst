Interface
=========

Cittern-NPU is programmed through a ring of 64-byte job descriptors in
memory. Software writes descriptors, then writes the ring tail register. The
block fetches each descriptor over its AXI4 manager port, runs the job, and
writes a 32-byte completion record into a completion area with the same
index. A level interrupt tells software that records have landed.

Ports
-----

One clock and one reset serve the whole block.

================== ====== ======= =================================================
port               dir    width   meaning
================== ====== ======= =================================================
``clk``            in     1       clock, 400 MHz target
``rst_n``          in     1       asynchronous reset, active low
``s_axil_aw*``     in/out         AXI4-Lite write address (``awaddr`` 12 bits, ``awprot``)
``s_axil_w*``      in/out         AXI4-Lite write data (``wdata`` 32, ``wstrb`` 4)
``s_axil_b*``      in/out         AXI4-Lite write response (``bresp``)
``s_axil_ar*``     in/out         AXI4-Lite read address (``araddr`` 12 bits, ``arprot``)
``s_axil_r*``      in/out         AXI4-Lite read data (``rdata`` 32, ``rresp``)
``m_axi_aw*``      out/in         AXI4 write address (``awid`` 6, ``awaddr`` 40, ``awlen``, ``awsize``, ``awburst``, ``awcache``, ``awprot``)
``m_axi_w*``       out/in         AXI4 write data (``wdata`` 256, ``wstrb`` 32, ``wlast``)
``m_axi_b*``       in/out         AXI4 write response (``bid``, ``bresp``)
``m_axi_ar*``      out/in         AXI4 read address (``arid`` 6, ``araddr`` 40, ``arlen``, ``arsize``, ``arburst``, ``arcache``, ``arprot``)
``m_axi_r*``       in/out         AXI4 read data (``rid``, ``rdata`` 256, ``rresp``, ``rlast``)
``irq``            out    1       level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` not zero
================== ====== ======= =================================================

Every AXI4 burst is INCR with ``size`` 5 (32 bytes), at most 8 beats, and
never crosses a 4 KB boundary. ``cache`` is ``0011`` and ``prot`` is
``000``. The manager port has up to 32 reads and 16 writes outstanding. Read
responses may return in any order across IDs. Write strobes are all ones.

A descriptor is fetched as one burst of 2 beats, and a completion record is
written as one burst of 1 beat. Both are naturally aligned, so neither
crosses a 4 KB boundary. Any response other than ``OKAY`` counts as an
error.

Reset
-----

While ``rst_n`` is low every ``valid`` and ``ready`` output of both ports is
low and ``irq`` is low, so no port accepts a transfer during reset. The
reset is released inside the block through a two-flop synchronizer and one
more register stage, so the ``ready`` outputs of both ports rise after the
third rising edge of ``clk`` that follows the rise of ``rst_n``, and the first
transfer completes on the fourth edge at the earliest. A request presented
earlier simply waits for its ``ready``. A reset drops every job and returns every register to
its reset value. AXI transactions that are outstanding when reset is asserted
are abandoned. The interconnect and the memory must be reset with the block,
because a response to an abandoned request would be taken as unexpected.

The block has one clock domain and one reset, so there is no partial reset.
Descriptors and records in memory are untouched by a reset. After a reset
``RING_HEAD``, ``RING_TAIL`` and ``RING_SIZE`` are 0, so software programs
the ring again before it writes the doorbell.

Register access
---------------

The AXI4-Lite port accepts a write address and write data independently and
in either order. The write takes effect when both have arrived, and its
``B`` response follows. One write is performed at a time: a further address
or data beat may be accepted while a ``B`` response waits, but its write is
performed only after that response has been accepted. Reads are served one
at a time, and the read data is returned two cycles after the read address
is accepted at the earliest. ``bresp`` and ``rresp`` are always ``OKAY``.
``awprot`` and ``arprot`` are ignored, and so are address bits [1:0].

Registers
---------

All registers are 32 bits at 4-byte aligned offsets. A read of an unmapped
offset returns 0 with ``OKAY``, and a write to it is ignored. Byte strobes
are honoured on RW and W1C fields: a byte whose strobe is low is left
unchanged. RO fields ignore writes. W1C bits clear where a one is written.
Bits not listed read 0.

======================== ============= ====== ============ ==================================================
register                 offset        access reset        fields
======================== ============= ====== ============ ==================================================
``ID``                   0x000         RO     0x43495430   block identifier "CIT0"
``BUILD``                0x004         RO     build        [0] windowing built, [1] skipping built, [2] INT8 output built, [7:4] number of job tags (4)
``CTRL``                 0x008         RW     0            [0] enable, [1] restart (write 1, reads 0)
``STATUS``               0x00C         RO     0            [0] busy, [1] halted after a ring error, [2] draining towards a halt
``RING_BASE_LO``         0x010         RW     0            ring base [31:6]; bits [5:0] read 0
``RING_BASE_HI``         0x014         RW     0            ring base [39:32] in [7:0]
``RING_SIZE``            0x018         RW     0            [3:0] log2 of the entry count, 0..12
``RING_HEAD``            0x01C         RO     0            [11:0] index of the first descriptor not yet started
``RING_TAIL``            0x020         RW     0            [11:0] doorbell: index one past the last valid descriptor
``COMP_BASE_LO``         0x024         RW     0            completion area base [31:5]; bits [4:0] read 0
``COMP_BASE_HI``         0x028         RW     0            completion area base [39:32] in [7:0]
``IRQ_STATUS``           0x030         W1C    0            [0] record written, [1] ring halted, [2] invalid descriptor, [3] job bus error
``IRQ_ENABLE``           0x034         RW     0            [3:0] enable per ``IRQ_STATUS`` bit
``ERR_STATUS``           0x038         W1C    0            [0] descriptor fetch error, [1] completion write error, [2] invalid descriptor, [3] job data bus error, [4] non-finite input or rotation overflow
``ZERO_THRESHOLD``       0x03C         RW     0x3B000000   FP32 zero-detector threshold; reads 0 and ignores writes in a build without skipping
``FAILED_RECORD``        0x040         RO/W1C 0            latest failed record: [0] valid (W1C), [15:8] status, [16] non-finite, [31:20] ring index
``FAILED_JOB_ID``        0x044         RO     0            job id of that record
``ABORT``                0x048         W      0            [11:0] ring index of the job to abort; reads 0
``PERF_BUSY_LO/HI``      0x050, 0x054  RO     0            64-bit count of cycles with ``STATUS.busy`` set
``PERF_MAC_LO/HI``       0x058, 0x05C  RO     0            64-bit sum over the cores of cycles with a MAC beat issued
``PERF_RD_LO/HI``        0x060, 0x064  RO     0            64-bit count of bytes read on the manager port
``PERF_WR_LO/HI``        0x068, 0x06C  RO     0            64-bit count of bytes written on the manager port
``FAILED_RECORD_0..3``   0x080 + 8 t   RO/W1C 0            failed record of job tag t, fields as ``FAILED_RECORD``
``FAILED_JOB_ID_0..3``   0x084 + 8 t   RO     0            job id of that record
======================== ============= ====== ============ ==================================================

Control and status
~~~~~~~~~~~~~~~~~~

``CTRL.enable`` allows descriptor fetches. Clearing it stops the fetch of new
descriptors, and descriptors already fetched are still started and run to
completion. A fetch counts from its request inside the block, so up to two
fetches requested before the clear can still appear on the port afterwards,
and their descriptors run as well. Writing 1 to ``CTRL.restart`` while
``STATUS.halted`` is set clears the halt, and fetching resumes at
``RING_HEAD`` if ``CTRL.enable`` is set. A restart written while the ring is
not halted, including while it is draining, has no effect. A write of 3 to
``CTRL`` enables and restarts in one access.

``BUILD`` reports the build options. A descriptor that asks for windowed
mode in a build without windowing, or for INT8 output in a build without INT8
output, is invalid.

``STATUS.busy`` is set while a descriptor fetch is outstanding, while a
fetched descriptor waits to be started, and while a started descriptor waits
for its record's write response. ``STATUS.draining`` is set from the cycle
after a ring error takes effect until the halt, and ``STATUS.halted`` from the
halt until a restart.

Ring registers
~~~~~~~~~~~~~~

The ring has ``2^RING_SIZE`` entries. A write of 13 to 15 stores 12. A size
of 0 (the reset value) gives a ring with one entry that is always empty, so
no descriptor is fetched. A write to ``RING_SIZE`` is taken only when the
ring is idle, meaning ``STATUS.busy`` and ``STATUS.draining`` are clear and
``RING_HEAD`` equals ``RING_TAIL``. A write that is taken sets ``RING_HEAD``
and ``RING_TAIL`` to 0. A write at any other time is ignored and the size
does not change.

``RING_TAIL`` keeps only the bits below ``RING_SIZE``: a written value is
reduced modulo the entry count. ``RING_HEAD`` and ``RING_TAIL`` are equal
when the ring is empty, so at most ``2^RING_SIZE - 1`` descriptors can be
outstanding.

``RING_BASE`` and ``COMP_BASE`` are read when a fetch or a record write is
issued. A write to them while the block is busy applies to every fetch and
record write issued afterwards, and descriptors or records already issued
keep their addresses. Software should change them only while the ring is
idle.

Interrupt and error status
~~~~~~~~~~~~~~~~~~~~~~~~~~

``irq`` is a registered output and equals ``|(IRQ_STATUS & IRQ_ENABLE)``
in every cycle. A status bit that is set in the same cycle as a W1C write
clears it stays set. The same holds for ``ERR_STATUS`` and for the valid bits
of the failed-record registers. ``ERR_STATUS`` has no interrupt of its own,
and each of its bits is set at the events listed in Errors.

``ZERO_THRESHOLD`` drives the zero detector of every core directly. A write
takes effect from the next cycle, also for a job in flight, so software
should change it only while no job runs. In a build without skipping the
cores see 0.

Performance counters
~~~~~~~~~~~~~~~~~~~~

The counters count from reset, wrap at 2^64 and cannot be written.

* ``PERF_BUSY`` adds one in every cycle with ``STATUS.busy`` set.
* ``PERF_MAC`` adds the number of cores that issued a MAC beat in the cycle
  (0 to 4). A core issues 1,024 MAC beats for each query half of 64 rows that
  a KV tile serves, so 2,048 for each query block and KV tile in dense mode,
  partial ones included.
* ``PERF_RD`` and ``PERF_WR`` add 32 for every beat on the manager port's R
  and W channels, descriptor fetches and completion records included.

A read of a ``_LO`` register returns the low half and captures the high half
in the same cycle. A read of the matching ``_HI`` register returns the
captured half, so a ``_LO`` read followed by the ``_HI`` read gives one
consistent 64-bit value. A ``_HI`` read without an earlier ``_LO`` read
returns 0. The value is taken one cycle after the read address is accepted,
and a counter keeps counting while it is read.

Ring operation
--------------

The ring holds ``2^RING_SIZE`` entries at ``RING_BASE + 64 * index``. While
``CTRL.enable`` is set and the block has not fetched up to ``RING_TAIL``, it
fetches descriptors in index order, modulo the ring size. It fetches at most
two descriptors ahead of the job being handed to the tile manager, decodes
and validates them, and computes their exp constant, so the next job is
ready as soon as the tile manager accepts the current one.

A descriptor is started when it receives a job tag. A valid descriptor is
then offered to the tile manager, and an invalid one goes straight to the
completion queue. ``RING_HEAD`` advances by one, modulo the ring size, at
every start. A descriptor that has been fetched but not started is fetched
again after a halt, so software may reuse a descriptor slot once
``RING_HEAD`` has passed it.

The record of index ``i`` goes to ``COMP_BASE + 32 * i``. Records are
written in ring order, and each only after its job is complete. The write
responses of records return in the same order, and ``IRQ_STATUS[0]`` is set
in the cycle after each record's write response, an error response included.
The ring then frees the job tag.

Jobs and tags
~~~~~~~~~~~~~

Four job tags are shared by the jobs in flight. Every started descriptor,
valid or invalid, holds a tag until its record's write response, so at most
four started descriptors wait for their records. Tags are given out in ring
order, and the n-th descriptor started after reset, counted from 0, takes tag
``n mod 4``.

A job is complete when every one of the four cores has reported the end of
the job and, after that, the DMA reports no write of the job without its
write response. A job with a data bus error still runs to its end. An
invalid descriptor, and one aborted before its start, is complete as soon as
it is started. A started job that is aborted is complete when it is drained
(Abort), which leaves no read or write of it outstanding.

A valid descriptor with the fence bit set is started only when every earlier
job is complete. A job without the fence bit may overlap the reads and compute
of the previous job.

Descriptor
----------

A descriptor is sixteen little-endian 32-bit words. Word 0 is at the lowest
address, so the first fetched beat carries words 0 to 7.

====== ========= ===================================================================
word   bits      field
====== ========= ===================================================================
0      [0]       fence: start only after every earlier job has completed
0      [1]       windowed mode (requires the windowing build)
0      [2]       head dimension: 0 for 64, 1 for 128
0      [4:3]     group size: 0 for 32, 1 for 64, 2 for 128, 3 invalid
0      [5]       INT8 output (requires the INT8 output build)
0      [14:8]    heads, 1..64
0      [18:16]   window T minus 1, in tiles (windowed mode)
0      [21:19]   window H minus 1, in tiles
0      [24:22]   window W minus 1, in tiles
0      [26:25]   log2 of the query tile group's T extent (windowed mode)
0      [28:27]   log2 of the query tile group's H extent
1      [31:0]    job id, copied into the record
2      [15:0]    query length minus 1 (64..32,768 tokens)
2      [31:16]   key length minus 1 (64..32,768 tokens)
3      [7:0]     grid T minus 1 (windowed mode)
3      [15:8]    grid H minus 1
3      [23:16]   grid W minus 1
3      [26:24]   log2 of the tile's T extent
3      [29:27]   log2 of the tile's H extent
4, 5   [39:0]    Q base address
6, 7   [39:0]    K base address
8, 9   [39:0]    V base address
10, 11 [39:0]    O base address
12     [23:0]    token stride in bytes (shared by Q, K, V and O)
13     [31:0]    head stride of Q and O in bytes
14     [31:0]    head stride of K and V in bytes
15     [31:0]    softmax scale, FP32; 0 selects 1/sqrt(d)
====== ========= ===================================================================

Element ``(h, t, c)`` of a tensor lies at ``base + h * head_stride +
t * token_stride + 2c``, in BF16. Every tensor must lie below 2^40, and a
descriptor whose tensor would run past the top of the address space is
invalid (below). Bits not listed are ignored. In dense mode
the window, group and grid fields are ignored. In windowed mode the length
fields are ignored, both lengths are ``T * H * W``, and token ``t`` of the
grid is ``(t_T * H + t_H) * W + t_W``. The tile's W extent is
``2^(6 - log2 T extent - log2 H extent)`` and the group's W extent is
``2^(3 - log2 T extent - log2 H extent)`` (see Traversal).

A descriptor is invalid, and its job is not started, when any of these hold:

* heads is 0 or above 64;
* the group field is 3;
* a length is below 64 or above 32,768;
* a base address or head stride is not a multiple of 256;
* the token stride is not a multiple of ``2d`` or is below ``2d``;
* the softmax scale is not 0 and is negative (-0 included), subnormal,
  infinite or NaN;
* the last byte of the Q, K, V or O tensor lies at 2^40 or above, where the
  last byte of a tensor is ``base + (heads - 1) * head_stride + (L - 1) *
  token_stride + 2d - 1`` with the tensor's own base and head stride, and
  ``L`` the query length for Q and O and the key length for K and V (both
  ``T * H * W`` in windowed mode), computed without wrap;
* windowed mode is requested in a build without windowing;
* INT8 output is requested in a build without INT8 output.

In windowed mode a descriptor is also invalid when any of these hold (the
length checks above then apply to ``T * H * W`` instead of the length
fields):

* the tile's log2 T and H extents add up to more than 6;
* the group's log2 T and H extents add up to more than 3;
* ``T * H * W`` is below 64 or above 32,768;
* ``H * W * token_stride`` is 2^32 or more.

The job's exp constant is computed from the scale field ``c`` as described
in Numerics, Exponential. Only the bit pattern 0x00000000 selects
``1/sqrt(d)``, and a positive normal value is used as given. A scale that is
negative or flushes to zero would make exp arguments positive or a rescale
factor NaN, so such a descriptor is invalid.

Completion record
-----------------

====== ========= =========================================================
word   bits      field
====== ========= =========================================================
0      [31:0]    job id
1      [7:0]     status: 0 OK, 1 invalid descriptor, 2 bus error, 3 aborted
1      [8]       non-finite input seen, or a rotation overflow
1      [31]      done, always 1
2      [11:0]    ring index
3..7             0
====== ========= =========================================================

Bits not listed are 0. Bit 8 is set by a non-finite Q, K or V element and by
a Q or K row whose rotation overflows BF16 (Numerics, Rotation of Q and K),
which only finite lanes above about 2^124 reach. A job with both a bus error
and non-finite input has status 2 and bit 8 set. An invalid descriptor has
status 1 and bit 8 clear. An aborted job has status 3, whatever errors it
met, and bit 8 as seen up to the abort. A descriptor that is aborted before
it is started has status 3 even if it is invalid.

Output tensor
-------------

With BF16 output, element ``(h, t, c)`` of O is written at ``O_base +
h * q_head_stride + t * token_stride + 2c``, one full row of ``2d`` bytes per
valid query token and head.

With INT8 output each valid query token and head gets one row of ``d`` INT8
codes followed by one 32-byte beat of scales, at the same row address:

========================== ===================================================
bytes from the row address contents
========================== ===================================================
``c``, for ``0 <= c < d``  INT8 code of lane ``c`` (two's complement)
``d + 2G``, ``d + 2G + 1`` BF16 scale of lane group ``G`` (little-endian), ``G < d / gw``
the rest of the beat       zero
========================== ===================================================

where ``gw = min(g, d)`` is the group width of Numerics. A row is one burst
of ``d / 32 + 1`` full beats (3 at d = 64, 5 at d = 128), so it fits the
token stride of ``2d`` bytes or more. The values are defined in Numerics,
INT8 output.

Software that polls records should process them in ring order and stop at
the first record whose done bit is clear. Because several record writes may
be in flight, a later record can become visible before an earlier one. A
record whose write has an ``OKAY`` response is visible in memory no later
than the cycle ``IRQ_STATUS[0]`` is set for it.

Errors
------

The block reports five kinds of error. The first three leave the ring
running, and the last two halt it.

=========================== ============================================ ============== ===========
event                       action                                       ``ERR_STATUS`` ``IRQ_STATUS``
=========================== ============================================ ============== ===========
invalid descriptor          not started, record with status 1            [2]            [2]
job data bus error          job runs to its end, record with status 2    [3]            [3]
non-finite BF16 input       job runs to its end, record bit 8 set        [4]            none
descriptor fetch error      drain, then halt                             [0]            [1] at the halt
completion write error      failed record kept, drain, then halt         [1]            [1] at the halt
=========================== ============================================ ============== ===========

``ERR_STATUS[2]`` and ``IRQ_STATUS[2]`` are set when the invalid descriptor
is started, but not for one aborted before its start. Bits 3 and 4 are set
when the DMA or the quantizer reports the event.

Ring errors
~~~~~~~~~~~

An error response on either beat of a descriptor fetch, or on a completion
record write, starts a drain. ``ERR_STATUS[0]`` is set when the failed
descriptor arrives, and ``ERR_STATUS[1]`` with the failed write response. In
the drain:

* from the moment the error takes effect, no further descriptor is started
  and no further fetch is requested, and descriptors fetched but not started
  are dropped, including those of up to two fetches requested earlier that
  appear on the port afterwards;
* every job already started runs to completion, and its record is written in
  ring order;
* when the last record has its write response, ``STATUS.halted`` and
  ``IRQ_STATUS[1]`` are set and ``STATUS.draining`` is cleared.

``RING_HEAD`` then names the first descriptor not started, and a restart
resumes fetching exactly there. A fetch error takes effect only after every
descriptor ahead of the failed one has been started, so after a fetch error
alone ``RING_HEAD`` names the descriptor whose fetch failed. After a
completion write error it names the descriptor that was next in line. A
second ring error during the drain sets its ``ERR_STATUS`` bit and joins the
same halt.

A record whose own write failed is kept in the failed-record registers: in
``FAILED_RECORD`` and ``FAILED_JOB_ID``, which always hold the latest failure,
and in the entry of the record's job tag at 0x080 + 8 t. The ring takes no new
tag after a failure until the halt, so every record that fails during one
drain has its own entry and none is lost. Software reads the entries whose
valid bit is set, clears them by writing 1 to bit 0, and then restarts. The
job of a failed record has completed, and it is not run again after the
restart.

Concurrent requests
-------------------

Where two requests meet on one register or resource, the outcome is:

* Doorbell written while a job runs: the new descriptors are fetched behind
  the ones already fetched, and the running job is not affected.
* ``RING_TAIL`` written with its current value: nothing changes.
* ``RING_TAIL`` moved backwards over descriptors already fetched: not
  supported. The block fetches until its own fetch position reaches the new
  tail, which can run stale descriptors.
* ``RING_SIZE``, ``RING_BASE`` or ``COMP_BASE`` written while busy: see Ring
  registers.
* ``ZERO_THRESHOLD`` written while busy: the running job uses the new value
  from the next cycle.
* Two jobs' output writes: they may interleave on the manager port in any
  order. Each job waits only for its own writes before its record.
* Completion records: issued in ring order, up to four in flight, with write
  responses in the same order. Their data may reach memory in any order.
* End-of-job reports from several cores in one cycle, for one tag or
  different tags: each is counted.
* W1C write to ``IRQ_STATUS``, ``ERR_STATUS`` or a failed-record valid bit in
  the same cycle as a new set: the set wins.
* Counter read while counting: see Performance counters.
* Read and write of one register at the same time: the order is free, and
  the read returns either the old or the new value.
* Restart while not halted: ignored.
* ``CTRL.enable`` cleared during a drain: the drain and the halt go on
  unchanged.
* A bus error or non-finite report for a tag with no job: its
  ``ERR_STATUS`` bit (and ``IRQ_STATUS[3]`` for a bus error) is set, and no
  record changes.

Abort
-----

Software aborts a job by writing its ring index to ``ABORT``. The write is
performed like any register write and takes effect in the cycle it is
performed.

* The block keeps one pending-abort bit per ring entry, 4,096 bits for the
  largest ring, so a second abort never replaces a first one. An index that
  does not lie between the oldest descriptor without a record (started or
  not, so ``RING_HEAD`` when no started descriptor waits for its record) and
  ``RING_TAIL``, in ring order with the tail excluded, is ignored.
* A record counts as written from the issue of its write, and an abort of
  its index from then on is ignored. The pending-abort bit is cleared at that
  issue, so a later descriptor at the same index is not affected.
* A descriptor that is not yet started when its bit is set is still fetched
  and started in ring order, but moves no data. Its record has status 3 and
  is written in ring order. Such a descriptor is complete when it is started,
  like an invalid one, so a fence does not wait for its record.
* A started job whose completion has not yet been reached is drained by job
  tag, and its record has status 3. The tile manager stops issuing fetches
  and posts for it, each core discards its posts, tiles, rows and unissued
  output writes of the job and returns one slot decrement for every post it
  discards, the quantizer drops its work and frees the staging slots, and
  the DMA lets the job's issued reads and writes complete, discarding the
  read data. The tile manager then releases the job's slots and reports the
  tag drained.
* The aborted record is written only after the tag is drained and the DMA
  reports no read and no write of the job outstanding, so no write of an
  aborted job reaches memory after its record. An aborted job is complete
  when it is drained, so a fence on a later job waits for the drain and not
  for the record.
* A job that is complete when the abort takes effect (every core has
  reported its end and its writes have their responses) is not affected, and
  its record has its own status. A job end or write response accepted in the
  same cycle as the abort write counts as before it. An invalid descriptor is
  complete when it is started, so an abort after its start leaves status 1.
  The same holds for an index whose record has already been written.
* Records stay in ring order, and jobs after the aborted one keep running
  throughout the drain. Their results are exactly those of a run without the
  abort.
