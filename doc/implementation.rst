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
   make place UNIT=cit_fmcu_dpu                  # placement only, estimated wires
   make pnr UNIT=cit_fp32_add                    # through detailed route and final report
   make ram-check                                # RAM wrappers against their macro netlists

A run works in ``$(BUILD)/syn/<unit>_<build>/`` and leaves the flow's logs,
reports and results there. ``synth_summary.txt``, ``place_summary.txt`` and
``pnr_summary.txt`` hold the cell count, the macro count, the worst setup and
hold slack at each corner, the number of failing setup endpoints at WC, and the
worst setup path. The full timing log beside them also lists the cells and
macros of every instance down to two levels of hierarchy (``UNIT`` lines), the
ten worst setup endpoints at WC and the ten worst hold endpoints at BC, and
every failing setup endpoint at WC. The core utilization is
40% unless ``CORE_UTILIZATION`` is given on the command line.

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

We chose the synthesis options on the two FP32 units. The table gives the worst
setup slack at WC after synthesis.

.. list-table::
   :header-rows: 1

   * - Setting
     - ``cit_fp32_add`` (ps)
     - ``cit_fp32_mul`` (ps)
   * - As configured
     - +850.9
     - +856.5
   * - Without ``-noabc``
     - +749.7
     - +925.7
   * - Without ``-booth``
     - +850.9
     - +841.8
   * - With the platform's full-adder map
     - +340.2
     - +486.1

The FP32 adders and the integer adder trees dominate the design, so
``-noabc`` is kept although the multiplier does better with the generic pass.

Constraints
-----------

Every unit port is launched or captured by a flop of a neighbouring unit, so
each side of a port keeps a fifth of the period.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2,500 ps
   * - Input delay, maximum and minimum
     - 500 ps and 50 ps on every input but ``clk``
   * - Output delay, maximum and minimum
     - 500 ps and 20 ps on every output
   * - Reference of the maximum delays
     - ``clk_ideal``, a virtual clock of 2,500 ps
   * - Reference of the minimum delays
     - ``clk`` at the clock pin of one flop of the unit, or ``clk_ideal`` at
       ``cit_top``
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 2 fF

Inside ``cit_top`` the flop on the far side of a unit port sits behind the
same clock tree as the unit's own flops. The minimum delays of a unit are
therefore measured from the clock at one of its flops (``-reference_pin``),
the first flop that the netlist connects directly to ``clk``. Before the clock
tree that pin sees the ideal edge, and after it the minimum delays follow the
insertion delay of the tree at each corner. The skew between that flop and the
others of the unit comes out of the 50 ps and 20 ps. Measured from the ideal
edge, every registered input of ``cit_dma`` missed hold by the tree latency
after the clock tree (Layout, Hold at the clock tree).

OpenSTA keeps one reference pin for both delays of a port on one clock, so the
maximum delays are set on ``clk_ideal``. A virtual clock has no tree, so they
stay at the ideal edge with the same values as before. At ``cit_top`` the ports
meet logic outside the block, and both delays refer to ``clk_ideal``.

There is one exception. At ``cit_top`` the ``rst_n`` port is a false path,
because it asserts asynchronously and is released through ``cit_reset_sync``.
Inside a unit, ``rst_n`` comes from that synchronizer and is timed as a
normal input.

The synthesis report times the netlist with ideal clocks and no wire load. The
reset net is not yet buffered at that point, so paths from ``rst_n`` are left
out of the synthesis report only. After layout, clocks are propagated,
parasitics come from extraction, and reset paths are timed.

RAM mapping
-----------

