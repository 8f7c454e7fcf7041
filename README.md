# Exuma-RTU

Exuma-RTU is a two-level ray-tracing traversal unit for one shader cluster. It
keeps 256 rays in flight over four-wide FP32 BVH nodes, tests one node and two
triangles a cycle, and moves rays into instance space with a 3x4 transform
while the world ray stays stored for an exact restore. One clock, 384 MHz on
ASAP7. The RTL is SystemVerilog in `rtl/`.

Test command: `make ci`

```
                 ray requests           resume            responses
                      |                   |                   ^
                      v                   v                   |
  APB4 ---> ctrl   intake ----------> trav <----------- return
             |        |  world ray   ^ |  \  done/cand    ^   |
             | regs   v              | |   `------------'   | hit record
             |     raystore <--------|-+--- hit commits     |
             |        ^ ray record   | |                    |
             |        |              | v push / pop         |
             |        |      results | stack                |
             v        |              |                      |
          sched ---> fetch ----> box / tri / xform ---------'
           ^ picks    |  \         (fixed-latency FP pipes,
           |          |   `-> data RAM, tags, 128 miss registers
           `-- ready  v           fill buffer, replay
             (trav)  mem_port ----> AXI4 master (256-bit) ---> L2
```

## Features

- Ray intake screens NaN and infinite origins and directions, zero
  directions, bad intervals, contradictory flags and zero masks, and retires
  bad rays at once with their status. It computes the reciprocal direction
  correctly rounded and the shear constants of the watertight triangle test.
- The scheduler picks one ready ray a cycle by age class, with an express lane
  for BLAS entry and exit and a starvation slot every 16th pick.
- The node cache holds 32 KB in four ways of 128-byte lines, with 128 miss
  registers that merge same-line misses, out-of-order AXI IDs, replay of
  filled lines to every waiter, and a window check before any request.
- The box pipeline tests four children a cycle in an extended format that
  neither overflows nor underflows, widens each interval by 2^-20 and sorts hit
  children by entry distance.
- The triangle pipeline runs two watertight testers a cycle, recomputes any
  edge function that comes out exactly zero, and handles culling, opacity
  flags and in-order resolution of a line's two triangles.
- The instance transform applies the mask test, rejects singular or NaN
  matrices, and computes the object ray and its constants.
- Traversal control commits hits, hands non-opaque and procedural candidates
  to the shader, and ends rays on visit limit, window, nested instance, AXI
  error and stack overflow without affecting other rays.
- APB4 registers for the window, visit limit, error counters, error log and
  performance counters.

The interface is specified in `doc/interface.rst`. The design review table is
`doc/design_review.rst` and the protocol models are described in
`doc/protocol_models.rst`. Tool versions and which tool runs each step are in
`tools/README.rst`.

## Make targets

| target | what it runs |
| --- | --- |
| `lint` | Verilator -Wall and slang on the shipped file list |
| `test` | every unit test and the top-level tests, closing with `N passed, M failed` |
| `elab` | structural checks: no latch, loop, undriven or multiply driven net |
| `mutants` | the active rows of the mutant table, each against its test |
| `model` | the Murphi protocol models (outside CI) |
| `synth` | synthesis and timing at the slow corner (outside CI) |
| `ci` | lint, test, elab and mutants |

## Measured results

Every figure below names the make target that produced it. Targets are the
customer's requirements.

| measurement | result | target | make target |
| --- | --- | --- | --- |
| node visits per cycle, 4,096 random rays, 1,024 instances | 0.745 | at least 0.8, **missed** | `bench` |
| good-ray throughput with 10% malformed rays | 16.23 against 15.70 good rays per 1,000 cycles | loss at most 10% | `bench` |
| node visits per cycle, single BLAS (information) | 0.464 | none | `bench` |
| cache hit rate on the benchmark traces (cache model) | 71.6%, ceiling 0.88 visits per cycle | 68.75% for 0.8 | `bench` |
| instance record to first BLAS lookup, no load | at most 34 cycles | at most 40 | `test` (case `latency`) |
| BLAS exit to next TLAS lookup, no load | 3 cycles | at most 4 | `test` (case `latency`) |
| the same two under the benchmark's load | mean 36.4 and 4.8, maximum 619 and 685 | reported only | `bench` |
| top-level cases, bit-exact against the reference model | 17 of 17 pass | all | `test` |
| mutants (30 deliberate one-line faults, each against its test) | 28 killed, 2 waived with reasons | at most 2 waived | `mutants` |
| timing at the ASAP7 slow corner, whole top flattened | missed by 494 ps (synthesis estimate) | 2.604 ns | `synth` |
| timing of each unit alone (fetch, traversal control, stack) | slack 1, 7 and 64 ps | 2.604 ns | `synth SYNTH_TOP=<unit>` |

The benchmark scene has 1,024 instances on a 32 x 32 grid over four shared
BLASes (two 80-triangle icospheres and two 48-triangle soups), with 341 TLAS
node lines and 512 record lines. The rays run between random points of the
scene box. Its parameters are in `dv/tests/cases/bench.cfg`.

The throughput target is missed. The unit reads about 58,000 lines for
194,316 visits and keeps the read bus about 90% busy, so it is bound by
memory bandwidth at this hit rate. The cache model, which assumes unlimited
miss registers and misses that cost no pipeline slot, reaches 0.797 on the
same traces. Two changes were measured: prefetching the next replay's line
into a second buffer raised the figure from 0.708 to 0.751 and was kept, and
freeing the pick while the overflow list waits added 0.004 at the cost of a
weaker fairness rule and was not kept. Reaching 0.8 needs fewer line reads
(more locality in the cache or in the scheduling), not more concurrency.

The whole top met 2.604 ns with 6 ps to spare by the synthesis estimate
before the stack spill and the replay prefetch were added, after the first
stages of the FP adders, multipliers and wide subtract and the return unit's
arbiter were shortened. With those two additions it misses by 494 ps, while
every changed unit alone still meets the clock, so the failing path crosses
units. The flattened synthesis reports a path inside the triangle pipe, but
it relaxes every path once the clock is missed by more than 15%, so that
path is not the cause. With every unit kept as a block the worst path runs
from the object-record RAM's read select through the fetch unit's S3 line
mux into the first multiplier stage of the transform (-414 ps). A register
at the transform's input was tried against it and left the flattened figure
at -576 ps, so it was not kept. The best figure is the -494 ps above.

The loaded latency maxima come from the first few thousand cycles, when 256
rays enter their instances together and the eight-entry express FIFO
overflows into the age order.

## Known issues

- The throughput target of 0.8 visits per cycle is missed (0.745, above).
- The whole top misses 2.604 ns by 494 ps in synthesis (above). Layout
  (`make pnr`) has not been run.
- Under load, BLAS entries and exits that overflow the express FIFO wait in
  the age order, so their latency is unbounded by the targets (maxima above).
- `make coverage`, `make formal` and `make pnr` are not set up yet and fail
  when called. Line and branch coverage, SymbiYosys proofs and layout have
  not been run.
- The CI run takes about 19 minutes on 8 cores, not ten, and the mutant runs
  take about a third of it.
- The Murphi fetch models do not include the second replay line buffer.
- The memory port's spill and fill paths are checked by their own unit test
  and the stack tests, but no top-level case injects a spill write error.
