Implementation
==============

The block is implemented with the OpenROAD flow scripts on ASAP7 at one clock
of 400 MHz (2,500 ps). Every run, whether of one unit or of ``cit_top``, reads
the same flow configuration (``syn/config.mk``) and the same constraints
(``syn/constraints.sdc``). The module, its build and its file list are make
variables, so a unit is taken through the flow by name.

.. code-block:: text

   make synth UNIT=cit_fp32_add                  # synthesis, timed at both corners
   make synth UNIT=cit_top SYN_BUILD=minimal     # top level, all options 0
   make -j2 synth UNIT=cit_top                   # parts in parallel, linked and timed in OpenSTA
   make synth-part UNIT=cit_fmcu_dpu             # one part of the top level, timed alone
   make place UNIT=cit_gbuf                      # placement only, estimated wires
   make pnr UNIT=cit_fp32_add                    # through detailed route and final report
   make ram-check                                # RAM wrappers against their macro netlists

A run works in ``$(BUILD)/syn/<unit>_<build>/`` and leaves the flow's logs,
reports and results there. ``synth_summary.txt``, ``place_summary.txt`` and
``pnr_summary.txt`` hold the cell count, the macro count, the worst setup and
hold slack at each corner, the number of failing setup endpoints at WC, and the
worst setup path. The full timing log beside them also lists the cells and
macros of every instance down to two levels of hierarchy (``UNIT`` lines), the
ten worst setup endpoints at WC, the ten worst hold endpoints at BC, and every
failing setup endpoint at WC. The core utilization is 40% unless
``CORE_UTILIZATION`` is given or the unit has its own floorplan (Layout,
Floorplan).

Flow settings
-------------

* The slang frontend reads the sources, with ``CIT_FAKERAM`` defined so that
  the RAM wrappers map onto macros.
* ``SYNTH_ARGS = -noabc`` skips the generic abc pass inside Yosys' ``synth``,
  which restructures the Kogge-Stone carry trees. The Liberty-driven abc pass
  of the flow still maps the logic.
* Adders use the flow's Kogge-Stone map and multipliers the Booth encoder
  (``-booth``). ``ADDER_MAP_FILE`` is empty, so no full-adder cells are
  extracted.
* ``CORNER = WC`` is the corner of synthesis and optimization.
  ``CORNERS = WC BC`` times every stage at the slow (SS, 0.63 V, 100 C) and the
  fast (FF, 0.77 V, 25 C) corner. The fakeram Liberty files have one set of
  arcs, which is read at both corners.
* ``MACRO_PLACE_HALO = 2 2`` and ``GDS_ALLOW_EMPTY = fake.*``, because the
  fakerams have abstracts but no layout.
* ``SYN_MEMORY_MAX_BITS`` keeps the flow's default of 4,096 bits, so the flow
  stops on any memory that Yosys infers above it. Every RAM sits behind a
  wrapper, and this check catches one that does not.

We chose the synthesis options on the two FP32 units, whose worst setup slack
at WC after synthesis is given below for each setting.

+------------------------------------+-----------------------+-----------------------+
| Setting                            | ``cit_fp32_add`` (ps) | ``cit_fp32_mul`` (ps) |
+====================================+=======================+=======================+
| As configured                      | +850.9                | +856.5                |
+------------------------------------+-----------------------+-----------------------+
| Without ``-noabc``                 | +749.7                | +925.7                |
+------------------------------------+-----------------------+-----------------------+
| Without ``-booth``                 | +850.9                | +841.8                |
+------------------------------------+-----------------------+-----------------------+
| With the platform's full-adder map | +340.2                | +486.1                |
+------------------------------------+-----------------------+-----------------------+

The FP32 adders and the integer adder trees dominate the design, so
``-noabc`` is kept although the multiplier does better with the generic pass.

Constraints
-----------

A unit port that a flop launches or captures directly on one side leaves a
fifth of the period outside the unit. A port with logic on both sides takes its
maximum delay from the port budget table instead (``syn/port_budget.tcl``), so
that the two ends of every path across the port add up to at least the period.

+-----------------------------------+-----------------------------------------------------------------------------------+
| Item                              | Value                                                                             |
+===================================+===================================================================================+
| Clock ``clk``                     | 2,500 ps                                                                          |
+-----------------------------------+-----------------------------------------------------------------------------------+
| Input delay, maximum              | 500 ps on every input but ``clk``, or the table's value on a listed input         |
+-----------------------------------+-----------------------------------------------------------------------------------+
| Input delay, minimum              | 50 ps on every input but ``clk``                                                  |
+-----------------------------------+-----------------------------------------------------------------------------------+
| Output delay, maximum             | 500 ps on every output, or the table's value on a listed output                   |
+-----------------------------------+-----------------------------------------------------------------------------------+
| Output delay, minimum             | 20 ps on every output                                                             |
+-----------------------------------+-----------------------------------------------------------------------------------+
| Reference of the maximum delays   | ``clk_ideal``, a virtual clock of 2,500 ps                                        |
+-----------------------------------+-----------------------------------------------------------------------------------+
| Reference of the minimum delays   | ``clk`` at the clock pin of one flop of the unit, or ``clk_ideal`` at ``cit_top`` |
+-----------------------------------+-----------------------------------------------------------------------------------+
| Input drive                       | ``BUFx2_ASAP7_75t_R``                                                             |
+-----------------------------------+-----------------------------------------------------------------------------------+
| Output load                       | 2 fF                                                                              |
+-----------------------------------+-----------------------------------------------------------------------------------+

Inside ``cit_top`` the flop on the far side of a unit port sits behind the
same clock tree as the unit's own flops. The minimum delays of a unit are
therefore measured from the clock at one of its flops (``-reference_pin``),
the first flop that the netlist connects directly to ``clk``. Before the clock
tree that pin sees the ideal edge, and after it the minimum delays follow the
insertion delay of the tree at each corner. The skew between that flop and the
others comes out of the 50 ps and 20 ps. Measured from the ideal edge instead,
every registered input of ``cit_dma`` missed hold by the tree latency after
clock-tree synthesis, and the repair stopped at the resizer's buffer limit.
A fixed latency would not do either, because the insertion delay of a small
unit's tree (``cit_rfu_rfe``) is 80 to 100 ps at BC and 142 to 173 ps at WC.

OpenSTA keeps one reference pin for both delays of a port on one clock, so the
maximum delays are set on ``clk_ideal``, which has no tree. At ``cit_top`` the
ports meet logic outside the block, and both delays refer to ``clk_ideal``.

The table has one line per port with logic on both sides, giving the design,
the port, its direction and the delay outside the design. ``make port-check``
elaborates both builds with the hierarchy kept and finds every port of a design
timed alone (a part of synthesis or a layout run) where a combinational cell on
one side feeds a combinational cell on the other. On this RTL there are 428
such ports over 47 designs. ``make port-budget`` writes the table from the same
analysis:

* the period is split in proportion to the depth of the logic outside and
  inside the design, counted in Yosys cells before technology mapping,
* each delay is rounded to 50 ps and kept within 250 ps and 2,250 ps,
* where the two ends of a path across a port still sum to less than 2,500 ps,
  the end with the shallower logic inside gives up the difference.

``make port-check`` fails on a port with logic on both sides that has no entry,
on an entry that names no port, and on any pair of ends whose delays sum to
less than the period. The SDC applies the table after the default delays.
OpenSTA merges an ``-add_delay`` on the same clock and edge by keeping the
larger value, so the default maximum of a listed port is removed first and the
table's value is then set on ``clk_ideal``. The minimum delay on the hold clock
is not changed.

The split has two known faults, and the parts that miss setup under it
(Synthesis) miss on them:

* a wide queue read counts as one cell before mapping, so ``cit_post``'s
  ``core_dma_wr_beat`` keeps 250 ps inside for a read that maps to 11 levels;
* a path from an input straight to an output of the same design is charged the
  delays outside both ports, which ``make port-check`` does not bound. In
  ``cit_cmd_track`` the path from ``dma_cmd_wr_ready`` to
  ``track_abort_clear_valid`` has 1,250 ps and 1,650 ps outside, more than the
  period.

At ``cit_top`` the ``rst_n`` port is a false path, because it asserts
asynchronously and is released through ``cit_reset_sync``. Inside a unit,
``rst_n`` comes from that synchronizer and is timed as a normal input.

The synthesis report times the netlist with ideal clocks and no wire load. The
reset net is not yet buffered at that point, so paths from ``rst_n`` are left
out of the synthesis report only. After layout, clocks are propagated,
parasitics come from extraction, and reset paths are timed.