``cit_ram_sp`` and ``cit_ram_1r1w`` keep a behavioural array for simulation,
lint and elaboration. Under ``CIT_FAKERAM`` an array of more than 4,096 bits is
tiled onto macros by depth and width. An array of 4,096 bits or less stays as
flops in every build, unless its instance lowers the limit (``FLOP_MAX_BITS``
of ``cit_ram_1r1w``). The INT8 inverse table of Post, the corner turn banks
and rotation row buffer of the quantizer, and the three queues on
``cit_fifo_ram`` (the pending queue of the tile manager, the packer's write
queue and the quantizer's scale queue) set it to 0 (Area).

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
the model, because the macro does not define it.

.. list-table::
   :header-rows: 1

   * - Shape (words x bits)
     - Wrapper
     - Used by
     - Mapping per instance
   * - 1024 x 256
     - sp
     - ``cit_gbuf_bank``
     - 4 ``fakeram7_256x256``
   * - 1024 x 512
     - 1r1w
     - ``cit_sas_acc``
     - 64 ``fakeregfile_128x64``
   * - 256 x 544
     - 1r1w
     - ``cit_sas_pbuf``
     - 18 ``fakeregfile_128x64``
   * - 256 x 256
     - 1r1w
     - ``cit_sas_qbuf``
     - 8 ``fakeregfile_128x64``
   * - 128 x 256
     - 1r1w
     - ``cit_sas_kvbuf``
     - 4 ``fakeregfile_128x64``
   * - 128 x 64
     - 1r1w
     - ``cit_rfu_scores``, ``cit_post``
     - 1 ``fakeregfile_128x64``
   * - 64 x 512
     - 1r1w
     - ``cit_rfu_rescale``
     - 8 ``fakeregfile_64x64``
   * - 32 x 512
     - 1r1w
     - ``cit_rfu``, ``cit_pquant``, ``cit_post``, ``cit_kvq_vscale``
     - 8 ``fakeregfile_64x64``
   * - 72 x 270
     - 1r1w
     - ``cit_kvq_wordq`` (input queue)
     - 5 ``fakeregfile_128x64``
   * - 64 x 128
     - 1r1w
     - ``cit_kvq_vscale``
     - 2 ``fakeregfile_64x64``
   * - 128 x 16, ``FLOP_MAX_BITS`` 0
     - 1r1w
     - ``cit_kvq_turn``
     - 1 ``fakeregfile_128x64``
   * - 42 x 48, ``FLOP_MAX_BITS`` 0
     - 1r1w
     - ``cit_kvq_match`` (scale queue, ``cit_fifo_ram``)
     - 1 ``fakeregfile_64x64``
   * - 8 x 256, ``FLOP_MAX_BITS`` 0
     - 1r1w
     - ``cit_kvq_rotate`` (row buffer)
     - 4 ``fakeregfile_64x64``
   * - 64 x 256
     - 1r1w
     - ``cit_sas_qbuf``
     - 4 ``fakeregfile_64x64``
   * - 64 x 32, ``FLOP_MAX_BITS`` 0
     - 1r1w
     - ``cit_post_scale``
     - 1 ``fakeregfile_64x64``
   * - 30 x 286, ``FLOP_MAX_BITS`` 0
     - 1r1w
     - ``cit_stmu_post`` (``cit_fifo_ram``)
     - 5 ``fakeregfile_64x64``
   * - 14 x 274, ``FLOP_MAX_BITS`` 0
     - 1r1w
     - ``cit_kvq_pack`` (``cit_fifo_ram``)
     - 5 ``fakeregfile_64x64``
   * - 32 x 256
     - 1r1w
     - ``cit_sas_kvbuf``, ``cit_kvq_vscale``
     - 4 ``fakeregfile_64x64``
   * - 16 x 256
     - 1r1w
     - ``cit_sas_kvbuf``
     - flops

``make ram-check`` synthesizes each shape with Yosys, macros included, and
runs 4,000 cycles of random reads and writes through the netlist and the
behavioural wrapper in Icarus, with behavioural models of the macros
(``syn/fakeram_models.v``). All 22 shapes of its list pass, every shape in the
table among them. The list also holds
the instances that lower the flop limit (written ``DEPTHxWIDTH@LIMIT``:
64 x 32, 128 x 16, 42 x 48, 8 x 256, 30 x 286 and 14 x 274, all at 0), which must map
onto macros, and 49 x 270 and 32 x 128, the shapes of the quantizer's queue
and word RAMs before their change. The check fails
when the read-row register is bypassed, so it does see a wrong row select.

Synthesis results
-----------------

Each unit below was taken through synthesis on the default build and timed at
the slow corner before placement. The target column gives the command that
produced the row.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - WNS at WC (ps)
     - Worst path
     - Target
   * - ``cit_fp32_add``
     - 2,508
     - +850.9
     - ``a`` to ``magnitude_s1``
     - ``make synth UNIT=cit_fp32_add``
   * - ``cit_fp32_mul``
     - 4,845
     - +856.5
     - ``b`` to ``part_low_s1``
     - ``make synth UNIT=cit_fp32_mul``
   * - ``cit_recip``
     - 23,960
     - +1,157.9
     - ``g_step[0].u_sub.magnitude_s1`` to ``g_step[0].u_sub.y``
     - ``make synth UNIT=cit_recip``
   * - ``cit_fmcu_dpu``
     - 69,682
     - +545.5
     - ``wide_s1`` to ``part_s2``
     - ``make synth UNIT=cit_fmcu_dpu``
   * - ``cit_rfu_rfe``
     - 14,662
     - +908.0
     - ``flags_s6`` to ``u_add.magnitude_s1``
     - ``make synth UNIT=cit_rfu_rfe``
   * - ``cit_gbuf_xbar``
     - 68,275
     - +1,166.5
     - ``head_addr_s0`` to ``xbar_bank_row_s0``
     - ``make synth UNIT=cit_gbuf_xbar``
   * - ``cit_dma_agen``
     - 10,080
     - +751.7
     - ``elem_addr_q`` to ``agen_rd_burst_valid``
     - ``make synth UNIT=cit_dma_agen``
   * - ``cit_kvq_lane``
     - 114,386
     - +981.5
     - ``sub_side_q`` to ``g_lane[8].u_mul.part_high_s1``
     - ``make synth UNIT=cit_kvq_lane``
   * - ``cit_kvq_rotate``
     - 44,331
     - +483.1
     - ``in_entry`` to ``leave_exponent_q``
     - ``make synth UNIT=cit_kvq_rotate``
   * - ``cit_stmu_agen``
     - 9,306
     - +1,085.9
     - ``operands_q`` to ``head_product_q``
     - ``make synth UNIT=cit_stmu_agen``
   * - ``cit_cmd``
     - 70,348
     - +202.1
     - ``dma_cmd_rd_beat`` to ``u_regs.perf_count_q``
     - ``make synth UNIT=cit_cmd``
   * - ``cit_gbuf_bank``
     - 2,562 and 4 macros
     - +1,850.7
     - ``bank_xbar_access_s1`` to its port
     - ``make synth UNIT=cit_gbuf_bank``
   * - ``cit_sas_qbuf``
     - 1,672 and 20 macros
     - +1,545.5
     - ``issue_qbuf_rd_valid`` to a ``fakeregfile_128x64``
     - ``make synth UNIT=cit_sas_qbuf``

The crossbar row is for the request queues described under Global buffer,
which made every crossbar ready a flop. The ``cit_cmd`` row is for the RTL
with the descriptor's address range check and with the cores' MAC-active
bits registered ahead of the performance counter. Before that register the
unit missed by 11.3 ps on the path from ``core_cmd_mac_active`` into the
counter's 64-bit add. At +202.1 ps the performance counters keep less than a
third of the period, so the unit must be checked again after placement.

The two quantizer rows are for the timing fix of ``cit_kvq`` (Whole block,
Runs). The lane has its V middle subtractors and their operand register
(48,829 cells and +908.6 ps before the subtractors). The worst path of the
rotation starts at its input port, which the budget puts 500 ps into the
cycle. Inside ``cit_kvq`` it starts at the read unit's mask register.

The scale and dequantization multipliers of ``cit_fmcu_dpu`` are sized to
their operands (8 by 8 significand bits for the BF16 scale product, 20 by 16
for the group term), which took the unit from 73,843 to 69,682 cells and from
8,497 to 7,991 um2 at synthesis with the same results bit for bit. The 128
lane multipliers and their sum tree hold most of the rest. The placement row
below was taken before that change.

No unit misses 2.5 ns at synthesis, and every hold check is met at both
corners. These margins are taken before wires and clock skew, and the adder
below loses about a third of its logic delay again to them in layout. Three
units were taken further.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - WNS at WC (ps)
     - Worst path
     - Target
   * - ``cit_fmcu_dpu``
     - 73,775
     - +419.7
     - ``wide_s1`` to ``part_s2``
     - ``make place UNIT=cit_fmcu_dpu``
   * - ``cit_cmd``
     - 18,678
     - +568.8
     - ``core_cmd_mac_active`` to ``u_regs.perf_count_q``
     - ``make place UNIT=cit_cmd``
   * - ``cit_fp32_add``
     - 2,447 and tap and fill cells
     - +488.5
     - ``b`` to ``magnitude_s1``
     - ``make pnr UNIT=cit_fp32_add``

The first version of ``cit_fmcu_dpu`` kept only 2 ps after placement, because
550 ps of its worst path was the buffer tree that carried the QK/PV operand
select to all 128 lanes. The select now sits in ``cit_fmcu`` in front of the
stage-1 flops, which hold the chosen 4-bit and 9-bit operands per lane, so
stage 1 is only the multiplies and part sums. The placed slack is now +419.7 ps
(hold +67.7 ps at WC and +31.1 ps at BC). The select fan-out has moved to the
path into those flops in ``cit_fmcu``, which carries no arithmetic but has not
been timed, because ``cit_fmcu`` is about 590,000 cells. Timed alone, the unit
sees every input launched at the ideal clock edge, so the flow adds hold
buffers on its inputs that the assembled core will not need.

``cit_gbuf_xbar`` cannot be placed on its own. Its 10,296 port bits need a
die perimeter of about 990 um, against 480 um at 40% utilization, so its
timing after placement is taken inside ``cit_gbuf``, beside the banks it
serves (see Global buffer).

Whole block
-----------

One Yosys process cannot take the whole block on these machines (8 cores and
24 GB, shared by up to eight builds). A flattened core held 8.4 GB and had
taken 44 minutes to reach technology mapping when it was stopped, and with
``SYNTH_HIERARCHICAL=1`` the flow still maps every unit in one process, where
ABC was still working on one core after 2 hours 21 minutes.
``make synth UNIT=cit_top`` therefore times the block the way a hierarchical
sign-off does:

* Every distinct unit, called a part here, is synthesized once in its own
  run of the flow, with ``syn/config.mk`` and ``syn/constraints.sdc``. The
  parts below it are black boxes (the flow's ``SYNTH_BLACKBOXES``), so
  ``cit_fmcu``, ``cit_core`` and ``cit_top`` are synthesized with their own
  logic only.
* The replicated arithmetic is split off the same way. The exponent unit
  ``cit_rfu_rfe`` is a part of ``cit_rfu``, and ``cit_fp32_mul`` and
  ``cit_recip`` are parts of ``cit_post``, ``cit_pquant`` and ``cit_kvq``.
  Technology mapping of ``cit_rfu`` with its 17 exponent units inside had
  not finished after 78 minutes, and ABC takes far less time on the pieces.
  A part under several parents is synthesized once.
* A part that a build option reaches is synthesized once per build, with the
  values that its parent passes in that build. Every other part is
  synthesized once for both builds.
* The flow stops on any memory that Yosys infers above
  ``SYNTH_MEMORY_MAX_BITS``, meant to catch a RAM that should have been a
  macro. Every RAM here sits behind a wrapper, so what Yosys still infers is
  a FIFO or a small store kept as flops. ``syn/syn.mk`` keeps the flow's
  default of 4,096 bits. It was raised to 16,384 bits while the write queue
  of the quantizer's packer (16 x 274 bits) and the pending posts of the
  tile manager (32 x 286 bits) were flop arrays. Both now sit on
  register-file macros (Area, Queues on macros). The limit changes no
  netlist.
* Each part netlist is timed alone against the port budget of the SDC, with
  its black boxes left open.
* The part netlists are linked into one hierarchical netlist and timed in
  OpenSTA (``syn/link.tcl``), setup at WC and hold at BC, with the clock,
  port delays, drive and load of the SDC.

.. list-table::
   :header-rows: 1

   * - Part
     - Black boxes
     - Synthesized
     - Instances in ``cit_top``
   * - ``cit_fmcu_dpu``, with its V middle unit ``cit_fmcu_mid``
     - none
     - once
     - 32
   * - ``cit_fmcu``
     - ``cit_fmcu_dpu``
     - once
     - 4
   * - ``cit_rfu_rfe``
     - none
     - per build (``HAS_SKIP``)
     - 68
   * - ``cit_rfu``
     - ``cit_rfu_rfe``
     - per build (``HAS_SKIP``)
     - 4
   * - ``cit_fp32_mul``, ``cit_recip``
     - none
     - once
     - see Runs
   * - ``cit_post``
     - ``cit_fp32_mul``, ``cit_recip``
     - per build (``HAS_INT8OUT``)
     - 4
   * - ``cit_pquant``
     - ``cit_fp32_mul``, ``cit_recip``
     - once
     - 4
   * - ``cit_sas``
     - none
     - once
     - 4
   * - ``cit_core``
     - ``cit_fmcu``, ``cit_rfu``, ``cit_post``, ``cit_sas``, ``cit_pquant``
     - per build (``HAS_SKIP``, ``HAS_INT8OUT``)
     - 4
   * - ``cit_kvq``
     - ``cit_fp32_mul``, ``cit_recip``
     - once
     - 1
   * - ``cit_gbuf``, ``cit_dma``
     - none
     - once
     - 1
   * - ``cit_stmu``
     - none
     - per build (``HAS_STA``)
     - 1
   * - ``cit_cmd``
     - none
     - per build (all three options)
     - 1
   * - ``cit_top``
     - the six units
     - per build
     - 1

The parts are independent make prerequisites, largest first, so
``make -j2 synth UNIT=cit_top`` runs two of them at a time.
``make synth-part UNIT=<part>`` runs one. A part works in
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

A cell of a timing model counts as one logic level. A timing model leaves
the cell and macro counts of its own linked run beside its Liberty files,
and a run that reads the model adds them to its total. OpenSTA reads its
script as it runs, so every run works on its own copy of ``syn/link.tcl``.

The ``CROSSING`` and ``BETWEEN`` lines are read from the slacks of the leaf
pins on the nets of each part boundary, which one timing update gives for
every pin. Each line names the worst leaf pin on that boundary, its slack
and the startpoint of its worst path. A pin slack is the worst over both
corners, which is WC for setup and BC for hold on these netlists. An input
is charged to the part that drives its net, or to the parent when logic of
the parent drives it. The earlier runs searched for paths through every
port of a part instead. Each search timed the netlist again, and the
top-level run with ``cit_kvq`` linked was still in them when it was stopped
at the last deadline. The summary, the worst paths and the timing model are
now written before the boundaries.

``SYN_LINK_OPEN`` leaves the named parts as black boxes, so that the rest can
be linked before every part is synthesized. No path into or out of an open
part is timed. Such a run works in ``$(BUILD)/syn/<unit>_<build>_open/``,
runs again every time it is asked for, and writes no timing model, so a
parent never reads a model with parts missing.

A part netlist can also be taken from another run of this flow on the same
RTL. ``SYN_IMPORT="<part>=<file>"`` names the file, either the ``netlist.v``
of a part run or the ``1_2_yosys.v`` of a unit run without parts, and the
part is then timed and linked like one synthesized here. The file is copied
again whenever it is newer than the copy.

The timing is taken before placement, and three things follow from that:

* Only data pins are timed. The reset nets are not buffered yet, so the
  reset port is a false path and recovery and removal checks are off, as in
  the report of a single unit.
* Clocks are ideal and wires carry no load. A net between two parts is not
  buffered across the boundary, so its driver sees every pin that it reaches.
* OpenSTA reads no parameter values on an instance, so they are removed from
  the netlists before linking (``linked.v`` beside each ``netlist.v``). Each
  part was synthesized with the values on its instances, except
  ``CORE_ID`` of ``cit_core``, which its logic does not use.

The whole netlist does not fit in the memory of these machines. A linked
core is 1.8 million cells and the block 8.5 million, and
``make synth UNIT=cit_fmcu`` (844,832 cells) already peaked at 4.1 GB in
OpenSTA, so the block would need about 41 GB against the 24 GB of the
machine. ``make synth UNIT=cit_top`` therefore links and times one core on
its own (``make synth UNIT=cit_core``), writes a timing model of the core's
ports at each corner with ``write_timing_model``, and times ``cit_top`` with
four instances of that model. Paths inside a core are timed in the core run
and paths between a core and the other units in the top run.
``SYN_MODEL_PARTS=`` links the whole netlist instead. A model is kept in
``$(BUILD)/syn/models/<build>/<part>/``, where the build is ``common`` for a
part that is the same in both builds, so the minimal build reuses the model
of ``cit_fmcu``.

Runs
~~~~

The build folders of the earlier runs were not kept, so every part was
synthesized again, on the RTL of commit e541185 in both builds, between
01:15 and 02:50 on 22 December. Each run had ``SYN_CORES=2``, and at most
two of them ran at a time on a machine shared with layout and other
synthesis runs, at a load average between 11 and 20. The times below are
wall clock under that load, and the memory is the peak resident size of
Yosys.

Four netlists were imported (``SYN_IMPORT``) from other runs of the same
flow, and each was timed again here as a part:

.. list-table:: Imported part netlists
   :header-rows: 1

   * - Part
     - RTL
     - Run
   * - ``cit_dma``
     - e541185
     - the synthesis step of ``make pnr UNIT=cit_dma``
   * - ``cit_cmd``, default build
     - e541185
     - the synthesis step of ``make gate-netlist UNIT=cit_cmd``
   * - ``cit_post``, default build
     - e541185
     - ``make synth-part UNIT=cit_post`` in another build folder
   * - ``cit_kvq``
     - cb8f939, the timing fix of the quantizer on e541185, with the same
       ports
     - ``make synth-part UNIT=cit_kvq``

The two flat runs read the same sources, configuration and parameters as a
part run of a unit without parts. Every other netlist was synthesized here
from e541185 (the commits after it on that line of work change only the
flow scripts and documents).

The links were then made again on the RTL of e8e9dc9, which changes
``cit_gbuf`` (registered decrement inputs, the quantizer's bank share),
``cit_stmu`` (two KV slots kept out of residency, 32 pending posts),
``cit_rfu`` and ``cit_post`` (buffers on register-file macros) and
``cit_kvq`` (the timing fix). Each part netlist of those links came from the
run below. Before a netlist was imported, the sources of its unit were
compared with e8e9dc9 (``git diff``). These runs were made between 03:25 and
03:57 on 22 December, at most two ``make -j2`` runs at a time, at a load
average between 35 and 43.

.. list-table:: Part netlists of the final links
   :header-rows: 1

   * - Part
     - RTL
     - Run
   * - ``cit_fmcu_dpu``, ``cit_fmcu``, ``cit_rfu_rfe``, ``cit_fp32_mul``,
       ``cit_recip``, ``cit_pquant``, ``cit_sas``, ``cit_dma``, ``cit_cmd``,
       and the own logic of ``cit_core`` and ``cit_top``
     - e541185, whose sources of these units are those of e8e9dc9
     - the part runs above, both builds, with their part timing
   * - ``cit_gbuf``
     - 3507a58, the same ``cit_gbuf`` sources as e8e9dc9
     - ``make synth-part UNIT=cit_gbuf`` in another build folder, imported
   * - ``cit_kvq``
     - cb8f939
     - ``make synth-part UNIT=cit_kvq``, imported
   * - ``cit_rfu`` and ``cit_post``, default build
     - 54efffe, the same sources as e8e9dc9
     - ``make synth-part`` in another build folder, imported
   * - ``cit_stmu``, both builds, and ``cit_rfu`` and ``cit_post``, minimal
       build
     - e8e9dc9
     - ``make synth-part`` here

Two source differences remain, and neither was synthesized again for want of
time:

* ``cit_kvq`` of cb8f939 differs from e8e9dc9 only in the constant
  ``DROP_DELAY`` of ``cit_kvq_work``, the cycles a draining tag waits for its
  last landing (13 before, 27 now). The drain age counter of each job tag
  therefore has 5 bits in the RTL and 4 in the netlist, a few flops and
  compare gates per tag, on paths far from the worst ones.
* ``cit_ram_1r1w`` now takes its flop limit as a parameter with the old
  value as its default. Only the inverse table of ``cit_post`` sets it, so
  the netlists of the other parts are unchanged by it.

.. list-table:: Parts of the default build, each timed alone
   :header-rows: 1

   * - Part
     - Cells
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Yosys time, memory
   * - ``cit_fmcu_dpu``, with ``cit_fmcu_mid``
     - 92,569
     - +594.1
     - +35.3
     - +1,325.3
     - +30.8
     - 8 min 29 s, 0.6 GB
   * - ``cit_fmcu``, own logic
     - 104,288
     - +1,671.7
     - +46.9
     - +1,838.8
     - +47.6
     - 2 min 43 s, 0.4 GB
   * - ``cit_rfu_rfe``
     - 14,662
     - +908.0
     - +47.3
     - +1,575.4
     - +47.6
     - 47 s, 0.2 GB
   * - ``cit_rfu``, own logic
     - 113,957 and 32 macros
     - +629.9
     - +70.3
     - +1,411.7
     - +19.1
     - 4 min 28 s, 0.5 GB, imported
   * - ``cit_fp32_mul``
     - 4,845
     - +856.5
     - +103.1
     - +1,443.8
     - +50.9
     - 21 s, 0.2 GB
   * - ``cit_recip``
     - 24,942
     - +1,181.9
     - +90.8
     - +1,788.6
     - +48.8
     - 1 min 48 s, 0.2 GB
   * - ``cit_post``, own logic
     - 92,813 and 17 macros
     - +1,039.7
     - +15.1
     - +1,407.3
     - -2.0
     - 2 min 34 s, 0.4 GB, imported
   * - ``cit_pquant``, own logic
     - 30,290 and 8 macros
     - +1,242.5
     - +40.1
     - +1,870.5
     - +2.4
     - 1 min 20 s, 0.3 GB
   * - ``cit_sas``
     - 129,196 and 148 macros
     - +25.4
     - +52.3
     - +1,353.3
     - +16.6
     - 1 min 35 s, 0.5 GB
   * - ``cit_core``, own logic
     - 35
     - +2,312.9
     - +107.3
     - +2,415.3
     - +50.1
     - 2 s, 0.2 GB
   * - ``cit_gbuf``
     - 114,327 and 64 macros
     - +1,101.2
     - +59.6
     - +1,573.3
     - +7.5
     - 1 min 46 s, 0.5 GB, imported
   * - ``cit_dma``
     - 31,091
     - +1,001.1
     - +73.1
     - +1,261.7
     - +36.7
     - imported
   * - ``cit_cmd``
     - 71,467
     - +117.7
     - +35.3
     - +1,096.7
     - +36.2
     - 7 min 35 s, 0.8 GB, imported
   * - ``cit_stmu``
     - 193,085
     - +721.7
     - +57.8
     - +1,137.1
     - +34.2
     - 10 min 7 s, 0.7 GB
   * - ``cit_kvq``
     - 756,705 and 17 macros
     - -830.4
     - +47.7
     - +1,413.0
     - -2.0
     - 57 min 46 s, 2.6 GB
   * - ``cit_kvq``, timing fix (cb8f939)
     - 753,792 and 17 macros
     - +901.3
     - +47.7
     - +1,413.0
     - -2.0
     - 30 min 24 s, 2.7 GB, imported
   * - ``cit_top``, own logic
     - 15
     - +2,370.8
     - +67.2
     - +2,443.3
     - +30.8
     - 1 s, 0.2 GB

.. list-table:: Parts of the minimal build, each timed alone
   :header-rows: 1

   * - Part
     - Cells
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Yosys time, memory
   * - ``cit_rfu_rfe``
     - 14,455
     - +929.3
     - +47.3
     - +1,749.0
     - +47.6
     - 1 min 2 s, 0.2 GB
   * - ``cit_rfu``, own logic
     - 113,957 and 32 macros
     - +629.9
     - +70.3
     - +1,411.7
     - +19.1
     - 8 min 15 s, 0.5 GB
   * - ``cit_post``, own logic
     - 46,686 and 16 macros
     - +1,267.7
     - +15.1
     - +1,389.7
     - +7.2
     - 3 min 14 s, 0.2 GB
   * - ``cit_core``, own logic
     - 35
     - +2,312.9
     - +107.3
     - +2,415.3
     - +50.1
     - 2 s, 0.2 GB
   * - ``cit_cmd``
     - 60,917
     - +126.5
     - +35.3
     - +1,104.1
     - +36.2
     - 5 min 18 s, 0.7 GB
   * - ``cit_stmu``
     - 93,655
     - +761.9
     - +57.0
     - +1,190.1
     - +34.9
     - 5 min 53 s, 0.4 GB
   * - ``cit_top``, own logic
     - 15
     - +2,370.8
     - +67.2
     - +2,443.3
     - +30.8
     - 4 s, 0.2 GB

``make synth-part UNIT=<part>`` gives each row, with ``SYN_BUILD=minimal``
for the second table, and the parts that are the same in both builds appear
in the first table only. The rows of ``cit_gbuf``, ``cit_stmu``, ``cit_rfu``
and ``cit_post`` are for the RTL of e8e9dc9 and the others for e541185, with
the same sources (Part netlists of the final links). The figures of
``cit_rfu`` and ``cit_post`` before their buffers moved to macros are given
in Area. A part timed alone sees every input 500 ps after
the clock edge, so its figures are the port budget's and not the block's.
The first ``cit_kvq`` row is for the RTL of e541185 and the second for the
timing fix that the linked runs read. No other part misses 2,500 ps. The
hold figure of ``cit_kvq`` is on RAM data pins before clock-tree synthesis
(below).

``cit_sas`` keeps +25.4 ps alone. Its worst path runs from the P buffer read
row group ``u_issue.issue_pbuf_rd_row_group[0]`` through a single INVx1 that
drives 57 pins (280 fF, 1,810 ps) into the next-operation register
``u_issue.next_op_q[106]``, three cells in all. Placement will buffer that
net, but the path keeps only 1% of the period and must be checked again
after placement.

``cit_cmd`` keeps +117.7 ps alone in the default build and +126.5 ps in the
minimal one. Its worst path starts at the ``dma_cmd_wr_beat`` port and adds
into the performance counter ``u_regs.perf_count_q[255]`` through 30 cells.
In the linked block that port is a flop of ``cit_dma``, which arrives well
before the 500 ps of the budget (below).

``cit_fmcu_dpu`` has 2,403 cells more than in the earlier runs (90,166),
because commit 06904f9 rounds the FMCU term and the V middle products
through one FP32 package function. Its worst path is inside the DPU, from
``wide_s1`` into ``part_s2``, at +594.1 ps. The own logic of ``cit_rfu`` is
the same size in both builds, because ``HAS_SKIP`` acts in its exponent
units.

``cit_stmu`` keeps +721.7 ps in the default build, from the job port
``cmd_stmu_job`` through 33 cells into the drain operation register
``drain_op``. The next paths run from the read pointer of the pending queue
(``u_post.u_pending_fifo.read_ptr``) and from the drain input
``cmd_unit_drain`` to the slot operation output ``stmu_gbuf_slot_op``
without a register (+724.5 ps and +751.8 ps alone). The unit grows from
148,978 to 193,085 cells with the 32-entry pending queue and the KV reserve
of residency. In the minimal build the windowed traversal and residency are
absent, and the unit grows by 29,038 cells to 93,655. Its worst path there
runs from the job valid port ``cmd_stmu_job_valid`` through 30 cells into
``drain_op`` (+761.9 ps). Hold is met by +34.2 ps and +34.9 ps. These are
the figures with the pending queue in flops. It has since moved onto
register-file macros (Area, Queues on macros).

``cit_kvq`` was first synthesized whole on the RTL of this release, with its
multipliers and reciprocal as parts as the flow defines them (``make
synth-part UNIT=cit_kvq``). The first run stopped after 20 minutes at the
flow's check of inferred memories, on the packer's write queue (see the list
above). The second run, with the raised limit, took 57 minutes 46 seconds at
2.6 GB, so the unit fits one Yosys run and was not split. It had 756,705
cells and 17 macros and missed setup at WC by up to 830.4 ps at 73
endpoints:

* The worst path started at the read unit's mask entry
  ``u_read.mask_push_entry[30]`` and ended at the rotation's side register
  ``u_rotate.side_q[4]`` through 73 cells. The exponent maximum of a row's
  last beat was a chain of 15 compares over its lanes, merged with the
  half-row maxima in the same cycle. The rotation's ``fill_exponent_q`` (14
  endpoints), ``leave_exponent_q`` (8) and ``side_q`` (8) missed by up to
  830.4 ps.
* The first stage of the lane subtractors
  ``u_quant.u_lane.g_sub[*].u_sub.magnitude_s1`` (43 endpoints) missed by up
  to 78.2 ps. The middle operand came from its RAM in the same cycle.

We changed two things, and neither changes a latency or a result bit:

* The beat's exponent maximum is a balanced tree of four compare levels, and
  the two half-row maxima are merged beside it, so the last beat of a row
  passes five compares before the side and read-out registers. The read-out
  register keeps the resolved exponent of each half row. The rotation still
  takes 23 cycles.
* The lane registers its operands (elements, middles, inverse scales and
  word fields) ahead of the subtractors, and the round and clamp share one
  stage, so the lane still takes 7 cycles from the pick register.

The row above is the run on that RTL, 30 minutes 24 seconds of Yosys on a
machine shared with other runs. It keeps +901.3 ps of setup at WC, and no
endpoint of the rotation or the lanes is among its ten worst:

* The ten worst setup endpoints at WC are the V bounds of the landing snoop
  (``u_work.u_land.lane_bound_q``, +901.3 ps to +901.8 ps), from the landing
  slot register ``u_work.u_land.land_slot_q[0]`` through its buffer tree.
* Hold at BC still misses by 2.0 ps at the data pins of the match unit's
  data queue RAM (``u_match.u_data_queue.u_ram``), the same kind of arc as in
  ``cit_rfu``, left to hold repair after clock-tree synthesis.

The rotation of Q and K and the V middles added about 70% to the logic of the
quantizer. ``make synth-part UNIT=cit_kvq`` on commit 6380299, the parent of
the merge that brought them in (021f51d), gives the quantizer before them.
The flow of that commit neither raised the limit on inferred memories nor
split the multipliers and reciprocal off ``cit_kvq``, so the run read the
``syn/`` files of commit e541185 instead, with both, and the two figures
count the same logic.

.. list-table:: ``cit_kvq`` alone, before and after the rotation and V middles
   :header-rows: 1

   * - RTL
     - Cells
     - Macros
     - Setup WC (ps)
     - Hold BC (ps)
     - Yosys time, memory
   * - 6380299, before
     - 442,667
     - 13
     - +1,044.7
     - -2.0
     - 16 min 14 s, 1.6 GB
   * - e541185, after
     - 756,705
     - 17
     - -830.4
     - -2.0
     - 57 min 46 s, 2.6 GB

The rotation and the V middles add 314,038 cells (71%) and four macros.
Before them the worst setup path ran inside the match unit's data queue,
from ``u_match.u_data_queue.pop_data[267]`` through 21 cells into its
occupancy count ``stored_q``, and the hold figure is the same RAM data pin
arc as after them.

Linked runs
~~~~~~~~~~~

The block is about 8.5 million cells, and linking one FMCU (844,832 cells)
took 4.1 GB in OpenSTA. Scaled by cells the whole block would need about
41 GB, against 24 GB in the machine. ``make synth UNIT=cit_top`` therefore
times the block with timing models, as described above: ``cit_fmcu``,
``cit_rfu`` and ``cit_post`` are linked on their own and join ``cit_core``
as models, and the linked core joins ``cit_top`` as a model, four times.
Paths inside a modelled part are timed in its own linked run only. The cell
counts include the cells inside the models. The times include writing the
models, which took most of the ``cit_fmcu``, ``cit_rfu`` and ``cit_post``
runs.

.. list-table:: Linked runs
   :header-rows: 1

   * - Run
     - Cells
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - OpenSTA time, memory
   * - ``make synth UNIT=cit_fmcu``, eight DPUs, both builds
     - 844,832
     - +935.1
     - +46.9
     - +1,752.7
     - +30.8
     - 7 min 53 s, 4.1 GB
   * - ``make synth UNIT=cit_rfu``, 17 exponent units
     - 363,194 and 32 macros
     - +629.9
     - +50.3
     - +1,411.7
     - -0.5
     - 6 min 44 s, 1.9 GB
   * - ``make synth UNIT=cit_rfu SYN_BUILD=minimal``
     - 359,675 and 32 macros
     - +629.9
     - +50.3
     - +1,411.7
     - -0.5
     - 6 min 38 s, 1.9 GB
   * - ``make synth UNIT=cit_post``, 34 multipliers and 2 reciprocals
     - 307,391 and 17 macros
     - +1,039.7
     - +15.1
     - +1,407.3
     - -2.0
     - 6 min 55 s, 1.6 GB
   * - ``make synth UNIT=cit_post SYN_BUILD=minimal``, 16 multipliers and 1
       reciprocal
     - 149,131 and 16 macros
     - +1,135.6
     - +15.1
     - +1,389.7
     - +7.2
     - 3 min 50 s, 0.9 GB
   * - ``make synth UNIT=cit_core``, FMCU, RFU and Post as models
     - 1,782,222 and 205 macros
     - +25.4
     - +47.4
     - +1,306.9
     - +2.4
     - 3 min 28 s, 1.5 GB
   * - ``make synth UNIT=cit_core SYN_BUILD=minimal``
     - 1,620,443 and 204 macros
     - +25.4
     - +47.1
     - +1,272.2
     - +2.4
     - 2 min 40 s, 1.5 GB
   * - ``make synth UNIT=cit_top``, four core models
     - 8,519,085 and 901 macros
     - +156.6
     - +47.7
     - +1,369.5
     - -2.0
     - 6 min 54 s, 6.4 GB
   * - ``make synth UNIT=cit_top SYN_BUILD=minimal``, four core models
     - 7,761,989 and 897 macros
     - +296.7
     - +47.7
     - +1,450.2
     - -2.0
     - 6 min 13 s, 5.9 GB

Every row is a run on the RTL of e8e9dc9 with the part netlists of Runs,
except ``cit_fmcu``, whose link and model on e541185 were reused because
none of its sources changed. The commands are those of the table, with
``SYN_IMPORT`` naming the four imported netlists:

.. code-block:: sh

   make synth UNIT=cit_top SYN_IMPORT="cit_gbuf=<dir>/cit_gbuf/netlist.v \
     cit_kvq=<dir>/cit_kvq/netlist.v cit_post=<dir>/cit_post/netlist.v \
     cit_rfu=<dir>/cit_rfu/netlist.v"

The links with parts left open (``SYN_LINK_OPEN``), which timed
``cit_top`` on e541185 before every part had been synthesized, are
superseded by these runs and were not made again.

The FMCU's worst path is inside each DPU, from the stage control register
(``u_dpu/control_q[23]``) through 32 cells into the first stage of an adder
of the group terms (``u_first_a.magnitude_s1[26]``), at +935.1 ps. The
QK/PV operand select into the first stage of the 8 x 128 lanes keeps more
than that, +1,671.7 ps in the part alone with the 500 ps input budget.

The ``cit_rfu`` hold figure, in both builds, is the path that no part run
saw: the output register of the rescale path's exponent unit
(``u_rescale.u_exponent_unit``) drives the data pins of the rescale RAM
``u_r_ram`` directly, and with an ideal clock its clock-to-output delay at
BC is 0.5 ps short of the 50 ps hold time of the ``fakeregfile_64x64``
Liberty arcs (1.3 ps before the score buffers moved to macros). This is
left to the hold repair after clock-tree synthesis and is not changed in
RTL. Its worst setup path runs from ``prep_buf_q`` through 18 cells into the
read address of the ``u_l_ram`` macros (+629.9 ps), as in the part alone.

In ``cit_post`` the ten worst paths now start at the RFU output port
``rfu_post_o``, which the budget puts 500 ps into the cycle, and run through
20 cells into the chunk maximum of the scale stage
(``g_scale.u_scale.chunk_max_q``, +1,039.7 ps). The path from the header
pipeline into the first stage of the 16 quantizer multipliers, +170.2 ps
before the row-group buffers moved to macros, is no longer among them. Hold
at BC misses by 2.0 ps at the address pins of the inverse RAM, which the
header pipeline drives directly, and is left to hold repair after clock-tree
synthesis. In the minimal build Post has no INT8 output and no inverse RAM,
and its worst path runs from the reciprocal register ``recip_s2`` through 25
cells into the first stage of the scale multipliers (+1,135.6 ps).

The core meets timing in both builds. Its ten worst setup endpoints at WC
are the ``cit_sas`` paths of the part alone, into
``u_issue.next_op_q[106:109]`` (+25.4 ps to +38.8 ps), ``load_row_s1`` and
``u_qbuf.row_in_word_s1`` (+47.3 ps to +223.9 ps). Its ten worst hold
endpoints at BC are the data pins of the ``u_wait_data`` RAM of
``cit_pquant`` (+2.4 ps), as in the part alone.

Linked with nothing open on the RTL of e8e9dc9, the default build has
8,519,085 cells and 901 macros and the minimal build 7,761,989 cells and 897
macros. No setup endpoint fails at WC in the default build, and the worst path is the zero
threshold register of ``cit_cmd`` (``u_regs.cmd_core_zero_threshold``) into
the four core models, at +156.6 ps for bit 11, +212.7 ps for bit 15 and
+273.4 ps for bit 2. Inside each core that input fans out to the 17
exponent units of ``cit_rfu``, so the model's setup time on the pin holds
most of the path, and the one level counted is the cell ahead of the model.
It must be checked after placement. Hold at BC misses by 2.0 ps at the data
pins of the match unit's data queue RAM in ``cit_kvq``
(``u_match.u_data_queue.u_ram``), the same arc as in the part alone, which is
left to hold repair after clock-tree synthesis. The worst paths at both
corners are those of the link on e541185, to the picosecond, because no
changed unit is on them. The worst path between two other units now runs
from the pending queue of ``cit_stmu`` (``u_post.u_pending_fifo.read_ptr``)
into the slot allocator of ``cit_gbuf`` at +596.2 ps, where the drain bits
of ``cit_cmd`` through ``cit_stmu`` gave +670.1 ps before.

The minimal build meets setup at WC by +296.7 ps. Its ten worst setup
endpoints are inside ``cit_cmd``, in the 64-bit adds of the performance
counters, from the job tracker's ``u_track.live_q[0]`` and from
``u_regs.core_regs_mac_active_q[0]`` into ``u_regs.perf_count_q`` through
30 to 35 cells, as in its link on e541185. The zero threshold paths of the
default build do not exist there, because the skip logic is built only with
``HAS_SKIP``. These counter paths keep less than a fifth of the period
before placement and must be checked after it. Its ten worst hold endpoints
at BC are those of the default build, on the same RAM of ``cit_kvq``.

.. list-table:: Cells of ``cit_top``, each build
   :header-rows: 1

   * - Unit
     - Instances
     - Cells each, default
     - Cells each, minimal
     - Macros each
   * - ``cit_core``, timing model
     - 4
     - 1,782,222
     - 1,620,443
     - 205 (204 minimal)
   * - ``cit_gbuf``
     - 1
     - 114,327
     - 114,327
     - 64
   * - ``cit_kvq``, own logic
     - 1
     - 753,766
     - 753,766
     - 17
   * - ``cit_fp32_mul`` in ``cit_kvq``
     - 21
     - 4,845
     - 4,845
     - 0
   * - ``cit_recip`` in ``cit_kvq``
     - 5
     - 24,942
     - 24,942
     - 0
   * - ``cit_stmu``
     - 1
     - 193,085
     - 93,655
     - 0
   * - ``cit_dma``
     - 1
     - 31,091
     - 31,091
     - 0
   * - ``cit_cmd``
     - 1
     - 71,467
     - 60,917
     - 0
   * - ``cit_top``, own logic
     - 1
     - 6
     - 6
     - 0
   * - ``cit_top``, in all
     -
     - 8,519,085
     - 7,761,989
     - 901 (897 minimal)

A core is 1,782,222 cells and 205 macros in the default build and 1,620,443
cells and 204 macros in the minimal one, with its FMCU, RFU and Post. The
minimal core has no INT8 inverse RAM in Post, hence one macro less. The
multipliers and reciprocals of ``cit_kvq`` are its parts and are counted
beside it. The own logic of ``cit_top`` counts 6 cells here and 15 in its
part run, where the six unit instances are black boxes that the count
includes. The ``cit_kvq`` netlist is that of cb8f939 (Part netlists of the
final links).

In the path tables below a timing model is one level, and a path that ends
at a model input counts only the cells ahead of it. The startpoint is the
output pin of the launching flop, or the model pin where a path leaves a
core. Flop names lose the cell suffix that Yosys adds.

.. list-table:: Ten worst setup endpoints at WC, default build
   :header-rows: 1

   * - Slack (ps)
     - Levels
     - Startpoint
     - Endpoint
   * - +156.6
     - 1
     - ``u_cmd/u_regs.cmd_core_zero_threshold[11]``
     - ``g_core[0].u_core/cmd_core_zero_threshold[11]``
   * - +156.6
     - 1
     - ``u_cmd/u_regs.cmd_core_zero_threshold[11]``
     - ``g_core[1].u_core/cmd_core_zero_threshold[11]``
   * - +156.6
     - 1
     - ``u_cmd/u_regs.cmd_core_zero_threshold[11]``
     - ``g_core[2].u_core/cmd_core_zero_threshold[11]``
   * - +156.6
     - 1
     - ``u_cmd/u_regs.cmd_core_zero_threshold[11]``
     - ``g_core[3].u_core/cmd_core_zero_threshold[11]``
   * - +212.7
     - 1
     - ``u_cmd/u_regs.cmd_core_zero_threshold[15]``
     - ``g_core[0].u_core/cmd_core_zero_threshold[15]``
   * - +212.7
     - 1
     - ``u_cmd/u_regs.cmd_core_zero_threshold[15]``
     - ``g_core[1].u_core/cmd_core_zero_threshold[15]``
   * - +212.7
     - 1
     - ``u_cmd/u_regs.cmd_core_zero_threshold[15]``
     - ``g_core[2].u_core/cmd_core_zero_threshold[15]``
   * - +212.7
     - 1
     - ``u_cmd/u_regs.cmd_core_zero_threshold[15]``
     - ``g_core[3].u_core/cmd_core_zero_threshold[15]``
   * - +273.4
     - 1
     - ``u_cmd/u_regs.cmd_core_zero_threshold[2]``
     - ``g_core[0].u_core/cmd_core_zero_threshold[2]``
   * - +273.4
     - 1
     - ``u_cmd/u_regs.cmd_core_zero_threshold[2]``
     - ``g_core[1].u_core/cmd_core_zero_threshold[2]``

.. list-table:: Ten worst hold endpoints at BC, default build
   :header-rows: 1

   * - Slack (ps)
     - Levels
     - Startpoint
     - Endpoint
   * - -2.0
     - 0
     - ``u_kvq/u_rotate.out_entry[256]``
     - ``u_kvq/u_match.u_data_queue.u_ram.g_macros.g_row[0].g_column[4].g_deep.u_macro/wdata_in[0]``
   * - -2.0
     - 0
     - ``u_kvq/u_rotate.out_entry[266]``
     - ``u_kvq/u_match.u_data_queue.u_ram.g_macros.g_row[0].g_column[4].g_deep.u_macro/wdata_in[10]``
   * - -2.0
     - 0
     - ``u_kvq/u_rotate.out_entry[257]``
     - ``u_kvq/u_match.u_data_queue.u_ram.g_macros.g_row[0].g_column[4].g_deep.u_macro/wdata_in[1]``
   * - -2.0
     - 0
     - ``u_kvq/u_rotate.out_entry[261]``
     - ``u_kvq/u_match.u_data_queue.u_ram.g_macros.g_row[0].g_column[4].g_deep.u_macro/wdata_in[5]``
   * - -2.0
     - 0
     - ``u_kvq/u_rotate.out_entry[262]``
     - ``u_kvq/u_match.u_data_queue.u_ram.g_macros.g_row[0].g_column[4].g_deep.u_macro/wdata_in[6]``
   * - -2.0
     - 0
     - ``u_kvq/u_rotate.out_entry[263]``
     - ``u_kvq/u_match.u_data_queue.u_ram.g_macros.g_row[0].g_column[4].g_deep.u_macro/wdata_in[7]``
   * - -2.0
     - 0
     - ``u_kvq/u_rotate.out_entry[264]``
     - ``u_kvq/u_match.u_data_queue.u_ram.g_macros.g_row[0].g_column[4].g_deep.u_macro/wdata_in[8]``
   * - -2.0
     - 0
     - ``u_kvq/u_rotate.out_entry[265]``
     - ``u_kvq/u_match.u_data_queue.u_ram.g_macros.g_row[0].g_column[4].g_deep.u_macro/wdata_in[9]``
   * - -2.0
     - 0
     - ``u_kvq/u_rotate.u_round.out_lanes[15]``
     - ``u_kvq/u_match.u_data_queue.u_ram.g_macros.g_row[0].g_column[0].g_deep.u_macro/wdata_in[15]``
   * - -2.0
     - 0
     - ``u_kvq/u_rotate.u_round.out_lanes[31]``
     - ``u_kvq/u_match.u_data_queue.u_ram.g_macros.g_row[0].g_column[0].g_deep.u_macro/wdata_in[31]``

.. list-table:: Ten worst setup endpoints at WC, minimal build
   :header-rows: 1

   * - Slack (ps)
     - Levels
     - Startpoint
     - Endpoint
   * - +296.7
     - 35
     - ``u_cmd/u_track.live_q[0]``
     - ``u_cmd/u_regs.perf_count_q[63]``
   * - +312.5
     - 33
     - ``u_cmd/u_regs.core_regs_mac_active_q[0]``
     - ``u_cmd/u_regs.perf_count_q[127]``
   * - +331.7
     - 34
     - ``u_cmd/u_track.live_q[0]``
     - ``u_cmd/u_regs.perf_count_q[62]``
   * - +347.8
     - 32
     - ``u_cmd/u_regs.core_regs_mac_active_q[0]``
     - ``u_cmd/u_regs.perf_count_q[126]``
   * - +371.8
     - 34
     - ``u_cmd/u_track.live_q[0]``
     - ``u_cmd/u_regs.perf_count_q[61]``
   * - +385.4
     - 31
     - ``u_cmd/u_regs.core_regs_mac_active_q[0]``
     - ``u_cmd/u_regs.perf_count_q[125]``
   * - +386.4
     - 33
     - ``u_cmd/u_track.live_q[0]``
     - ``u_cmd/u_regs.perf_count_q[60]``
   * - +425.5
     - 31
     - ``u_cmd/u_regs.core_regs_mac_active_q[0]``
     - ``u_cmd/u_regs.perf_count_q[124]``
   * - +426.3
     - 33
     - ``u_cmd/u_track.live_q[0]``
     - ``u_cmd/u_regs.perf_count_q[59]``
   * - +440.1
     - 30
     - ``u_cmd/u_regs.core_regs_mac_active_q[0]``
     - ``u_cmd/u_regs.perf_count_q[123]``

The paths between units that no part run saw, as the ``BETWEEN`` lines of
the default build on e8e9dc9 give them. Each figure is the worst over the pins of
that boundary at both corners. A path can start in a third unit when the
driving unit passes a signal on without a register, as the drain bits of
``cit_cmd`` do through ``cit_stmu`` and ``cit_dma``.

.. list-table::
   :header-rows: 1

   * - Path
     - Setup (ps)
     - Hold (ps)
     - Run
   * - ``cit_fmcu`` into its DPUs (the QK/PV operands ``wide_s1``)
     - +993.4, and the path ends inside the DPU
     - +38.7
     - ``make synth UNIT=cit_fmcu``
   * - ``cit_sas`` operands into ``cit_fmcu`` (``sas_fmcu_beat``)
     - +2,000.3
     - +60.7
     - ``make synth UNIT=cit_core``
   * - ``cit_sas`` into ``cit_rfu`` (``sas_rfu_oprev``)
     - +2,147.2
     - +62.9
     - same
   * - ``cit_rfu`` into the accumulator of ``cit_sas`` (``u_acc`` write
       address)
     - +1,296.1
     - +113.7 (``rfu_sas_score_credit``)
     - same
   * - FMCU results into ``cit_rfu``
     - +1,138.2
     - +106.7
     - same
   * - ``cit_rfu`` into ``cit_pquant`` and ``cit_post``
     - +1,896.5 and +1,435.1
     - +121.2 and +50.3
     - same
   * - ``cit_pquant`` rows into the P buffer of ``cit_sas``
     - +1,205.9
     - +36.7
     - same
   * - ``cit_post`` block ready into ``cit_sas``
     - +2,093.3
     - +118.1
     - same
   * - the drain bits at the core's ports, through its own logic, into
       ``cit_post`` and ``cit_sas``
     - +788.8 and +1,469.6, with the 500 ps input budget
     - +100.3 and +96.1
     - same
   * - the zero threshold register of ``cit_cmd`` into the four cores
     - +156.6, the worst path of the block
     - +96.1 for any ``cit_cmd`` path into a core
     - ``make synth UNIT=cit_top``
   * - the pending queue of ``cit_stmu`` into the slot allocator of
       ``cit_gbuf`` (``u_post.u_pending_fifo.read_ptr``)
     - +596.2
     - +57.7
     - same
   * - the drain bits of ``cit_cmd`` into ``cit_stmu``
     - +897.7
     - +48.7
     - same
   * - ``cit_dma`` beat flags into the performance counters of ``cit_cmd``
     - +517.0
     - +50.9
     - same
   * - ``cit_kvq`` done sequence into ``cit_stmu``
     - +873.8
     - +56.7
     - same
   * - the cores into ``cit_stmu`` (drained flags, post ready)
     - +1,052.2
     - +231.7
     - same
   * - ``cit_dma`` address generator into ``cit_stmu``
     - +1,041.7
     - +87.2
     - same
   * - ``cit_kvq`` packer writes into the crossbar queue of ``cit_gbuf``
     - +1,187.1
     - +73.3
     - same
   * - ``cit_cmd`` into ``cit_dma`` and ``cit_kvq``, the worst setup paths
       through the drain bits
     - +1,173.3 and +1,490.8
     - +62.5 and +109.3
     - same
   * - the cores' write beats into ``cit_dma``
     - +1,335.4
     - +320.8
     - same
   * - ``cit_gbuf`` into ``cit_stmu`` (accept enable, grants)
     - +1,524.5
     - +63.5
     - same
   * - the cores' read requests and decrements into ``cit_gbuf``
     - +1,683.1
     - +102.6
     - same
   * - ``cit_stmu`` into ``cit_kvq``
     - +1,643.8
     - +74.3
     - same
   * - ``cit_stmu`` into ``cit_cmd``
     - +1,680.4
     - +44.7
     - same
   * - ``cit_dma`` write ready into the cores
     - +1,704.6
     - +84.7
     - same
   * - ``cit_gbuf`` ready into ``cit_kvq`` and ``cit_dma``
     - +1,788.7 and +1,857.1
     - +49.6 and +76.3
     - same
   * - the landing queue of ``cit_dma`` into ``cit_kvq`` and ``cit_gbuf``
     - +1,874.8 and +1,774.8
     - +76.2 and +87.9
     - same
   * - ``cit_stmu`` requests into ``cit_dma``
     - +1,888.5
     - +67.6
     - same
   * - the broadcast of a KV word from ``cit_gbuf`` to the four cores
       (``gbuf_core_rdata``)
     - at least +1,987.6, the worst path from ``cit_gbuf`` into the core
       models (``gbuf_core_dec_ready``)
     - +42.2
     - same
   * - ``cit_stmu`` posts into the cores
     - +2,001.3
     - +46.3
     - same
   * - the error flags of ``cit_kvq`` into ``cit_cmd``
     - +2,288.7
     - +57.0
     - same

What did not finish
~~~~~~~~~~~~~~~~~~~

Every link of the table of linked runs finished in both builds. One part
netlist was not synthesized again on e8e9dc9, for time: ``cit_kvq`` is
linked from cb8f939 with its shorter drain delay. ``make synth-part
UNIT=cit_kvq`` took 30 minutes on the RTL of the timing fix, and the new
constant adds a bit to each tag's drain age counter, far from the worst
paths of the unit.

Global buffer
~~~~~~~~~~~~~

``cit_gbuf`` is synthesized whole, with its 16 banks, the crossbar and the
slot allocator (``make synth UNIT=cit_gbuf``). The same netlist is the part
of ``cit_top``. On the current RTL it has 115,498 cells and 64
``fakeram7_256x256`` macros in 1.89E+05 um\ :sup:`2`, and Yosys took
3 minutes 35 seconds at 0.46 GB.

.. list-table:: ``make synth UNIT=cit_gbuf``
   :header-rows: 1

   * - Check
     - WC
     - BC
   * - Worst setup slack (ps)
     - +1,042.7
     - +1,542.2
   * - Worst hold slack (ps)
     - +54.5
     - +7.5

The slot allocator's ``gbuf_stmu_alloc_ready`` is now a flop. Before, it
was decoded from ``stmu_gbuf_alloc_class`` and ``stmu_gbuf_grant_ready`` in
the same cycle and was the worst path of the unit (+841.4 ps, port to
port). The registered ready rises when every slot class will have a free
slot in the next cycle, or for a request that was already offered in this
cycle and will have a free slot of its own class, because the handshake
rule holds its class. It also waits for an empty grant register. A request
of a full class therefore waits one cycle more, and two allocations are at
least two cycles apart. In the tile manager's unit test, which uses the
real allocator and cores without compute time, the 512-tile windowed grid
(``whole_grid_512``) takes 3,113,040 cycles against 3,051,271 before (2.0%
more), and the timed 4x32x32 job 275,477 against 275,467, with its
utilization unchanged at 95.16% (``make test-stmu``).

The ten worst setup endpoints at WC now start at a decrement port and end
in the allocator: the alloc ready flop (+1,042.7 ps), then the slot counts
``u_slots.slot_count_q`` (+1,114.6 ps to +1,213.0 ps). Each runs from the
generation compare of a decrement through the count update, and for the
ready through the free-slot OR of the next cycle. No crossbar path is among
them. The ten worst hold endpoints at BC (+7.5 ps) are the address pins of
the bank macros, driven straight from ``request_row_s1`` in each bank. The
fakeram Liberty files carry one set of arcs for both corners, so this
figure is only as good as those arcs.

Review finding X5 (Design review) was checked against the crossbar. A core
read takes its count of older writes from the write queue's count minus
the write granted in the same cycle, so a write granted in the cycle the
read is accepted is never counted, and the count then falls by one for
every grant of that writer. The bound checker now compares every queued
core read's count with a reference built from running totals of accepted
and granted writes (``a_core_older_exact``). The unit test adds a directed
case for every core: a read accepted in the cycle a DMA or quantizer write
of its word is granted, and one with both writers queued on the word, where
the waiting write must still be counted. All 12 cases are reached and
pass, and ``make test-gbuf`` passes. With the grant left out of the count
(the fault that X5 describes), the directed case and the bound assertion
both fail at the first case, so the finding does not hold for this RTL.
The slot proof passes (``make formal-gbuf_slots_safety``,
``formal-gbuf_slots_cover``). Its harness now assumes the handshake rule of
the alloc port, which the bound checker asserts in simulation, and covers
an allocation accepted after a refused cycle.

The first placement run was stopped after 41 minutes, 23 of them in the
hierarchical macro placer, which made no visible progress on the flat
netlist. The 64 macros are now placed by ``syn/cit_gbuf_macros.tcl``, which
the flow sources for this unit only:

* Each bank is a column of its four macros, stacked in row order.
* Banks 2k and 2k+1 face each other across a channel of 15 um, pins inward,
  and the eight pairs fill the lower half of the core.
* The crossbar and the slot allocator take the upper half, and the ports are
  kept off the bottom edge and the lower 360 um of the side edges.

With that script the macro step takes 13 seconds. The core stays at 40%
utilization (473,772 um\ :sup:`2`), of which the macros cover 38%.

The first complete placement, ``make place UNIT=cit_gbuf SYN_CORES=2``, ran
on the crossbar before its request queues, under a load average between 17
and 34.

.. list-table::
   :header-rows: 1

   * - Step
     - Time
     - Peak resident memory
   * - Synthesis
     - 3 minutes 7 seconds
     - 0.4 GB
   * - Floorplan, with the flow's setup repair
     - 3 minutes 25 seconds
     - 0.8 GB
   * - Macro placement, taps and power grid
     - 1 minute 14 seconds
     - 0.7 GB
   * - Global placement without ports
     - 17 minutes 43 seconds
     - 1.1 GB
   * - Port placement
     - 14 seconds
     - 0.6 GB
   * - Global placement, timing- and routability-driven
     - 89 minutes
     - 4.1 GB

The first timing-driven pass of global placement, at an overflow of 0.63,
found 7,511 long wires and 9,231 slew violations and inserted 44,397 buffers
on 9,861 nets, which grew the cell area by 28%, and left a worst slack of
+97.8 ps with estimated wires. The routability pass that followed estimated a total routing overflow of
28,527.

The routability pass could not reach its target and reverted to the least
congested placement it had seen. Resize and detailed placement then ran to
the end. The whole run took 2 hours 21 minutes with a peak of 4.3 GB.

.. list-table:: ``make place UNIT=cit_gbuf``, estimated wires, ideal clock
   :header-rows: 1

   * - Check
     - WC
     - BC
   * - Worst setup slack (ps)
     - -81.2
     - +567.1
   * - Worst hold slack (ps)
     - +78.6
     - +26.5

The placed block has 190,259 cells and 64 macros. Two endpoints miss setup
at the slow corner, both on the combinational path from a quantizer read
request to a core's read ready (``kvq_gbuf_rd_req`` to ``gbuf_core_rd_ready``
3 and 1, -81.2 ps and -21.3 ps). The path runs through the crossbar's
arbitration, about 1,560 ps of logic and buffers between the 500 ps input
and output budgets. Every path that starts or ends at a flop meets timing,
the next worst by +134.7 ps. The reset paths meet recovery by +819.8 ps and
removal by +108.0 ps.

``make place UNIT=cit_gbuf`` was started again on the current RTL (request
queues and registered alloc ready) and reused the synthesis above. Floorplan
took 5 minutes 20 seconds at 0.9 GB and global placement without ports
27 minutes 43 seconds at 1.2 GB. The run was stopped after 55 minutes of
timing-driven global placement, at an overflow of 0.30 and 4.4 GB, to free
memory for the linked runs (What did not finish). So the -81.2 ps placed
figure of the old crossbar is not replaced yet.

Area
----

Each core's support units came out larger than its multiplier array. In the
linked runs on e541185 ``cit_rfu`` had 742,934 cells and ``cit_post``
679,207, against 825,608 for the eight DPUs of ``cit_fmcu``. Most of the
difference was storage held in flops. The RFU score buffers and the Post
row-group buffers were each 16 banks of exactly 4,096 bits, the wrapper's
flop limit, so every core held 128 Kbit in flops with their write enables
and read multiplexers. Both now sit on register-file macros.

Where the cells go
~~~~~~~~~~~~~~~~~~

We count the cells of each part netlist of ``make synth-part``. The flow
flattens a part, so a flop keeps its hierarchical name and a gate does not.
Each gate is therefore counted with the first flop, macro or part input
whose input cone holds it, searching backwards from all of them at once.
Gates that reach only output ports are counted apart.

.. list-table:: Parts of ``cit_rfu`` and ``cit_post``, own logic, default build
   :header-rows: 1

   * - Part
     - Contents
     - Cells before
     - Flops before
     - Cells after
     - Flops after
     - Adders and compares after
   * - ``cit_rfu`` score buffers (``u_scores.g_bank``)
     - arrays, write steering, read registers and multiplexers
     - 374,280
     - 73,728
     - 6,303 and 8 macros
     - 0
     - none
   * - ``cit_rfu`` score fill (``u_scores``)
     - tile max, key mask, buffer sides, key-pair registers after
     - 10,659
     - 1,247
     - 12,450
     - 2,023
     - 9 and 16
   * - ``cit_rfu`` element inputs
     - operand selects ahead of the 16 exponent units
     - 22,251
     - 0
     - 9,378
     - 0
     - with the unit's own logic
   * - ``cit_rfu`` row sums (``u_rowsum``)
     - 16-key tree, pair, half and update
     - 47,158
     - 2,753
     - 47,113
     - 2,753
     - 168 and 74, which form 18 FP32 adders and one FP32 multiplier
   * - ``cit_rfu`` control and slot state
     - exp issue, slot copies of m and l, element context
     - 19,954
     - 5,180
     - 18,975
     - 5,179
     - 18 and 38
   * - ``cit_rfu`` rescale (``u_rescale``)
     - factor working copy, r RAM inputs, exponent unit inputs
     - 8,996
     - 1,145
     - 8,978
     - 1,145
     - 0 and 3
   * - ``cit_rfu`` state RAM inputs
     - m and l write data
     - 9,284
     - 0
     - 9,637
     - 0
     - with the unit's own logic
   * - ``cit_post`` row-group buffers (``g_bank``)
     - arrays, write steering, read registers and multiplexers
     - 367,957
     - 66,048
     - 6,221 and 8 macros
     - 0
     - none
   * - ``cit_post`` INT8 scales (``g_scale``)
     - group max-abs, scale and inverse tables, scale pass
     - 33,113
     - 5,494
     - 25,850 and 1 macro
     - 3,446
     - 5 and 77
   * - ``cit_post`` INT8 codes (``g_quant``)
     - rounding, clamp, code pairs, data pipeline
     - 18,051
     - 1,475
     - 13,574
     - 1,475
     - 96 and 64
   * - ``cit_post`` control and normalize pipeline
     - drain sequence, header pipeline, rotation, job ends
     - 11,927
     - 1,075
     - 13,529
     - 1,849
     - 70 and 5
   * - ``cit_post`` output queue (``u_out``)
     - 10 write beats
     - 10,969
     - 3,061
     - 10,972
     - 3,061
     - 12 and 0
   * - ``cit_post`` drain and block queues
     - 6 row-group entries, 4 blocks
     - 10,057
     - 2,424
     - 10,035
     - 2,424
     - 8 and 0
   * - ``cit_post`` row-sum reciprocals (``u_recip``)
     - l RAM inputs, reciprocal table
     - 4,734
     - 1,111
     - 4,729
     - 1,111
     - 1 and 4
   * - ``cit_post`` row addresses (``u_walk``)
     - walker of the output rows
     - 2,387
     - 132
     - 2,463
     - 132
     - 7 and 0

Gates that reach only output ports are 1,074 cells in ``cit_rfu`` and 5,390 in
``cit_post`` before the change (1,074 and 5,387 after). The macros and the part
instances (17 in ``cit_rfu``, 36 in ``cit_post``) make up the rest of each
total. The last column counts the adders, subtractors and compares that
Yosys infers before technology mapping (``scripts/area_operators.py``), and
the cell columns come from ``scripts/area_cones.py`` on the part netlists.
The multipliers, reciprocals and exponent units of both units are parts of
their own and not in these rows.

Before the change the score buffers held 76% of the RFU's own cells and the
row-group buffers 79% of Post's. Of those cells 73,728 and 66,048 were flops
(the arrays and their registered read data), and the rest were write
enables, write data steering and read multiplexers: 8 to 1 per score bank
and then 16 to 1 over the row halves of a score word, which falls in the
element inputs, and 128 to 1 per Post bank. On macros each buffer keeps
about 6,300 cells of write steering, and the element inputs of the RFU lose
the 16-to-1 select (22,251 to 9,378 cells). The arithmetic is small beside
the old buffers. The row-sum tree of the RFU is 47,113 cells, and the 17
exponent units and the multipliers and reciprocals of Post are parts of
their own.

.. list-table:: Own logic of ``cit_rfu`` and ``cit_post``, ``make synth-part``, default build
   :header-rows: 1

   * - Run
     - Cells
     - Flops
     - Macros
     - Cell area (um2)
     - Setup WC (ps)
     - Hold BC (ps)
     - Bits in flop arrays
   * - ``cit_rfu`` before
     - 493,697
     - 84,053
     - 24 ``fakeregfile_64x64``
     - 71,791
     - +684.9
     - +19.1
     - 70,912
   * - ``cit_rfu`` after
     - 113,957
     - 11,100
     - 24 ``fakeregfile_64x64``, 8 ``fakeregfile_128x64``
     - 21,564
     - +629.9
     - +19.1
     - 5,376
   * - ``cit_post`` before
     - 464,629
     - 80,820
     - 8 ``fakeregfile_64x64``
     - 64,208
     - +950.0
     - +7.2
     - 77,052
   * - ``cit_post`` after
     - 92,813
     - 13,498
     - 9 ``fakeregfile_64x64``, 8 ``fakeregfile_128x64``
     - 16,394
     - +1,039.7
     - -2.0
     - 9,468

The before rows are the RTL of this release and give the same cells and
slack as the runs of Whole block. The cell area is the flow's Yosys report
and includes the macros (234 um2 for a ``fakeregfile_64x64``, 281 um2 for a
``fakeregfile_128x64``). The last column counts the arrays of the RTL that
stay in flops (the score buffers, the row-group buffers, the queues and
tables below), without pipeline registers.

The RFU falls from 493,697 to 113,957 cells and Post from 464,629 to 92,813,
77% and 80% fewer, and the cell area with the macros from 71,791 to
21,564 um2 and from 64,208 to 16,394 um2. The linked runs of Whole block
give the rest, before on the RTL of e541185 and after on e8e9dc9:

.. list-table:: Linked cells before and after the buffers moved to macros
   :header-rows: 1

   * - Run
     - Cells before
     - Cells after
     - Change
   * - ``make synth UNIT=cit_rfu``, with its 17 exponent units
     - 742,934
     - 363,194
     - -51%
   * - ``make synth UNIT=cit_post``, with its multipliers and reciprocals
     - 679,207
     - 307,391
     - -55%
   * - ``make synth UNIT=cit_core``, one core
     - 2,533,778
     - 1,782,222
     - -30%
   * - ``make synth UNIT=cit_core SYN_BUILD=minimal``
     - 2,360,305
     - 1,620,443
     - -31%
   * - ``make synth UNIT=cit_top``, the block
     - 11,482,228
     - 8,519,085
     - -26%
   * - ``make synth UNIT=cit_top SYN_BUILD=minimal``
     - 10,693,425
     - 7,761,989
     - -27%

Each core loses 751,556 cells in the default build. The block also gains
44,107 cells in ``cit_stmu`` and loses 1,026 in ``cit_gbuf`` with their own
changes, and the macros go from 833 to 901 (17 more per core).

Post gains 89.7 ps of setup at WC. The worst path of the RFU is the one it
had before, from the preparation select ``prep_buf_q`` through a buffer
chain and one AO21x1 that drives 24 pins of the l RAM read address (799 ps
in that cell). It keeps +629.9 ps against +684.9 ps, the difference coming
from another buffer chain on the same net, and placement will buffer it.
Post misses hold at BC by 2.0 ps at the address pins of the inverse RAM,
which flops drive directly. With ideal clocks their clock-to-output at BC is
under the 50 ps hold time of the macro, the same arc as at the RFU's rescale
RAM and the quantizer's data queue, and it is left to the hold repair after
clock-tree synthesis.

Buffers on macros
~~~~~~~~~~~~~~~~~

A 32-bit array word would leave half of a 64-bit macro column unused, so
both buffers pack two values into one 64-bit word and use eight banks
instead of sixteen. No write mask is used, so the two halves of a word must
be written together and read together. They hold one value of an even key
(or lane) and of the odd key after it:

* RFU scores: bank word = row half ``e`` at keys ``2j`` and ``2j + 1``. Entry
  ``e`` of key pair ``p`` of a chunk (``p = key[3:1]``) sits in bank
  ``(e + p) mod 8`` at address ``{buffer, chunk, e}``. A QK beat with an
  even key is held in a register. The beat with the odd key writes row
  halves 0 to 7 of the pair in the eight banks, and row halves 8 to 15 follow
  in the next cycle from the held values. An exp chunk reads row half ``e``
  of 16 keys from the eight banks and rotates the words by ``e mod 8``.
* Post: bank word = value ``s = 2 * row + half`` at lanes ``2j`` and
  ``2j + 1``. Slot ``s`` of lane pair ``p`` of a quarter sits in bank
  ``(s + p) mod 8`` at address ``{buffer, quarter, s}``. Slots 0 to 7 (rows 0
  to 3) are written with the odd lane and slots 8 to 15 in the next cycle.
  An output beat reads one slot of 16 lanes and rotates the words by
  ``s mod 8``.

Both buffers are instances of ``cit_pair_bank`` (``u_scores.u_pairs`` in the
RFU, ``u_rows`` in Post). It holds the even beat, steers the two writes,
rotates the read and has the eight banks. The user gives a word group
(``{buffer, chunk}`` or ``{buffer, quarter}``), the index pair and its odd
bit on the write side, and a group and a slot on the read side, and the
module forms the addresses above. The values come out rotated in the cycle
after the read, together with the RAM data.

Each buffer maps onto eight ``fakeregfile_128x64`` (128 words of 64 bits,
8,192 bits each), the whole 64 Kbit of two row groups. The read latency
stays one cycle, so no pipeline depth changes and Microarchitecture,
Pipeline latencies holds as it is.

The late write of the upper half never meets a read. In the RFU the first
chunk of a buffer is read four cycles after its last beat at the earliest
(full, row-state read, prepared, run), three cycles after the late write.
In Post the drain of a row group starts at row 0, which the late write does
not touch. A 1R1W read of the word being written returns X in simulation,
so the checkers assert both rules (``a_score_read_write``,
``a_bank_read_write``), that keys arrive as even and odd pairs and that the
two writes never fall in one cycle.

The INT8 inverse table of Post (64 inverses of 32 bits) is written once per
scale item and read once per code beat, which fits the 1R1W register file.
At 2,048 bits it is under the wrapper's limit, so ``cit_ram_1r1w`` now takes
the limit as a parameter (``FLOP_MAX_BITS``, 4,096 by default) and this
instance sets it to 0. One ``fakeregfile_64x64`` (234 um2) is smaller than
2,048 flops with their 64-to-1 multiplexer (about 750 um2 of flops alone).
The code beats read the RAM one stage ahead of the multiplier output, so
the output latency is unchanged. The checker asserts that a code beat only
reads a row whose scales are written, so the scale pass never writes the
word being read.

The wrapper's default limit stays at 4,096 bits. Lowering it to 2 Kbit would
also move the 16 x 256 arrays of ``cit_sas_kvbuf`` onto macros, whose 218 ps
clock-to-output falls on paths timed with flops, and ``cit_sas`` keeps only
+25.4 ps. The quantizer lowers the limit on its own instances instead
(Quantizer tables).

Arrays left in flops
~~~~~~~~~~~~~~~~~~~~

Every array of 2 Kbit or more in the two units is on a macro except the
output queue of Post. The state RAMs were on macros already: m and l of the
RFU (32 x 512 each) and the row sums of Post (32 x 512) use eight
``fakeregfile_64x64`` each at half their depth, and the rescale factors of
the RFU (64 x 512) fill theirs. m and l share a read address but are written
at different times, so without a write mask they cannot share a word. The
arrays below 2 Kbit are listed because they are most of what is left.

.. list-table::
   :header-rows: 1

   * - Array
     - Bits
     - Ports and access
     - Reason for flops
   * - ``cit_post`` output queue (``u_out``)
     - 3,030 (10 x 303)
     - FIFO, one push per output beat, head shown on the DMA write port in
       the cycle it is read
     - The head must be on the port without a read cycle. A RAM would add
       a 303-bit head register, and 10 words would take five
       ``fakeregfile_64x64`` (1,170 um2), more than the 3,030 flops
       (about 1,100 um2).
   * - ``cit_post`` group max-abs (``chunk_max_q``)
     - 1,984
     - 16 of 64 entries compared and updated by every final beat, all read
       by the scale pass
     - 16 read-modify-writes per cycle
   * - ``cit_post`` drain and block queues
     - 1,206 (6 x 201), 1,200 (4 x 300)
     - FIFOs with their heads read in the same cycle
     - head without a read cycle, 6 and 4 words
   * - ``cit_post`` scale table, reciprocal table
     - 1,024 each
     - scale table: four groups of a row read at once; reciprocal table: read
       by the normalize stage and the scale pass in the same cycle
     - wide or dual reads
   * - ``cit_rfu`` slot copies (``slot_m_old_q``, ``slot_m_new_q``,
       ``l_work_q``)
     - 1,024 each
     - all 16 row halves written in one cycle at the start of a row group,
       then m read by the rescale issue and an exp chunk and l by the row-sum
       update in the same cycle, and all of l read for the l RAM word
     - 16-entry writes and reads, up to three reads per cycle
   * - ``cit_rfu`` rescale working copy, tile max
     - 1,024 each
     - one factor written per cycle beside a lookup and a whole-word read;
       every tile max compared and updated by each QK beat
     - whole-word reads, 16 read-modify-writes per cycle

Queues on macros
~~~~~~~~~~~~~~~~

Two queues of the tile manager and the quantizer were the largest flop
arrays left outside the cores. Each has at most one push and one pop per
cycle, so both moved onto the 1R1W register file through ``cit_fifo_ram``.

.. list-table::
   :header-rows: 1

   * - Queue
     - Words x bits
     - Before
     - After
   * - pending fetches of the tile manager (``u_post.u_pending_fifo`` in
       ``cit_stmu``)
     - 32 x 286
     - 9,152 bits in flops
     - 30 words in 5 ``fakeregfile_64x64``, 572 flops of head registers
   * - packer write queue of the quantizer (``u_quant.u_pack.u_write_fifo``
       in ``cit_kvq``)
     - 16 x 274
     - 4,384 bits in flops
     - 14 words in 5 ``fakeregfile_64x64``, 548 flops of head registers

``cit_fifo_ram`` has the ports and the cycle behaviour of ``cit_fifo``. The
same depth, ``count`` and registered ``push_ready`` are kept, and a word
pushed into an empty queue is at the head in the next cycle. The head and
the word behind it are held in two registers, so ``pop_data`` comes from a
flop and never from the RAM. A push goes straight into these registers
while the RAM is empty and one of them is free. Otherwise it is written to
the RAM, and a RAM read refills the registers one cycle later. Both
registers are full whenever the RAM holds a word, so the RAM needs only
DEPTH - 2 words. A read is only issued for a word written in an earlier
cycle, so the macro is never read at the address being written, where it
returns undefined data.

The queues behave exactly as before. ``make test-fifo-ram`` runs random
pushes and pops at depths 2 to 7, 16 and 32 against a queue model and
against ``cit_fifo`` in lockstep, and ``make formal-fifo_ram_depth2`` to
``depth6`` prove order, count and ready at depths 2 to 6, with the
no-read-of-written-word rule. The unit tests of the tile manager and the
quantizer (``make test-stmu``, ``make test-kvq``) print the same cycle
counts as before the change. The one-head target 1 run of 512 queries
(``make perf-sim``, then ``+test=perf`` with ``CIT_PERF_HEADS=1`` and
``CIT_PERF_QUERIES=512``) stays at 144,714 busy cycles.

The pending queue was the start of the next worst paths of ``cit_stmu``
(the 32-to-1 read multiplexer behind ``u_post.u_pending_fifo.read_ptr``, in
Runs and Linked runs). With the head in a register that multiplexer is
gone.

.. list-table:: ``cit_stmu`` before and after, ``make synth-part UNIT=cit_stmu``
   :header-rows: 1

   * - Build
     - Cells
     - Macros
     - Setup WC (ps)
     - Hold BC (ps)
   * - default, before
     - 193,085
     - 0
     - +721.7
     - +34.2
   * - default, after
     - 147,661
     - 5
     - +620.4
     - -1.9
   * - minimal (``SYN_BUILD=minimal``), before
     - 93,655
     - 0
     - +761.9
     - +34.9
   * - minimal, after
     - 70,707
     - 5
     - +739.1
     - -1.9

The default row before is a run on the RTL without the change and gives
the figures of Runs again. The minimal row before is taken from Runs and
was not run again. The unit loses 45,424 cells in the default build and
22,948 in the minimal build. No setup endpoint fails. The worst setup path
is the same in both builds as before, from the job port ``cmd_stmu_job``
(``cmd_stmu_job_valid`` in the minimal build) into the drain operation
register ``drain_op``, which the queue does not touch. It has one more
level in the default build (34) and loses 101.3 ps there. No path from or
into the queue is among the ten worst setup endpoints.

Hold at BC misses by 1.9 ps at the write data pins of the queue's macros,
which the issue stage's ``pending`` register drives without a gate between.
It is the same arc as at the RFU's rescale RAM and the quantizer's data
queue, and it is left to hold repair after clock-tree synthesis.

For the packer queue the gain in area is small. Five macros (1,170 um2)
and 548 flops replace 4,384 flops (about 1,600 um2 of flops alone). It
moved so that no inferred array above the flow's default limit of 4,096 bits
is left, and ``SYN_MEMORY_MAX_BITS`` is back at 4,096. A Yosys read of
``cit_top`` in both builds, with ``CIT_FAKERAM`` and the macros as black
boxes, finds no inferred memory above 4,096 bits (the largest are the
4,096-bit arrays of ``cit_sas_kvbuf`` and, before they were joined into
64 x 128 words on macros, of ``cit_kvq_vscale``). ``cit_kvq`` was not
synthesized again after the packer queue moved (Quantizer tables).

Quantizer tables
~~~~~~~~~~~~~~~~

The quantizer follows the rule of the RFU and Post. An array of 2 Kbit or
more whose accesses fit the 1R1W register file sits behind ``cit_ram_1r1w``
on macros, and every such array left in flops has a reason below. Every moved
array keeps its one-cycle read, so no pipeline depth changes.

.. list-table:: Arrays of ``cit_kvq`` of 2 Kbit or more
   :header-rows: 1

   * - Array
     - Bits
     - Before
     - After
   * - V corner turn banks, 16 x 128 x 16 (``u_write.u_turn``)
     - 32,768
     - flops
     - 16 ``fakeregfile_128x64``, ``FLOP_MAX_BITS`` 0
   * - V scale and middle word RAMs (``u_vscale``)
     - 16,384
     - flops, 4 x 32 x 128
     - 2 x 64 x 128 on 4 ``fakeregfile_64x64``
   * - scale queue, 44 x 48 (``u_match.u_scale_queue``)
     - 2,112
     - flops (``cit_fifo``)
     - ``cit_fifo_ram``, 42 x 48 on 1 ``fakeregfile_64x64``, ``FLOP_MAX_BITS`` 0
   * - input queue, 72 x 270 (``u_match.u_data_queue``)
     - 19,440
     - 5 ``fakeregfile_128x64``
     - unchanged
   * - landing snoop V bounds (``u_work.u_land``)
     - 32,768
     - flops
     - flops, reason below
   * - rotation row buffer (``u_rotate``)
     - 2,048
     - flops
     - 4 ``fakeregfile_64x64``, ``FLOP_MAX_BITS`` 0

The packer's write queue (``u_quant.u_pack``, 16 x 274) is moved with the
tile manager's queue (Queues on macros).

* Corner turn. A row beat writes one 16-bit segment (four keys of a lane) into
  each of the 16 banks, every bank at its own address, and a lane read takes
  one address in all banks. Two banks therefore never share a word, and each
  bank keeps its own macro with 16 of its 64 bits used. A 64-bit word of four
  segments would need 15 held keys per lane ahead of the write, 7,680 flops
  against the 1,536 of the row hold now. The banks set ``FLOP_MAX_BITS`` to 0.
* Word RAMs. A step writes the scale and middle halves of one key group at the
  same address, and a word read takes one kind for both key groups. The four
  32 x 128 RAMs become two of 64 x 128, with the kind as the upper address
  bit: RAM 0 holds the scales of key group 0 and the middles of key group 1,
  RAM 1 the other two. Each RAM then takes one write and one read per cycle.
  At 8,192 bits each they map to macros under the default limit, on 4
  ``fakeregfile_64x64`` at full depth, where the four RAMs with a lowered
  limit would take 8 at half depth.
* Scale queue. The ``cit_fifo`` of the row max-abs path is replaced by
  ``cit_fifo_ram``, which has the ports and cycles of ``cit_fifo`` with its
  two head words in registers and ``DEPTH - 2`` words in the RAM. A scale
  pushed into an empty queue is at the head in the next cycle, as in the flop
  FIFO, and the words that wait for it leave in the same cycles as before.
  The input queue stays on ``cit_kvq_wordq``, the RAM queue with a two-entry
  head buffer that is filled only through the RAM.
* Row buffer. The rotation writes one beat per cycle and reads one beat per
  cycle into its read-out register, and the next row's beat ``b`` is written
  at the earliest in the cycle after the old beat ``b`` is read. The buffer
  is a ``cit_ram_1r1w`` of 8 x 256 bits with ``FLOP_MAX_BITS`` 0, whose
  registered read takes the place of the read-out register (``leave_data``),
  so the rotation keeps its 23 cycles. The word fields of the beats (8 x 14
  bits) stay in flops.

The corner turn reads the lanes of a V item only after its last row, and the
next V item starts its reads once the turn has issued the last lane read
(``a_one_v_in_turn``), so bank writes and lane reads never meet. The V scale
pass writes one store while the turn reads the other. The checker asserts
both (``a_turn_read_write``, ``a_store_read_write``), because a read of the
word being written returns X. The queues read only words written in an
earlier cycle, and ``a_data_room`` and ``a_scale_push_taken`` keep them from
wrapping onto their unread words. The rotation reads a row-buffer beat only
after the cycle it was written and before the next row writes it again
(``a_row_read_not_written``, ``a_row_write_after_read``,
``a_row_read_of_written``).

Array left in flops:

.. list-table::
   :header-rows: 1

   * - Array
     - Bits
     - Ports and access
     - Reason for flops
   * - landing snoop V bounds (``lane_bound_q``), 4 slots x 2 key halves x
       8 blocks x 16 lanes x (hi, lo)
     - 32,768
     - Every landing beat reads the 512-bit entry of its slot, key half and
       block and writes back the merged bounds in the same cycle. The V
       scale pass reads the entries of both key halves of a block into
       ``bound_pair`` in every cycle, while beats of other tiles land. A
       clear sets the 16 entries of a slot at once, and reset sets the
       cleared value.
     - Two reads and one write per cycle, and a whole-slot clear. The snoop
       cannot stall the DMA. On register files it would take two copies of
       each key half (32 ``fakeregfile_64x64`` at half depth), a valid bit
       per entry for the clear, the landing read issued from the DMA address
       a cycle early, and a bypass for a beat that meets the entry still
       being written. That redesign is not done.

The rotation alone, before and after its row buffer moved:

.. list-table:: ``make synth UNIT=cit_kvq_rotate``, default build
   :header-rows: 1

   * - Run
     - Cells
     - Flops
     - Macros
     - Area (um2)
     - Setup WC (ps)
     - Hold BC (ps)
   * - row buffer in flops
     - 54,865
     - 7,612
     - 0
     - 7,479
     - +472.8
     - +33.5
   * - row buffer on ``cit_ram_1r1w``
     - 44,331
     - 5,308
     - 4
     - 6,820, of which 917 in macros
     - +483.1
     - +7.2

The 2,304 flops of the buffer and its read register are gone, and the area
falls by 659 um2. The worst setup path is still the exponent maximum of the
arriving beat, now from ``in_entry`` into ``leave_exponent_q`` (into
``fill_exponent_q`` before). The path from the macros' read data
through the alignment into ``align_lanes_q`` keeps +1,381.7 ps at WC, with
the 218 ps clock-to-output of the macro. The worst hold path at BC now runs
from ``in_entry`` straight into the macros' data pins (+7.2 ps with the
50 ps input delay). In ``cit_kvq`` the masking register drives those pins
directly, as the rotation's output flops drive the input queue's RAM, which
missed hold by 2.0 ps in the part run below. ``cit_kvq`` was not synthesized
again after this move.

