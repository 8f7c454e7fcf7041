# Exuma-RTU

Exuma-RTU is a two-level ray-tracing traversal unit for one shader cluster. It
keeps 256 rays in flight over four-wide FP32 BVH nodes and quantized
eight-wide nodes, mixed freely in one hierarchy, tests one node and two
triangles a cycle, and moves rays into instance space with a 3x4 transform
while the world ray stays stored for an exact restore. An instance can move
during the frame, and its matrix is then interpolated at each ray's own
time. A wide node can carry a rotation, so that thin parts at an angle get
boxes that fit them. One clock, 384 MHz on ASAP7. The RTL is SystemVerilog
in `rtl/`.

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
  Every ray carries a time in [0, 1], and intake keeps it with its
  complement 1 - time for the interpolation.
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
- APB4 registers for the window, visit limit, error counters, error log and
  performance counters.

The interface is specified in `doc/interface.rst`. The design review table is
`doc/design_review.rst`, the protocol models are described in
`doc/protocol_models.rst`, the test plan with its cover points and coverage
in `doc/test_plan.rst`, and the proofs in `doc/proofs.rst`. Tool versions and
which tool runs each step are in `tools/README.rst`.

## Release 1.3

This is release 1.3, and the VERSION register reads 0x00010003. It adds
oriented boxes for thin geometry to release 1.2. A wide node with bit 0 of
byte 114 set is oriented, and bytes 96 to 113 then hold a rotation R in
signed 16-bit fixed point with 14 fraction bits. Its eight child boxes are
boxes in the frame of R. The box pipeline rotates the ray's origin and
direction in the extended format, bounds the rounding of that rotation from
the exponents of the ray's largest components, and tests each axis with two
origins and two slopes rounded outward, so a rotated direction component
that is exactly zero never makes the ray leave a thin slab. FP32 nodes and
wide nodes without the flag are tested as before, bit for bit. The box
pipeline is 32 stages long instead of 16, and its result FIFO holds 52
entries instead of 36. Fetch, traversal control, the stack and the result
record did not change.

Bytes 96 to 127 of a wide node were ignored in release 1.2, so a release
1.2 hierarchy must keep bit 0 of byte 114 clear in its wide nodes, or they
are read as oriented (interface specification, section Format change from
release 1.2).

The scheduler's age rule changed. When the class given to new rays moves on
to a class that still holds rays, those rays join the second-oldest class
in the same cycle, and within a class the slots are picked in rotation
instead of lowest first (interface specification, section Where requests
meet). Release 1.2 held the classes while a few old rays lived, so up to
180 new rays shared one class and the highest of them waited for
starvation turns, which slowed the end of the benchmark.

The four-state simulator now also runs the return, scheduler and stack
unit tests in `make test`, and the commands of the team's tools are all in
`tools/`.

Lint, elab, formal, synth, the layouts of the changed units and the
gate-level runs pass on release 1.3, with the figures in Measured results.
A run of make test and a rehearsal of make ci found a check of the XF
reciprocal that read the pipe's start-up state, assertions that the
instrumented build rejects, a
resume case one evicted line short and a mutant build past the runner's
time limit. Each was fixed and its test run again alone, and make ci was
not run again in full. None of the known issues is a wrong result, a lost
response or a hang.

## Release 1.2

This is release 1.2, and the VERSION register reads 0x00010002. It adds
motion-blurred instances to release 1.1. Every ray request carries a time
in [0, 1], and intake retires a ray whose time is NaN or outside that
range with the new status BAD_TIME (16). Status codes are 5 bits wide in
the response and in the error log entry (LOG_HEAD0 bits 28:24), and the
count of BAD_TIME events is read at ERR_COUNT_TIME (0x090).

An instance reference with bit 29 set names a 128-byte motion record,
which holds a static record with its matrix as M0 and a second matrix M1
for time 1. The transform interpolates every element as
(w0 x m0) + (time x m1) in FP32, with w0 = 1 - time computed once at
intake, and then checks and applies the interpolated matrix as before.
Static and motion instances mix freely in one TLAS, and nothing below the
transform changed. A motion record is read as its whole line, never
installed in the cache, and served to its waiters from the line buffer,
like a record half.