Several hold figures after synthesis are about 2 ps negative on the data or
address pins of a register-file macro that a flop drives with no gate between.
With an ideal clock the flop's clock-to-output at BC is just under the 50 ps
hold time of the fakeram Liberty arcs. These are left to the hold repair after
clock-tree synthesis. The layouts of ``cit_post_recip`` and ``cit_gbuf_bank``
have such paths and meet hold after it.

RAM mapping
-----------

``cit_ram_sp`` and ``cit_ram_1r1w`` keep a behavioural array for simulation,
lint and elaboration. Under ``CIT_FAKERAM`` an array of more than 4,096 bits is
tiled onto macros by depth and width. An array of 4,096 bits or less stays as
flops, unless its instance lowers the limit (``FLOP_MAX_BITS`` of
``cit_ram_1r1w``). The INT8 inverse table of Post, the corner turn banks and
rotation row buffer of the quantizer, and the three queues on
``cit_fifo_ram`` (the tile manager's pending queue, the quantizer's packer
and scale queues) set it to 0 (Area).

* Single-port arrays use ``fakeram7_64x256`` up to 64 words and
  ``fakeram7_256x256`` above that.
* 1R1W arrays use ``fakeregfile_64x64`` up to 64 words and
  ``fakeregfile_128x64`` above that, with the write mask tied high.
* Words are padded to a whole number of macros. The upper address bits select
  one row of macros, and the row of the last read is registered to steer the
  read data.

The macros read in every enabled cycle, and a write cycle returns the word it
replaces. The single-port model does the same, so model and netlist agree on
every cycle. A 1R1W read of the word written in the same cycle returns X in
the model, because the macro does not define it. The checkers of the pair
banks, the quantizer's tables and the RAM-backed queue assert that no read
meets a write of the same word.

+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| Shape (words x bits)          | Wrapper | Used by                                                  | Mapping per instance      |
+===============================+=========+==========================================================+===========================+
| 1024 x 256                    | sp      | ``cit_gbuf_bank``                                        | 4 ``fakeram7_256x256``    |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 1024 x 512                    | 1r1w    | ``cit_sas_acc``                                          | 64 ``fakeregfile_128x64`` |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 256 x 544                     | 1r1w    | ``cit_sas_pbuf``                                         | 18 ``fakeregfile_128x64`` |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 256 x 256                     | 1r1w    | ``cit_sas_qbuf``                                         | 8 ``fakeregfile_128x64``  |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 128 x 256                     | 1r1w    | ``cit_sas_kvbuf``                                        | 4 ``fakeregfile_128x64``  |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 128 x 64                      | 1r1w    | ``cit_pair_bank`` in ``cit_rfu_scores`` and ``cit_post`` | 1 ``fakeregfile_128x64``  |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 64 x 512                      | 1r1w    | ``cit_rfu_rescale``                                      | 8 ``fakeregfile_64x64``   |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 64 x 512                      | 1r1w    | ``cit_kvq_land`` (merge copy)                            | 8 ``fakeregfile_64x64``   |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 32 x 512                      | 1r1w    | ``cit_rfu``, ``cit_pquant``, ``cit_post``                | 8 ``fakeregfile_64x64``   |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 32 x 512                      | 1r1w    | ``cit_kvq_land`` (read copy per key half)                | 8 ``fakeregfile_64x64``   |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 72 x 270                      | 1r1w    | ``cit_kvq_wordq`` (input queue)                          | 5 ``fakeregfile_128x64``  |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 64 x 128                      | 1r1w    | ``cit_kvq_vscale``                                       | 2 ``fakeregfile_64x64``   |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 128 x 16, ``FLOP_MAX_BITS`` 0 | 1r1w    | ``cit_kvq_turn``                                         | 1 ``fakeregfile_128x64``  |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 42 x 48, ``FLOP_MAX_BITS`` 0  | 1r1w    | ``cit_kvq_match`` (``cit_fifo_ram``)                     | 1 ``fakeregfile_64x64``   |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 8 x 256, ``FLOP_MAX_BITS`` 0  | 1r1w    | ``cit_kvq_rotate`` (row buffer)                          | 4 ``fakeregfile_64x64``   |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 64 x 256                      | 1r1w    | ``cit_sas_qbuf``                                         | 4 ``fakeregfile_64x64``   |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 64 x 32, ``FLOP_MAX_BITS`` 0  | 1r1w    | ``cit_post_scale``                                       | 1 ``fakeregfile_64x64``   |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 30 x 286, ``FLOP_MAX_BITS`` 0 | 1r1w    | ``cit_stmu_post`` (``cit_fifo_ram``)                     | 5 ``fakeregfile_64x64``   |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 14 x 274, ``FLOP_MAX_BITS`` 0 | 1r1w    | ``cit_kvq_pack`` (``cit_fifo_ram``)                      | 5 ``fakeregfile_64x64``   |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 32 x 256                      | 1r1w    | ``cit_sas_kvbuf``                                        | 4 ``fakeregfile_64x64``   |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+
| 16 x 256                      | 1r1w    | ``cit_sas_kvbuf``                                        | flops                     |
+-------------------------------+---------+----------------------------------------------------------+---------------------------+

``make ram-check`` synthesizes each shape of its list with Yosys, macros
included, and runs 4,000 cycles of random reads and writes through the netlist
and the behavioural wrapper in Icarus, with behavioural models of the macros
(``syn/fakeram_models.v``). Its list holds every shape of the table, the
instances that lower the flop limit (written ``DEPTHxWIDTH@LIMIT``) and two
shapes that no instance uses now, 22 in all, and all pass. The check fails
when the read-row register is bypassed, so it does see a wrong row select.

Pair banks
~~~~~~~~~~

The RFU score buffers and the Post row-group buffers hold 32-bit values,
which would leave half of each 64-bit macro column unused. Both are instances
of ``cit_pair_bank`` (``u_scores.u_pairs`` in the RFU, ``u_rows`` in Post),
which packs the value of an even key (or lane) and of the odd one after it
into one 64-bit word, in eight banks of one ``fakeregfile_128x64`` each, the
whole 64 Kbit of two row groups. No write mask is used, so the two halves of a
word are written together.

* RFU scores. Bank word = row half ``e`` at keys ``2j`` and ``2j + 1``. Entry
  ``e`` of key pair ``p`` of a chunk (``p = key[3:1]``) sits in bank
  ``(e + p) mod 8`` at address ``{buffer, chunk, e}``. A QK beat with an even
  key is held in a register. The beat with the odd key writes row halves 0 to
  7 of the pair, and row halves 8 to 15 follow in the next cycle from the held
  values. An exp chunk reads row half ``e`` of 16 keys and rotates the words
  by ``e mod 8``.
* Post. Bank word = value ``s = 2 * row + half`` at lanes ``2j`` and
  ``2j + 1``. Slot ``s`` of lane pair ``p`` of a quarter sits in bank
  ``(s + p) mod 8`` at address ``{buffer, quarter, s}``. Slots 0 to 7 (rows 0
  to 3) are written with the odd lane and slots 8 to 15 in the next cycle. An
  output beat reads one slot of 16 lanes and rotates the words by
  ``s mod 8``.

The read latency stays one cycle, so Microarchitecture, Pipeline latencies
holds as it is. The late write of the upper half never meets a read. In the
RFU the first chunk of a buffer is read three cycles after the late write at
the earliest, and in Post the drain of a row group starts at row 0, which the
late write does not touch. The checkers assert both rules
(``a_score_read_write``, ``a_bank_read_write``), that keys arrive as even and
odd pairs, and that the two writes never fall in one cycle.

RAM-backed queues
~~~~~~~~~~~~~~~~~

``cit_fifo_ram`` has the ports and cycle behaviour of ``cit_fifo`` (depth,
``count`` and a registered ``push_ready``), and a word pushed into an empty
queue is at the head in the next cycle. The head and the word behind it are
held in two registers, so ``pop_data`` comes from a flop and never from the
RAM. A push goes straight into these registers while the RAM is empty and one
of them is free. Otherwise it is written to the RAM, and a RAM read refills
the registers one cycle later. Both registers are full whenever the RAM holds
a word, so the RAM needs only DEPTH - 2 words. A read is only issued for a
word written in an earlier cycle.

