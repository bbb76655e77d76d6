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

This is not yet release 1.0. The layout of most units, the X-reset check, the
timing fix of `cit_sas` and the minimal-build synthesis are open, and the
missed targets are listed under Known issues.

| item | requirement | measured | make target |
|---|---|---|---|
| target 1: multiplier utilization, dense d = 128, 4,096 tokens, 8 heads, 200-cycle memory | at least 90% | 97.02% (8,646,475 busy cycles), bit-exact, key sets of all 32,768 query rows checked, on the RTL before the rotation and the V middles (FMCU latency 12). With them (FMCU latency 14) the full run was not finished; one pass alone (one head, 512 queries) takes 144,709 busy cycles against 144,688 before (90.58%) | `make perf`; the pass with `CIT_PERF_HEADS=1 CIT_PERF_QUERIES=512` |
| target 2: windowed utilization and DRAM bytes, 16x32x32 grid, (4,4,4) tiles, (2,4,4) window, d = 128 | at least 80%, within 1.15 times the minimum | one head (`CIT_PERF_HEADS=1`): 73.48% (missed), DRAM bytes 1.0000 times the minimum for 30 KV slots (32,505,856 bytes, compulsory 12,582,912), quantizer 1,243.7 cycles per KV tile in the job (budget 1,024, missed), bit-exact, key sets of 16,384 query rows checked. The RTL before the V middles, with 31 KV slots, gave 74.47% and 31,850,496 bytes. The 8-head run was not made | `CIT_PERF_HEADS=1 make perf` (perf_window) |
| quantizer service per d = 128 KV tile, unit test | at most 1,024 cycles | 1,018.1 with every tile landed ahead (worst tile 1,028), 1,068.2 with each tile landing while the item ahead reads, at read latency 5, with the rotation and the V middles | `make test-kvq` |
| target 3: per-head relative RMS error against FP32 attention | at most 3% | 4.38% to 5.65% worst head, 4.1% to 5.2% mean (missed), with the rotation of Q and K and the V middles; the plain scheme of the last release gave 5.99% to 8.06% on the same inputs | `make error-bound` |
| target 4: exp error over every BF16 input in [-64, 0] | at most 0.5% | 0.1947% (0.0941% without skipping) | `make test-rfu` |
| top-level tests, default build | bit-exact | 52 tests: 27 dense (register rules, ring control, bus errors including EXOKAY, descriptor fields, softmax scale corners, reset with writes in flight, address wrap and address range among them), 6 windowed, 2 INT8-output, 11 abort and 6 rotation and V-middle tests (outlier lanes, skewed V, partial tiles, odd head counts at d = 64, non-finite and overflow flags, all-zero tiles). All pass | `make test-top` |
| top-level tests, all options 0 | bit-exact | 19 tests: the 10 of the last release (options_invalid and address_range among them; windowed and INT8-output descriptors complete invalid and move no data), the 3 new abort tests and the 6 rotation and V-middle tests. All pass | `make test-top-minimal` |
| window key sets: NumPy against the model, 26 shapes | equal | equal | `make test-keysets` |
| Lq = 32,768 and Lk = 32,768 jobs | bit-exact | both pass (489,591 and 1,054,022 cycles), on a build that still held a windowed-only residency change that was then taken out | `make perf` |
| unit tests (FP32 primitives, DMA, global buffer, tile manager, quantizer, rotation, FMCU, P quantizer, RFU, Post, model) | self-checking | all pass | `make test` |
| formal proofs (DMA trackers, slot allocator, FIFO, scheduler tag order and buffer reuse) | proved at small sizes | 16 of 16 pass, each property also a concurrent assertion; the DMA write proof at its full 16 trackers also passes (`make formal-dma_wr_full`, outside CI for its 1,010 s) | `make formal` |
| mutants (deliberate test bugs), every row of `dv/mutants.tsv` | killed | 45 rows: in the last rehearsal 44 were killed or waived (M38 and M41, with their reasons in Verification, Mutants) and M26 survived, which a checker assertion added after it now catches | `make mutants` |
| code coverage of the RTL, default build | 90% of lines and branches, cover points hit | 99.1% of lines and 98.4% of branches, every cover point hit | `make coverage` |
| simulation rate, whole block with harness and model | reported | about 2,400 cycles per second with the stream monitor (window tests) | `make test-top` |
| `cit_fmcu_dpu` cells, multipliers sized to their operands | reported | 73,843 before, 69,682 after, slack +545.5 ps at WC | `make synth UNIT=cit_fmcu_dpu` |
| `cit_gbuf` (banks, crossbar with request queues, registered alloc ready) after synthesis | no negative slack at 2,500 ps | +1,042.7 ps setup at WC, +7.5 ps hold at BC, 115,498 cells, 64 macros | `make synth UNIT=cit_gbuf` |
| `cit_gbuf` after placement, estimated wires | no negative slack at 2,500 ps | -81.2 ps setup at WC (missed, 2 endpoints) on the crossbar before its request queues; not rerun | `make place UNIT=cit_gbuf` |
| `cit_cmd` after synthesis | no negative slack at 2,500 ps | +202.1 ps setup at WC, +36.2 ps hold at BC, 70,348 cells | `make synth UNIT=cit_cmd` |
| `cit_fmcu` linked with its eight DPUs, after synthesis | no negative slack at 2,500 ps | +942.9 ps setup at WC, +30.8 ps hold at BC, 657,281 cells | `make synth UNIT=cit_fmcu` |
| `cit_rfu` after synthesis | no negative slack at 2,500 ps | +684.9 ps setup at WC, 493,697 cells, after its row-group start got its own copy of the buffer select (-11.7 ps before) | `make synth UNIT=cit_rfu` |
| `cit_post` after synthesis | no negative slack at 2,500 ps | +170.2 ps setup at WC, +7.2 ps hold at BC, 679,207 cells | `make synth UNIT=cit_post` |
| `cit_core` linked, FMCU, RFU and Post as timing models | no negative slack at 2,500 ps | -35.8 ps setup at WC inside `cit_sas` (missed), +2.4 ps hold at BC, 218,004 cells and 156 macros outside the models, on the RTL before the V middles; `cit_sas` with the V middles alone gives -58.2 ps (128,185 cells) | `make synth UNIT=cit_core` |
| `cit_top` linked, four core models, `cit_kvq` left open | no negative slack at 2,500 ps | +155.3 ps setup at WC, +7.5 ps hold at BC, 367,181 cells and 64 macros outside the models; paths between units keep at least +942.9 ps (operand select into the DPUs), +1,389.0 ps (KV broadcast to four cores), +1,166.0 ps (FMCU to RFU), +1,272.3 ps (tile manager to DMA). Minimal build not run | `make synth UNIT=cit_top SYN_LINK_OPEN=cit_kvq` |
| unit timing at 2,500 ps, slow corner | no negative slack | every finished unit run has positive slack except `cit_sas` (-58.2 ps, Known issues) and `cit_gbuf` after placement on its old crossbar; see `doc/implementation.rst`, Whole block | `make synth UNIT=...`, `make synth-part UNIT=...` |
| layout | routed, no DRC, both corners met | met for `cit_rfu_rfe` (part of `cit_rfu`, 14,050 nets, 0 DRC, +427.6 ps setup at WC, +40.4 ps hold at BC), `cit_fp32_add` (+488.5 / +51.0 ps) and `cit_fp32_mul` (+565.5 / +50.1 ps). `cit_dma` passed clock-tree synthesis and global route with no hold buffer (+534.6 / +40.1 ps) and its detailed route was stopped when the machine ran out of memory. The other 13 runs of the list were not run, for time | `make pnr UNIT=...`, `make pnr-table` |
| gate level: `cit_top` with the synthesized `cit_dma`, smoke test | bit-exact | pass (12,337 cycles) | `make gate-test UNIT=cit_dma` |
| gate level: reset from all-X in Icarus, every control output of `cit_top` known | known after reset | fails with `cit_dma` at gate level (`m_axi_wlast`, `m_axi_arvalid`) and with `cit_cmd` at gate level (`m_axi_wlast`, from the RTL of `cit_dma`) | `make gate-reset UNIT=...` |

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
- The stream monitor's drain rule is stricter than the specification. It
  flags any post of a draining tag first offered to a core after the drain
  began, while Microarchitecture, Tile manager lets a hand-over whose slot
  count has been raised, and the posts already in the core queues, go on to
  the cores, which drop them by tag. The monitor sees only the queue
  outputs, so it cannot tell such a post from a new one. On the RTL before
  the V middles, abort_landing (default build) failed on this rule with a
  post offered two cycles into the drain, while records, output memory and
  the jobs behind the abort were correct. On this release's RTL the test
  passes in both builds, by timing. The monitor must watch the queue pushes
  to check the rule as specified.