The part run before and after:

.. list-table:: ``make synth-part UNIT=cit_kvq``, default build
   :header-rows: 1

   * - Run
     - Cells
     - Macros
     - Cell area (um2)
     - Setup WC (ps)
     - Hold BC (ps)
     - Flop bits in the RTL, registers and arrays
   * - before (cb8f939)
     - 753,792
     - 17
     - not recorded
     - +901.3
     - -2.0
     - 56,572 and 57,192
   * - after (9f770e1)
     - 468,406
     - 38
     - 69,815
     - +863.0
     - -2.0
     - 56,670 and 5,928

The flop bits come from ``scripts/area_operators.py`` on the RTL of each
commit. The arrays left in that run are the packer's write queue (4,384
bits, on macros since then, see Queues on macros), the turn's output queue
(1,096) and the work queue (448). The lane bounds of the
landing snoop and the rotation row buffer count as registers, because they
have a reset or whole-word writes. The after run includes no change of the
packer's queue. The 21 new macros are 16 ``fakeregfile_128x64`` and 5
``fakeregfile_64x64``, 9,680 um2 for all 38 in the report.

The unit falls by 285,386 cells (38%). The worst setup path is the one it had
before, from the landing slot register ``u_work.u_land.land_slot_q[0]``
through its buffer tree into ``lane_bound_q``, and it keeps +863.0 ps against
+901.3 ps, with another buffer chain on the same net. Hold at BC still misses
by 2.0 ps at the data pins of the input queue's RAM, which flops of the
rotation drive directly, and no new macro is among the ten worst hold
endpoints.