``make test-fifo-ram`` runs random pushes and pops at depths 2 to 7, 16 and 32
against a queue model and against ``cit_fifo`` in lockstep, and ``make
formal`` proves order, count and ready at depths 2 to 6. The pending fetches
of the tile manager (32 x 286) and the packer's write queue of the quantizer
(16 x 274) use it.

Synthesis
---------

The block is synthesized part by part (Whole block). Each part below is one
run of the flow with the parts under it as black boxes, timed alone against
the port delays of Constraints, so its figures are the budget's, not the
block's. The hold figures are before clock-tree synthesis (Constraints). The
rows marked "earlier port budget" were measured with 500 ps outside every
port, not on these constraints.

.. list-table:: Parts of ``cit_top``, each timed alone, ``make synth-part UNIT=<part>``
   :header-rows: 1

   * - Part
     - Build
     - Cells and macros
     - Setup WC (ps)
     - Hold BC (ps)
   * - ``cit_fmcu_dpu``, with ``cit_fmcu_mid``
     - both
     - 92,569
     - +594.1
     - +30.8
   * - ``cit_fmcu``, own logic
     - both
     - 104,288
     - +118.8
     - +47.6
   * - ``cit_rfu_rfe``
     - default
     - 14,662
     - +323.4
     - +47.6
   * - ``cit_rfu_rfe``
     - minimal
     - 14,455
     - +929.3, earlier port budget
     - +47.6, earlier port budget
   * - ``cit_rfu``, own logic
     - default
     - 112,361 and 32 macros
     - +112.9
     - +19.1
   * - ``cit_rfu``, own logic
     - minimal
     - 112,361 and 32 macros, as the default build, because the skip
       detectors sit in ``cit_rfu_rfe``
     - +559.7, earlier port budget
     - +19.1, earlier port budget
   * - ``cit_fp32_mul``
     - both
     - 4,845
     - +413.4
     - +50.9
   * - ``cit_recip``
     - both
     - 24,942
     - +478.9
     - +48.8
   * - ``cit_post``, own logic
     - default
     - 92,804 and 17 macros
     - -329.2, 304 endpoints fail
     - -2.0, RAM address pins
   * - ``cit_post``, own logic
     - minimal
     - 46,617 and 16 macros
     - -220.8, 302 endpoints fail
     - +7.2
   * - ``cit_pquant``, own logic
     - both
     - 30,290 and 8 macros
     - +1,242.5
     - +2.4
   * - ``cit_sas``
     - both
     - 129,196 and 148 macros
     - -419.2, 307 endpoints fail
     - +16.6
   * - ``cit_core``, own logic
     - each
     - 35
     - +2,312.9, earlier port budget
     - +50.1, earlier port budget
   * - ``cit_gbuf``
     - both
     - 114,327 and 64 macros
     - +109.0
     - +7.5
   * - ``cit_dma``
     - both
     - 31,091
     - -55.6, 459 endpoints fail
     - +36.7
   * - ``cit_cmd``
     - default
     - 71,467
     - +117.7
     - +36.2
   * - ``cit_cmd``
     - minimal
     - 60,917
     - +126.5
     - +36.2
   * - ``cit_stmu``
     - default
     - 147,871 and 5 macros
     - -253.0, 132 endpoints fail
     - -1.9, RAM data pins
   * - ``cit_stmu``
     - minimal
     - 70,650 and 5 macros
     - -277.2, 49 endpoints fail
     - -1.9, RAM data pins
   * - ``cit_kvq``, own logic
     - both
     - 171,877 and 71 macros
     - +290.0
     - -2.0, RAM data pins
   * - ``cit_top``, own logic
     - each
     - 15
     - +2,370.8
     - +30.8

Four parts miss setup at WC under these constraints. Each worst path ends at
an output with 2,250 ps outside, which leaves 250 ps inside the part:

* ``cit_sas`` (-419.2 ps). The drain input ``cmd_unit_drain[0]`` has no line in
  the table and arrives at 500 ps, and it reaches ``sas_core_tile_drop[2]``
  through 5 levels. A path that crosses a part from port to port is charged
  the delays outside both ports, and the split does not cover that case.
* ``cit_post`` (-329.2 ps, and -220.8 ps in the minimal build). The output
  queue's read pointer ``u_out.u_queue.read_ptr[1]`` selects
  ``core_dma_wr_beat`` through 11 levels (8 in the minimal build). The port
  check counts that queue read as one level.
* ``cit_stmu`` (-253.0 ps, and -277.2 ps in the minimal build). The pending
  entries ``u_issue.pending`` reach ``stmu_dma_rd_req`` through 9 levels.
* ``cit_dma`` (-55.6 ps). The command queue's read pointer
  ``u_rd.u_cmd_queue.read_ptr`` reaches ``dma_cmd_rdata`` through 4 levels.

Of the parts that meet setup, four keep less than 120 ps:

* ``cit_gbuf`` (+109.0 ps). The read request ``core_gbuf_rd_req[26]`` arrives
  250 ps before the edge and reaches the crossbar head address
  ``u_xbar.head_addr_s0[68]`` through 4 levels.
* ``cit_rfu`` (+112.9 ps) and ``cit_fmcu`` (+118.8 ps). A flop drives
  ``rfu_post_o`` and ``fmcu_rfu_result`` through one level, with 250 ps left
  inside.
* ``cit_cmd`` (+117.7 ps). The ``dma_cmd_wr_beat`` port, which keeps the
  default 500 ps, adds into the performance counter ``u_regs.perf_count_q[255]``
  through 30 cells.

The worst path of ``cit_fmcu_dpu`` is inside the DPU, from ``wide_s1`` into
``part_s2``. The QK/PV operand select sits in ``cit_fmcu`` in front of the
stage-1 flops of the DPU, which hold the chosen 4-bit and 9-bit operands per
lane, so stage 1 of the DPU is only the multiplies and part sums. The scale
and dequantization multipliers of the DPU are sized to their operands (8 by 8
significand bits for the BF16 scale product, 20 by 16 for the group term).

The hold figure of ``cit_gbuf`` is on the address pins of the bank macros, driven straight from
``request_row_s1``.

Some sub-units are also synthesized alone with ``make synth UNIT=<module>``.
``cit_fp32_add`` and ``cit_cmd_ring`` have lines in the port budget table, and
their rows were measured under the earlier port budget. The other three have
none, so their rows hold under these constraints.

.. table:: Sub-units timed alone, ``make synth UNIT=<module>``

   +----------------------------+--------------------+---------------+----------------------------------------------------------+
   | Module                     | Cells and macros   | Setup WC (ps) | Worst path                                               |
   +============================+====================+===============+==========================================================+
   | ``cit_fp32_add``           | 2,508              | +850.9        | ``a`` to ``magnitude_s1``                                |
   +----------------------------+--------------------+---------------+----------------------------------------------------------+
   | ``cit_kvq_lane``, 16 lanes | 114,386            | +981.5        | ``sub_side_q`` to ``g_lane[8].u_mul.part_high_s1``       |
   +----------------------------+--------------------+---------------+----------------------------------------------------------+
   | ``cit_kvq_rotate``         | 44,331 and 4 macros| +483.1        | ``in_entry`` to ``leave_exponent_q``, from the input port|
   +----------------------------+--------------------+---------------+----------------------------------------------------------+
   | ``cit_cmd_ring``           | 37,068             | +853.8        |                                                          |
   +----------------------------+--------------------+---------------+----------------------------------------------------------+
   | ``cit_gbuf_bank``          | 2,562 and 4 macros | +1,850.7      | ``bank_xbar_access_s1`` to its port                      |
   +----------------------------+--------------------+---------------+----------------------------------------------------------+

``cit_gbuf_xbar`` cannot be placed on its own. Its 10,296 port bits need a die
perimeter of about 990 um, against 480 um at 40% utilization, so its timing
is taken inside ``cit_gbuf``.

Whole block
-----------

One Yosys process cannot take the whole block on our machines (8 cores and
24 GB, shared by several builds). A flattened core held 8.4 GB and had taken
44 minutes to reach technology mapping when it was stopped, and with
``SYNTH_HIERARCHICAL=1`` the flow still maps every unit in one process.
``make synth UNIT=cit_top`` therefore times the block the way a hierarchical
sign-off does:

* Every distinct unit, called a part here, is synthesized once in its own run
  of the flow, with ``syn/config.mk`` and ``syn/constraints.sdc``. The parts
  below it are black boxes (``SYNTH_BLACKBOXES``), so ``cit_fmcu``,
  ``cit_core`` and ``cit_top`` are synthesized with their own logic only.