- Target 2 is missed after three attempts. The full grid with one head gives
  73.48% against 80%, with the DRAM bytes at the model's minimum
  (`CIT_PERF_HEADS=1 make perf`, perf_window, which fails on this). The
  V middles cost one KV slot (30 instead of 31), which raised the byte
  minimum by 2.1% and took 1.0 point of utilization (74.47% before). The 8-head
  run was not made. The quantizer serves a d = 128 KV tile in 1,018.1 cycles
  when its tiles have landed ahead and 1,068.2 when they land just in time
  (`make test-kvq`), but in the job it takes 1,243.7 cycles per tile, where
  the cores' reads share its banks (design review finding X4). The main
  limit is the tile manager's wait for a victim: a group's union box is
  larger than the 30 KV slots, so a miss waits until every core has copied
  the tile it replaces. Keeping two slots out of residency gave 88.2% at
  1.045 times the byte minimum in the tile manager's timed unit model (with
  31 slots), and is not built (Verification, Target 2).
- Target 1 was not measured in full on this release's RTL. Its run was
  stopped for time on a machine shared with the CI rehearsal. The last full
  figure, 97.02%, is from the RTL before the FMCU went from 12 to 14 cycles,
  and one pass alone is 21 cycles slower than before (90.58%).
- The whole block is timed only in part, and `cit_sas` misses. `make synth
  UNIT=cit_top` synthesizes every distinct unit in its own run, links the
  netlists and times them in OpenSTA with a timing model per core, and the
  FMCU, RFU and Post join each core as timing models, because a core is
  about 2.5 million cells. On the default build the top-level link passes
  at +155.3 ps with `cit_kvq` left open (`SYN_LINK_OPEN=cit_kvq`), and the
  paths between units keep at least +942.9 ps. The core link misses by 35.8
  ps inside `cit_sas`, and by 58.2 ps on this release's `cit_sas` alone: the
  intake's return-FIFO read pointer drives the write enables of 51 words of
  the V-scale store through one gate (15 cells, 1,560 ps in one NAND2), which
  needs a registered, duplicated write enable. `cit_kvq` with the rotation
  and the V middles, `cit_fmcu` linked on this release's DPU (the DPU alone
  keeps +557.4 ps, 90,166 cells) and every unit of the minimal build were
  not run (Implementation, Whole block).