.. list-table:: Parts of ``cit_kvq``, cells by input cone
   :header-rows: 1

   * - Part
     - Cells before
     - Cells after
     - Flops after
     - Macros after
   * - landing snoop (``u_work.u_land``)
     - 274,489
     - 275,610
     - 34,095
     - 0
   * - of which the V bounds and their read register (``lane_bound_q``,
       ``bound_pair``)
     -
     - 274,223
     - 33,792
     - 0
   * - V corner turn (``u_write.u_turn``)
     - 200,867
     - 18,438
     - 2,674
     - 16
   * - V scales, middles and word RAMs (``u_vscale``, all levels)
     - 93,853
     - 35,318
     - 4,958
     - 16
   * - rotation (``u_rotate``, its own registers)
     - 26,600
     - 26,543
     - 3,797
     - 0
   * - of which the row buffer and its read register
     -
     - 11,555
     - 2,304
     - 0
   * - packer (``u_quant.u_pack``)
     - 19,703
     - 19,687
     - 5,185
     - 0
   * - scale queue (``u_match.u_scale_queue``)
     - 7,453
     - 705
     - 117
     - 1
   * - quantizer lanes (``u_quant.u_lane``)
     -
     - 36,752
     - 4,279
     - 0

The before column is the run of cb8f939 as reported in this section before.
The cells are counted by ``scripts/area_cones.py`` on the part netlist, at two
levels of hierarchy (``--depth 2``) and, for the rows split by register, with
``--signals``. The rest of the unit is the rotation's stages (29,815 cells),
the lanes, the read sequencer, the queues of the match unit and 11,915 gates
that reach only output ports.