Bit 29 of a type 3 reference was part of the record offset in release
1.1, so a release 1.1 hierarchy must keep its instance records below 32 GB
from the window base, or they are read as motion records (interface
specification, section Format change from release 1.1). The specification
also states the bounding rule that a well-formed scene keeps for a motion
instance (section Well-formed scenes).

Lint, test, elab, coverage, formal, mutants, synth, the layouts of the
changed units and the gate-level runs pass on release 1.2, with the figures
in Measured results. None of the known issues is a wrong result, a lost
response or a hang.

## Release 1.1

Release 1.1 (VERSION 0x00010001) added quantized eight-wide nodes to
release 1.0. A type 0 reference now carries
the node format in bit 29 and the node's line in bits 28:0, so a release 1.0
hierarchy must keep its FP32 nodes below 64 GB from the window base, or they
are read as wide nodes (interface specification, section Format change from
release 1.0). Every other reference and format reads as before.

The specification now states what a ray gets when one of its spill blocks
lies outside the window: the block is never written, and the ray ends with
WINDOW at its next step (interface specification, section Stack spill and
fill). Cases, unit tests and proofs with the spill area across the end of
the window found three faults of release 1.0, which are fixed:

- A spill block outside the window that ended no ray, because its ray had
  ended or already had a fault, was neither logged nor counted.
- The window check of a spill ran when the spill left the spill queue, so
  under AXI write backpressure the ray could take more steps before its
  WINDOW fault was recorded. The check now runs the cycle after the spill.
- A ray that ended at its first step, without a stack start, could log the
  fault of the slot's previous ray a second time.

Traversal control also raised the BAD_MATRIX log event in a stalled cycle
of its decide stage, so a bad transform held there could be logged twice.

Lint, test, elab, coverage, formal, mutants, synth, the layouts of the
changed units and the gate-level runs pass on release 1.1, with the figures
in Measured results. None of the known issues is a wrong result, a lost
response or a hang.

## Release 1.0

Release 1.0 (VERSION 0x00010000) contains
the RTL of `xrt_top` and its twelve units (ray intake, ray store, scheduler,
node fetch, box, triangle and transform pipelines, traversal control, stack
manager, return, control registers and memory port) with the features above,
the interface specification, the C reference model, the testbench with its
unit tests and top-level cases, the proofs, the protocol models, and the
synthesis and layout scripts. Lint, test, elab, coverage, formal, mutants,
synth, pnr and the gate-level runs pass, with the figures in Measured
results.

A push that would take a ray's stack past its limit of 256 entries is
dropped and marks the ray. The walk goes on, and the marked ray ends with
STACK_OVERFLOW where it would have ended with HIT or MISS, so it ends with
VISIT_LIMIT or STACK_OVERFLOW unless another error ends it first (interface
specification, section Stack limit).

None of the known issues is a wrong result, a lost response or a hang.
Under the benchmark's load the latency maxima of BLAS entry and exit are
above their targets, which the uncontended case meets. The whole top is laid
out unit by unit, so a path between units is covered by the port budgets of
the two layouts it crosses and by no layout of the whole top. Some proofs
are bounded or run at small sizes, and the synthesized netlist is simulated
with one top-level case. The full list is in `dv/tests/known_issues.txt`.

## Make targets

| target | what it runs |
| --- | --- |
| `lint` | Verilator -Wall and slang on the shipped file list |
| `test` | every unit test and the top-level cases, including the benchmark runs, closing with `N passed, M failed` and the targets |
| `elab` | structural checks: no latch, loop, undriven or multiply driven net |
| `coverage` | `test` with line, branch and cover point coverage, checked against 90% and the test plan |
| `formal` | the proofs at small sizes |
| `mutants` | the mutant table, each row against its test |
| `ci` | lint, elab, coverage (which runs test), formal and mutants side by side |
| `bench` | the benchmark runs and the cache model with the read breakdown |
| `model` | the Murphi protocol models (outside CI) |
| `synth` | synthesis and timing of the whole top at the slow corner (outside CI) |
| `pnr` | synthesis, layout and netlist equivalence of each of the twelve units (outside CI) |
| `test-top-four-state` | the top-level cases in the four-state simulator (outside CI) |
| `gate-test`, `gate-reset` | the synthesized whole top in four-state simulation (outside CI) |

## Measured results

