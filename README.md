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

The specification is in `doc/`, in the sections Interface (ports, registers,
descriptor, records), Numerics (every rounding step), Traversal,
Microarchitecture and Error bound. Verification, Implementation and Design
review sit beside them. Software uses the register header `sw/cit_regs.h`.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, Python 3
and a C++17 compiler. `.ci/run` installs the Python packages it needs into
`build/` and runs every per-landing check in one make:

```
make lint       # Verilator -Wall and slang on the default and minimal builds
make elab       # Yosys: no latch, loop, undriven or multiply driven net
make test       # unit tests and top-level tests, bit-exact against the C++ model
make coverage   # line, branch and cover-point coverage of the top-level and unit tests
make formal     # SymbiYosys proofs at small sizes
make mutants    # every deliberate test bug of dv/mutants.tsv against its test
make error-bound  # per-head error of the model against FP32 attention in onnxruntime
```

Outside CI, `make perf` runs the long target jobs, `make synth UNIT=<module>`
synthesis and timing, `make pnr` the layout runs and `make gate UNIT=<module>`
the gate-level checks. The last three need the OpenROAD flow scripts with the
ASAP7 platform, and the gate-level reset check needs Icarus. The software that
writes a windowed descriptor picks its query tile group with the reference
model (`cit_cli window-bytes`, see Traversal).

The default build has all three options at 1 (`rtl/cit_default.f`), and the
build with `CIT_HAS_STA`, `CIT_HAS_SKIP` and `CIT_HAS_INT8OUT` at 0 is
`rtl/cit_minimal.f`. Both ship.

`make pnr` lays the block out unit by unit from one config and SDC (`syn/`),
and a unit past 40,000 cells by its parts, because the full block is above
two million cells (Implementation, Layout).

## Results

This is not release 1.0. Every feature above is built and tested at the top
level, and no data corruption or hang is known, but `make pnr` and the
gate-level checks do not yet pass for every part.

Each figure was measured on this release's RTL with the make target named in
its row. A row that reads "not measured on this release" has no figure on
this RTL, and the figure beside it, if any, is from an earlier RTL. Each such
row is listed under Known issues.