DPU
~~~

``cit_fmcu_dpu`` holds one array, the 256 bits inside ``cit_fmcu_mid``, and
is nearly all arithmetic. Yosys on the RTL counts before technology mapping
(``scripts/area_operators.py``, no black boxes):

.. list-table:: Operators of ``cit_fmcu_dpu``
   :header-rows: 1

   * - Part
     - Flop bits
     - Array bits
     - Multipliers
     - Adders
     - Compares
   * - own logic: lane multipliers, sum tree, normalization, scale and term
       products, bypass and result select
     - 2,048
     - 0
     - 140
     - 171
     - 16
   * - middle return (``u_mid``, ``cit_fmcu_mid``)
     - 976
     - 256
     - 8
     - 64
     - 32
   * - ``cit_fp32_add``, each of ``u_first_a``, ``u_first_b``, ``u_second``
     - 103
     - 0
     - 0
     - 9
     - 4
   * - total
     - 3,333
     - 256
     - 148
     - 262
     - 60

Of the 140 multipliers of the DPU's own logic, 128 are the 4 x 9-bit lane
products, 4 the scale significand products and 8 the halves of the term
products. The sum tree adds the 128 products in 16 parts of 8 lanes, four
group sums and the pair taps of widths 64 and 128.

``make synth-part UNIT=cit_fmcu_dpu`` gives 92,569 cells and 10,829 um2,
+594.1 ps of setup at WC and +30.8 ps of hold at BC, against 90,166 cells in
Whole block, Runs. By input cone (``scripts/area_cones.py --signals``):