* The replicated arithmetic is split off the same way. The exponent unit
  ``cit_rfu_rfe`` is a part of ``cit_rfu``, and ``cit_fp32_mul`` and
  ``cit_recip`` are parts of ``cit_post``, ``cit_pquant`` and ``cit_kvq``.
  Technology mapping of ``cit_rfu`` with its 17 exponent units inside had not
  finished after 78 minutes, and ABC takes far less time on the pieces. A
  part under several parents is synthesized once.
* A part that a build option reaches is synthesized once per build, with the
  values that its parent passes in that build. Every other part is
  synthesized once for both builds.
* Each part netlist is timed alone against the port budget of the SDC, with
  its black boxes left open (Synthesis).
* The part netlists are linked into one hierarchical netlist and timed in
  OpenSTA (``syn/link.tcl``), setup at WC and hold at BC, with the clock, port
  delays, drive and load of the SDC.

+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+
| Part                                    | Black boxes                              | Synthesized                               | Instances in ``cit_top``                        |
+=========================================+==========================================+===========================================+=================================================+
| ``cit_fmcu_dpu``, with ``cit_fmcu_mid`` | none                                     | once                                      | 32                                              |
+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+
| ``cit_fmcu``                            | ``cit_fmcu_dpu``                         | once                                      | 4                                               |
+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+
| ``cit_rfu_rfe``                         | none                                     | per build (``HAS_SKIP``)                  | 68                                              |
+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+
| ``cit_rfu``                             | ``cit_rfu_rfe``                          | per build (``HAS_SKIP``)                  | 4                                               |
+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+
| ``cit_fp32_mul``, ``cit_recip``         | none                                     | once                                      | in ``cit_post``, ``cit_pquant`` and ``cit_kvq`` |
+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+
| ``cit_post``                            | ``cit_fp32_mul``, ``cit_recip``          | per build (``HAS_INT8OUT``)               | 4                                               |
+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+
| ``cit_pquant``                          | ``cit_fp32_mul``, ``cit_recip``          | once                                      | 4                                               |
+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+
| ``cit_sas``                             | none                                     | once                                      | 4                                               |
+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+
| ``cit_core``                            | its five units                           | per build (``HAS_SKIP``, ``HAS_INT8OUT``) | 4                                               |
+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+
| ``cit_kvq``                             | ``cit_fp32_mul`` (21), ``cit_recip`` (5) | once                                      | 1                                               |
+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+
| ``cit_gbuf``, ``cit_dma``               | none                                     | once                                      | 1                                               |
+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+
| ``cit_stmu``                            | none                                     | per build (``HAS_STA``)                   | 1                                               |
+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+
| ``cit_cmd``                             | none                                     | per build (all three options)             | 1                                               |
+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+
| ``cit_top``                             | the six units                            | per build                                 | 1                                               |
+-----------------------------------------+------------------------------------------+-------------------------------------------+-------------------------------------------------+

The parts are independent make prerequisites, largest first, so ``make -j2
synth UNIT=cit_top`` runs two of them at a time. A part works in
``$(BUILD)/syn/parts/<build>/<part>/``, where the build is ``common`` for a
part that is the same in both builds, and leaves ``synth.log`` and
``timing.log`` there. A linked run writes ``link_timing.log`` and
``synth_summary.txt`` to ``$(BUILD)/syn/<unit>_<build>/``. Both logs give:

* the cells and macros of every part (``PART`` lines) and their total,
* the worst setup and hold slack at each corner (``SUMMARY`` lines),
* the ten worst setup endpoints at WC and hold endpoints at BC, one ``PATH``
  line each with the slack, the logic levels, the startpoint and the
  endpoint, then the worst path of each check in full,
* every failing setup endpoint at WC,
* the worst path into and out of every part (``CROSSING`` lines) and from
  each part to each other part at the same level (``BETWEEN`` lines),
* the wall time and peak memory of the OpenSTA run.

The ``CROSSING`` and ``BETWEEN`` lines are read from the slacks of the leaf
pins on the nets of each part boundary, which one timing update gives for
every pin. An input is charged to the part that drives its net, or to the
parent when logic of the parent drives it. A pin slack is the worst over both
corners.

The linked netlist does not fit in memory either. A linked core is about 1.8
million cells and the block about 8.5 million, and linking ``cit_fmcu``
(844,832 cells) peaks at 4.1 GB in OpenSTA, so the block would need about
41 GB. ``cit_fmcu``, ``cit_rfu`` and ``cit_post`` are therefore linked on their
own and join ``cit_core`` as timing models (``write_timing_model``, one per
corner), and the linked core joins ``cit_top`` as a model, four times. Paths
inside a modelled part are timed in its own linked run only, and a cell of a
model counts as one logic level. ``SYN_MODEL_PARTS=`` links the whole netlist
instead. A model is kept in ``$(BUILD)/syn/models/<build>/<part>/`` with the
cell and macro counts of its run, which a parent adds to its total.

Three things follow from timing before placement:

* Only data pins are timed. The reset nets are not buffered yet, so the reset
  port is a false path and recovery and removal checks are off.
* Clocks are ideal and wires carry no load. A net between two parts is not
  buffered across the boundary, so its driver sees every pin that it reaches.
* OpenSTA reads no parameter values on an instance, so they are removed from
  the netlists before linking (``linked.v`` beside each ``netlist.v``). Each
  part was synthesized with the values on its instances, except ``CORE_ID`` of
  ``cit_core``, which its logic does not use.

Two options help when parts are missing or come from elsewhere.
``SYN_LINK_OPEN`` leaves the named parts as black boxes, so that the rest can
be linked before every part is synthesized. No path into or out of an open
part is timed, and such a run writes no timing model. ``SYN_IMPORT="<part>=<file>"``
takes a part netlist from another run of this flow on the same RTL (the
``netlist.v`` of a part run or the ``1_2_yosys.v`` of a unit run), and the
part is then timed and linked like one synthesized here.

.. list-table:: Linked runs, ``make synth UNIT=<unit>``
   :header-rows: 1

   * - Unit
     - Build
     - Cells and macros
     - Setup WC (ps)
     - Hold BC (ps)
   * - ``cit_fmcu``, eight DPUs
     - both
     - 844,832
     - +935.1
     - +30.8
   * - ``cit_rfu``, 17 exponent units
     - each
     - not measured on this release (363,194 and 32 macros, +629.9 and
       -0.5 ps on an earlier RTL)
     -
     -
   * - ``cit_post``, 34 multipliers and 2 reciprocals
     - default
     - not measured on this release (307,391 and 17 macros, +1,039.7 and
       -2.0 ps on an earlier RTL)
     -
     -
   * - ``cit_post``, 16 multipliers and 1 reciprocal
     - minimal
     - not measured on this release (149,131 and 16 macros, +1,135.6 and
       +7.2 ps on an earlier RTL)
     -
     -
   * - ``cit_core``, FMCU, RFU and Post as models
     - default
     - not measured on this release (1,782,222 and 205 macros, +25.4 and
       +2.4 ps on an earlier RTL)
     -
     -
   * - ``cit_core``
     - minimal
     - not measured on this release (1,620,443 and 204 macros, +25.4 and
       +2.4 ps on an earlier RTL)
     -
     -
   * - ``cit_top``, four core models
     - default
     - not measured on this release (8,519,085 and 901 macros, +156.6 and
       -2.0 ps on an earlier RTL)
     -
     -
   * - ``cit_top``, four core models
     - minimal
     - not measured on this release (7,761,989 and 897 macros, +296.7 and
       -2.0 ps on an earlier RTL)
     -
     -

The worst path of ``cit_fmcu`` is inside each DPU, from the stage control
register ``u_dpu/control_q[23]`` through 32 cells into the first stage of an
adder of the group terms. The operand select into the 8 x 128 lanes keeps
more than that.

On the earlier RTL the worst path of the default block ran from the zero
threshold register of ``cit_cmd`` into the 17 exponent units of each core,
and that of the minimal block through the 64-bit adds of the performance
counters of ``cit_cmd``. Both keep less than a fifth of the period before
placement and must be checked after it.

Area
----

The cells of a part netlist are counted by input cone
(``scripts/area_cones.py``). The flow flattens a part, so a flop keeps its
hierarchical name and a gate does not. Each gate is therefore counted with the
first flop, macro or part input whose input cone holds it, searching
backwards from all of them at once, and gates that reach only output ports are
counted apart. ``scripts/area_operators.py`` counts the flops, arrays,
multipliers, adders and compares that Yosys infers from the RTL before
technology mapping.