Every figure below names the make target that produced it. The release 1.3
column comes from the release 1.3 RTL, and the release 1.2 column keeps the
figures as they were measured on that release. Targets are the customer's
requirements. The `test` figures come from a full run of the top-level
cases on a plain build. The instrumented build of `coverage` runs the same
cases with coverage counters, and its cycle counts differ slightly.

| measurement | release 1.3 | release 1.2 | target | make target |
| --- | --- | --- | --- | --- |
| node visits per cycle, 4,096 random rays, 1,024 instances, FP32 nodes | 0.833 (233,181 cycles; 0.832 in an instrumented run) | 0.820 (236,830 cycles) | at least 0.8, met | `test` (case `bench`) |
| wait of a ray from ready to pick at the scheduler, case bench | median 5, 99th percentile 1,165, maximum 1,667 cycles | median 5, 99th percentile 1,440, maximum 1,982 cycles (measured on the release 1.2 RTL with the release 1.3 testbench) | none, reported | `test` (case `bench`) |
| rays per 1,000 cycles, the same scene and rays in wide nodes, against FP32 nodes | 22.30 against 17.57 (node visits a ray 25.73 against 35.90, bytes read a ray 742 against 1,396) | 22.44 against 17.30 | at least the FP32 build's, met | `test` (cases `bench_wide`, `bench`) |
| rays per 1,000 cycles of the thin scene, oriented against axis-aligned wide nodes | 18.83 against 9.66 (node visits a ray 27.12 against 32.84, visits a ray 44.81 against 80.08, bytes read a ray 840 against 2,285) | none | at least the axis-aligned build's, with fewer node visits a ray, met | `test` (cases `bench_thin`, `bench_thin_aabb`) |
| good-ray throughput with 10% malformed rays, bad times among them | 17.87 against 17.57 good rays per 1,000 cycles (ratio 1.017) | ratio 1.043 | loss at most 10%, met | `test` (case `bench_malformed`) |
| rays per 1,000 cycles, the same scene and rays with every instance in motion, against static | 13.34 against 17.57 (bytes read a ray 2,208 against 1,396) | 13.22 against 17.30 | none, reported | `test` (cases `bench_motion`, `bench`) |
| node visits per cycle, single BLAS (information) | 0.459 | not run | none | `bench` |
| instance record to first BLAS lookup, no load | at most 38 cycles; uncontended maxima of 39 for static records, 38 for motion records and 39 with a starvation pick in the express ray's wait | at most 38; 40, 38 and 40 | at most 40, met | `test` (cases `latency`, `motion_latency`) |
| BLAS exit to next TLAS lookup, no load | 3 cycles; uncontended maximum 4 | 3; 4 | at most 4, met | `test` (cases `latency`, `motion_latency`) |
| the same two under the benchmark's load | entry: median 43, 99th percentile 64, maximum 159; exit: median 5, 99th percentile 9, maximum 22 | entry maximum 211, exit maximum 33 | reported, see known issues | `test` (case `bench`) |
| top-level cases, bit-exact against the reference model | 85 cases: a plain run passed 84, and wide_deep_tlas, which stopped on a check of the XF reciprocal over the pipe's start-up state, passes since the check waits for the pipe to fill; the instrumented run passed 84, and orient_resume_evicted, one evicted line short, passes (30 against at least 5) since its scene grew (test plan, Results) | 75 of 75 | all | `test` |
| unit and top-level test targets | 14 targets: the plain run failed the control unit test, which still expected the release 1.2 VERSION, and test-top (the case above); both pass since | 14 of 14 | all | `test` |
| lint of the shipped file list, Verilator -Wall and slang | clean | clean | clean | `lint` |
| latches, combinational loops, undriven or multiply driven nets | none | none | none | `elab` |
| line and branch coverage of `rtl/` | 97.5% of line points (829 of 850), 98.7% of branch points (1,036 of 1,050), without the box and FP unit tests, whose instrumented builds then failed on assertion properties with function calls and pass since | 97.3%, 99.2% | 90% each | `coverage` |
| cover points of the test plan | 102 of 103, the other (`c_fill_dead_block`) a known issue with the reason it cannot be reached | 91 of 92 | all | `coverage` |
| proofs at small sizes | 37 of 37 tasks pass, three of them new scheduler tasks with the merge of age classes (one at 4 slots) | 34 of 34 | all | `formal` |
| mutants (deliberate one-line faults, each against its test) | 59 rows: 57 killed, 1 waived (m42); m30 ran past the runner's 900 s wall-clock limit while its build took 894 s on the loaded machine, and the limit is now 2,400 s; the ten new rows were each killed when run alone | 49 rows: 48 killed, 1 waived | at most 2 waived | `mutants` |
| Murphi protocol models | not run on release 1.3, whose change does not touch fetch or the stack | 11 of 11 | all | `model` |
| timing at the ASAP7 slow corner, whole top flattened | met with 42 ps to spare by the layout estimate, on a rotation multiply of the box pipe; 1,052,185 cells; netlist before repair -732.9 ps on the stack's event stage, a high-fanout net (other:timing-margin) | met with 22 ps; 939,581 cells; -785.6 ps | 2.604 ns | `synth` |
| unit layouts at WC and BC, routed, netlist against RTL | 12 of 12 units route with no router violation and no slew, capacitance or fanout violation, meet setup and hold at both corners and are proved equal; six laid out again on release 1.3 (worst WC setup +125.7 ps on xrt_fetch, worst BC hold +5.2 ps on xrt_xform) | 12 of 12 (+96.4 ps, +5.2 ps) | every unit | `pnr` |
| top-level cases in the four-state simulator | latency, bad_rays and ancestor_loop pass (66 s, 21 s and 22 s) | not run | pass | `test-top-four-state` |
| synthesized whole top, four-state, one top-level case | case `ancestor_loop` passes (23,145 cycles, 172 s) | passes (23,092 cycles) | pass | `gate-test` |
| synthesized whole top from unknown state, control outputs known, VERSION read | passes (37 cycles) | passes | pass | `gate-reset` |
| `make ci` on a clean clone with `.ci/run`, 8 cores | a rehearsal .ci/run on a clean clone took 62 minutes and failed coverage and mutants for the causes above, which were fixed after it; not run again in full (other:ci-time) | 21 minutes (1,273 s) | about 30 minutes | `ci` |