| item | requirement | result | make target |
|---|---|---|---|
| target 1: multiplier utilization, dense d = 128, 4,096 tokens, 8 heads, 200-cycle memory | at least 90% | 97.04% (8,644,425 busy cycles), bit-exact, key sets of all 32,768 query rows checked | `make perf` (perf) |
| one pass of target 1 (one head, 512 queries) | reported | 90.53% (144,780 busy cycles), bit-exact | `make perf-sim`, then `+test=perf` with `CIT_PERF_HEADS=1 CIT_PERF_QUERIES=512` |
| target 2: windowed utilization, 16x32x32 grid, (4,4,4) tiles, (2,4,4) window, d = 128, 8 heads | at least 80% | 89.84% (18,673,765 busy cycles), bit-exact, key sets of 131,072 query rows checked | `make perf` (perf_window) |
| target 2: DRAM bytes read, 8 heads | at most 1.15 times the minimum | 1.0484 times the minimum (272,629,760 against 260,046,848) | `make perf` (perf_window) |
| target 2 with one head | at least 80%, at most 1.15 times the minimum | 89.53% (2,342,379 busy cycles), 1.0484 times the minimum, bit-exact, key sets of 16,384 query rows checked | `CIT_PERF_HEADS=1 make perf` |
| quantizer service in the one-head target 2 job | design budget, at most 1,024 cycles per KV tile | 1,206.8 (missed, perf_window fails), 1,206.6 with 8 heads | `CIT_PERF_HEADS=1 make perf` |
| quantizer service, unit test, d = 128 | design budget, at most 1,024 cycles per KV tile | 1,018.1 with every tile landed ahead, 1,068.2 landing just in time (budget 1,088), 1,016.1 for the tiles landed ahead with four cores copying KV slots | `make test-kvq` |
| target 3: per-head relative RMS error against FP32 attention | at most 3% | 4.38% to 5.65% worst head over six configurations (missed) | `make error-bound` |
| target 4: exp error over every BF16 input in [-64, 0] | at most 0.5% | 0.1947% | `make test-rfu` |
| top-level tests, default build | bit-exact | 65 tests, 64 pass bit-exact, abort_handover fails | `make test-top` |
| top-level tests, minimal build | bit-exact | 30 tests pass bit-exact | `make test-top-minimal` |
| window key sets, NumPy against the model | equal | 26 shapes equal | `make test-keysets` |
| jobs with Lq = 32,768 and with Lk = 32,768 | bit-exact | both bit-exact, 486,282 and 1,054,280 cycles (486,161 and 1,054,159 busy), key sets of every query row checked | `make perf` (long_query, long_key) |
| unit tests | self-checking | all pass | `make test` |
| formal proofs | proved at small sizes | 24 of 24 pass, and the DMA write proof at its full 16 trackers | `make formal`, `make formal-dma_wr_full` |
| mutants (deliberate test bugs) | every row killed, at most two waived | 45 rows, all killed, none waived | `make mutants` |
| code coverage, default build | 90% of lines and branches, every cover point hit | 99.1% of lines (5,427 of 5,476) and 98.2% of branches (1,760 of 1,792), every cover point hit | `make coverage` |
| CI pass on a clean clone | passes, aiming at half an hour | 1,880 s on 8 cores of a machine also running layouts and a long simulation | `.ci/run` |
| synthesis, every part of `cit_top` timed alone | no negative setup slack at 2,500 ps | missed under the port budget table by `cit_sas` (-419.2 ps), `cit_post` (-329.2 ps, minimal build -220.8 ps), `cit_stmu` (-253.0 ps, minimal build -277.2 ps) and `cit_dma` (-55.6 ps). Met by `cit_cmd` (+117.7 ps, minimal build +126.5 ps), `cit_gbuf` (+109.0 ps), `cit_rfu` (+112.9 ps), `cit_fmcu` (+118.8 ps), `cit_kvq` (+290.0 ps, 171,877 cells and 71 macros), `cit_fp32_mul`, `cit_recip`, `cit_rfu_rfe`, `cit_fmcu_dpu` and `cit_pquant`. `cit_core` and the minimal `cit_rfu` and `cit_rfu_rfe` are measured under the earlier port budget only | `make synth-part UNIT=...` (Implementation, Synthesis) |
| linked block, `cit_core` and `cit_top` in both builds | no negative setup slack at 2,500 ps | not measured on this release | `make synth UNIT=cit_top` (Implementation, Whole block) |
| layout, unit by unit | routed, no DRC, setup and hold met at both corners | 2 of 46 runs pass on these constraints: `cit_stmu_trav` (+166.8 ps setup at WC, +40.1 ps hold at BC) and `cit_gbuf_bank`, which has no line in the port budget table and whose RTL is unchanged since its run. `cit_dma` fails setup (-338.3 ps at WC, -78.7 ps at BC) and `cit_cmd_track` fails setup (-513.7 ps at WC). 13 runs passed under the earlier port budget and are not run on these constraints: `cit_cmd_regs` (both builds), `cit_cmd_abort`, `cit_stmu_issue`, `cit_fifo_ram`, `cit_sas_intake`, `cit_sas_dispatch`, `cit_sas_flow`, `cit_fp32_add`, `cit_rfu_rfe`, `cit_fp32_mul`, `cit_recip` and `cit_post_recip`. Stopped in detailed route: the default `cit_cmd_regs` run on these constraints and `cit_post_out`. `cit_gbuf_slots` passes on an earlier RTL and port budget only. Not run for time: `cit_cmd_ring` (both builds), `cit_stmu_wtrav`, `cit_stmu_post`, `cit_stmu_resid`, `cit_kvq_match`, `cit_kvq_lane`, `cit_kvq_pack`, `cit_kvq_read`, `cit_kvq_vscale`, `cit_kvq_write`, `cit_sas_issue`, `cit_rfu_rowsum`, `cit_rfu_rescale` (both builds), `cit_pair_bank`, `cit_post_scale`, `cit_post_quant` and `cit_post_walk`. Stopped in detailed route for time: `cit_sas_qbuf`. Stopped for memory and not run again: `cit_stmu_agen` and the minimal `cit_rfu_rfe`. Not laid out: `cit_kvq_land` and `cit_kvq_rotate` (their register-file change came after the layout runs started), `cit_fmcu_dpu`, `cit_sas_kvbuf` and `cit_gbuf` whole (past 40,000 cells at their smallest size) | `make pnr`, `make pnr-table` (Implementation, Layout) |
| gate level, `cit_dma` as netlist in `cit_top`, smoke test and reset from X | bit-exact, control outputs known | 31,091 cells: pass, bit-exact in 12,264 cycles, reset pass | `make gate UNIT=cit_dma` (Implementation, Gate level) |
| gate level, `cit_cmd`, default build | bit-exact, control outputs known | 71,467 cells: pass, bit-exact in 12,264 cycles, reset pass | `make gate UNIT=cit_cmd` |
| gate level, `cit_pquant` | bit-exact, control outputs known | 118,104 cells and 8 macros: pass, bit-exact in 12,264 cycles, reset pass | `make gate UNIT=cit_pquant` |
| gate level, `cit_stmu`, default build | bit-exact, control outputs known | 147,866 cells and 5 macros: pass, bit-exact in 12,264 cycles, reset pass | `make gate UNIT=cit_stmu` |
| gate level, `cit_rfu` own logic, exponent units as RTL | bit-exact, control outputs known | 112,312 cells and 32 macros: pass, bit-exact in 12,264 cycles, reset pass | `make gate UNIT=cit_rfu` |
| gate level, `cit_post` own logic, default build, multipliers and reciprocals as RTL | bit-exact, control outputs known | 92,751 cells and 17 macros: pass, bit-exact in 12,264 cycles, reset pass | `make gate UNIT=cit_post` |
| gate level, `cit_gbuf` | bit-exact, control outputs known | 114,263 cells and 64 macros: pass, bit-exact in 12,264 cycles, reset pass | `make gate UNIT=cit_gbuf` |
| gate level, `cit_sas` | bit-exact, control outputs known | 129,048 cells and 148 macros: pass, bit-exact in 12,264 cycles, reset pass | `make gate UNIT=cit_sas` |
| gate level, `cit_kvq` own logic, multipliers and reciprocals as RTL | bit-exact, control outputs known | 171,780 cells and 71 macros: pass, bit-exact in 12,264 cycles, reset not run | `make gate UNIT=cit_kvq` |
| gate level, minimal build: `cit_cmd`, `cit_stmu`, `cit_post` own logic | bit-exact, control outputs known | not run | `make gate UNIT=... SYN_BUILD=minimal` |
| gate level, `cit_fmcu`, `cit_fmcu_dpu`, `cit_rfu_rfe` (both builds), `cit_fp32_mul`, `cit_recip` | bit-exact, control outputs known | not run | `make gate UNIT=...` |

