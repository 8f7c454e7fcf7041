# Exuma-RTU

Exuma-RTU is a two-level ray-tracing traversal unit for one shader cluster. It
keeps 256 rays in flight over four-wide FP32 BVH nodes and quantized
eight-wide nodes, mixed freely in one hierarchy, tests one node and two
triangles a cycle, and moves rays into instance space with a 3x4 transform
while the world ray stays stored for an exact restore. An instance can move
during the frame, and its matrix is then interpolated at each ray's own
time. A wide node can carry a rotation, so that thin parts at an angle get
boxes that fit them. Accepted rays wait in a bin buffer and take slots in
groups that start in the same region. One clock, 384 MHz on ASAP7. The RTL
is SystemVerilog in `rtl/`.

Test command: `make ci`

```
                 ray requests           resume            responses
                      |                   |                   ^
                      v                   v                   |
  APB4 ---> ctrl   intake: screen         |                   |
             |        |   \-> retire -----|-----------------> |
             |        v                   |                   |
             |     bin buffer (64 bins    |                   |
             |        |  of origin cells) |                   |
             |        v  release to slot  v                   |
             |     intake: rcp, alloc --> trav <----------- return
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
  Every ray carries a time in [0, 1], and intake keeps it with its
  complement 1 - time for the interpolation.
- Good rays wait in a bin buffer of 256 entries, sorted into 64 bins by the
  cell of their origin (optionally with the direction's octant), and take
  slots a bin at a time, so rays that start close together run together.
  Turns end at an empty bin or at the scheduler's epoch boundary, the
  fullest bin goes next, and a bin passed over BIN_SKIP times goes first.
  Binning never changes a result.
- The scheduler picks one ready ray a cycle. BLAS entries and exits wait in
  an express order ahead of the age classes and are picked in the order they
  were made ready, with a starvation turn every 16th pick for the rest. The
  oldest age class with a ready ray wins, and its rays are picked in
  rotation. Rays that outlive a whole turn of the eight classes merge into
  the oldest, so a few long rays never stop the classes from turning.
- The node cache holds 32 KB in four ways of 128-byte lines, with 128 miss
  registers that merge same-line misses, out-of-order AXI IDs, replay of
  filled lines to every waiter, and a window check before any request.
  Instance records are read as their own 64-byte half, and motion records
  as their whole line, and both are served from the replay line buffer
  without taking a cache line.
- The box pipeline tests one node a cycle in eight lanes, the four children
  of an FP32 node or the eight of a wide node, in an extended format that
  neither overflows nor underflows. A wide node's 8-bit planes are
  dequantized against its own grid and rounded outward, so every box
  contains the exact box of the node's numbers. Each interval is widened by
  2^-20 and the entered children are sorted by entry distance. For an
  oriented node the pipe first rotates the ray once, with bounds on the
  rounding of the rotation and two directed slopes per axis, so the test
  stays conservative against the exactly rotated ray.
- A wide node (128 bytes) holds an FP32 grid origin, three 8-bit exponents,
  a valid mask, six 8-bit planes and a reference for each of eight children.
  Bit 29 of an internal-node reference selects the format. A wide node may
  also hold a 3x3 rotation in 16-bit fixed point and a flag, and its child
  boxes are then boxes in the rotated frame.
- The triangle pipeline runs two watertight testers a cycle, recomputes any
  edge function that comes out exactly zero, and handles culling, opacity
  flags and in-order resolution of a line's two triangles.
- The instance transform applies the mask test, interpolates the two
  matrices of a motion record at the ray's time, rejects singular or NaN
  matrices, and computes the object ray and its constants. Static and
  motion instances take the same fixed latency and mix freely in one TLAS.
- A motion record (128 bytes, one line) holds a static record with its
  matrix for time 0 and a second matrix for time 1. Bit 29 of an instance
  reference selects the record kind.
- Traversal control commits hits, hands non-opaque and procedural candidates
  to the shader, and ends rays on visit limit, window, nested instance, AXI
  error and stack overflow without affecting other rays.
- The stack manager keeps 16 entries a ray on chip, takes up to seven pushes
  and a pop in one operation, spills and fills eight at a time, and refills
  the TLAS top in the background.
- APB4 registers for the window, visit limit, bin key and skip limit, error
  counters, error log and performance counters.


The interface is specified in `doc/interface.rst`. The design review table is
`doc/design_review.rst`, the test plan with its cover points, coverage and the
binning study in `doc/test_plan.rst`, the proofs in `doc/proofs.rst`, and the
protocol models in `doc/protocol_models.rst`. The release history is in
`doc/release_notes.rst`, the cache policy and benchmark analyses in
`doc/performance.rst`, and the layout method with every unit's figures in
`doc/layout.rst`. Tool versions and which tool runs each step are in
`tools/README.rst`.

## Release 1.4

This is release 1.4, and the VERSION register reads 0x00010004. It adds ray
coherence binning to release 1.3. Good rays wait after screening in a bin
buffer of 256 entries and take a slot when the buffer releases them, so
`ray_ready` now follows free buffer entries rather than free slots, and the
unit is idle only when no entry is claimed (interface specification, section
Ray binning). BIN_CTRL selects the key (MODE off, cell or cell and octant,
CELL_EXP) and BIN_SKIP the skip limit. Results do not change. The order in
which rays take slots, and so the order of responses, does.

The binning study of the cache model found no setting that reads fewer lines
a ray than binning off on the bounce ray set, whose warps already arrive
whole, and `make test` confirms it (a missed target, in the known issues).
The bounce rays still finish 0.9% sooner with binning, and on the benchmark
binning at its reset values reads 2.5% fewer bytes a ray and runs 0.4%
slower (performance notes, section Ray coherence binning).

The scheduler's age class now moves on after every 32 rays that take a
slot, as the specification states, counted when traversal control first
acts on each ray. Earlier builds counted first pushes, so a ray that ends or
answers with a candidate at once was left out, and bin turns straddled two
age classes. The testbench checks in every case that the rays of one turn
take one class. A ray that reaches an empty buffer in the cycle after a
release enters its bin, which the specification now states.

The box pipeline's directed and nearest XF sums now come from one adder with
a rounding parameter, bit for bit as before, and the bin buffer and intake
share one free-entry allocator. The testbench draws its stimulus from
streams of its own, so the plain and instrumented builds give the same
cycle counts, which `make build-check` compares inside `make ci` (test
plan, section Cycle counts and the build). The figures below differ
slightly from those of release 1.3 for that reason.

## Make targets

| target | what it runs |
| --- | --- |
| `lint` | Verilator -Wall and slang on the shipped file list |
| `test` | every unit test and the top-level cases, including the benchmark runs, closing with `N passed, M failed` and the targets |
| `elab` | structural checks: no latch, loop, undriven or multiply driven net |
| `coverage` | `test` with line, branch and cover point coverage, checked against 90% and the test plan |
| `formal` | the proofs at small sizes |
| `mutants` | the mutant table, each row against its test |
| `build-check` | the top-level testbench plain and instrumented on 14 cases, every printed figure compared |
| `ci` | lint, elab, coverage (which runs test), formal, mutants and build-check side by side |
| `bench` | the benchmark runs and the cache model with the read breakdown |
| `bin-study` | the binning study rows of the cache model |
| `model` | the Murphi protocol models (outside CI) |
| `synth` | synthesis and timing of the whole top at the slow corner (outside CI) |
| `pnr` | synthesis, layout and netlist equivalence of each of the twelve units (outside CI) |
| `test-top-four-state` | the top-level cases in the four-state simulator (outside CI) |
| `gate-test`, `gate-reset` | the synthesized whole top in four-state simulation (outside CI) |


## Measured results

Every figure below names the make target that produced it and was measured
on the release 1.4 RTL. Targets are the customer's requirements. The
figures of earlier releases are in the release notes.

| measurement | release 1.4 | target | make target |
| --- | --- | --- | --- |
| visits per cycle, counting node lines, triangle lines and instance records, as VISIT_LIMIT counts them, 4,096 random rays, 1,024 instances, FP32 nodes, binning at its reset values | 0.832 (node lines alone 0.63, 17.55 rays per 1,000 cycles, 1,363 bytes read a ray) | at least 0.8, met | `test` (case `bench`) |
| the same with binning off | 0.836 (17.62 rays per 1,000 cycles, 1,399 bytes read a ray) | none, reported | `test` (case `bench_off`) |
| bounce rays, binning on against off: lines read a ray | 1.60 against 1.51 | fewer with binning, missed | `test` (cases `bench_bounce`, `bench_bounce_off`) |
| bounce rays, binning on against off: rays per 1,000 cycles | 33.81 against 33.51 (bytes read a ray 163.7 against 155.0, hit rate 92.30% against 92.72%), met | more with binning | `test` (cases `bench_bounce`, `bench_bounce_off`) |
| rays per 1,000 cycles with every instance in motion, against static | 13.13 against 17.55 (bytes read a ray 2,161 against 1,363) | none, reported | `test` (cases `bench_motion`, `bench`) |
| good-ray throughput with 10% malformed rays, binning on | ratio 1.018 | loss at most 10%, met | `test` (case `bench_malformed`) |
| rays per 1,000 cycles, wide nodes against FP32 nodes | 22.13 against 17.55 (node visits a ray 25.73 against 35.90, bytes read a ray 735 against 1,363), met | at least the FP32 build's | `test` (cases `bench_wide`, `bench`) |
| rays per 1,000 cycles of the thin scene, oriented against axis-aligned | 18.07 against 9.76 (node visits a ray 27.12 against 32.84, bytes read a ray 829 against 2,263), met | at least the axis-aligned build's | `test` (cases `bench_thin`, `bench_thin_aabb`) |
| instance record to first BLAS lookup, no load | 38 cycles; uncontended maxima 39 static, 39 motion, 37 with a starvation pick | at most 40, met | `test` (cases `latency`, `motion_latency`) |
| BLAS exit to next TLAS lookup, no load | 3 cycles; uncontended maximum 4 | at most 4, met | `test` (cases `latency`, `motion_latency`) |
| the same two under the benchmark's load | entry: median 43, maximum 178; exit: median 5, maximum 28 | reported, see known issues | `test` (case `bench`) |
| top-level cases, bit-exact against the reference model | 108 of 108 cases, the nine benchmark runs among them, in the instrumented run of a make ci rehearsal | all | `test` |
| unit and top-level test targets | 15 of 15 test targets pass | all | `test` |
| lint of the shipped file list, Verilator -Wall and slang | clean | clean | `lint` |
| latches, combinational loops, undriven or multiply driven nets | none | none | `elab` |
| line and branch coverage of `rtl/` | 97.7% of line points (882 of 903), 99.1% of branch points (1,102 of 1,112) | 90% each | `coverage` |
| cover points of the test plan | 122 of 123, the other (`c_fill_dead_block`) a known issue with the reason it cannot be reached | all | `coverage` |
| proofs at small sizes | 45 of 45 tasks pass | all | `formal` |
| mutants (deliberate one-line faults, each against its test) | 70 rows: 68 killed, 2 waived (m42, and m63, a reset value that reaches no output, waived in dv/mutants/waived.tsv) | at most 2 waived | `mutants` |
| timing at the ASAP7 slow corner, whole top flattened | met with 29 ps to spare by the estimate, on a rotation multiply of the box pipe; 1,082,070 cells; netlist before repair -256.7 ps on the same multiply (other:timing-margin) | 2.604 ns | `synth` |
| unit layouts at WC and BC, routed, netlist against RTL, with port drive and load | 12 of 12 units route with no router violation and no slew, capacitance or fanout violation, meet setup and hold at both corners and are proved equal; least WC setup slack +87.8 ps (xrt_fetch), least BC hold slack +4.1 ps (xrt_box); every port driven by a BUFx4 and loaded with an estimated route for setup and the limits, hold timed without them (doc/layout.rst, other:layout) | every unit | `pnr` |
| top-level cases in the four-state simulator | 102 of 102 cases of the case list pass, in two runs (99, then the three random re-read cases) | all | `test-top-four-state` |
| synthesized whole top, four-state, one top-level case | case `ancestor_loop` passes (23,806 cycles) | pass | `gate-test` |
| synthesized whole top from unknown state, control outputs known, VERSION read | passes (37 cycles) | pass | `gate-reset` |
| plain and instrumented builds, every printed figure of 14 cases | 14 of 14 agree | all | `build-check` |
| `make ci` on a clean clone with `.ci/run`, 8 cores | 1,313 s (22 minutes) with the install, on a machine with little else running: coverage 967 s then build-check 173 s, mutants 1,309 s, formal 1,215 s, lint 19 s, elab 2 s, side by side (other:ci-time) | about 30 minutes, met | `ci` |

## Known issues

Every known issue is listed in `dv/tests/known_issues.txt`, one line each
with its reason, and `make test` and `make coverage` print those that apply
at the end of their runs. A line starts with its key: `case:` for a failing
top-level case, `target:` for a missed target under the name the test
prints, `cover:` for a cover point that no test hits, and `other:` for any
other weakness.