- The placement of `cit_gbuf` was not run again on its new crossbar (it was
  stopped in global placement to free memory), so the last placed figure
  (-81.2 ps, on the old crossbar) is not yet replaced. The allocation ready
  is now a flop, so a request for a class without a free slot waits one
  more cycle and two allocations are at least two cycles apart.
- Layout is met for three of the 17 runs of `make pnr`: `cit_rfu_rfe`,
  `cit_fp32_add` and `cit_fp32_mul`. The minimum port delays of a unit are
  now measured from the clock at one of its own flops, so the clock tree no
  longer needs hold buffers at the inputs. `cit_dma` passed clock-tree
  synthesis and global route, and its detailed route was stopped by the
  kernel when the machine ran out of memory (9.9 GB, shared with other
  runs). The other 13 runs, among them `cit_sas`, `cit_cmd`, `cit_stmu`,
  `cit_kvq` and the parts of `cit_gbuf`, were not run for time. Each takes
  about an hour per 30,000 cells here (Implementation, Layout).
- The X-reset check fails. Started from all-X in Icarus, `m_axi_wlast`
  stays unknown until the first write beat, because it is the `last` field
  of the unreset head entry of the DMA's W queue (it must be reset or gated
  with `m_axi_wvalid`). With the `cit_dma` netlist, `m_axi_arvalid` also
  goes unknown, because the read step looks up the drain bit of an unreset
  tag of a burst that is not valid (the term must be qualified with the
  burst's valid, as the skip term is). In silicon both settle to a defined
  value, but the check requires every control output known. The smoke test
  with the `cit_dma` netlist is bit-exact (Implementation, Gate level).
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
- CI time is above the half hour. The last landed CI run took 1,960 s, and
  this release adds nine top-level tests to each build (the three abort
  tests take 5 to 13 minutes each on a loaded machine), two unit tests and
  eight mutant rows. Its rehearsal of `.ci/run`, on a clean clone shared
  with layout and synthesis runs, first stopped on the DMA unit test, which
  still assumed 416-word KV slots. The rerun on the same tree took 46.5
  minutes and passed lint, elaboration, the unit tests, all 52 default and
  19 minimal top-level tests, the 16 proofs and the error-bound report. It
  failed two steps that were then mended and not rehearsed again: coverage
  (99.1% of lines, 98.4% of branches, but one exclusion pointed at a moved
  line) and the mutants (44 of 45 rows killed or waived). M26, the
  quantizer's inverse-RAM read enable widened to every word, no longer
  changed any result once the lanes take the inverse entry in the cycle
  after its read. A checker assertion now holds those RAM reads to V words
  taken, which catches it.
- Mutants M38 and M41 are waived, each with its reason in Verification,
  Mutants. M38 (the INT8 scale stage's round flag reset to 1) survives
  `make test-post` until a test resets Post between a row group and the next
  fill of its buffer. M41 (a quantizer drop allowed in the cycle another item
  pushes its staging decrement) survives `make test-kvq`, whose drain streams
  have not produced that cycle, until a directed test sweeps a drain over the
  end of an item's reads.
- The quantizer drops a draining tag's landing beats after 16 cycles
  (`DROP_DELAY`), which assumes a DMA beat is accepted within one grant per
  client of its bank. With the request queues of the global buffer a beat
  can wait behind two queued DMA writes on a contested bank. No test has
  shown it, and the bound has not been proved.