.. list-table:: Parts of ``cit_fmcu_dpu``, cells by input cone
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
     - ``scale_partial_s4``, ``scale_product_s5``, scales, picks and row
       sums of stages 2 and 3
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
360 cells per lane. The flops are 4% of the cells, and the only array (256
bits in ``cit_fmcu_mid``) is below the 2 Kbit of the rule, so nothing in the
DPU is a candidate for a macro. Its area goes down only with narrower or
shared arithmetic.

Open timing paths
-----------------

The last placement of the global buffer (-81.2 ps at WC, above) missed on
the combinational path from a quantizer read request through the crossbar's
arbitration to a core's read ready. The crossbar now queues every client's
requests ahead of the arbitration, so every crossbar ready is a flop, and the
read latency went from 4 to 5 cycles (Microarchitecture, Global buffer). The
slot allocator's ``gbuf_stmu_alloc_ready`` is now a flop as well. After
synthesis ``cit_gbuf`` keeps +1,042.7 ps of setup at WC and +7.5 ps of hold
at BC with 115,498 cells and 64 macros (``make synth UNIT=cit_gbuf``). Placed,
it keeps the crossbar's paths but misses by 482.0 ps on the slot allocator's
decrement inputs (Layout, Results). No timing exception is set.

The paths between units are timed in the links of Whole block, and none of
them misses. The miss of ``cit_sas`` (-58.2 ps at WC, the intake's
return-FIFO read pointer driving the write enables of 51 words of the local
V-scale store through one NAND2) is fixed: the K and V buffer writes are
registered one cycle ahead of the arrays, with an enable and address flop per
array, and the unit keeps +25.4 ps alone and in the core link. A buffer turns
ready only after its last delayed write, so the core's cycles are unchanged.

``cit_kvq`` first missed by 830.4 ps at WC, on the rotation's row exponent
and the lane subtractors. With the exponent maximum as a balanced tree and an
operand register ahead of the subtractors it keeps +901.3 ps alone (``make
synth-part UNIT=cit_kvq``, Whole block, Runs), and its only miss is the
2.0 ps of hold at BC on RAM data pins before clock-tree synthesis. With its
tables on macros it keeps +863.0 ps and the same hold miss (Area, Quantizer
tables). The link
of ``cit_top`` with ``cit_kvq`` was not run again.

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
delays of Constraints. ``syn/pnr_table.py`` reads each run folder:
the ``SUMMARY`` lines of ``pnr_timing.log`` (the report of the final stage with
extracted parasitics and propagated clocks), ``5_route_drc.rpt``, the net
count and the unrouted nets of the detailed route, the port delays of
``6_final.sdc`` against the ports of ``6_final.v``, and the elapsed time and
peak memory of every step log. A missing report or a ``SUMMARY`` line it cannot
read fails the row. A run without a final report is listed with the step where
it stopped and that step's first error.

``pnr-unit`` runs the flow to global route, then detailed route, then the
rest, so that the router can be given fewer threads than the other steps
(``PNR_ROUTE_CORES``, by default ``SYN_CORES``). Fewer threads did not lower
the memory of the router on ``cit_dma`` (Results), so no unit sets it.

Sizes
~~~~~