### Throughput and the node cache

The benchmark scene has 1,024 instances on a 32 x 32 grid over four shared
BLASes (two 80-triangle icospheres and two 48-triangle soups), with 341 TLAS
node lines and 512 record lines. The rays run between random points of the
scene box. Its parameters are in `dv/tests/cases/bench.cfg`.

The node cache reads an instance record as its own 64-byte half (two beats
at base + record offset x 64), serves its waiters from the replay line buffer
and never installs it. A record is rarely looked up again before its line
would be evicted, so a whole-line read would carry 64 bytes that are never
used, and an installed record would evict node lines that are hit again. A
record lookup therefore misses unless its line is also cached as a node or
triangle line. Record deliveries steal a pick of the scheduler only after
four cycles, like any other replay. With deliveries that steal a pick at
once, the benchmark measured 0.795 visits per cycle.

We measured the candidate policies in the cache model, `xrt_cache_sim` with
128 miss registers and a 100-cycle loop and the options in brackets.
`make bench` runs the built one. Bottom TLAS nodes as the next victim gain
little in the model, and in the RTL they measured 0.789 against 0.795
without them, both with deliveries that steal a pick at once, so they are
not built.

| candidate | hit rate | line reads | bytes a visit | visits per cycle (model) |
| --- | --- | --- | --- | --- |
| whole lines, records installed as most recent (default) | 69.91% | 58,476 | 38.5 | 0.743 |
| records installed as the next victim (`--inst=lru`) | 70.87% | 56,611 | 37.3 | 0.773 |
| records not installed, served from the line buffer (`--inst=none`) | 71.83% | 54,734 | 36.1 | 0.808 |
| records read as their 64-byte half and installed (`--inst-half`) | 66.88% | 64,367 | 35.1 | 0.779 |
| half read, not installed (`--inst=none --inst-half`), built | 70.41% | 57,505 | 29.8 | 0.855 |
| top 4 TLAS levels locked (`--pin=4`) | 71.35% | 55,675 | 36.7 | 0.785 |
| half read, not installed, bottom TLAS nodes as next victim (`--inst=none --inst-half --leaf=lru`) | 70.90% | 56,548 | 29.2 | 0.858 |

`make bench` also splits the RTL's line reads by kind and cause, through a
monitor in the testbench. The table below was measured on release 1.3.

