# Cittern-NPU

Cittern-NPU is a four-core attention engine for 3D diffusion-transformer video
generation. It runs FlashAttention with Q4K8P8V4 group quantization: 4,096
INT4-by-INT8 multipliers with fused BF16 dequantization, online quantization of
keys, values and scores, and an FP32 online softmax whose exp and output update
share one Sub-Mul-Add datapath. Software drives it through a ring of job
descriptors, and the block reads and writes BF16 tensors over one AXI4 manager
port.

```
 AXI4-Lite --> cit_cmd --jobs--> cit_stmu --3D reads--> cit_dma <--> AXI4 manager (256 b, 40 b addr)
 irq <--------'   ^                 |    \                 |  landing beats
                  |                 |     work --> cit_kvq <+--> cit_gbuf  512 KB, 16 banks, refcounted slots
                  |                 |                           |
                  |                 '--posts--> core 0..3 <-----' Q and KV slot reads
                  |                              cit_sas: tags, flow control, Q/K/V/P buffers, O accumulator
                  |                              cit_fmcu --> cit_rfu --> cit_pquant --> P buffer
                  |                                              '--> cit_post --> rows --> cit_dma writes
                  '---------------- job end, counters ----------------'
```

## Features

| feature | state |
|---|---|
| dense attention, d = 64 (two heads per core) and d = 128 | built |
| query and key lengths independent, 64 to 32,768 tokens, partial tiles masked | built |
| 1 to 64 heads, odd head counts at d = 64 | built |
| quantization groups of 32, 64 and 128 | built |
| descriptor ring, fences, completion records, level interrupt, error status | built |
| performance counters (busy, MAC-active, bytes read and written) | built |
| zero and one skip detectors with a programmable threshold | built (`CIT_HAS_SKIP`) |
| QK of the next tile interleaved with PV of the current one | built |
| windowed attention (QR-STA): 3D tiles of any shape, clamped windows, Edge and Sliding tiles, query tiles paired across the cores, KV tiles kept resident with next-use replacement | built (`CIT_HAS_STA`) |
| INT8 output with per-group scales | built (`CIT_HAS_INT8OUT`) |
| per-job abort, of queued and of started jobs, with a drain by job tag in every unit | built |
| Walsh-Hadamard rotation of Q and K rows in block fixed point, and V coded around its group middle with the middle returned in PV through the P code sums | built (always on) |

The specification is in `doc/`: `interface.rst` (ports, registers,
descriptor, records), `numerics.rst` (every rounding step), `traversal.rst`,
`microarchitecture.rst`, `error_bound.rst`, `verification.rst`,
`implementation.rst` and `design_review.rst`. Software uses the register
header `sw/cit_regs.h`.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, Python 3 and a C++17
compiler. `.ci/run` installs the Python packages it needs into `build/` and
runs:

```
make lint     # Verilator -Wall and slang on the default and minimal builds
make elab     # Yosys: no latch, loop, undriven or multiply driven net
make test     # unit tests and top-level tests, bit-exact against the C++ model
```

On a clean clone of ec53c7d `.ci/run` passed in 3,919 s on 8 cores of a
machine that was also running the builds and tests of seven other work trees
(load average 11 to 41, mean 27).

Other targets: `make mutants` (every deliberate test bug of `dv/mutants.tsv`),
`make formal`, `make coverage`, `make error-bound`, `make perf` (long target
runs), `make synth UNIT=<module>` and `make pnr`. The software that writes a
windowed descriptor picks its query tile group with the reference model
(`cit_cli window-bytes`, see Traversal).

The default build has all three options at 1 (`rtl/cit_default.f`); the build
with `CIT_HAS_STA`, `CIT_HAS_SKIP` and `CIT_HAS_INT8OUT` at 0 is
`rtl/cit_minimal.f`. Both ship.

## Results

Every figure below was measured in simulation or in the flow on this
repository, with the make target named beside it.

This is not release 1.0. Every feature of the table above is built, wired into
`cit_top` and exercised by top-level tests, and no data corruption or hang is
known. A release also needs `make pnr` and the gate-level checks to pass, and
they do not: 11 of the 28 layout runs pass and 17 are missed, unfinished or
not run, and the gate-level smoke test has valid passes for `cit_dma`,
`cit_cmd` and `cit_pquant` only. Target 3 and the quantizer's service in the
windowed job are missed, and the global buffer has not been placed since its
timing fix. Each of these is listed under Known issues with its reason.