.. list-table:: Own logic, ``make synth-part UNIT=<part>``, default build
   :header-rows: 1

   * - Part
     - Cells and macros
     - Cell area (um2)
     - Bits in flop arrays
   * - ``cit_rfu``
     - 112,361 and 32 macros
     -
     - 5,376
   * - ``cit_post``
     - 92,804 and 17 macros
     -
     - 9,468
   * - ``cit_fmcu_dpu``
     - 92,569
     - 10,829
     - 256
   * - ``cit_kvq``
     - 171,877 and 71 macros
     - 39,845
     -
   * - ``cit_stmu``
     - 147,871 and 5 macros
     -
     -

The cell area is the flow's Yosys report and includes the macros (234 um2 for
a ``fakeregfile_64x64``, 281 um2 for a ``fakeregfile_128x64``). The last
column counts the arrays of the RTL that stay in flops, without pipeline
registers.

Storage rule
~~~~~~~~~~~~

An array of 2 Kbit or more whose accesses fit the 1R1W register file sits
behind ``cit_ram_1r1w`` on macros. Every moved array keeps its one-cycle read,
so no pipeline depth changes. The wrapper's default flop limit stays at 4,096
bits, because lowering it to 2 Kbit would also move the 16 x 256 arrays of
``cit_sas_kvbuf`` onto macros, whose 218 ps clock-to-output would fall on
paths of ``cit_sas`` that keep only +25.4 ps. An instance lowers the limit
instead where the rule needs it:

* the INT8 inverse table of Post (64 x 32), written once per scale item and
  read once per code beat. One ``fakeregfile_64x64`` (234 um2) is smaller than
  2,048 flops with their 64-to-1 multiplexer (about 750 um2 of flops alone);
* the quantizer's V corner turn banks, 16 x 128 x 16 (``u_write.u_turn``). A
  row beat writes one 16-bit segment into each bank, every bank at its own
  address, so two banks never share a word, and each bank keeps its own
  macro with 16 of its 64 bits used. A 64-bit word of four segments would
  need 7,680 flops of held keys ahead of the write, against the 1,536 of the
  row hold;
* the quantizer's rotation row buffer, 8 x 256 (``u_rotate``). One beat is
  written and one read per cycle, never the same beat, and the RAM's
  registered read takes the place of the old read register, so the rotation
  keeps its latency. Four ``fakeregfile_64x64`` replace 2,048 flops and
  their read multiplexer;
* the three queues on ``cit_fifo_ram`` (RAM-backed queues), the quantizer's
  scale queue (42 x 48 in the RAM behind two head registers) among them.

The landing snoop's V bounds (32,768 bits) take a read-modify-write per
landing beat, a read of both key halves per cycle for the V scale pass and a
whole-slot clear, and the landing is never stalled. They are kept in three
RAMs under the default limit: a 64 x 512 merge copy read as a beat is
accepted, and one 32 x 512 read copy per key half, all written with the
merged word. A valid bit per slot, key half and block stays in flops, so a
slot clears in one cycle and an invalid word reads as the cleared bound. Two
bypass registers cover a beat on the word that the previous beat wrote and a
port read of the word being merged (Microarchitecture, Quantizer).

The V scale and middle words of the quantizer (``u_vscale``) are two RAMs of
64 x 128 with the kind as the upper address bit. RAM 0 holds the scales of key
group 0 and the middles of key group 1, and RAM 1 the other two, so each takes
one write and one read per cycle and maps to macros under the default limit.
The corner turn reads the lanes of a V item only after its last row, and the V
scale pass writes one store while the turn reads the other. The checker
asserts both (``a_turn_read_write``, ``a_store_read_write``), and
``a_scale_push_taken`` that every scale push finds room.

Arrays left in flops
~~~~~~~~~~~~~~~~~~~~

Every array of 2 Kbit or more of the RFU, Post and the quantizer is on a macro
except those below.

.. list-table::
   :header-rows: 1

   * - Array
     - Bits
     - Ports and access
     - Reason for flops
   * - ``cit_post`` output queue (``u_out``), 10 x 303
     - 3,030
     - FIFO with its head shown on the DMA write port in the cycle it is read
     - A RAM would add a 303-bit head register, and 10 words would take five
       ``fakeregfile_64x64`` (1,170 um2), more than the flops (about
       1,100 um2).
   * - ``cit_post`` group max-abs (``chunk_max_q``)
     - 1,984
     - 16 of 64 entries compared and updated by every final beat, all read by
       the scale pass
     - 16 read-modify-writes per cycle
   * - ``cit_post`` drain and block queues, 6 x 201 and 4 x 300
     - 1,206 and 1,200
     - FIFOs with their heads read in the same cycle
     - head without a read cycle
   * - ``cit_post`` scale table and reciprocal table
     - 1,024 each
     - four groups of a row read at once, or two readers in one cycle
     - wide or dual reads
   * - ``cit_rfu`` slot copies of m and l, rescale working copy, tile max
     - 1,024 each
     - all 16 row halves written in one cycle at a row group's start, up to
       three reads per cycle, 16 read-modify-writes per QK beat
     - wide writes and several reads per cycle

The state RAMs m and l of the RFU share a read address but are written at
different times, so without a write mask they cannot share a word, and each
uses eight ``fakeregfile_64x64`` at half depth.

DPU
~~~

``cit_fmcu_dpu`` holds one array, the 256 bits inside ``cit_fmcu_mid``, and is
nearly all arithmetic: 148 multipliers (128 lane products of 4 x 9 bits, 4
scale significand products, 8 halves of the term products and 8 in the middle
return), 262 adders and 60 compares. Its cells by input cone:

.. list-table:: ``cit_fmcu_dpu``, cells by input cone
   :header-rows: 1

   * - Part
     - Registers
     - Cells
     - Flops
   * - lane multipliers and parts of 8 lanes
     - ``part_s2``
     - 46,198
     - 256
   * - middle return (``u_mid``)
     - all of ``cit_fmcu_mid``
     - 19,833
     - 1,232
   * - dequantization terms
     - ``term_partial_s6``, ``term_pack_s7``
     - 10,276
     - 404
   * - three ``cit_fp32_add``
     - ``u_first_a``, ``u_first_b``, ``u_second``
     - 6,814
     - 309
   * - scale products and their operands
     - ``scale_partial_s4``, ``scale_product_s5`` and the scales, picks and
       row sums of stages 2 and 3
     - 4,422
     - 580
   * - bypass delays and result select
     - ``value_*``, ``first_*_s12``, ``first_*_s13``
     - 1,808
     - 448
   * - group sums and taps
     - ``group_sum_s3``, ``slot_sum_s4``
     - 1,607
     - 146
   * - sum normalization
     - ``slot_float_s4``, ``slot_float_s5``
     - 1,471
     - 121
   * - control pipeline
     - ``control_q``
     - 140
     - 60

Half the DPU is its 128 lane multipliers with the first adder level, about
360 cells per lane, and the flops are 4% of the cells. Nothing in it is a
candidate for a macro, so its area goes down only with narrower or shared
arithmetic.

Layout
------

``make pnr`` takes the units of ``cit_top`` one at a time through the flow to
the final report, from the same ``syn/config.mk`` and ``syn/constraints.sdc``
as every other run, and then prints one table of all of them. The list of runs
is ``PNR_RUNS`` in ``syn/signoff.mk``. ``UNIT=`` (and ``SYN_BUILD=minimal``)
runs one entry, and ``make pnr-table`` prints the table again without running
the flow.

.. code-block:: text

   make pnr                                       # every run of PNR_RUNS, then the table
   make pnr UNIT=cit_rfu_rfe SYN_BUILD=minimal    # one run and its row
   make pnr-table                                 # table of the runs already made

A run passes when every net is routed, the router reports no DRC violation,
every port but the clock has its own minimum and maximum delay, and neither
setup nor hold slack is negative at WC or at BC, at 2,500 ps with the port
delays of Constraints. ``syn/pnr_table.py`` reads each run folder: the
``SUMMARY`` lines of ``pnr_timing.log`` (the final stage with extracted
parasitics and propagated clocks), ``5_route_drc.rpt``, the net count and the
unrouted nets of the detailed route, the port delays of ``6_final.sdc``
against the ports of ``6_final.v``, and the elapsed time and peak memory of
every step log. A missing report or a ``SUMMARY`` line it cannot read fails
the row, and a run without a final report is listed with the step where it
stopped.