| kind | lookups | hits | line reads | first reference | after eviction | other | bytes |
| --- | --- | --- | --- | --- | --- | --- | --- |
| TLAS node | 71,784 | 40,570 | 18,702 | 341 | 18,361 | 0 | 2,393,856 |
| instance record (64-byte half) | 28,252 | 0 | 24,470 | 512 | 0 | 23,958 | 1,566,080 |
| BLAS node | 76,497 | 64,745 | 5,055 | 93 | 4,962 | 0 | 647,040 |
| triangle line | 20,767 | 8,065 | 8,670 | 207 | 8,463 | 0 | 1,109,760 |
| stack fill | | | 1 | | | | 32 |

No read follows a resume. The records' "other" reads are re-reads of records
that are never installed.

We ran the cache model on the wide build's traces before any RTL of the
format existed, with the built policy (`make bench`). Case `bench_wide`
keeps the benchmark's instances, BLASes and rays and builds the TLAS and
every BLAS of wide nodes. Its TLAS is folded from a binary build into 147
wide nodes, against 341 FP32 nodes. Folded from the four-wide build (run by
hand) it has 273 wide nodes and gives 21.5 rays per 1,000 cycles in the
model. The RTL rows are from `make test`, and their line reads from
`make bench`, which was not run on release 1.2.

| build | node visits a ray | visits a ray | line reads a ray | bytes read a ray | hit rate | visits per cycle | rays per 1,000 cycles |
| --- | --- | --- | --- | --- | --- | --- | --- |
| FP32 nodes (`bench`), cache model | 35.9 | 47.4 | 14.0 | 1,414 | 70.41% | 0.855 | 18.0 |
| wide nodes (`bench_wide`), cache model | 25.7 | 38.2 | 8.9 | 738 | 76.69% | 0.903 | 23.6 |
| FP32 nodes (`bench`), RTL release 1.1 | 35.90 | 47.44 | 13.9 | 1,395 | model only | 0.855 | 18.03 |
| wide nodes (`bench_wide`), RTL release 1.1 | 25.73 | 38.25 | 9.0 | 742 | model only | 0.859 | 22.47 |
| FP32 nodes (`bench`), RTL release 1.2 | 35.90 | 47.44 | not run | 1,400 | model only | 0.820 | 17.30 |
| wide nodes (`bench_wide`), RTL release 1.2 | 25.73 | 38.25 | not run | 743 | model only | 0.858 | 22.44 |
| FP32 nodes (`bench`), RTL release 1.3 | 35.90 | 47.44 | 13.9 | 1,396 | model only | 0.833 | 17.57 |
| wide nodes (`bench_wide`), RTL release 1.3 | 25.73 | 38.25 | 9.0 | 742 | model only | 0.853 | 22.30 |

In the cache model the wide build reads 4,654 TLAS node lines instead of 19,028, and the
half-line record reads become the largest part of its traffic. A wide visit
does the work of up to two FP32 visits, so we compare the builds by rays per
1,000 cycles, and the 0.8 visits per cycle target stays on the FP32
benchmark. Both builds run with the same 100-cycle loop. With four more
cycles for the deeper wide box pipe (`--loop=104`, run by hand) the wide
build still gives 23.6 rays per 1,000 cycles.

The motion build of the benchmark (`bench_motion`) keeps the benchmark's
instances, BLASes, rays and poses. Every instance is a motion record whose
M0 is the benchmark pose and whose M1 turns it by up to 60 degrees, scales
each axis by 0.7 to 1.4 and moves it by up to 0.6, and every ray has a
uniform random time. No instance is singular at any time. We ran the cache
model on its traces before the RTL of the motion record, with motion
records read as whole lines and merged only with lookups of the same read,
once not installed (the built policy) and once installed as most recent
(`--motion-install`, run by hand). Installing them evicts node lines that
are hit again, so motion records are not installed. The last row is the
RTL's, from `make test`.

| build | node visits a ray | visits a ray | line reads a ray | bytes read a ray | hit rate | visits per cycle | rays per 1,000 cycles |
| --- | --- | --- | --- | --- | --- | --- | --- |
| motion records not installed, cache model (built) | 40.8 | 54.9 | 17.1 | 2,190 | 68.85% | 0.719 | 13.1 |
| motion records installed, cache model | 40.8 | 54.9 | 19.4 | 2,482 | 64.70% | 0.636 | 11.6 |
| motion records not installed, RTL | 40.84 | 54.91 | not run | 2,209 | model only | 0.726 | 13.22 |