The sizes of the units are local parameters of ``cit_pkg`` (lanes, DPUs,
banks, trackers and buffer depths), shared by every unit. No unit has a
parameter that reduces it. Their only parameters are the build options
(``HAS_STA``, ``HAS_SKIP``, ``HAS_INT8OUT``) and the dispatch order of
``cit_sas``. A unit past 40,000 cells is therefore laid out by its parts,
each of which is a module of its own. A part with a build option of its own
is laid out in both builds, with the option set to 0 for the minimal build. A
part without one is the same netlist in both builds and is laid out once.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at synthesis
     - Laid out as
   * - ``cit_dma``
     - 31,091
     - whole
   * - ``cit_rfu``
     - more than 249,000 (17 ``cit_rfu_rfe`` of 14,662, one of them in the
       rescale path)
     - ``cit_rfu_rfe`` in both builds. ``cit_rfu_rowsum`` is 45,207 cells,
       and only its adders and scale multiplier (``cit_fp32_add``,
       ``cit_fp32_mul``) are laid out.
   * - ``cit_pquant``
     - not measured, holds ``cit_recip`` (24,942) and two ``cit_fp32_mul``
       (4,845 each)
     - ``cit_recip``, ``cit_fp32_mul``
   * - ``cit_post``
     - 464,629 and 8 macros
     - ``cit_post_recip``. ``cit_post_scale`` (default build only, because
       the minimal build removes it) is 59,663 cells, and only its
       ``cit_recip`` and two ``cit_fp32_mul`` are laid out.
   * - ``cit_fmcu_dpu``
     - 69,682
     - ``cit_fp32_add``. The 128 lane multipliers and the sum tree are written
       in the unit itself, so it has no other part.
   * - ``cit_sas``
     - 129,196 and 148 macros
     - ``cit_sas_intake``, ``cit_sas_issue``, ``cit_sas_dispatch``,
       ``cit_sas_flow``, ``cit_sas_kvbuf`` (with the registered K and V
       writes) and ``cit_sas_qbuf``. ``cit_sas_acc`` and ``cit_sas_pbuf``
       hold little besides their macros, which are the same
       ``fakeregfile_128x64`` as those of ``cit_sas_qbuf``, and are not laid
       out.
   * - ``cit_cmd``
     - 71,467
     - ``cit_cmd_ring`` (37,068) and ``cit_cmd_regs`` in both builds,
       ``cit_cmd_track`` and ``cit_cmd_abort`` once. The glue in
       ``cit_cmd`` itself is not laid out.
   * - ``cit_stmu``
     - 150,273
     - ``cit_stmu_agen``, ``cit_stmu_trav``, ``cit_stmu_issue`` and
       ``cit_stmu_wtrav`` first, then ``cit_stmu_post`` and
       ``cit_stmu_resid``, whose RTL changes with the KV slot reserve of
       Microarchitecture, Tile manager. No part has a build option. The
       minimal build only leaves out ``cit_stmu_wtrav`` and
       ``cit_stmu_resid``, so the default runs cover it.
   * - ``cit_kvq``
     - 753,792 and 17 macros, ``cit_kvq_lane`` alone is 114,386
     - ``cit_kvq_lane`` with 4 of its 16 lanes (``LANE_COUNT``, set by
       ``PNR_PARAMS_cit_kvq_lane``). The lanes are identical.
   * - ``cit_gbuf``
     - 115,498 and 64 macros
     - ``cit_gbuf_bank``, ``cit_gbuf_slots``. The crossbar cannot be placed
       alone (Global buffer).

Results
~~~~~~~

The table below is the output of ``make pnr-table`` at the deadline of this
round, with the rows of earlier runs added by hand. The machine has 8 cores
and 24 GB, shared with synthesis runs and Verilator builds. The runs of this
round used ``SYN_CORES=3``, at most two at once.

* The rows of ``cit_gbuf_bank``, ``cit_cmd_abort``, ``cit_cmd_track``,
  ``cit_stmu_trav``, ``cit_cmd_regs`` (default) and ``cit_stmu_agen`` were
  made in this round. ``cit_stmu_agen`` was stopped in its detailed route
  when the machine ran short of memory.
* Every other row is copied from the table of earlier runs. The rows of
  ``cit_rfu_rfe`` (default), ``cit_fp32_add``, ``cit_fp32_mul``,
  ``cit_recip`` and ``cit_gbuf_slots`` come from rounds before that. The
  ``cit_dma`` row is its third attempt, run on main at e541185 in a
  separate checkout. Their run folders are not in this build folder.

.. code-block:: text

   unit              build    size                  cells at synthesis  routed/unrouted  DRC  port delays  WNS WC (ps)  WHS BC (ps)  time (min)  memory (GB)  result
   cit_dma           default  full                  31091               -                -    -            -            -            17          1.1          FAIL: no final report, stopped in 5_2_route: Terminated
   cit_rfu_rfe       default  part of cit_rfu       14662               14050/0          0    200/200      +427.6       +40.4        135         5.1          pass
   cit_fp32_add      default  part of cit_fmcu_dpu  2508                2507/0           0    98/98        +488.5       +51.0        19          2.1          pass
   cit_fp32_mul      default  part of cit_pquant    4845                4664/0           0    98/98        +565.5       +50.1        24          2.5          pass
   cit_recip         default  part of cit_pquant    24942               23292/0          0    66/66        +827.4       +49.6        156         7.4          pass
   cit_gbuf_slots    default  part of cit_gbuf      6906                7094/0           0    124/124      +922.3       +38.9        24          3.2          pass
   cit_gbuf_bank     default  part of cit_gbuf      2562 + 4 macros     5321/0           0    526/526      +1306.2      +3.7         26          9.1          pass
   cit_post_recip    default  part of cit_post      30493 + 8 macros    31321/0          0    602/602      +671.5       +5.9         103         10.3         pass
   cit_rfu_rfe       minimal  part of cit_rfu       14455               -                -    -            -            -            9           0.7          FAIL: no final report, stopped in 5_2_route
   cit_cmd_ring      default  part of cit_cmd       37068               -                -    -            -            -            2           0.4          FAIL: layout not started, synthesis only
   cit_cmd_ring      minimal  part of cit_cmd       -                   -                -    -            -            -            -           -            FAIL: not run
   cit_cmd_regs      default  part of cit_cmd       4650                5817/0           0    355/355      +1129.9      +35.1        14          2.8          pass
   cit_cmd_regs      minimal  part of cit_cmd       -                   -                -    -            -            -            -           -            FAIL: not run
   cit_cmd_track     default  part of cit_cmd       2340                2726/0           0    545/545      +1236.5      +37.7        4           2.0          pass
   cit_cmd_abort     default  part of cit_cmd       23051               25688/0          0    90/90        +260.0       +39.3        98          9.6          pass
   cit_sas_intake    default  part of cit_sas       -                   -                -    -            -            -            -           -            FAIL: not run
   cit_sas_issue     default  part of cit_sas       -                   -                -    -            -            -            -           -            FAIL: not run
   cit_sas_dispatch  default  part of cit_sas       -                   -                -    -            -            -            -           -            FAIL: not run
   cit_sas_flow      default  part of cit_sas       -                   -                -    -            -            -            -           -            FAIL: not run
   cit_sas_kvbuf     default  part of cit_sas       -                   -                -    -            -            -            -           -            FAIL: not run
   cit_sas_qbuf      default  part of cit_sas       -                   -                -    -            -            -            -           -            FAIL: not run
   cit_kvq_lane      default  part of cit_kvq       -                   -                -    -            -            -            -           -            FAIL: not run
   cit_stmu_agen     default  part of cit_stmu      25476               -                -    -            -            -            11          1.0          FAIL: no final report, stopped in 5_2_route
   cit_stmu_trav     default  part of cit_stmu      1991                3129/0           0    832/832      +1199.7      +39.7        5           1.8          pass
   cit_stmu_issue    default  part of cit_stmu      -                   -                -    -            -            -            -           -            FAIL: not run
   cit_stmu_wtrav    default  part of cit_stmu      -                   -                -    -            -            -            -           -            FAIL: not run
   cit_stmu_post     default  part of cit_stmu      -                   -                -    -            -            -            -           -            FAIL: not run
   cit_stmu_resid    default  part of cit_stmu      -                   -                -    -            -            -            -           -            FAIL: not run
   pnr: 11 of 28 runs pass

The result column names the checks that failed. ``make pnr-table`` counts a
row that it cannot read as a failure, so the copied rows count as not run in
this build folder.

``cit_gbuf_bank`` (2,562 cells and 4 macros) missed twice in earlier rounds
because of where the macro placer put its macros. At the first attempt the
placer flipped the four macros so that their clock pins lay on the bottom
edge of the core. After detailed placement the clock reached one macro at
515.7 ps at BC, against 263.4 ps at the flop that drives its ``ce_in``, and
the clock tree step stopped with ``RSZ-0060`` after 1,195 hold buffers. At
the second attempt the placer was given a fence 9 um inside the core. It put
the macros in another order and orientation but kept them on the bottom
edge, global route ended at -8.2 ps of hold, and the first pass of the
detailed route left 2,916 violations.

For the third attempt ``syn/cit_gbuf_bank_macros.tcl`` places the macros.
The four macros sit along the bottom of the core in two pairs, and the
macros of a pair face each other across a channel of 25.3 um, mirrored (MY)
on the left and unrotated (R0) on the right. Every pin of the macro is on one
side edge, with the clock, enable, write enable and address at its top, so
in both orientations the clock pin lies at the top, towards the flops. The
pins of the unit stay off the bottom edge and the lowest 100 um of the
sides. The core is at 30% utilization for this unit, a square of 196 um, to
make the channels that wide. That attempt routed every net with no DRC
violation and met setup (+1,306.1 ps at WC), but missed hold at BC by 1.7 ps
on seven paths from ``xbar_bank_wdata_s1`` to ``wd_in`` of ``g_row[0]``.
Global route had left +0.2 ps of hold, and the extracted layout lost the
rest.

The fourth attempt, in this round, passes. It keeps the same floorplan and
sets ``HOLD_SLACK_MARGIN`` to 10 ps for this unit only (``syn/config.mk``),
so the hold repair at the clock tree and after global route aims 10 ps above
zero.

* The clock tree step found no endpoint below the margin and inserted no
  buffer.
* Global route found 89 hold endpoints below the margin, the worst at
  -19.0 ps, and left +10.4 ps of hold after 136 buffers (74 at the third
  attempt).
* The detailed route needed six iterations (710, 64, 29, 2, 2 and 0
  violations), 20 minutes and 9.1 GB. Every net is routed, with no DRC
  violation.
* On the final layout setup is met at both corners (+1,306.2 ps at WC and
  +1,619.1 ps at BC) and hold at WC (+41.5 ps). Hold at BC is +3.7 ps, on
  ``xbar_bank_wdata_s1[164]`` to ``wd_in[164]`` of ``g_row[0]``, where the
  clock reaches the macro at 163.2 ps against 130.2 ps at the reference flop
  and the macro's hold time is 50 ps.

Hold at BC fell 6.7 ps between global route and the extracted layout, more
than the 1.9 ps of the third attempt, so the 10 ps margin leaves little to
spare. A change to the floorplan or the clock tree of this unit must be
checked again at BC.

``cit_dma`` (31,091 cells) missed for the third time. The run was made on main
at e541185 in a separate checkout, on the RTL with the reset fixes (Gate
level). It reached the same figures as in the previous round through global
route: no hold violation and no hold buffer at the clock tree, +449.2 ps of
setup and +40.7 ps of hold after global route as the worst over both
corners, and no antenna violation. The detailed route was then stopped twice
when the machine ran short of memory.

* The first route was stopped at 00:57 after 4 minutes, at 30% of the first
  iteration with 1,487 violations and 7.0 GB. The detailed route of
  ``cit_gbuf_bank``, which held 7.3 GB, ran beside it.
* The route was restarted from the global route at 01:24 and stopped at
  01:49, at 90% of the first iteration with 3,911 violations and 8.8 GB.

The figures after global route stay its best. Its detailed route needs
about 9 GB and about three hours, with no other run of that size beside it.

``cit_post_recip`` (30,493 cells and 8 macros) passes, with +21.8 ps of hold
at WC and +1,064.6 ps of setup at BC. The clock tree step repaired 128 hold
endpoints with 202 buffers, and global route 132 endpoints with 527 buffers.
The detailed route needed seven iterations (9,858, 1,527, 1,245, 32, 1, 1 and
0 violations), 70 minutes and 10.3 GB, the most of any run so far. The worst
hold path at BC runs from the input ``rfu_post_l`` into ``wdata_in`` of a
``fakeregfile_64x64`` (+5.9 ps), the same kind of path that misses in
``cit_gbuf_bank``. The worst setup path inside the unit is in the subtractor
of the second Newton step of ``u_recip`` (+802.2 ps).

``cit_recip`` passes, with +99.9 ps of hold at WC and +1,627.2 ps of setup at
BC. Its worst setup path at WC is inside the subtractor of the first Newton
step (``g_step[0].u_sub.magnitude_s1`` to ``g_step[0].u_sub.y``). The router
needed five iterations (7,016, 1,073, 1,049, 24 and 0 violations), and the
detailed route took 2 hours 3 minutes with a peak of 7.4 GB.

``cit_gbuf_slots`` passes, with +61.4 ps of hold at WC and +1,443.9 ps of
setup at BC. The router needed five iterations (1,993, 193, 122, 1 and 0
violations) and 18 minutes.

``cit_rfu_rowsum`` (45,207 cells) and ``cit_post_scale`` (59,663 cells) are
past 40,000 cells. Both runs were stopped in placement once synthesis had
given their size, and both have left ``PNR_RUNS``. Only their FP32 parts are
laid out (Sizes), and the rest of their logic is not.

``cit_cmd_abort`` (23,051 cells) passes, with +86.2 ps of hold at WC and
+849.7 ps of setup at BC. Most of its cells are the 4,096 pending bits with
their set and clear decoders and the lookup multiplexer. Neither the clock
tree step nor global route found a hold violation. The detailed route needed
five iterations (11,345, 2,035, 1,480, 50 and 0 violations), 84 minutes and
9.6 GB at 40% utilization. The worst setup path at WC (+260.0 ps, 16 levels)
runs through the unit without a flop, from ``ring_abort_lookup_index``
through the lookup into ``abort_ring_lookup_pending``.

``cit_cmd_track`` (2,340 cells) and ``cit_stmu_trav`` (1,991 cells) pass in
4 and 5 minutes, with no hold repair at the clock tree or after global route.

* ``cit_cmd_track`` has +1,396.8 ps of setup at BC and +54.7 ps of hold at
  WC. The router needed four iterations (396, 39, 23 and 0 violations).
* ``cit_stmu_trav`` has +1,417.9 ps of setup at BC and +58.4 ps of hold at
  WC. The router needed four iterations (399, 15, 12 and 0 violations).

``cit_cmd_regs`` (4,650 cells, default build) passes in 14 minutes, with
+35.1 ps of hold at BC and +1,129.9 ps of setup at WC.

``cit_stmu_agen`` (25,476 cells) was stopped in the first iteration of its
detailed route, at 70% with 2,424 violations left and 7.3 GB of peak memory,
when the machine ran short of memory beside other builds, so its row shows
where it stopped. It was not run again, for time.

The minimal ``cit_rfu_rfe`` (14,455 cells) was still running when the table
of an earlier round was taken, in the third iteration of its detailed route,
and has not been run again. The minimal ``cit_cmd_regs``, both builds of
``cit_cmd_ring``, ``cit_stmu_issue``, ``cit_stmu_wtrav``, ``cit_stmu_post``,
``cit_stmu_resid``, ``cit_kvq_lane`` and the parts of ``cit_sas`` were not
run, for time. ``cit_cmd_ring`` has been synthesized (37,068 cells,
+853.8 ps of setup at WC, ``make synth UNIT=cit_cmd_ring``).

``make place UNIT=cit_gbuf`` ran on its own and took 3.5 hours. With the
crossbar's request queues it misses by 482.0 ps at WC on four endpoints, all
in the slot allocator: from the decrement ports ``core_gbuf_dec`` and
``kvq_gbuf_dec`` through the slot count update into ``gbuf_stmu_alloc_ready``
(-482.0 ps) and the slot counts (-182.9 and -41.5 ps). Hold at BC is +9.9 ps,
with 204,594 cells and 64 macros after placement. The old miss on the
crossbar's arbitration (-81.2 ps) is gone. The decrements need a register
where they enter the allocator.

Hold at the clock tree
~~~~~~~~~~~~~~~~~~~~~~

The first layout of ``cit_dma`` stopped in the clock tree step. After the
tree was built, ``repair_timing`` found 1,928 endpoints with hold violations,
the worst -228.7 ps at the reset pin of ``u_wr.u_id_pool``, the others at the
data inputs of the flops that register the unit's requests and queue entries
(``u_agen.request_q``, ``u_wr.u_w_queue``, ``u_rd.u_r_queue``). It inserted
6,831 hold buffers, reached the resizer's limit on inserted buffers and
stopped with ``RSZ-0060`` at -128.6 ps. Every one of these paths started at an
input port, whose minimum delay was taken from the ideal clock edge while the
capturing flop sees the clock through five buffer levels. The same problem
cost ``cit_rfu_rfe`` 592 hold buffers on 145 endpoints.