``pnr-unit`` runs the flow to global route, then detailed route, then the
rest, so that the router can be given fewer threads (``PNR_ROUTE_CORES``, by
default ``SYN_CORES``). Fewer threads did not lower the router's memory on
``cit_dma``, so no unit sets it.

Floorplan
~~~~~~~~~

Every run starts from a square core at 40% utilization, with the ports placed
by the IO placer on M4 and M5, at least two tracks apart. There are three
exceptions, all in ``syn/config.mk``.

* A part laid out alone can have more ports than the edge of that core holds,
  because its ports are the wide buses between units. ``cit_sas_flow`` has
  2,946 ports on 103 um2 of cells. Once synthesis has written the netlist,
  ``syn/pin_utilization.py`` lowers the utilization until every port fits on
  85% of the pin positions of the core edge. This gives ``cit_sas_dispatch``
  23.1%, ``cit_sas_intake`` 24.3%, ``cit_sas_issue`` 5.9% and
  ``cit_sas_flow`` 1.5%. The run of ``cit_sas_flow`` in Results was made with
  the edge at most 70% full, at 1.0%.
* ``cit_dma`` runs at 50% with a placement density of 0.65 (below).
* ``cit_gbuf_bank`` runs at 30% with its macros placed by script (Results).

The detailed router makes one worker for every 7 by 7 cells of the global
route grid and runs the workers in four interleaved sets. It keeps the routes
of every worker of a set in memory until the whole set is done, so its peak
memory grows with the die area as well as with the routing.

``cit_dma`` has 3,003 ports (AXI data in both directions, the landing port and
the four core write beats) on 4,107 um2 of cells. We first gave it a core of
143 um at 20%, with its ports three tracks apart and a placement density of
0.35, to ease the pin escapes. Global route had no overflow (11.2% of its
resources used), but the first iteration of the detailed route held 11.7 GB
at 40% of its workers, and the process was ended by the machine's memory
limit at 12.2 GB. At 50% the core is 90.5 um and the ports use 80% of the
pin positions at two tracks. Global route then used 21.0% of its resources
with no overflow, and the detailed route peaked at 9.5 GB and needed five
iterations (6,970, 667, 313, 10 and 0 violations).

Sizes
~~~~~

The sizes of the units are local parameters of ``cit_pkg`` (lanes, DPUs,
banks, trackers and buffer depths), shared by every unit. A unit past 40,000
cells is laid out by its parts, each a module of its own. A part with a build
option of its own is laid out in both builds, and a part without one is the
same netlist in both builds and is laid out once. The glue of a unit around
its parts is not laid out.

A part that is itself past 40,000 cells is laid out at a reduced size,
through a parameter that its parent leaves at the default. The values are
``PNR_PARAMS_<part>`` in ``syn/signoff.mk``, and the table of Results names
them. A part whose parent sets other parameters is laid out with the parent's
values.

.. list-table::
   :header-rows: 1

   * - Part
     - Parameter
     - Cells at synthesis, full and reduced
   * - ``cit_kvq_lane``
     - ``LANE_COUNT`` 4 of 16 identical lanes
     - 114,386, reduced not measured
   * - ``cit_stmu_post``
     - ``QUEUE_DEPTH`` 12 of 48 entries in each core queue
     - 44,591 and 32,754
   * - ``cit_rfu_rowsum``
     - ``CHUNK_KEYS`` 4 of 16 keys in the chunk tree
     - 45,207 and 18,428
   * - ``cit_post_scale``
     - ``ROWS`` 2 of 8 rows
     - 59,663 and 29,058 with 1 macro
   * - ``cit_fmcu_dpu``
     - ``GROUP_LANES`` 8 of 32 lanes in each of the four scale groups
     - 92,569 and 56,643

The reduced parts keep their control and pipeline registers. ``cit_fmcu_dpu``
stays past 40,000 cells at its smallest size, because most of it is the
dequantization of its four groups, which has no size parameter, and it is not
laid out. ``cit_sas_kvbuf`` (92,165 cells) and ``cit_gbuf`` whole (114,327
cells and 64 macros) have no size parameter and are not laid out either.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at synthesis
     - Laid out as
   * - ``cit_dma``
     - 31,091
     - whole
   * - ``cit_cmd``
     - 71,467
     - ``cit_cmd_ring`` and ``cit_cmd_regs`` in both builds,
       ``cit_cmd_track`` and ``cit_cmd_abort`` once
   * - ``cit_stmu``
     - more than 40,000
     - ``cit_stmu_agen``, ``cit_stmu_trav``, ``cit_stmu_issue``,
       ``cit_stmu_wtrav``, ``cit_stmu_post`` (reduced), ``cit_stmu_resid``
       and ``cit_fifo_ram`` at the shape of the pending queue (286 bits by
       32 on macros). No part has a build option, and the minimal build only
       leaves out ``cit_stmu_wtrav`` and ``cit_stmu_resid``, so the default
       runs cover it.
   * - ``cit_gbuf``
     - 114,327 and 64 macros
     - ``cit_gbuf_bank``, ``cit_gbuf_slots`` and the whole unit, because the
       crossbar with its request queues cannot be placed alone (Synthesis)
   * - ``cit_kvq``
     - more than 40,000
     - ``cit_kvq_match``, ``cit_kvq_lane`` (reduced), ``cit_kvq_pack``,
       ``cit_kvq_read``, ``cit_kvq_vscale``, ``cit_kvq_write``,
       ``cit_kvq_land`` and ``cit_kvq_rotate``, the queues at the depths
       that ``cit_kvq`` gives them
   * - ``cit_sas``
     - 129,196 and 148 macros
     - ``cit_sas_intake``, ``cit_sas_issue``, ``cit_sas_dispatch``,
       ``cit_sas_flow``, ``cit_sas_kvbuf`` and ``cit_sas_qbuf``.
       ``cit_sas_acc`` and ``cit_sas_pbuf`` hold little besides their macros,
       which are those of ``cit_sas_qbuf``.
   * - ``cit_fmcu``
     - more than 40,000
     - ``cit_fmcu_dpu`` (reduced) and its ``cit_fp32_add``
   * - ``cit_rfu``
     - more than 249,000 (17 ``cit_rfu_rfe``)
     - ``cit_rfu_rfe`` and ``cit_rfu_rescale`` in both builds,
       ``cit_rfu_rowsum`` (reduced) and ``cit_pair_bank`` at the shape of
       the score banks, which Post shares
   * - ``cit_pquant``
     - 30,290 and 8 macros of own logic, with ``cit_recip`` and two
       ``cit_fp32_mul``
     - ``cit_recip``, ``cit_fp32_mul``
   * - ``cit_post``
     - 92,804 and 17 macros of own logic
     - ``cit_post_recip``, ``cit_post_scale`` (reduced, default build only),
       ``cit_post_out`` at the default build's queue depth of 10, which holds
       the minimal build's 6, ``cit_post_quant`` and ``cit_post_walk``

Results
~~~~~~~

One row per run of ``PNR_RUNS``. A pass meets every check above, and the
slack columns are the final layout's.