The motion build reads 128 bytes for each record where the static build
reads 64, and its TLAS boxes hold every pose between the two ends, so a ray
makes more visits. It gives 13.22 rays per 1,000 cycles against 17.30 for
the static build. No target applies to it, and the 0.8 visits per cycle
target stays on the static benchmark.

Case `bench_thin` builds 256 instances of BLASes of thin strips, in bundles
of nearly parallel strips at random angles, with every BLAS node oriented,
and `bench_thin_aabb` builds the same triangles, topology and rays with
every node axis-aligned. The oriented build makes 27.12 node visits a ray
against 32.84 and 44.81 visits of every kind against 80.08, because a box
that follows a strip lets few rays into it, and it reads 840 bytes a ray
against 2,285. It gives 18.83 rays per 1,000 cycles against 9.66.

The scheduler's new age rule moved case bench from 236,830 to 230,034
cycles (0.820 to 0.845 visits per cycle) on the release 1.2 box pipe, and
the 16 more box stages of release 1.3 bring it to 233,181 (0.833). The
longest waits from ready to pick are those of rays in the age classes, and
express rays wait at most 29 cycles. The run still ends with a drain of a
few long rays, now set by the miss chain of the last of them rather than
by the scheduler (other:bench-tail).

The loaded latency maxima in Measured results come from express rays that
wait behind other express rays, starvation turns and replay deliveries. The
scheduler picks express rays in the order they were made ready, and the
interface specification bounds that wait in picks (section Where requests
meet).

### Layout

The whole top has about 940,000 cells and 110 RAM macros, far past what one
layout run takes, so we lay it out unit by unit at full size from one
configuration and one SDC in `syn/`. Reduced sizes would not help, because
the box, triangle and transform pipes do not shrink with the configuration.
Every port has a maximum and a minimum delay. A path between two units is
checked by the two unit layouts that it crosses. Each connection of
`xrt_top` has a boundary time in `syn/xrt.sdc`, by which the driving unit
must have its output at the port, so the driving unit's output delay and the
receiving unit's input delay add up to one period plus a 100 ps allowance for
the wire between units, and their minimum delays add up for hold. A
connection is split in half unless its driver takes it straight from a
register or one side's logic is long, and the SDC lists those. `make synth`
times the whole flattened top once more, by the synthesis estimate.

Up to the clock tree the port delays refer to a virtual clock that takes the
latency of the unit's own tree. Once the tree is built they move to the
tree's own clock, counted from its earliest leaf for hold and its latest for
setup, so each corner times them with its own latency and the routed
netlists carry only the hold buffers that their paths need.

Hold is repaired to 10 ps above the check, which already takes a 20 ps
uncertainty. xrt_raystore repairs to 25 ps, and xrt_tri and xrt_xform to
6 ps. Their delay lines hold thousands of hops of one register and one
inverter, which meet hold at BC by 5 to 10 ps, and a 10 ps margin padded
each of them (13,369 and 10,527 hold buffers). Hold slack near the repair
target moved by at most 5.5 ps between the global route and the routed
design. The layout writes the hold paths at each corner before and after the
repair at the clock tree into the flow's reports, with a slack histogram,
the skew and data delay of the worst ends, and the ends under the margin by
kind. The known issues list the figures.