With the minimum delays measured from the clock at one flop of the unit
(Constraints), the clock tree step of both units found no hold violation and
inserted no hold buffer. The figures below are the worst over both corners,
from the flow's metrics after the clock tree (placement parasitics) and after
global route. Neither unit has an antenna violation after global route.

.. list-table::
   :header-rows: 1

   * - Unit
     - Stage
     - Worst setup (ps)
     - Worst hold (ps)
     - Clock skew, setup and hold (ps)
   * - ``cit_dma``
     - clock tree
     - +602.8
     - +38.7
     - 49.9 and 55.8
   * - ``cit_dma``
     - global route
     - +534.6
     - +40.1
     - 38.0 and 40.8
   * - ``cit_rfu_rfe``
     - clock tree
     - +443.2
     - +38.3
     - 31.2 and 33.8
   * - ``cit_rfu_rfe``
     - global route
     - +365.6
     - +40.8
     - 29.7 and 28.2

On the final layout of ``cit_rfu_rfe``, with extracted parasitics, the
insertion delay of its tree (four buffers from the port to every flop) is
80 to 100 ps at BC and 142 to 173 ps at WC. One fixed latency for the
launching unit would therefore have been optimistic at BC or would have
cost hold buffers at WC, while the reference pin follows the tree at each
corner.

Earlier result
~~~~~~~~~~~~~~

``make pnr UNIT=cit_fp32_add`` took the adder from synthesis to the final
report in about nine minutes on two cores, in a core of 730 um\ :sup:`2` at
40% utilization, with every net routed, no DRC violation and no antenna
violation. Its worst setup slack was +488.5 ps at WC and +1,318.9 ps at BC,
and its worst hold slack +39.8 ps at WC and +40.9 ps at BC. The worst setup
path is the same as after synthesis (``b`` to ``magnitude_s1``). Its logic
grows from 1,140 ps to about 1,560 ps with wires and buffering, so a unit
that keeps a third of the period at synthesis is safe, and one with less must
be checked after placement.

Gate level
----------

The whole block cannot be synthesized here (Whole block), so the gate-level
checks run on ``cit_top`` with one unit replaced by its synthesized netlist
and every other unit as RTL. The netlist is the flat ``1_2_yosys.v`` of the
flow run in ``$(BUILD)/syn/<unit>_<build>/``, and ``make gate`` synthesizes
the unit first if it is missing. The cells are simulated with the ASAP7
models (``*RVT*.v`` and ``empty.v`` of the platform's ``verilog/stdcell``) and
the macros with ``syn/fakeram_models.v``. The bound checker of the unit is
left out, because it refers to RTL names that the netlist no longer has.
Every instance of the unit uses the netlist, four of them for a core unit.

The netlist has no parameters, but the RTL around it still sets the unit's
build options, so a copy of it declares each option with the value it was
synthesized with.

.. code-block:: text

   make gate UNIT=cit_dma          # both checks below
   make gate-test UNIT=cit_dma     # top-level test smoke through the C++ harness
   make gate-reset UNIT=cit_dma    # reset from an all-X start in Icarus
   make gate                       # both checks for every unit of GATE_UNITS

``gate-test`` builds the harness with Verilator as ``make test-top`` does,
with random initial values, and runs test smoke (``GATE_TEST``), the smallest
dense job, bit-exact against the model. The platform models its flops with
user-defined primitives, and Verilator does not order these against each
other or against flops written as ``always`` blocks (the RTL around the unit
and the macro models). On such a path the receiving flop can take the new
value of the sending flop on the same clock edge.

* In a chain of three ``DFFASRHQNx1`` a one-cycle pulse moved through two of
  them on one edge and never reached the third. Icarus moved it one flop per
  edge.
* In a chain that alternates the clocked model of ``DFFASRHQNx1`` with the
  platform's ``DFFHQx4``, a pulse crossed two flops on one edge.

``gate-test`` therefore compiles every sequential cell of the platform as a
clocked model (``dv/gate/cit_gate_seq.v``), so that every flop of the build
updates in the same region. ``gate-reset`` keeps the platform's models, which
Icarus runs correctly and which carry X through reset as the cell library
defines it.

``gate-reset`` needs Icarus, which does not read the RTL. Yosys writes the
rest of ``cit_top`` as plain Verilog with the unit as a black box, and
Icarus simulates it with ``dv/gate/cit_gate_reset_tb.sv``. Every flop, RAM
word and input starts at X. The testbench drives ``rst_n`` low and every
input to idle, holds reset for 16 cycles, releases it and runs 64 more
cycles. From the fifth cycle of reset onwards it checks that the AXI4-Lite
ready and valid outputs, the AXI4 valid, ready and ``m_axi_wlast`` outputs
and ``irq`` are 0 or 1 at every cycle. Address, ID, length and response
fields are checked only while their valid is high.

Results
~~~~~~~

We ran the checks below on the default build. ``cit_cmd`` is in the list
because it drives the AXI4-Lite outputs and ``irq``. The netlists are those of
synthesis, and no whole unit has passed layout yet (Layout, Results). The
``gate-test`` results were made with the earlier set-up, in which only
``DFFASRHQNx1`` had a clocked model and every other flop used the platform's
primitive, except the second results of ``cit_dma``, ``cit_cmd`` and
``cit_pquant``, which use the clocked models of every sequential cell.

.. list-table::
   :header-rows: 1

   * - Unit at gate level
     - Cells
     - ``make gate-test UNIT=...`` (smoke)
     - ``make gate-reset UNIT=...``
   * - ``cit_dma``
     - 31,091
     - pass, bit-exact (12,264 cycles), with both set-ups
     - pass, every control output known through reset and the 64 cycles
       after it
   * - ``cit_cmd``
     - 71,467
     - pass, bit-exact (12,264 cycles), with both set-ups
     - pass, as for ``cit_dma``
   * - ``cit_sas``
     - 129,048
     - pass, bit-exact, in 68.5 minutes and 8.3 GB
     - not run
   * - ``cit_pquant``
     - 118,104 and 8 ``fakeregfile_64x64``
     - with the earlier set-up: fail, 4,085 output values differ. The job
       completes and the counters match. Job 0xc170001, row 0 at
       0x120001d000 gave 0x3db9 0xbdd5 0xbdd9 0x3d1a where 0x3e7b 0xbd70
       0xbe64 0x3daa was expected. With the clocked models of every
       sequential cell: pass, bit-exact (12,264 cycles), build 38 minutes
     - pass, at most 9.46 GB

The ``gate-reset`` rows of ``cit_dma`` and ``cit_cmd`` are from an earlier
round, on netlists of the same cell counts.

The ``cit_pquant`` failure comes from the flop models, not from the
register-file model, the netlist or the RTL. We found it with the unit test
of ``cit_pquant`` run on its netlist, whose Verilator build took 7 minutes
and 2.5 GB instead of the 9.5 GB of ``cit_top``. The unit test was compiled
with ``cit_pquant.sv`` replaced by ``cit_pquant_gate.v``, the ASAP7 cell models, ``syn/fakeram_models.v``
and the flop models of ``gate-test``, without the bound checker, and run as
``make test-pquant`` runs it. This build is not a make target.

* With the earlier set-up, 1,743 of the 6,008 row halves were wrong. The
  scales were right, and the codes were either one step off (a different
  rounding) or scaled by one factor across a row half (the inverse scale of
  another key group). The count did not change with the random initial
  values (``+verilator+rand+reset+0``, ``1`` and ``2``, seeds 1, 7 and 99).
* The RTL with the macros in place of the flop array (``CIT_FAKERAM``
  defined, ``syn/fakeram_models.v`` added) passes the unit test, so the
  register-file model agrees with the wrapper's read latency and read-during-
  write behaviour in this use. The wait queue never reads the entry being
  written, because that needs all 32 entries full.
* Every combinational cell type of the netlist (64 types) gives its Liberty
  function for every input under Verilator.
* A chain that alternates the clocked ``DFFASRHQNx1`` model with the
  platform's ``DFFHQx4`` moved a pulse across two flops on one edge. The
  netlist of ``cit_pquant`` has 2,330 reset flops (``DFFASRHQNx1``) and
  3,691 flops without reset (``DFFHQx4``), mixed along the scale and
  quantize pipelines. With every flop as a clocked model the same chain
  moves one flop per edge.
* With every flop as a clocked model (``dv/gate/cit_gate_seq.v``), the unit
  test passes on the netlist, all 6,008 row halves bit-exact over 29,103
  cycles, with ``+verilator+rand+reset+2`` and seeds 7 and 99 and with
  ``+verilator+rand+reset+0``. Its build took 5 minutes and 2.3 GB.

``make gate-test UNIT=cit_pquant`` with the new models passes, bit-exact in
12,264 cycles, as the row above gives. The
pass of ``cit_sas`` above was made with the earlier set-up and was not
repeated with the new models. ``cit_dma`` and ``cit_cmd`` were run again
with them and pass, bit-exact in the same 12,264 cycles.

With the platform's cell models the ``cit_cmd`` netlist does not behave as
its RTL. We ran test
``registers`` on the same build, and its first descriptor, which is invalid
on purpose, never completes.

* Expected (RTL): a record with status 1, ``IRQ_STATUS`` 0x5,
  ``ERR_STATUS`` 0x4 and ``RING_HEAD`` 1.
* Seen (netlist): no record, the ring halts with ``IRQ_STATUS`` 0x2,
  ``ERR_STATUS`` 0 and ``RING_HEAD`` 0. The descriptor was read (64 bytes),
  and no fetch error was reported.

A halt without ``ERR_STATUS[0]`` means that the entry at the queue head
carries a fetch error that the descriptor did not have when it arrived.

The netlist is right and the simulation model of one flop is not. We
synthesized ``cit_cmd_ring`` alone with the same flow (``make gate-netlist
UNIT=cit_cmd_ring``, 37,068 cells) and simulated it beside its RTL in
Verilator for 20,000 cycles, with the same random inputs (a mix of valid and
invalid descriptors, aborts, back-pressure and fetch errors) and every flop
starting at 0. The RTL handed over 782 jobs and 2,495 invalid or aborted
descriptors.

* With the platform's cell models, the outputs differ from cycle 11 on
  (19,995 of 20,000 cycles).
* With every cell replaced by its function from the Liberty files (Yosys
  ``read_liberty``, then ``flatten``), the same netlist matches the RTL after
  cycle 13. The only differences before that are in reset, where the flops
  with an inverted output start at the opposite value, and in
  ``ring_track_alloc_aborted`` while the queue is still empty, which reads an
  entry never written and is not used then.
* The combinational cells of the netlist give the same outputs as their
  Liberty functions for every input. A chain of two
  ``DFFASRHQNx1_ASAP7_75t_R`` does not: in Verilator the second flop takes
  the new output of the first on the same clock edge, so data crosses both
  at once. Icarus simulates the same chain correctly, and a chain of
  ``DFFHQx4_ASAP7_75t_R`` has no such race.

``DFFASRHQNx1_ASAP7_75t_R`` is the flop with asynchronous set and reset that
the flow maps every reset flop to (all 53 of ``cit_cmd_ring``). Its model is
a user-defined primitive (``altos_dff_sr_0``), which Verilator 5.052 does
not simulate as Icarus does. In
``cit_cmd_ring`` the valid bits of the decode and address-range pipelines
(``stage_valid_q``, ``range_valid_q``) are reset flops in a row, so the
valid of a descriptor ran ahead of its entry and the queue took an entry of
zeros. The invalid first descriptor was then handed to the tile manager as
a job. The queue write that assigns a whole entry and then its ``aborted``
field is translated right by slang and Yosys: a small module with the
pattern and the ring netlist above both match their RTL. The RTL is
therefore unchanged.

Every unit's reset flops map to this cell, so a ``gate-test`` with the
platform models can fail on any chain of reset flops, and its pass on
``cit_dma`` does not show that the race is absent there. With a plain model
of the cell in place of the platform's (an ``always`` block on the clock
edge and the two asynchronous inputs, set before reset) and the platform's
models for every other cell, the ring netlist matches its RTL as closely as
with the Liberty functions.
``make gate-test`` then simulated that cell with a clocked model, and now
simulates every sequential cell that way (see ``cit_pquant`` below). The
side-by-side simulation is not a make target.

``make gate-reset UNIT=cit_dma`` took 9 minutes 10 seconds and at most
5.5 GB on a netlist that ``make gate-netlist UNIT=cit_dma`` had synthesized
in 6 minutes just before. ``make gate-reset UNIT=cit_cmd`` took 22 minutes
32 seconds and at most 5.9 GB, of which synthesis of the unit was 8 minutes.
Most of the rest is Yosys writing the RTL part of ``cit_top`` (about 80 MB of
Verilog) and Icarus compiling it. The 82 simulated cycles take about two
minutes.

Reset fixes
~~~~~~~~~~~

The reset check first failed on two outputs of ``cit_dma``.

* ``m_axi_wlast`` was the ``last`` field of the head entry of the W queue in
  ``cit_dma_wr``. Queue entries are data and are not reset, so the output
  was X from reset until the first W beat was queued, with either unit at
  gate level. The output is now ANDed with ``m_axi_wvalid``. This costs
  one gate and no flop, and the unit has no rule that its AXI4 outputs come
  straight from flops (``m_axi_wvalid`` is already decoded from the queue
  count). The checker of ``cit_dma_wr`` asserts that WLAST is low while
  WVALID is low.
* ``m_axi_arvalid`` went X in the netlist only. ``rd_agen_step`` contains
  the term ``cmd_unit_drain[agen_rd_burst.tag]``, and the tag came from the
  burst register of ``cit_dma_agen``, which is not reset. In the first cycle
  after reset the AR queue is not yet ready, so the step reduced to that
  term and was X. The gates around the unknown select carried the X into
  the valid flags of the address generator and from there to
  ``m_axi_arvalid``. The term cannot be qualified with
  ``agen_rd_burst_valid``, because that valid is formed from the step and
  the qualifier would close a combinational loop. Instead the address
  generator presents the tag as 0 while no burst is open
  (``open_valid_q`` low), which costs one AND gate per tag bit. A burst
  that is offered keeps its tag. While no burst is open, the step now
  follows the drain flag of tag 0 instead of that of the last burst, which can
  only change the cycle in which the next piece enters the empty burst
  register.

We then read every array lookup of ``cit_dma``, ``cit_dma_rd``,
``cit_dma_wr`` and ``cit_dma_agen`` whose index is an unreset field of an
entry that may be invalid. The tracker lookups by R and B ID, the drain
lookups at the R and landing queue heads, the burst skip, the tag counters
and the error bits by tag are each ANDed with the valid of their entry, so
they were left as they were. ``cit_cmd`` has one lookup of this kind
(``bus_error_set[dma_cmd_err.tag]``), and its index is a reset register.

After the fixes, ``make lint``, ``make elab``, ``make test-dma`` (seeds 1 to
3), the six DMA proofs of ``make formal``, ``make formal-dma_wr_full``
(1,086 s) and the 19 tests of ``make test-top-minimal`` passed.

Not run
-------

* ``make synth UNIT=cit_top`` links the unit netlists and times them with a
  timing model per core (Whole block). Its ``cit_kvq``, ``cit_stmu``,
  ``cit_rfu`` and ``cit_post`` netlists are from before this release's queue
  and table moves and the shared pair bank, and the link was not run again
  with them. The parts themselves were synthesized after those changes
  (Area), except ``cit_kvq`` after its packer queue moved and ``cit_stmu``
  after its post stage began to read the drain bit at a hand-over's first
  offer.
* Layout passes for 11 of the 28 runs of ``make pnr`` (Layout, Results).
  ``cit_dma`` reached detailed route, where it was stopped for memory. The
  minimal ``cit_rfu_rfe`` and ``cit_stmu_agen`` did not finish, and the
  parts of ``cit_sas``, ``cit_cmd_ring``, ``cit_kvq_lane`` and four parts of
  ``cit_stmu`` were not run. No part changed in this release has been laid
  out.
* At gate level the reset check passes with ``cit_dma``, ``cit_cmd`` and
  ``cit_pquant``. The smoke test with the clocked models of every flop
  passes with ``cit_dma``, ``cit_cmd`` and ``cit_pquant``. The pass of
  ``cit_sas`` is from the earlier set-up, and the other units were not run
  (Gate level, Results).