.. list-table:: ``make pnr``
   :header-rows: 1

   * - Run
     - Build
     - Cells at synthesis
     - Setup WC (ps)
     - Hold BC (ps)
     - Time (min), memory (GB)
     - Result
   * - ``cit_dma``
     - default
     - 31,091
     - -338.3
     - +37.9
     - 62, 10.0
     - fail, setup at WC and at BC (-78.7 ps)
   * - ``cit_cmd_ring``
     - default
     - 37,068
     -
     -
     -
     - not run, for time
   * - ``cit_cmd_ring``
     - minimal
     -
     -
     -
     -
     - not run, for time
   * - ``cit_cmd_regs``
     - default
     - 4,650
     - +1,129.9
     - +35.1
     - 14, 2.8
     - pass, RTL unchanged since the run, earlier port budget. The run under
       these constraints was stopped in detailed route (signal 15) and not run
       again for time
   * - ``cit_cmd_regs``
     - minimal
     - 4,556
     - +1,134.9
     - +37.5
     - 22, 2.2
     - pass, earlier port budget
   * - ``cit_cmd_track``
     - default
     - 2,340
     - -513.7
     - +37.6
     - 15, 1.2
     - fail, setup at WC and at BC (-450.3 ps)
   * - ``cit_cmd_abort``
     - default
     - 23,051
     - +260.0
     - +39.3
     - 98, 9.6
     - pass, RTL unchanged since the run, earlier port budget
   * - ``cit_stmu_agen``
     - default
     - 25,476
     -
     -
     -
     - did not finish, stopped in detailed route for memory, not run again for time
   * - ``cit_stmu_trav``
     - default
     - 1,991
     - +166.8
     - +40.1
     - 10, 1.2
     - pass
   * - ``cit_stmu_issue``
     - default
     - 8,107
     - +1,030.4
     - +44.3
     - 33, 3.5
     - pass, earlier port budget
   * - ``cit_stmu_wtrav``
     - default
     - 18,793
     -
     -
     -
     - not run, for time
   * - ``cit_stmu_post``, ``QUEUE_DEPTH`` 12
     - default
     - 32,754
     -
     -
     -
     - not run, for time
   * - ``cit_stmu_resid``
     - default
     - 39,535
     -
     -
     -
     - not run, for time
   * - ``cit_fifo_ram``, 286 by 32, on macros
     - default
     - 3,401 and 5 macros
     - +1,179.5
     - +18.8
     - 36, 2.5
     - pass, earlier port budget
   * - ``cit_gbuf_bank``
     - default
     - 2,562 and 4 macros
     - +1,306.2
     - +3.7
     - 26, 9.1
     - pass, RTL unchanged since the run
   * - ``cit_gbuf_slots``
     - default
     - 6,906
     -
     -
     -
     - not measured on this release (pass, +922.3 and +38.9 ps, on an earlier RTL and the earlier port budget)
   * - ``cit_gbuf``
     - default
     - 114,327 and 64 macros
     -
     -
     -
     - not run, past 40,000 cells with no size parameter
   * - ``cit_kvq_match``
     - default
     -
     -
     -
     -
     - not run, for time
   * - ``cit_kvq_lane``, ``LANE_COUNT`` 4
     - default
     -
     -
     -
     -
     - not run, for time
   * - ``cit_kvq_pack``
     - default
     -
     -
     -
     -
     - not run, for time
   * - ``cit_kvq_read``
     - default
     -
     -
     -
     -
     - not run, for time
   * - ``cit_kvq_vscale``
     - default
     -
     -
     -
     -
     - not run, for time
   * - ``cit_kvq_write``
     - default
     -
     -
     -
     -
     - not run, for time
   * - ``cit_kvq_land``
     - default
     -
     -
     -
     -
     - not run, its move onto register files came after the layout runs started
   * - ``cit_kvq_rotate``
     - default
     -
     -
     -
     -
     - not run, its move onto register files came after the layout runs started
   * - ``cit_sas_intake``
     - default
     - 2,843
     - +1,199.8
     - +42.4
     - 24, 1.8
     - pass, earlier port budget
   * - ``cit_sas_issue``
     - default
     - 11,510
     -
     -
     -
     - not run, for time
   * - ``cit_sas_dispatch``
     - default
     - 1,218
     - +783.4
     - +42.4
     - 8, 1.2
     - pass, earlier port budget
   * - ``cit_sas_flow``
     - default
     - 659
     - +1,312.7
     - +24.7
     - 28, 3.5
     - pass, earlier port budget
   * - ``cit_sas_kvbuf``
     - default
     - 92,165
     -
     -
     -
     - not run, past 40,000 cells with no size parameter
   * - ``cit_sas_qbuf``
     - default
     - 1,672
     -
     -
     -
     - did not finish, stopped in the second iteration of detailed route for time
   * - ``cit_fmcu_dpu``, ``GROUP_LANES`` 8
     - default
     - 56,643
     -
     -
     -
     - not run, past 40,000 cells at its smallest size
   * - ``cit_fp32_add``
     - default
     - 2,508
     - +488.5
     - +51.0
     - 19, 2.1
     - pass, RTL unchanged since the run, earlier port budget
   * - ``cit_rfu_rfe``
     - default
     - 14,662
     - +427.6
     - +40.4
     - 135, 5.1
     - pass, RTL unchanged since the run, earlier port budget
   * - ``cit_rfu_rfe``
     - minimal
     - 14,455
     -
     -
     -
     - did not finish, stopped in detailed route, not run again for time
   * - ``cit_rfu_rowsum``, ``CHUNK_KEYS`` 4
     - default
     - 18,428
     -
     -
     -
     - not run, for time
   * - ``cit_rfu_rescale``
     - default
     -
     -
     -
     -
     - not run, for time
   * - ``cit_rfu_rescale``
     - minimal
     -
     -
     -
     -
     - not run, for time
   * - ``cit_pair_bank``
     - default
     - 12,297
     -
     -
     -
     - not run, for time
   * - ``cit_fp32_mul``
     - default
     - 4,845
     - +565.5
     - +50.1
     - 24, 2.5
     - pass, RTL unchanged since the run, earlier port budget
   * - ``cit_recip``
     - default
     - 24,942
     - +827.4
     - +49.6
     - 156, 7.4
     - pass, RTL unchanged since the run, earlier port budget
   * - ``cit_post_recip``
     - default
     - 30,493 and 8 macros
     - +671.5
     - +5.9
     - 103, 10.3
     - pass, RTL unchanged since the run, earlier port budget
   * - ``cit_post_scale``, ``ROWS`` 2
     - default
     - 29,058 and 1 macro
     -
     -
     -
     - not run, for time
   * - ``cit_post_out``, ``DEPTH`` 10
     - default
     - 15,909
     -
     -
     - 45, 4.2
     - did not finish, stopped in detailed route (signal 15), not run again
       for time. Setup at WC after global route was -533.3 ps
   * - ``cit_post_quant``
     - default
     -
     -
     -
     -
     - not run, for time
   * - ``cit_post_walk``
     - default
     -
     -
     -
     -
     - not run, for time

The rows marked as passing with unchanged RTL were not run again on this
release's RTL, and their run folders are not in this build folder, so
``make pnr-table`` counts them as not run. The rows marked "earlier port
budget" were laid out with 500 ps outside every port, not on these
constraints. ``cit_gbuf_bank`` has no line in the port budget table, so its
row holds under them. The machine has 8 cores and 24 GB
shared with other builds, and the runs used ``SYN_CORES=4`` for ``cit_dma`` and 1 for the small parts,
with at most about 10 GB at once. The detailed route is the step that limits
how many runs go side by side, because it needs 1 to 3.5 GB on a small part
and up to 10 GB on a part of 30,000 cells.

``cit_dma`` at 50% utilization (Floorplan) routes with no DRC violation in
62 minutes and 10.0 GB, and fails setup under the port budget table. Setup at
WC is -338.3 ps on 533 endpoints, all of them outputs with 2,150 ps or more
outside: ``dma_gbuf_wr_req`` (270), ``dma_cmd_rdata`` (258),
``dma_cmd_rd_idle`` (4) and ``dma_cmd_rdata_valid`` (1). The worst path runs
from the command queue's read pointer ``u_rd.u_cmd_queue.read_ptr`` through
6 levels to ``dma_cmd_rdata[57]``. Setup at BC is -78.7 ps, hold at BC
+37.9 ps and hold at WC +41.0 ps.

The layouts of ``cit_cmd_regs`` and ``cit_post_out`` under these constraints
were both ended by signal 15 in detailed route, at the same moment, with 1.7 GB
and 4.2 GB in use, while ``cit_dma`` routed beside them.

``cit_cmd_track`` fails setup under the port budget table. Its worst path
runs from the input ``dma_cmd_wr_ready`` through 4 levels to the output
``track_abort_clear_valid``, and the delays outside those two ports (1,250 ps
and 1,650 ps) already sum to more than the period. ``cit_stmu_trav`` passes
with +166.8 ps of setup at WC, from ``cmd_unit_drain[2]`` to ``out_valid``.

The three small parts of ``cit_sas`` pass on their pin-limited cores.
``cit_sas_flow`` is almost only wires between its 2,946 ports, and its hold
at BC (+24.7 ps) is the lowest of the three. ``cit_fifo_ram`` at the shape of
the pending queue passes with its five macros, at +18.8 ps of hold at BC.
``cit_stmu_issue`` passes with +1,030.4 ps of setup at WC. ``cit_sas_qbuf``
was stopped in the second iteration of its detailed route, for time.

``cit_gbuf_bank`` needs its macros placed by script
(``syn/cit_gbuf_bank_macros.tcl``). The macro placer put the four macros
against the bottom edge of the core with their clock pins on it, with or
without a fence, and the clock then reached a macro up to 250 ps after the
flop that drives it, which the clock tree step could not repair. The script
places the macros in two pairs along the bottom, the macros of a pair facing
each other across a channel of 25.3 um, mirrored (MY) on the left and
unrotated (R0) on the right. Every pin of the macro is on one side edge with
the clock at its top, so in both orientations the clock pin lies towards the
flops. The pins of the unit stay off the bottom edge and the lowest 100 um of
the sides, and the core is at 30% utilization to make the channels that wide.