| item | requirement | measured | make target |
|---|---|---|---|
| target 1: multiplier utilization, dense d = 128, 4,096 tokens, 8 heads, 200-cycle memory | at least 90% | 97.02% (8,646,627 busy cycles) on the RTL of 4b3b0a5, bit-exact, key sets of all 32,768 query rows checked, with the rotation and the V middles (FMCU latency 14), 52 minutes of simulation. One pass (one head, 512 queries) takes 144,714 busy cycles (90.57%) on 4b3b0a5 and on this release's RTL, and the full run was not repeated on this release's RTL | `make perf`; the pass with `CIT_PERF_HEADS=1 CIT_PERF_QUERIES=512` |
| target 2: windowed utilization and DRAM bytes, 16x32x32 grid, (4,4,4) tiles, (2,4,4) window, d = 128 | at least 80%, within 1.15 times the minimum | 8 heads: 89.83% (met; 18,676,862 busy cycles), DRAM bytes 1.0484 times the minimum for 30 KV slots (272,629,760 against 260,046,848, compulsory 100,663,296, met), bit-exact, key sets of 131,072 query rows checked, 77 minutes of simulation, on the RTL of 4b3b0a5 (before this release's queue and table moves and the hand-over change). One head (`CIT_PERF_HEADS=1`): 89.52% (2,342,683 busy cycles), 1.0484 times the minimum (34,078,720 against 32,505,856), 16,384 query rows checked, the same cycles and bytes on 4b3b0a5 and on this release's RTL. Both with two KV slots kept out of residency and the quantizer's share of the buffer banks (73.48% and 1.0000 with one head before). The quantizer's service in the job is 1,205.7 cycles per KV tile with 8 heads and 1,206.1 with one (budget 1,024, missed; 1,243.7 before), so `perf_window` fails on it (Known issues) | `make perf` (perf_window); `CIT_PERF_HEADS=1 make perf` |
| quantizer service per d = 128 KV tile, unit test | at most 1,024 cycles | 1,018.1 with every tile landed ahead (worst tile 1,028), 1,068.2 with each tile landing while the item ahead reads, at read latency 5, with the rotation and the V middles. Joined to the global buffer with four cores copying KV slots (3.1 words per cycle): 1,016.1 for the 25 of 30 tiles that landed ahead, 1,027.1 over all 30, 1,070.7 landing just in time; the arbitration before gave 1,271.1 | `make test-kvq` |
| target 3: per-head relative RMS error against FP32 attention | at most 3% | 4.38% to 5.65% worst head, 4.1% to 5.2% mean (missed), with the rotation of Q and K and the V middles; the plain scheme of the last release gave 5.99% to 8.06% on the same inputs | `make error-bound` |
| target 4: exp error over every BF16 input in [-64, 0] | at most 0.5% | 0.1947% (0.0941% without skipping) | `make test-rfu` |
| top-level tests, default build | bit-exact | 60 tests: 27 dense (register rules, ring control, bus errors including EXOKAY, descriptor fields, softmax scale corners, reset with writes in flight, address wrap and address range among them), 10 windowed (hits on unread tiles, every KV slot held or unread, evicted tiles fetched again, a window over the whole grid, an abort with misses in flight among them), 2 INT8-output, 15 abort and 6 rotation and V-middle tests (outlier lanes, skewed V, partial tiles, odd head counts at d = 64, non-finite and overflow flags, all-zero tiles). The stream monitor checks every test, with the drain rule of Microarchitecture, Tile manager. All are bit-exact. abort_job_end and abort_handover_posts reach their drain cases (a job-end marker pushed after its tag's drain began, the posts of a committed hand-over pushed in the drain) and pass. abort_handover fails because its case cannot occur in this design (Known issues) | `make test-top` |
| top-level tests, all options 0 | bit-exact | 26 tests: 10 dense (options_invalid and address_range among them; windowed and INT8-output descriptors complete invalid and move no data), 6 abort tests, 4 windowed tests whose jobs complete invalid (window_queued_hits, window_reuse, window_cover, window_abort_misses) and the 6 rotation and V-middle tests. All are bit-exact and pass, abort_job_end and abort_handover_posts reaching their drain cases | `make test-top-minimal` |
| window key sets: NumPy against the model, 26 shapes | equal | equal | `make test-keysets` |
| Lq = 32,768 and Lk = 32,768 jobs | bit-exact | both pass on the RTL of 4b3b0a5, not repeated on this release's (489,795 and 1,054,222 cycles, 489,674 and 1,054,101 busy), key sets of every query row checked | `make perf` |
| unit tests (FP32 primitives, RAM-backed FIFO, DMA, global buffer, tile manager, quantizer, rotation, FMCU, P quantizer, RFU, Post, model) | self-checking | all pass | `make test` |
| formal proofs (DMA trackers, slot allocator, FIFO, RAM-backed FIFO at depths 2 to 6, scheduler tag order and buffer reuse, crossbar write head waits) | proved at small sizes | 23 of 23 pass, each property also a concurrent assertion; the DMA write proof at its full 16 trackers also passes (`make formal-dma_wr_full`, outside CI for its 1,010 s) | `make formal` |
| mutants (deliberate test bugs), every row of `dv/mutants.tsv` | killed | 45 rows, none waived: all killed | `make mutants` |
| code coverage of the RTL, default build | 90% of lines and branches, cover points hit | 99.1% of lines and 98.2% of branches, every cover point hit | `make coverage` |
| simulation rate, whole block with harness and model | reported | about 2,400 cycles per second with the stream monitor (window tests) | `make test-top` |
| `cit_fmcu_dpu` cells, multipliers sized to their operands | reported | 69,682 before the V middles, 92,569 with `cit_fmcu_mid` and the shared FP32 product rounding, +594.1 ps setup at WC | `make synth-part UNIT=cit_fmcu_dpu` |
| `cit_gbuf` (banks, crossbar with request queues and the quantizer's share, registered alloc ready and decrement inputs, 30 KV slots) after synthesis | no negative slack at 2,500 ps | +1,101.2 ps setup at WC, from the alloc class port into the allocation ready and the grant register, +7.5 ps hold at BC on the RAM address pins before clock-tree synthesis, 114,327 cells, 64 macros. Before the decrement register: +1,119.9 ps on a decrement input, +7.5 ps hold at BC (+67.0 ps at WC), 115,353 cells | `make synth-part UNIT=cit_gbuf` |
| `cit_gbuf` after placement, estimated wires | no negative slack at 2,500 ps | -482.0 ps setup at WC (missed, 4 endpoints) with the crossbar's request queues, on the slot allocator's decrement inputs (`core_gbuf_dec`, `kvq_gbuf_dec`) through the count update into the registered allocation ready; +9.9 ps hold at BC, 204,594 cells and 64 macros after placement. The old crossbar gave -81.2 ps on its arbitration. The decrement inputs are now registered, and that RTL has not been placed | `make place UNIT=cit_gbuf` |
| `cit_cmd` and `cit_dma` after synthesis | no negative slack at 2,500 ps | `cit_cmd` +117.7 ps setup at WC, +36.2 ps hold at BC, 71,467 cells (minimal build +126.5 / +36.2 ps, 60,917 cells); `cit_dma` with its reset fixes +1,001.1 / +36.7 ps, 31,091 cells | `make synth-part UNIT=...`, `SYN_BUILD=minimal` |
| `cit_sas` after synthesis | no negative slack at 2,500 ps | +25.4 ps setup at WC, +16.6 ps hold at BC, 129,196 cells and 148 macros, with the K and V buffer writes registered (-58.2 ps before) | `make synth-part UNIT=cit_sas` |
| `cit_stmu` after synthesis, 28 residency entries, a KV reserve of 2, 32 issued fetches in the post stage, pending queue on macros | no negative slack at 2,500 ps | on the RTL before the post stage read the drain bit at a hand-over's first offer, which was not synthesized again: +620.4 ps setup at WC, -1.9 ps hold at BC on the write data pins of the pending queue's macros before clock-tree synthesis, 147,661 cells and 5 macros; minimal build +739.1 / -1.9 ps, 70,707 cells. With the queue in flops: +721.7 / +34.2 ps, 193,085 cells (minimal +761.9 ps, 93,655 cells) | `make synth-part UNIT=cit_stmu`, `SYN_BUILD=minimal` |
| `cit_kvq` after synthesis, whole | no negative slack at 2,500 ps | +863.0 ps setup at WC (worst on the landing snoop's V bounds), -2.0 ps hold at BC on the input queue's RAM data pins before clock-tree synthesis, 468,406 cells and 38 macros, with the V corner turn banks, the V scale and middle words and the scale queue on register-file macros (Implementation, Area); this run was made before the packer queue moved onto macros. With those arrays in flops: +901.3 / -2.0 ps, 753,792 cells and 17 macros. Alone, `cit_kvq_rotate` keeps +472.8 ps and `cit_kvq_lane` +981.5 ps | `make synth-part UNIT=cit_kvq`; `make synth UNIT=cit_kvq_rotate`, `UNIT=cit_kvq_lane` |
| `cit_fmcu`, `cit_rfu`, `cit_post` linked | no negative slack at 2,500 ps | `cit_fmcu` +935.1 / +30.8 ps (844,832 cells, both builds); `cit_rfu` +629.9 / -0.5 ps (363,194 cells and 32 macros, 742,934 cells before its score buffers moved to macros); `cit_post` +1,039.7 / -2.0 ps (307,391 cells and 17 macros, 679,207 before; minimal build +1,135.6 / +7.2 ps, 149,131 cells). The hold figures are on RAM pins before clock-tree synthesis | `make synth UNIT=...`, `SYN_BUILD=minimal` |
| `cit_rfu` and `cit_post` own logic, score and row-group buffers on register-file macros through the shared pair bank (`cit_pair_bank`; the row above is from before the macros) | reported | `cit_rfu` 112,361 cells and 32 macros (493,697 and 24 in flops), +559.7 ps setup at WC, +19.1 ps hold at BC; `cit_post` 92,804 cells and 17 macros (464,629 and 8 in flops), +994.1 ps, -2.0 ps hold at BC on the inverse RAM's address pins before clock-tree synthesis. Before the shared module: 113,957 and 92,813 cells, +629.9 and +1,039.7 ps, on the same worst paths, which do not pass through the buffers. Flop-array bits 5,376 and 9,468 (70,912 and 77,052 in flops) | `make synth-part UNIT=cit_rfu`, `UNIT=cit_post` |
| `cit_core` linked, FMCU, RFU and Post as timing models | no negative slack at 2,500 ps | +25.4 ps setup at WC, +2.4 ps hold at BC, 1,782,222 cells and 205 macros (2,533,778 and 188 before the RFU and Post buffers moved to macros); minimal build +25.4 / +2.4 ps, 1,620,443 cells and 204 macros | `make synth UNIT=cit_core`, `SYN_BUILD=minimal` |
| `cit_top` linked, four core models, both builds | no negative slack at 2,500 ps | default build +156.6 ps setup at WC (the zero threshold register of `cit_cmd` into the four cores), -2.0 ps hold at BC on the data pins of a `cit_kvq` RAM before clock-tree synthesis, 8,519,085 cells and 901 macros (11,482,228 and 833 before the RFU and Post buffers moved to macros). Minimal build +296.7 ps setup at WC (the performance counter adds of `cit_cmd`), -2.0 ps hold at BC on the same RAM, 7,761,989 cells and 897 macros (10,693,425 before). `cit_kvq` is linked from its netlist of cb8f939, whose drain age constant is shorter than in this RTL | `make synth UNIT=cit_top`, `SYN_BUILD=minimal`, with `SYN_IMPORT` (Implementation, Whole block) |
| layout, unit by unit | routed, no DRC, both corners met, every port with its own minimum and maximum delay | 11 of the 28 runs pass: every net routed, 0 DRC, every port with both delays, for `cit_recip` (+827.4 ps setup at WC, +49.6 ps hold at BC), `cit_post_recip` (+671.5 / +5.9 ps), `cit_gbuf_slots` (+922.3 / +38.9 ps), `cit_gbuf_bank` with its macros placed by script and a 10 ps hold margin in the repair (+1,306.2 / +3.7 ps; -1.7 ps hold without the margin), `cit_rfu_rfe` (+427.6 / +40.4 ps), `cit_fp32_add` (+488.5 / +51.0 ps), `cit_fp32_mul` (+565.5 / +50.1 ps), `cit_cmd_abort` (+260.0 / +39.3 ps), `cit_cmd_regs` (+1,129.9 / +35.1 ps), `cit_cmd_track` (+1,236.5 / +37.7 ps) and `cit_stmu_trav` (+1,199.7 / +39.7 ps). `cit_dma` passed global route (+449.2 / +40.7 ps) and its detailed route was stopped twice for memory (missed after three attempts). The minimal `cit_rfu_rfe` (an earlier round) and `cit_stmu_agen` did not finish, and 14 runs (`cit_cmd_ring` in both builds, the minimal `cit_cmd_regs`, the six `cit_sas` parts, `cit_kvq_lane` at 4 lanes and four `cit_stmu` parts) were not run, for time | `make pnr UNIT=...`, `make pnr-table` |
| gate level: `cit_top` with one synthesized unit, smoke test | bit-exact | with clocked models of every sequential cell of the platform (`dv/gate/cit_gate_seq.v`): `cit_dma` (31,091 cells) pass, bit-exact, 12,264 cycles. `cit_pquant` (118,104 cells, 8 macros) pass, bit-exact, 12,264 cycles, and its unit test on the netlist passes too (6,008 row halves); with the earlier set-up it failed with 4,085 output values wrong, which the flop models explain (Implementation, Gate level). `cit_cmd` (71,467 cells) pass, bit-exact, 12,264 cycles. With the earlier set-up, where only the reset flop `DFFASRHQNx1` had a clocked model, `cit_sas` (129,048 cells, 68.5 minutes, 8.3 GB) passed, bit-exact; it was not repeated. The platform's flop models are user-defined primitives, which Verilator does not order against flops written as `always` blocks, so data could cross two flops on one edge | `make gate-test UNIT=...` |
| gate level: reset from all-X in Icarus, every control output of `cit_top` known | known after reset | pass with `cit_dma` at gate level (31,091 cells), with `cit_cmd` (71,467 cells) and with `cit_pquant` (118,104 cells and 8 macros, 9.46 GB), the rest of `cit_top` as RTL: every control output known through reset and 64 cycles after it. The whole netlist is not simulated, because the block is about 10 million cells | `make gate-reset UNIT=cit_dma`, `UNIT=cit_cmd`, `UNIT=cit_pquant` |

`make pnr` runs unit by unit from one config and SDC (`syn/`), because the
full block is above two million cells.

## Known issues

Each line is a failing check, a missed target or a feature not yet built,
with its reason.

- Target 3 is missed after three attempts. The built design rotates Q and K
  by a Walsh-Hadamard matrix and codes V around its group middle (Numerics,
  Rotation and V middles), which lowers the worst head on the input generator
  fixed in the Error bound section from 8.06% to 5.65% (4.38% to 5.65% over
  the six configurations, `make error-bound`; CI reports the miss without
  failing). INT4 V alone still costs more than 3% on those inputs, so no
  exact preparation inside Q4K8P8V4 reaches the target, and the generator was
  not retuned.
- abort_handover does not reach the drain case it is written for, so it
  fails and is listed in `TOP_KNOWN_FAILING` (Verification, Testbench). The
  slot port is ready in every cycle after reset (Microarchitecture, Tile
  manager), so it takes every hand-over's count add in the cycle it is
  offered and no drain can take an add offered before it (0 of 445 adds
  waited in the windowed tests). The test is kept for a port that waits.
- Target 2 is met in utilization and bytes with one head (89.52% at 1.0484
  times the byte minimum, `CIT_PERF_HEADS=1 make perf`), but `perf_window`
  fails on the quantizer's service in the job, 1,206.1 cycles per d = 128 KV
  tile against the 1,024 budget (1,243.7 before the quantizer's share of the
  banks, which was the first attempt). In the job, 1,032 K and V items queued
  behind the one ahead took 528.8 cycles each (1,057.6 per tile) and 792 items
  started cold, at 699.8 cycles each from their last landed beat. An item
  reads its staging tile only once the whole tile has landed
  (Microarchitecture, Quantizer), so a cold item costs its 512 reads and its
  pipeline tail after the last beat, at least 512 cycles, and no change inside
  the quantizer brings 792 cold items under the budget: at 512 cycles per cold
  item and per queued item the floor is 1,024.0 cycles per tile, and with the
  measured 528.8 per queued item it is 1,043. The items start cold because the
  quantizer waits for data: their service adds up to 1,099,964 cycles, 47% of
  the 2,342,683 busy cycles, so it is idle for the rest and the next tile's
  beats are still landing when it comes back. Reading a tile behind its
  landing count would take the cold items' reads off this figure, but a tile's
  bursts may return in any order across AXI IDs (Interface), so its beats may
  not land in row order, and the quantizer's drop rule relies on an item
  issuing no read before its tile has landed (Drops by job tag), so it is a
  change of the landing and drain protocol, which was not made for time. This
  is listed as missed after two attempts. The unit test with four cores
  copying KV slots gives 1,016.1 cycles per tile that landed ahead (`make
  test-kvq`). The 8-head run gives the same picture: 89.83% at 1.0484 times
  the byte minimum, 1,205.7 cycles per KV tile, 8,370 items queued at 532.0
  cycles and 6,222 cold at 698.1 (`make perf`, perf_window).
- Two arrays of 2 Kbit or more stay in flops in the quantizer (Implementation,
  Area, Quantizer tables). The rotation row buffer (8 x 256 bits) has an
  access that fits the 1R1W register file, and moving it would save about 800
  um2, but it was not moved, for time. The landing snoop's V bounds (32,768
  bits, 275,610 cells of `cit_kvq`'s 468,406) need two reads, a write and a
  whole-slot clear per cycle without stalling the DMA, and putting them on
  register files needs two copies, valid bits and a bypass, a redesign that
  was not made.
- The whole block is timed before placement and through timing models. `make
  synth UNIT=cit_top` links the unit netlists and times them in OpenSTA with a
  timing model per core, because the 8.5-million-cell block would need about
  41 GB. Both builds meet setup at WC (+156.6 ps default, +296.7 ps minimal).
  Hold at BC misses by 2.0 ps on the data pins of the data queue RAM of the
  quantizer's match unit, which is left to hold repair after clock-tree
  synthesis. The link was made before this release's area changes: its
  `cit_kvq` netlist is from before the quantizer's tables moved onto macros,
  its `cit_stmu` netlist from before the pending queue did, and its `cit_rfu`
  and `cit_post` netlists from before their pair packing was shared. The parts
  were synthesized again alone (Implementation, Area), and the link was not
  run again, for time (Implementation, Whole block).
- The global buffer has not been placed since its timing fix. Its last
  placement missed by 482.0 ps at WC (`make place
  UNIT=cit_gbuf`, 3.5 hours on the shared machine), on paths from the slot
  allocator's decrement ports (`core_gbuf_dec`, `kvq_gbuf_dec`, each
  arriving 500 ps into the cycle by the SDC's port budget) through the slot
  count update into the registered allocation ready and the slot counts
  (four endpoints, -482.0, -182.9 and -41.5 ps). The decrements are now
  registered as they enter the allocator, so a freed slot is free one cycle
  later, and the placement has not been run again. The allocation ready is a
  flop, so a request for a class without a free slot waits one more cycle and
  two allocations are at least two cycles apart.
- Layout is met for 11 of the 28 runs of `make pnr` (Implementation, Layout):
  `cit_recip`, `cit_post_recip`, `cit_gbuf_slots`, `cit_gbuf_bank`,
  `cit_rfu_rfe`, `cit_fp32_add`, `cit_fp32_mul`, `cit_cmd_abort`,
  `cit_cmd_regs`, `cit_cmd_track` and `cit_stmu_trav`. `cit_gbuf_bank` passes
  with a 10 ps hold margin in the flow's repair (`HOLD_SLACK_MARGIN` for that
  unit in `syn/config.mk`) at +3.7 ps hold at BC, so the margin leaves little
  to spare on the write data into the macro whose clock arrives 33 ps after
  the launching flop. `cit_dma` missed after three attempts. Its detailed
  route needs about 9 GB for about three hours, and on this shared machine it
  was stopped twice in its first iteration when memory ran short, so its
  figures after global route (+449.2 / +40.7 ps) are its best. The minimal
  `cit_rfu_rfe` did not finish in an earlier round and was not run again, and
  `cit_stmu_agen` was stopped in its detailed route when the machine ran short
  of memory, and not run again. `cit_cmd_ring` (both builds), the minimal
  `cit_cmd_regs`, the parts of `cit_sas`, `cit_kvq_lane` at 4 of 16 lanes and
  `cit_stmu_issue`, `cit_stmu_wtrav`, `cit_stmu_post` and `cit_stmu_resid`
  were not run, for time. `cit_rfu_rowsum` and `cit_post_scale` (45,207 and
  59,663 cells, past 40,000) are covered only by the FP32 adder, multiplier
  and reciprocal inside them. No part changed in this release (the tile
  manager's post stage, the quantizer's tables, the shared pair bank of the
  RFU and Post) has been laid out.
- The gate-level smoke test has valid passes for `cit_dma`, `cit_cmd` and
  `cit_pquant` only, with clocked models of every sequential cell
  (`dv/gate/cit_gate_seq.v`). The platform models its flops as user-defined
  primitives, which Verilator does not order against flops written as `always`
  blocks, so data could cross two flops on one clock edge where the two kinds
  meet (Implementation, Gate level). This caused the earlier failure of
  `cit_pquant`, which passes with the new models. The pass of `cit_sas` was
  made when only the reset flop had a clocked model and was not repeated, for
  time. The other units (`cit_stmu`, `cit_kvq`, `cit_gbuf`, `cit_fmcu`,
  `cit_rfu`, `cit_post`) have no gate-level result: their builds of `cit_top`
  need about 9 GB and an hour or more each, and were not run. The whole
  netlist is not simulated, because the block is about 8.5 million cells.
- The scheduler proofs run at a reduced size: 2 DPUs, one row group per
  query half, 2 beats per operation and an FMCU latency of 2. There the
  buffer-reuse properties (no Q, K, V or P buffer freed while live or while
  a read is in flight, operands from the operation's own buffers) hold for
  every trace length, by k-induction at depth 12 with 13 invariants of the
  bound checker (`make formal`, `formal-sas_buffers`), and so do the
  tag-order and operand-binding properties. Row groups inside a query half,
  64-beat operations and the 12-cycle FMCU latency are checked only by the
  bound checker in simulation, and the intake and the RFU are models in the
  proof.
- The DMA proofs in `make formal` run at 4 read and 4 write trackers, not 32
  and 16, to stay within the proof time budget. The write safety proof
  passes at 16 trackers in 1,010 seconds at a load average of about 20
  (`make formal-dma_wr_full`, outside `make formal`). The read proof at 32
  trackers did not finish with boolector in 10 minutes, with yices in 4 or
  with abc pdr in 1,000 seconds. Every property of the DMA, FIFO and
  slot-allocator proofs also runs as a concurrent assertion in the bound
  checkers at the full sizes.
- The quantizer drops a draining tag's queued items 27 cycles after the
  drain rises (`DROP_DELAY`, 13 before the quantizer's share of the buffer
  banks). The bound follows from the DMA's landing queue, which lands at most
  one beat of the tag after the drain, and from the global buffer's
  arbitration, which grants a DMA head by cycle 25 at the head
  (Microarchitecture, Quantizer). The arbitration's part is proved on a
  crossbar cut to 2 banks (`make formal-gbuf_xbar_wait`) and asserted at full
  size. The DMA's part is argued and asserted, and a unit-test stream lands a
  beat 26 cycles into the drain, but it is not proved.
- With four cores copying KV slots, the global buffer holds the DMA's
  landing ready low in about 8.5% of the cycles (6,654 of 78,007), so the
  landing falls behind the quantizer's reads in the unit test's queued
  stream: 5 of its 30 tiles land late and the average over all tiles is
  1,027.1 cycles, above the 1,024 budget. The test checks the tiles that
  landed ahead (`make test-kvq`). The landing loses its bank to the
  quantizer's read and write and shares the rest with the cores by round
  robin, and no share is set aside for it.