## Known issues

- Under the port budget table (Implementation, Constraints), four parts miss
  setup at synthesis: `cit_sas` by 419.2 ps, `cit_post` by 329.2 ps (minimal
  build 220.8 ps), `cit_stmu` by 277.2 ps in the minimal build (253.0 ps
  default) and `cit_dma` by 55.6 ps. The layouts of `cit_dma` (-338.3 ps at
  WC, -78.7 ps at BC) and `cit_cmd_track` (-513.7 ps at WC) fail setup. The
  split counts a wide queue read as one level of logic, and a path from an
  input to an output of the same part is charged the delays outside both
  ports, which `make port-check` does not bound. Registering the worst ports
  on one side, or a split from mapped depth, was not done for time.
- The synthesis of `cit_core`'s own logic, of the minimal `cit_rfu` and
  `cit_rfu_rfe`, and of `cit_fp32_add` and `cit_cmd_ring` is measured under
  the earlier port budget of 500 ps on every port only.
- The layouts of `cit_cmd_regs` (both builds), `cit_cmd_abort`,
  `cit_stmu_issue`, `cit_fifo_ram`, `cit_sas_intake`, `cit_sas_dispatch`,
  `cit_sas_flow`, `cit_fp32_add`, `cit_rfu_rfe`, `cit_fp32_mul`, `cit_recip`
  and `cit_post_recip` passed under the earlier port budget and are not run on
  these constraints, for time. The default `cit_cmd_regs` run on these
  constraints and the first `cit_post_out` layout were stopped in detailed
  route to free memory and not run again.
- Target 3 is missed, 5.65% on the worst head. INT4 V alone costs more than
  3% on the inputs of the fixed generator (Error bound), so no exact
  preparation inside Q4K8P8V4 reaches it, and the generator was not retuned.
- `perf_window` fails on the quantizer's service, 1,206.6 cycles per KV tile
  against 1,024. Most items start cold after their tile lands, and reading a
  tile before it has fully landed would change the landing and drain
  protocol, which was not done for time (Verification, Target 2).
- abort_handover fails (`TOP_KNOWN_FAILING`). Its case, an add offered before
  a drain and taken in it, cannot occur because the slot port is ready in
  every cycle, and the test is kept for a port that waits.