Hold at BC on ``cit_gbuf_bank`` also fell 1.9 ps between global route and the
extracted layout, onto the write data of the macro that the clock reaches
last, so the unit sets ``HOLD_SLACK_MARGIN`` to 10 ps (``syn/config.mk``) and
the hold repair at the clock tree and after global route aims 10 ps above
zero. Its final hold at BC is +3.7 ps, on ``xbar_bank_wdata_s1[164]`` to
``wd_in[164]``, where the clock reaches the macro 33 ps after the reference
flop. A change to the floorplan or the clock tree of this unit must be
checked again at BC.

``cit_gbuf`` is placed whole with ``make place UNIT=cit_gbuf``, which takes
about 3.5 hours. The hierarchical macro placer made no progress on its flat
netlist, so its 64 macros are placed by ``syn/cit_gbuf_macros.tcl``. Each
bank is a column of its four macros, banks 2k and 2k+1 face each other across
a channel of 15 um with their pins inward, and the eight pairs fill the lower
half of the core. The crossbar and the slot allocator take the upper half,
and the ports stay off the bottom edge and the lower 360 um of the side
edges. Its placement on this release's RTL is not measured. The last one, on
an earlier RTL, missed setup at WC by 482.0 ps on the slot allocator's
decrement inputs, which are now registered.

Gate level
----------

The whole block cannot be synthesized here (Whole block), so the gate-level
checks run on ``cit_top`` with one unit replaced by its synthesized netlist
and every other unit as RTL. The netlist is the flat ``1_2_yosys.v`` of the
flow run in ``$(BUILD)/syn/<unit>_<build>/``, and ``make gate`` synthesizes the
unit first if it is missing. The cells are simulated with the ASAP7 models
(``*RVT*.v`` and ``empty.v`` of the platform's ``verilog/stdcell``) and the
macros with ``syn/fakeram_models.v``. The bound checker of the unit is left
out, because it refers to RTL names that the netlist no longer has. Every
instance of the unit uses the netlist, four of them for a core unit. The
netlist has no parameters, so a copy of it declares each build option with
the value it was synthesized with.

A unit with replicated parts of its own (``cit_rfu``, ``cit_post``,
``cit_fmcu`` and ``cit_kvq``, listed in ``GATE_PART_UNITS``) is too large to
build flat, so it is taken from its part netlist (Whole block), and the parts
that the netlist leaves as black boxes stay RTL. Each of those parts
(``cit_rfu_rfe``, ``cit_fp32_mul``, ``cit_recip`` and ``cit_fmcu_dpu``) is
then checked as a unit of its own, with every instance of it in ``cit_top``
as netlist. Its part netlist has no parts, so it is the same as a flat run.
Yosys lists the local parameters of a black box on its instance as well, so
the copy of the netlist keeps only the build options there.

.. code-block:: text

   make gate UNIT=cit_dma          # both checks below
   make gate-test UNIT=cit_dma     # top-level test smoke through the C++ harness
   make gate-reset UNIT=cit_dma    # reset from an all-X start in Icarus
   make gate                       # both checks for every unit of GATE_UNITS

``gate-test`` builds the harness with Verilator as ``make test-top`` does, with
random initial values, and runs test smoke (``GATE_TEST``), the smallest dense
job, bit-exact against the model. It compiles every sequential cell of the
platform as a clocked model (``dv/gate/cit_gate_seq.v``). The platform models
its flops as user-defined primitives, which Verilator does not order against
each other or against flops written as ``always`` blocks, so a pulse can cross
two flops on one clock edge. A chain of two ``DFFASRHQNx1`` does this in
Verilator and not in Icarus, and the netlists of ``cit_cmd_ring`` and
``cit_pquant`` differ from their RTL with the platform's models and match it
with clocked ones. The combinational cells give their Liberty functions for every input
under Verilator.

``gate-reset`` keeps the platform's models, which Icarus runs correctly and
which carry X through reset as the cell library defines it. Icarus does not
read the RTL, so Yosys writes the rest of ``cit_top`` as plain Verilog with
the unit as a black box, and Icarus simulates it with
``dv/gate/cit_gate_reset_tb.sv``. Every flop, RAM word and input starts at X.
The testbench drives ``rst_n`` low and every input to idle, holds reset for 16
cycles, releases it and runs 64 more cycles. From the fifth cycle of reset on
it checks that the AXI4-Lite ready and valid outputs, the AXI4 valid, ready
and ``m_axi_wlast`` outputs and ``irq`` are 0 or 1 at every cycle. Address,
ID, length and response fields are checked only while their valid is high.
The parts that a part netlist leaves as RTL are written by Yosys on their own,
flattened and renamed with ``_rtl``, so that they cannot meet a module of the
same name in the rest of ``cit_top``.

The reset check is why two outputs of ``cit_dma`` are gated. ``m_axi_wlast`` is ANDed with
``m_axi_wvalid``, because the W queue entries behind it are data and are not
reset. The address generator presents the open burst's tag as 0 while no
burst is open, because ``rd_agen_step`` looks up the drain bit by that tag,
and an unreset tag carried X into ``m_axi_arvalid`` in the netlist. Every
other array lookup of the DMA by an unreset field is ANDed with the valid of
its entry, and the one such lookup of ``cit_cmd`` has a reset index.

.. list-table:: Gate level
   :header-rows: 1

   * - Unit as netlist
     - Build
     - Cells and macros
     - ``make gate-test UNIT=...`` (smoke)
     - ``make gate-reset UNIT=...``
   * - ``cit_dma``
     - both
     - 31,091
     - pass, bit-exact, 12,264 cycles
     - pass
   * - ``cit_cmd``
     - default
     - 71,467
     - pass, bit-exact, 12,264 cycles
     - pass
   * - ``cit_pquant``
     - both
     - 118,104 and 8 macros
     - pass, bit-exact, 12,264 cycles
     - pass
   * - ``cit_stmu``
     - default
     - 147,866 and 5 macros
     - pass, bit-exact, 12,264 cycles
     - pass
   * - ``cit_rfu``, own logic
     - default
     - 112,312 and 32 macros
     - pass, bit-exact, 12,264 cycles
     - pass
   * - ``cit_post``, own logic
     - default
     - 92,751 and 17 macros
     - pass, bit-exact, 12,264 cycles
     - pass
   * - ``cit_gbuf``
     - both
     - 114,263 and 64 macros
     - pass, bit-exact, 12,264 cycles
     - pass
   * - ``cit_sas``
     - both
     - 129,048 and 148 macros
     - pass, bit-exact, 12,264 cycles
     - pass, 9.3 GB
   * - ``cit_kvq``, own logic
     - both
     - 171,780 and 71 macros
     - pass, bit-exact, 12,264 cycles
     - not run
   * - ``cit_cmd``, ``cit_stmu``, ``cit_post`` own logic
     - minimal
     - 60,917, 70,645 and 5 macros, 46,617
     - not run
     - not run
   * - ``cit_fmcu``, own logic, and ``cit_fmcu_dpu``
     - both
     - 104,288 and 92,569
     - not run
     - not run
   * - ``cit_rfu_rfe``
     - each build
     - 14,662, minimal 14,455
     - not run
     - not run
   * - ``cit_fp32_mul``, ``cit_recip``
     - both
     - 4,845 and 24,942
     - not run
     - not run

The rows marked both are units without a build option of their own, whose
netlist is the same in the two builds, and were run in the default build.
``cit_rfu`` has ``HAS_SKIP`` but passes it only to its exponent units, so its
own netlist is the same in both builds. A gate-reset pass means every control
output is known through reset and the 64 cycles after it. ``cit_cmd`` is in
the list because it drives the AXI4-Lite outputs and ``irq``. The netlists
are those of synthesis, and the cell counts are the standard cells of the
netlist as simulated.

Each build of ``cit_top`` for ``gate-test`` with one of the larger units took
6 to 17 minutes and at most 5.8 GB, and the smoke test itself 3 to 12 seconds.
``gate-reset`` took 4 to 21 minutes and at most 7.9 GB, and 35 minutes and
9.3 GB with ``cit_sas``, most of it in Yosys writing the RTL part of
``cit_top`` and Icarus compiling it. The checks marked
not run were not run, for time, because only one of them can run at a time in
the memory we have.
