Release notes
=============

Each release adds one feature to the one before and keeps its units,
checks and figures unless its notes say otherwise. The current release is
described in the README, and its figures are there.

Release 1.3
-----------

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
unit tests in ``make test``, and the commands of the team's tools are all in
``tools/``.

Lint, elab, formal, synth, the layouts of the changed units and the
gate-level runs pass on release 1.3, with the figures in Measured results.
A run of make test and a rehearsal of make ci found a check of the XF
reciprocal that read the pipe's start-up state, assertions that the
instrumented build rejects, a
resume case one evicted line short and a mutant build past the runner's
time limit. Each was fixed and its test run again alone, and make ci was
not run again in full. None of the known issues is a wrong result, a lost
response or a hang.

Measured results of release 1.3
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every figure below names the make target that produced it. The release 1.3
column comes from the release 1.3 RTL, and the release 1.2 column keeps the
figures as they were measured on that release. Targets are the customer's
requirements. The ``test`` figures come from a full run of the top-level
cases on a plain build. The instrumented build of ``coverage`` runs the same
cases with coverage counters, and its cycle counts differ slightly.

.. list-table::
   :header-rows: 1

   * - measurement
     - release 1.3
     - release 1.2
     - target
     - make target
   * - node visits per cycle, 4,096 random rays, 1,024 instances, FP32 nodes
     - 0.833 (233,181 cycles; 0.832 in an instrumented run)
     - 0.820 (236,830 cycles)
     - at least 0.8, met
     - ``test`` (case ``bench``)
   * - wait of a ray from ready to pick at the scheduler, case bench
     - median 5, 99th percentile 1,165, maximum 1,667 cycles
     - median 5, 99th percentile 1,440, maximum 1,982 cycles (measured on the release 1.2 RTL with the release 1.3 testbench)
     - none, reported
     - ``test`` (case ``bench``)
   * - rays per 1,000 cycles, the same scene and rays in wide nodes, against FP32 nodes
     - 22.30 against 17.57 (node visits a ray 25.73 against 35.90, bytes read a ray 742 against 1,396)
     - 22.44 against 17.30
     - at least the FP32 build's, met
     - ``test`` (cases ``bench_wide``, ``bench``)
   * - rays per 1,000 cycles of the thin scene, oriented against axis-aligned wide nodes
     - 18.83 against 9.66 (node visits a ray 27.12 against 32.84, visits a ray 44.81 against 80.08, bytes read a ray 840 against 2,285)
     - none
     - at least the axis-aligned build's, with fewer node visits a ray, met
     - ``test`` (cases ``bench_thin``, ``bench_thin_aabb``)
   * - good-ray throughput with 10% malformed rays, bad times among them
     - 17.87 against 17.57 good rays per 1,000 cycles (ratio 1.017)
     - ratio 1.043
     - loss at most 10%, met
     - ``test`` (case ``bench_malformed``)
   * - rays per 1,000 cycles, the same scene and rays with every instance in motion, against static
     - 13.34 against 17.57 (bytes read a ray 2,208 against 1,396)
     - 13.22 against 17.30
     - none, reported
     - ``test`` (cases ``bench_motion``, ``bench``)
   * - node visits per cycle, single BLAS (information)
     - 0.459
     - not run
     - none
     - ``bench``
   * - instance record to first BLAS lookup, no load
     - at most 38 cycles; uncontended maxima of 39 for static records, 38 for motion records and 39 with a starvation pick in the express ray's wait
     - at most 38; 40, 38 and 40
     - at most 40, met
     - ``test`` (cases ``latency``, ``motion_latency``)
   * - BLAS exit to next TLAS lookup, no load
     - 3 cycles; uncontended maximum 4
     - 3; 4
     - at most 4, met
     - ``test`` (cases ``latency``, ``motion_latency``)
   * - the same two under the benchmark's load
     - entry: median 43, 99th percentile 64, maximum 159; exit: median 5, 99th percentile 9, maximum 22
     - entry maximum 211, exit maximum 33
     - reported, see known issues
     - ``test`` (case ``bench``)
   * - top-level cases, bit-exact against the reference model
     - 85 cases: a plain run passed 84, and wide_deep_tlas, which stopped on a check of the XF reciprocal over the pipe's start-up state, passes since the check waits for the pipe to fill; the instrumented run passed 84, and orient_resume_evicted, one evicted line short, passes (30 against at least 5) since its scene grew (test plan, Results)
     - 75 of 75
     - all
     - ``test``
   * - unit and top-level test targets
     - 14 targets: the plain run failed the control unit test, which still expected the release 1.2 VERSION, and test-top (the case above); both pass since
     - 14 of 14
     - all
     - ``test``
   * - lint of the shipped file list, Verilator -Wall and slang
     - clean
     - clean
     - clean
     - ``lint``
   * - latches, combinational loops, undriven or multiply driven nets
     - none
     - none
     - none
     - ``elab``
   * - line and branch coverage of ``rtl/``
     - 97.5% of line points (829 of 850), 98.7% of branch points (1,036 of 1,050), without the box and FP unit tests, whose instrumented builds then failed on assertion properties with function calls and pass since
     - 97.3%, 99.2%
     - 90% each
     - ``coverage``
   * - cover points of the test plan
     - 102 of 103, the other (``c_fill_dead_block``) a known issue with the reason it cannot be reached
     - 91 of 92
     - all
     - ``coverage``
   * - proofs at small sizes
     - 37 of 37 tasks pass, three of them new scheduler tasks with the merge of age classes (one at 4 slots)
     - 34 of 34
     - all
     - ``formal``
   * - mutants (deliberate one-line faults, each against its test)
     - 59 rows: 57 killed, 1 waived (m42); m30 ran past the runner's 900 s wall-clock limit while its build took 894 s on the loaded machine, and the limit is now 2,400 s; the ten new rows were each killed when run alone
     - 49 rows: 48 killed, 1 waived
     - at most 2 waived
     - ``mutants``
   * - Murphi protocol models
     - not run on release 1.3, whose change does not touch fetch or the stack
     - 11 of 11
     - all
     - ``model``
   * - timing at the ASAP7 slow corner, whole top flattened
     - met with 42 ps to spare by the layout estimate, on a rotation multiply of the box pipe; 1,052,185 cells; netlist before repair -732.9 ps on the stack's event stage, a high-fanout net (other:timing-margin)
     - met with 22 ps; 939,581 cells; -785.6 ps
     - 2.604 ns
     - ``synth``
   * - unit layouts at WC and BC, routed, netlist against RTL
     - 12 of 12 units route with no router violation and no slew, capacitance or fanout violation, meet setup and hold at both corners and are proved equal; six laid out again on release 1.3 (worst WC setup +125.7 ps on xrt_fetch, worst BC hold +5.2 ps on xrt_xform)
     - 12 of 12 (+96.4 ps, +5.2 ps)
     - every unit
     - ``pnr``
   * - top-level cases in the four-state simulator
     - latency, bad_rays and ancestor_loop pass (66 s, 21 s and 22 s)
     - not run
     - pass
     - ``test-top-four-state``
   * - synthesized whole top, four-state, one top-level case
     - case ``ancestor_loop`` passes (23,145 cycles, 172 s)
     - passes (23,092 cycles)
     - pass
     - ``gate-test``
   * - synthesized whole top from unknown state, control outputs known, VERSION read
     - passes (37 cycles)
     - passes
     - pass
     - ``gate-reset``
   * - ``make ci`` on a clean clone with ``.ci/run``, 8 cores
     - a rehearsal .ci/run on a clean clone took 62 minutes and failed coverage and mutants for the causes above, which were fixed after it; not run again in full (other:ci-time)
     - 21 minutes (1,273 s)
     - about 30 minutes
     - ``ci``

Release 1.2
-----------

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

Release 1.1
-----------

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

Release 1.0
-----------

Release 1.0 (VERSION 0x00010000) contains
the RTL of ``xrt_top`` and its twelve units (ray intake, ray store, scheduler,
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
with one top-level case. The full list is in ``dv/tests/known_issues.txt``.