- `.ci/run` took 1,880 s (31 minutes) on a clean clone, against the half
  hour it aims at. It was measured on a machine that was also running layouts
  and a long simulation, and no idle machine was at hand to time it alone.
- The linked runs of `cit_rfu`, `cit_post`, `cit_core` and `cit_top` in both
  builds are not run on this release's RTL, for time. Their last runs predate
  the shared pair bank and the quantizer and tile manager changes.
- The placement of `cit_gbuf` is not run on this release's RTL, for time
  (3.5 hours). On an earlier RTL, before its decrement inputs were
  registered, it missed setup by 482.0 ps on those inputs.
- The layout of `cit_gbuf_slots` is not run on this release's RTL (after the
  registered decrements) and the port budget table, for time.
- The layouts of `cit_cmd_ring` (both builds), `cit_stmu_wtrav`,
  `cit_stmu_post`, `cit_stmu_resid`, `cit_kvq_match`, `cit_kvq_lane`,
  `cit_kvq_pack`, `cit_kvq_read`, `cit_kvq_vscale`, `cit_kvq_write`,
  `cit_sas_issue`, `cit_rfu_rowsum`, `cit_rfu_rescale` (both builds),
  `cit_pair_bank`, `cit_post_scale`, `cit_post_quant` and
  `cit_post_walk` are not run, for time. The reduced parts among them
  (`cit_kvq_lane`, `cit_stmu_post`, `cit_rfu_rowsum` and `cit_post_scale`) are
  listed at the sizes of Implementation, Layout, Sizes.
- The layout of `cit_sas_qbuf` was stopped in the second iteration of its
  detailed route, for time.
- `cit_kvq_land` and `cit_kvq_rotate` are not laid out, because their move
  onto register files came after the layout runs started.
- `cit_fmcu_dpu` is not laid out. With 8 of its 32 lanes in each scale group
  (`GROUP_LANES`) it is still 56,643 cells, most of them in the
  dequantization of its four groups, which has no size parameter. Only its
  `cit_fp32_add` is laid out.
- `cit_sas_kvbuf` (92,165 cells) and `cit_gbuf` whole (114,327 cells and 64
  macros) are past 40,000 cells and have no size parameter, so they are not
  laid out. The banks and the slot allocator of `cit_gbuf` are.
- The layouts of the minimal `cit_rfu_rfe` and of `cit_stmu_agen` did not
  finish, stopped for memory, and were not run again for time.
- The gate-level reset check of `cit_kvq`, and both gate-level checks of the
  minimal builds of `cit_cmd`, `cit_stmu` and `cit_post`, are not run, for
  time.
- The gate-level checks are not run for `cit_fmcu`, `cit_fmcu_dpu`,
  `cit_rfu_rfe` (either build), `cit_fp32_mul` and `cit_recip`, for time. Each
  check of a unit takes 5 to 20 minutes, one at a time in the memory we have.
- The quantizer's unit test lands beats in address order, so it never
  reaches the landing snoop's merge bypass (a beat on the word that the beat
  before it wrote). Only the top-level tests reach it, and the snoop's
  checker compares every bound with a flop model of the table.
- The DMA read proof at its full 32 trackers does not finish in the proof
  budget, so `make formal` proves the DMA at 4 read and 4 write trackers, and
  the full sizes are asserted in simulation.
- With four cores copying KV slots, 5 of the 30 tiles of the quantizer's unit
  test land late, because no share of the banks is set aside for the DMA
  landing, so that test checks the service only of the tiles that landed
  ahead.
- abort_handover_posts aims its aborts at a cycle predicted from a reference
  run, and W beats taken ahead of their AW move the hand-over's add by up to
  10 cycles from that prediction. The test sweeps its offsets until a drain
  takes the posts, which with seed 1 happens at the 31st of up to 36 aims.
  With seed 2 no aim reaches the case.
- abort_tag_reuse_random reaches a drain whose next done is the first done of
  a job on the reused tag only once or twice per run (seeds 1 to 3).
- The RFU checker keeps a flag per query bank and row group that a row sum
  was sent before the final update. A drain can leave it set, which would
  hide a missing row sum of the next block on that bank. It cannot make the
  checker fail a correct design, and the RFU has no drain signal at which to
  clear it.
- abort_fence checks that the fenced job reads only after the aborted job's
  record is issued, which is stricter than Interface, Abort (the fence waits
  for the drain). It passes because its memory answers the earlier records in
  time.
- The DMA unit test's memory takes W only after its AW. W with and ahead of
  its AW is run by the top-level tests only.