| unit | WC setup / hold (ps) | BC setup / hold (ps) | cells | hold buffers | macros | area, standard cells / core (um2) | router violations | netlist equal to RTL |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| xrt_mem_port | 301.3 / 18.7 | 404.2 / 11.8 | 4,738 | 1,005 | 0 | 566 / 1,779 | 0 | yes |
| xrt_ctrl | 207.9 / 31.3 | 312.5 / 16.0 | 15,528 | 9 | 0 | 2,223 / 4,136 | 0 | yes |
| xrt_sched | 374.4 / 27.0 | 695.0 / 14.4 | 39,207 | 110 | 2 | 4,663 + 562 macros / 9,948 | 0 | yes |
| xrt_return | 241.2 / 34.5 | 329.2 / 7.3 | 25,789 | 1,987 | 8 | 3,616 + 2,247 macros / 10,655 | 0 | yes |
| xrt_trav | 127.0 / 38.8 | 292.7 / 8.9 | 45,389 | 10,359 | 26 | 5,879 + 6,742 macros / 31,200 | 0 | yes |
| xrt_intake | 203.7 / 21.6 | 316.3 / 9.1 | 49,799 | 6,099 | 0 | 6,987 / 12,410 | 0 | yes |
| xrt_raystore | 258.2 / 38.7 | 331.4 / 7.2 | 11,448 | 3,129 | 42 | 1,446 + 11,798 macros / 48,589 | 0 | yes |
| xrt_box | 242.3 / 37.6 | 1121.5 / 8.4 | 369,519 | 31,694 | 0 | 49,864 / 91,331 | 0 | yes |
| xrt_stack | 230.5 / 30.1 | 318.1 / 9.9 | 110,025 | 1,198 | 20 | 15,175 + 5,618 macros / 38,763 | 0 | yes |
| xrt_fetch | 125.7 / 21.3 | 183.8 / 13.4 | 137,173 | 3,824 | 12 | 19,102 + 23,621 macros / 112,743 | 0 | yes |
| xrt_xform | 173.3 / 15.1 | 887.8 / 5.2 | 204,944 | 5,579 | 0 | 28,002 / 52,943 | 0 | yes |
| xrt_tri | 184.5 / 26.2 | 1127.9 / 5.3 | 196,865 | 6,110 | 0 | 27,500 / 52,089 | 0 | yes |

Every figure is from `make pnr-unit PNR_UNIT=unit`, and `make pnr` runs
all twelve. The six units whose RTL, types or configured sizes changed in
release 1.3 were laid out on the release 1.3 RTL: xrt_box (rotation front
end), xrt_sched (age rule), xrt_ctrl (VERSION), xrt_fetch and xrt_trav (box
result FIFO of 52 entries and the ray direction to the box pipe), and
xrt_tri, whose layout was from release 1.1 although its FP adder gained a
stage parameter in release 1.2. The box and fetch layouts ran before a
last change of the assertions of four FP blocks of the box pipe, which
synthesis does not read, and the triangle, scheduler and control layouts
ran before the box pipe and its result FIFO changed, which those units do
not read. xrt_intake,
xrt_raystore, xrt_return, xrt_stack and xrt_xform keep their release 1.2
layouts and xrt_mem_port its release 1.0 layout, because neither their RTL
nor the types and sizes they use changed since. Cell counts are those of the routed netlist,
hold buffers included, and no pin of any unit is past its maximum slew,
capacitance or fanout. The BC figures are the same when each routed unit is
timed on the kit's own FF files. The equivalence checker compares each
routed netlist with its RTL from one reset cycle, with every read of the
reference defined and the RAM macros compared at their pins.

The register files and RAM tiles have every signal pin on one vertical edge,
on M4, with the macro's own supply pins 24 nm inside. Placed by the macro
placer they sit 1 to 3 um apart, and the router fails at those pins (4,965
violations on xrt_raystore). A script in `syn/` therefore places them in
columns from both core edges, pins facing the middle, with a 12 um channel
in front of every pin edge, the pins on the M4 tracks and an M5 track 1 nm
inside the pin edge, and keeps M5 off a strip along each register file's pin
edge. The global route beside the RAM columns of xrt_fetch cannot take its
4,566 ports, so they sit on the top and bottom edges between the columns of
a fixed 340 um die, with a 20 um channel.

The BC corner reads copies of the kit's FF Liberty files without the
default timing groups that the kit gives XOR2, XNOR2 and HAxp5 on top of the
conditional groups of its SS files, because the linked SS cells lack them
and the timer would pass them by. The report times each routed unit once
more on the kit's own FF files and fails if that BC slack is negative.
xrt_fetch repairs slew with 30% of each limit in hand, because the
miss-register write data runs to RAM tiles in both side columns.

## Known issues

Every known issue is listed in `dv/tests/known_issues.txt`, one line each
with its reason, and `make test` and `make coverage` print those that apply
at the end of their runs. A line starts with its key: `case:` for a failing
top-level case, `target:` for a missed target under the name the test
prints, `cover:` for a cover point that no test hits, and `other:` for any
other weakness.
